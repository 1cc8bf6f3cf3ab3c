// Unit testbench of the dynamic-threshold admission.
module tb_bufmgr_admit;

  import flt_pkg::*;
  import flt_bufmgr_ext_pkg::*;

  parameter int BUILD = 0;

  localparam cfg_t CFG = BUILD == 1 ? CFG_100G : CFG_100G_SMALL;
  localparam int Conns = CFG.conn_count;
  localparam int PoolSize[Pools] = '{CFG.pool0_bufs, CFG.pool1_bufs, CFG.pool2_bufs};

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                     init_done;
  logic         [      2:0] admit_log2;
  count_t       [Pools-1:0] free_count;
  logic                     req_valid;
  logic                     req_ready;
  admit_req_t               req;
  logic                     rsp_valid;
  admit_rsp_t               rsp;
  logic                     update_valid;
  logic                     update_ready;
  hold_update_t             update;
  logic                     move_valid;
  logic                     move_ready;
  hold_move_t               move;

  flt_bufmgr_admit #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_o   (init_done),
      .admit_log2_i  (admit_log2),
      .free_count_i  (free_count),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .rsp_valid_o   (rsp_valid),
      .rsp_o         (rsp),
      .update_valid_i(update_valid),
      .update_ready_o(update_ready),
      .update_i      (update),
      .move_valid_o  (move_valid),
      .move_ready_i  (move_ready),
      .move_o        (move)
  );

  // MODEL
  // Held counts follow every accepted update. A decision sees the counts
  // after every update accepted before it, and the free count driven in
  // the cycle after its acceptance.
  typedef struct {
    conn_id_t conn;
    pool_t    pool;
    int       held;
    int       free;
    int       log2;
    bit       admit;
  } decision_t;

  int         held            [Conns]                                        [Pools];
  gen_t       gen_of          [Conns];
  decision_t  waiting         [    $];  // accepted, free count not yet known
  decision_t  expect_rsp      [    $];
  hold_move_t expect_move     [    $];
  int         errors = 0;
  longint     cycle = 0;
  int         decisions = 0;
  int         admitted = 0;
  int         moves = 0;
  bit         in_reset = 1'b1;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic int log2_of(logic [2:0] code);
    int value = $signed(code);
    return value < -2 ? -2 : value;
  endfunction

  // c times F with c = 2^k, as a real number
  function automatic bit rule(int held_count, int free, int log2);
    return real'(held_count) < real'(free) * (2.0 ** log2);
  endfunction

  function automatic void model_clear();
    foreach (held[c, p]) held[c][p] = 0;
    waiting.delete();
    expect_rsp.delete();
    expect_move.delete();
  endfunction

  // STIMULUS
  // Each cycle the stimulus tasks set what to offer. A decision or update
  // stays offered until it is accepted.
  bit           want_req;
  admit_req_t   want_req_data;
  bit           want_update;
  hold_update_t want_update_data;
  int           move_ready_pct = 100;

  // Stimulus tasks change their requests at the falling edge, the driver
  // applies them 1 ns later, and acceptances and outputs are sampled 4 ns
  // later, before the rising edge.
  int           seed;

  always @(negedge clk) begin
    cycle++;
    if (cycle == 1) process::self().srandom(seed + 1);
    #1;
    req_valid    = !in_reset && want_req;
    req          = want_req_data;
    update_valid = !in_reset && want_update;
    update       = want_update_data;
    move_ready   = $urandom_range(99) < move_ready_pct;
    foreach (waiting[i]) begin
      automatic decision_t d = waiting[i];
      d.free  = free_count[d.pool];
      d.log2  = log2_of(admit_log2);
      d.admit = rule(d.held, d.free, d.log2);
      expect_rsp.push_back(d);
    end
    waiting.delete();
    #3;
    if (!rst_n || !init_done) begin
      if (req_ready || update_ready) fail("ready during reset or init");
    end
    if (rst_n && !in_reset) sample ();
  end

  task automatic sample ();
    if (req_valid && req_ready) begin
      decision_t d;
      d.conn = req.conn;
      d.pool = req.pool;
      d.held = held[req.conn][req.pool];
      waiting.push_back(d);
      want_req = 0;
    end
    if (update_valid && update_ready) begin
      hold_move_t m;
      m.conn = update.conn;
      m.pool = update.pool;
      m.from = count_t'(held[update.conn.id][update.pool]);
      m.up   = update.up;
      expect_move.push_back(m);
      held[update.conn.id][update.pool] += update.up ? 1 : -1;
      if (held[update.conn.id][update.pool] < 0) fail("bench released below zero");
      want_update = 0;
    end
    if (rsp_valid) begin
      decisions++;
      if (expect_rsp.size() == 0) fail("response without a decision");
      else begin
        decision_t d = expect_rsp.pop_front();
        if (rsp.conn != d.conn || rsp.pool != d.pool || int'(rsp.held) != d.held || rsp.admit != d.admit)
          fail($sformatf(
               "decision conn %0d pool %0d: got held %0d admit %0d, expected held %0d admit %0d (F %0d, k %0d)",
               d.conn,
               d.pool,
               rsp.held,
               rsp.admit,
               d.held,
               d.admit,
               d.free,
               d.log2
               ));
        if (rsp.admit) admitted++;
      end
    end
    if (move_valid) begin
      moves++;
      if (expect_move.size() == 0) fail("move without an update");
      else begin
        hold_move_t m = expect_move.pop_front();
        if (move !== m)
          fail($sformatf(
               "move conn %0d pool %0d from %0d up %0d, expected conn %0d pool %0d from %0d up %0d",
               move.conn.id,
               move.pool,
               move.from,
               move.up,
               m.conn.id,
               m.pool,
               m.from,
               m.up
               ));
      end
    end
  endtask

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2_000_000;
    wait (cycle > limit);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $finish;
  end

  // STEPS
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_dut();
    in_reset = 1;
    want_req = 0;
    want_update = 0;
    rst_n = 0;
    cycles(3);
    model_clear();
    rst_n = 1;
    cycles(1);
    in_reset = 0;
  endtask

  task automatic wait_init();
    int waited = 0;
    while (!init_done) begin
      @(negedge clk);
      if (++waited > Conns + 20) begin
        fail("init_done never rose");
        return;
      end
    end
    if (waited < Conns - 1)
      fail($sformatf("init_done after %0d cycles, before the RAM was cleared", waited));
  endtask

  task automatic offer_decision(conn_id_t conn, pool_t pool);
    want_req_data = '{conn: conn, pool: pool};
    want_req = 1;
    while (want_req) @(negedge clk);
  endtask

  task automatic offer_update(conn_id_t conn, pool_t pool, bit up);
    want_update_data = '{conn: '{gen: gen_of[conn], id: conn}, pool: pool, up: up};
    want_update = 1;
    while (want_update) @(negedge clk);
  endtask

  task automatic drain();
    int waited = 0;
    while (want_req || want_update || waiting.size() > 0 || expect_rsp.size() > 0 || expect_move.size() > 0) begin
      @(negedge clk);
      if (++waited > 1000) begin
        fail("results did not drain");
        return;
      end
    end
  endtask

  // Free count of a pool when only the greedy connections hold buffers
  task automatic drive_free(int pool_size, pool_t pool);
    int used = 0;
    for (int c = 0; c < Conns; c++) used += held[c][pool];
    free_count[pool] = count_t'(pool_size - used);
  endtask

  // FIGURE
  // Greedy connections ask in turn, and each admitted segment joins an
  // island at once. They settle when every one of them is refused.
  task automatic settle(int users, int log2, pool_t pool, output int result[4]);
    int refused;
    int rounds = 0;
    admit_log2 = 3'(log2);
    do begin
      refused = 0;
      for (int u = 0; u < users; u++) begin
        drive_free(PoolSize[pool], pool);
        offer_decision(conn_id_t'(u + 1), pool);
        drain();
        if (rsp.admit) begin
          offer_update(conn_id_t'(u + 1), pool, 1'b1);
          drain();
        end else begin
          refused++;
        end
      end
      rounds++;
    end while (refused < users && rounds < 5000);
    for (int u = 0; u < users; u++) result[u] = held[u+1][pool];
  endtask

  task automatic release_all(int users, pool_t pool);
    for (int u = 0; u < users; u++) begin
      while (held[u+1][pool] > 0) offer_update(conn_id_t'(u + 1), pool, 1'b0);
    end
    drain();
  endtask

  task automatic test_figure();
    int result[4];
    int log2_values[6] = '{0, 1, 2, 3, -1, -2};
    reset_dut();
    wait_init();
    for (int pool = 0; pool < Pools; pool++) begin
      // c = 1, the requirement's figure
      settle(1, 0, pool_t'(pool), result);
      $display("figure: c = 1, pool %0d of %0d buffers, one connection holds %0d", pool,
               PoolSize[pool], result[0]);
      if (real'(result[0]) > PoolSize[pool] / 2.0 + 1.0 || real'(result[0]) < PoolSize[pool] / 2.0 - 1.0)
        fail($sformatf("one connection settled at %0d of %0d", result[0], PoolSize[pool]));
      release_all(1, pool_t'(pool));
      settle(2, 0, pool_t'(pool), result);
      $display("figure: c = 1, pool %0d of %0d buffers, two connections hold %0d and %0d", pool,
               PoolSize[pool], result[0], result[1]);
      for (int u = 0; u < 2; u++)
      if (real'(result[u]) > PoolSize[pool] / 3.0 + 1.0 || real'(result[u]) < PoolSize[pool] / 3.0 - 1.0)
        fail($sformatf("connection %0d of two settled at %0d of %0d", u, result[u], PoolSize[pool]
             ));
      release_all(2, pool_t'(pool));
    end

    // Every c, n users settle near c N / (1 + n c)
    foreach (log2_values[i]) begin
      for (int users = 1; users <= 4; users *= 2) begin
        real c = 2.0 ** log2_values[i];
        real target = c * PoolSize[0] / (1.0 + users * c);
        settle(users, log2_values[i], 2'd0, result);
        $display("figure: k = %0d, %0d connections, first holds %0d, target %.1f", log2_values[i],
                 users, result[0], target);
        for (int u = 0; u < users; u++)
        if (real'(result[u]) > target + 1.0 || real'(result[u]) < target - 1.0)
          fail($sformatf(
               "k %0d, %0d users: connection %0d settled at %0d, target %.1f",
               log2_values[i],
               users,
               u,
               result[u],
               target
               ));
        release_all(users, 2'd0);
      end
    end
  endtask

  // RANDOM TRAFFIC
  // A few connections, so that back-to-back operations meet on one word.
  task automatic random_traffic(int ops, int conns);
    fork
      begin
        for (int i = 0; i < ops; i++) begin
          conn_id_t conn = conn_id_t'($urandom_range(conns - 1));
          for (int p = 0; p < Pools; p++) free_count[p] = count_t'($urandom_range(300));
          if ($urandom_range(99) < 3) admit_log2 = 3'($urandom_range(7));
          offer_decision(conn, pool_t'($urandom_range(Pools - 1)));
          if ($urandom_range(3) == 0) cycles($urandom_range(3));
        end
      end
      begin
        for (int i = 0; i < ops; i++) begin
          conn_id_t conn = conn_id_t'($urandom_range(conns - 1));
          pool_t pool = pool_t'($urandom_range(Pools - 1));
          bit up = held[conn][pool] == 0 || held[conn][pool] < 40 && $urandom_range(99) < 55;
          offer_update(conn, pool, up);
          if ($urandom_range(3) == 0) cycles($urandom_range(2));
        end
      end
    join
  endtask

  task automatic test_random();
    reset_dut();
    wait_init();
    move_ready_pct = 80;
    random_traffic(20000, 6);
    random_traffic(5000, Conns);
    drain();
  endtask

  task automatic test_reset();
    reset_dut();
    wait_init();
    move_ready_pct = 70;
    for (int round = 0; round < 3; round++) begin
      fork
        random_traffic(100000, 5);
        cycles(500 + $urandom_range(500));
      join_any
      disable fork;
      reset_dut();
      // Ready must stay low until the counts are cleared, then a decision
      // goes in the first cycle that allows it
      wait_init();
      for (int p = 0; p < Pools; p++) free_count[p] = 100;
      admit_log2 = 3'd0;
      offer_decision(conn_id_t'(3), 2'd1);
      drain();
      if (!rsp.admit || rsp.held != '0)
        fail("first decision after reset did not see cleared counts");
      random_traffic(2000, 5);
      drain();
    end
  endtask

  // MAIN
  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test)) test = "figure";
    rst_n = 0;
    admit_log2 = '0;
    free_count = '0;
    want_req = 0;
    want_update = 0;
    want_req_data = '0;
    want_update_data = '0;
    foreach (gen_of[c]) gen_of[c] = gen_t'($urandom_range(15));
    $display("tb_bufmgr_admit: build %0d, test %s, seed %0d", BUILD, test, seed);
    case (test)
      "figure": test_figure();
      "random": test_random();
      "reset":  test_reset();
      default:  fail($sformatf("unknown test %s", test));
    endcase
    drain();
    $display("checked %0d decisions (%0d admitted) and %0d moves", decisions, admitted, moves);
    if (decisions == 0 || moves == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
