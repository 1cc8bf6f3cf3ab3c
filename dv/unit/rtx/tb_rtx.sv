module tb_rtx #(
    parameter int unsigned BUILD = 2
);

  import flt_pkg::*;
  import flt_rtx_pkg::*;
  import tb_rtx_model_pkg::*;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Conns = CFG.conn_count;

  // CLOCK, RESET AND WATCHDOG
  logic            clk = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 40_000_000;
  int              errors = 0;
  string           test_name;
  int unsigned     seed;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d tick %0d: %s", cycle, ticks, message);
  endfunction

  // TIMEBASE
  // Ticks every tick_period cycles and a timestamp unit every ts_div ticks, as the timebase does.
  int unsigned        tick_period = 64;
  int unsigned        ts_div = 10;
  int unsigned        tick_phase;
  int unsigned        ts_phase;
  logic               tick;
  logic        [31:0] ts;
  logic        [31:0] ticks;  // equal to the unit's tick count in every cycle
  logic        [31:0] ts_seen;  // timestamp clock of the previous cycle

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tick       <= 1'b0;
      ts         <= '0;
      ticks      <= '0;
      ts_seen    <= '0;
      tick_phase <= 0;
      ts_phase   <= 0;
    end else begin
      ts_seen <= ts;
      tick    <= tick_phase + 1 >= tick_period;
      tick_phase <= (tick_phase + 1 >= tick_period) ? 0 : tick_phase + 1;
      if (tick) begin
        ticks <= ticks + 1;
        if (ts_phase + 1 >= ts_div) begin
          ts_phase <= 0;
          ts <= ts + 1;
          ts_start[int'(ts+1)] = ticks + 1;
        end else begin
          ts_phase <= ts_phase + 1;
        end
      end
    end
  end

  // DUT
  logic               init_done;
  logic        [31:0] rto_initial_value;
  logic        [31:0] rto_min_value;
  logic        [31:0] rto_max_value;
  logic               req_valid;
  logic               req_ready;
  logic               req_almost_full;
  rtx_req_t           req_data;
  logic               event_valid;
  logic               event_ready;
  rtx_event_t         event_data;
  logic               query_valid;
  logic               query_ready;
  rtx_query_t         query_data;
  logic               answer_valid;
  rtx_answer_t        answer_data;
  logic        [31:0] dut_now;
  logic        [31:0] dut_wheel_time;

  flt_rtx #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .init_done_o      (init_done),
      .tick_i           (tick),
      .ts_i             (ts),
      .rto_initial_i    (rto_initial_value),
      .rto_min_i        (rto_min_value),
      .rto_max_i        (rto_max_value),
      .req_valid_i      (req_valid),
      .req_ready_o      (req_ready),
      .req_almost_full_o(req_almost_full),
      .req_i            (req_data),
      .event_valid_o    (event_valid),
      .event_ready_i    (event_ready),
      .event_o          (event_data),
      .query_valid_i    (query_valid),
      .query_ready_o    (query_ready),
      .query_i          (query_data),
      .answer_valid_o   (answer_valid),
      .answer_o         (answer_data),
      .now_o            (dut_now),
      .wheel_time_o     (dut_wheel_time)
  );

  // REQUEST DRIVER
  // The model runs each request in the cycle it is accepted.
  rtx_req_t req_queue[$];
  int unsigned req_gap_percent = 0;
  int unsigned accepted = 0;
  logic [31:0] last_accept_tick[int];
  logic [31:0] accept_tick_log[$];  // tick of every accepted request, for directed checks
  bit hold_in_reset = 0;
  int          trace_conn = -1;  // +trace=connection prints its requests and events  // keep the head request valid across a reset

  always @(posedge clk) begin
    if (!rst_ni) begin
      req_valid <= hold_in_reset && req_queue.size() > 0;
      if (req_queue.size() > 0) req_data <= req_queue[0];
    end else begin
      if (req_valid && req_ready) begin
        if (trace_conn == int'(req_data.conn.id)) begin
          $display("TRACE tick %0d accept gen %0d ops %0d/%0d/%0d dack %0d persist %0d backoff %0d",
                   ticks, req_data.conn.gen, req_data.timer_op[0], req_data.timer_op[1],
                   req_data.timer_op[2], req_data.dack_interval, req_data.persist_interval,
                   req_data.backoff);
        end
        process(req_data, ticks, ts_seen,
                (ts_seen > HistoryValues - 1) ? HistoryValues - 1 : ts_seen);
        last_accept_tick[int'(req_data.conn.id)] = ticks;
        accept_tick_log.push_back(ticks);
        accepted++;
        void'(req_queue.pop_front());
      end
      if (!(req_valid && !req_ready)) begin
        req_valid <= req_queue.size() > 0 && $urandom_range(99) >= req_gap_percent;
        if (req_queue.size() > 0) req_data <= req_queue[0];
      end
    end
  end

  // EVENT MONITOR
  int unsigned event_ready_percent = 100;
  int unsigned events_seen = 0;
  int          max_late = 0;
  int          late_limit = 2;  // ticks

  always @(posedge clk) begin
    if (!rst_ni) begin
      event_ready <= 1'b0;
    end else begin
      if (event_valid && event_ready) begin
        string message;
        int    late;
        if (trace_conn == int'(event_data.conn.id)) begin
          $display("TRACE tick %0d event gen %0d mask %b", ticks, event_data.conn.gen,
                   event_data.expired);
        end
        message = take_event(event_data, ticks, late);
        if (message != "") fail(message);
        if (late > max_late) max_late = late;
        if (late > late_limit)
          fail($sformatf("event on connection %0d is %0d ticks late", event_data.conn.id, late));
        events_seen++;
      end
      event_ready <= $urandom_range(99) < event_ready_percent;
    end
  end

  // QUERY DRIVER AND CHECKER
  rtx_query_t query_queue[$];
  rtx_answer_t answer_expected[$];
  int unsigned answers_seen = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      query_valid <= 1'b0;
      answer_expected.delete();
    end else begin
      if (query_valid && query_ready) begin
        answer_expected.push_back(answer(query_data));
        void'(query_queue.pop_front());
      end
      if (!(query_valid && !query_ready)) begin
        query_valid <= query_queue.size() > 0;
        if (query_queue.size() > 0) query_data <= query_queue[0];
      end
      if (answer_valid) begin
        if (answer_expected.size() == 0) begin
          fail("answer without a query");
        end else begin
          rtx_answer_t e;
          e = answer_expected.pop_front();
          answers_seen++;
          if (answer_data !== e) begin
            fail($sformatf(
                 "answer for %0d: seq %h end %h count %0d, expected seq %h end %h count %0d",
                 answer_data.conn.id,
                 answer_data.seq,
                 answer_data.end_seq,
                 answer_data.board.count,
                 e.seq,
                 e.end_seq,
                 e.board.count
                 ));
          end
        end
      end
    end
  end

  // CONSISTENCY OF THE TIME OUTPUTS
  int max_lag = 0;

  always @(posedge clk) begin
    if (rst_ni && init_done) begin
      if (dut_now !== ticks) fail($sformatf("tick count %0d, expected %0d", dut_now, ticks));
      if (int'(dut_now - dut_wheel_time) > max_lag) max_lag = int'(dut_now - dut_wheel_time);
    end
  end

  // HELPERS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ticks(int n);
    logic [31:0] target;
    target = ticks + n;
    while ($signed(ticks - target) < 0) @(posedge clk);
  endtask

  task automatic wait_until_tick(logic [31:0] target);
    while ($signed(ticks - target) < 0) @(posedge clk);
  endtask

  task automatic wait_requests_done();
    while (req_queue.size() > 0 || req_valid) @(posedge clk);
    wait_cycles(40);
  endtask

  task automatic apply_reset(int cycles);
    rst_ni <= 1'b0;
    wait_cycles(cycles);
    reset_model();
    answer_expected.delete();
    last_accept_tick.delete();
    ts_start[0] = 0;
    @(negedge clk);
    rst_ni = 1'b1;
  endtask

  task automatic wait_init();
    while (!init_done) @(posedge clk);
  endtask

  function automatic rtx_req_t blank(int conn, gen_t gen);
    rtx_req_t r;
    r = '0;
    r.conn.id = conn_id_t'(conn);
    r.conn.gen = gen;
    return r;
  endfunction

  task automatic send(rtx_req_t r);
    req_queue.push_back(r);
  endtask

  task automatic send_now(rtx_req_t r);
    req_queue.push_back(r);
    wait_requests_done();
  endtask

  // Waits for the queue of expected firings of one connection to empty
  task automatic wait_fired(int conn, int max_ticks);
    logic [31:0] limit;
    limit = ticks + max_ticks;
    while ((firings.exists(
        conn
    ) && firings[conn].size() > 0) && $signed(
        ticks - limit
    ) < 0) begin
      @(posedge clk);
    end
    if (firings.exists(conn) && firings[conn].size() > 0) begin
      fail($sformatf(
           "connection %0d: %0d firings left after %0d ticks", conn, firings[conn].size(), max_ticks
           ));
    end
  endtask

  // Deadline of the last armed timer of a connection, from the model
  function automatic logic [31:0] armed_deadline(int conn, int timer);
    return timers[conn].deadline[timer];
  endfunction

  task automatic check_end(int slack);
    string first;
    int    count;
    count = overdue(ticks, slack, first);
    if (count > 0) fail($sformatf("%0d firings overdue, first %s", count, first));
    if (answer_expected.size() > 0) fail("queries without answers");
  endtask

  `include "tb_rtx_tests.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_conn));
    void'($urandom(seed));
    rto_initial_value = 32'd1000;
    rto_min_value     = 32'd200;
    rto_max_value     = 32'd60000;
    rto_initial       = rto_initial_value;
    rto_min           = rto_min_value;
    rto_max           = rto_max_value;
    ts_start[0]       = 0;
    req_valid         = 1'b0;
    query_valid       = 1'b0;
    event_ready       = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_ni = 1'b1;
    case (test_name)
      "directed": run_directed();
      "levels": run_levels();
      "random": run_random();
      "reset": run_reset();
      default: fail({"unknown test ", test_name});
    endcase
    $display(
        "tb_rtx %s: %0d requests, %0d events, %0d answers, latest event %0d ticks, wheel lag %0d ticks, cycle %0d",
        test_name, accepted, events_seen, answers_seen, max_late, max_lag, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
