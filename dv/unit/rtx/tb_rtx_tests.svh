// DIRECTED BUILDING BLOCKS
rtx_event_t event_log[int][$];  // events by connection, directed runs only

always @(posedge clk) begin
  if (rst_ni && event_valid && event_ready)
    event_log[int'(event_data.conn.id)].push_back(event_data);
end

task automatic set_rto_limits(logic [31:0] initial_value, logic [31:0] min_value,
                              logic [31:0] max_value);
  rto_initial_value = initial_value;
  rto_min_value     = min_value;
  rto_max_value     = max_value;
  rto_initial       = initial_value;
  rto_min           = min_value;
  rto_max           = max_value;
endtask

function automatic rtx_req_t arm(int conn, gen_t gen, int timer, logic [31:0] interval);
  rtx_req_t r;
  r = blank(conn, gen);
  r.timer_op[timer] = TOP_ARM;
  if (timer == TimerDack) r.dack_interval = interval;
  if (timer == TimerPersist) r.persist_interval = interval;
  return r;
endfunction

function automatic rtx_req_t cancel(int conn, gen_t gen, int timer);
  rtx_req_t r;
  r = blank(conn, gen);
  r.timer_op[timer] = TOP_CANCEL;
  return r;
endfunction

// Offset of the RTO deadline from the accept tick of the last request
function automatic logic [31:0] rto_offset(int conn);
  return timers[conn].deadline[TimerRto] - accept_tick_log[$];
endfunction

task automatic expect_rto(int conn, logic [31:0] hand_value, string what);
  if (rto_offset(conn) !== hand_value) begin
    fail($sformatf("%s: RTO %0d, worked by hand %0d", what, rto_offset(conn), hand_value));
  end
  wait_fired(conn, int'(hand_value) + 8);
endtask

task automatic expect_answer(rtx_query_t q, seq_t seq, seq_t end_seq, int count, string what);
  rtx_answer_t model_answer;
  model_answer = answer(q);
  if (model_answer.seq !== seq || model_answer.end_seq !== end_seq || model_answer.board.count != count) begin
    fail($sformatf(
         "%s: model answers %h to %h with %0d blocks, worked by hand %h to %h with %0d",
         what,
         model_answer.seq,
         model_answer.end_seq,
         model_answer.board.count,
         seq,
         end_seq,
         count
         ));
  end
  query_queue.push_back(q);
  while (query_queue.size() > 0 || query_valid || answer_expected.size() > 0) @(posedge clk);
endtask

function automatic rtx_query_t make_query(int conn, gen_t gen, seq_t seq, seq_t end_seq);
  rtx_query_t q;
  q.conn.id  = conn_id_t'(conn);
  q.conn.gen = gen;
  q.seq      = seq;
  q.end_seq  = end_seq;
  return q;
endfunction

function automatic rtx_req_t ack_with_sack(int conn, gen_t gen, seq_t ack, seq_t blocks[$]);
  rtx_req_t r;
  r = blank(conn, gen);
  r.ack_valid = 1'b1;
  r.ack = ack;
  r.sack_count = 3'(blocks.size() / 2);
  for (int i = 0; i < blocks.size() / 2; i++) begin
    r.sack[i].left  = blocks[2*i];
    r.sack[i].right = blocks[2*i+1];
  end
  return r;
endfunction

// DIRECTED TEST
task automatic run_directed();
  logic [31:0] start;
  rtx_req_t r;
  tick_period = 32;
  late_limit  = 0;
  wait_init();

  // arm and fire at the right tick
  send_now(arm(1, 1, TimerDack, 10));
  if (armed_deadline(1, TimerDack) != accept_tick_log[$] + 10) fail("delayed-ACK deadline");
  wait_fired(1, 20);
  if (event_log[1].size() != 1 || event_log[1][0].expired != 3'b010 || event_log[1][0].conn.gen != 1) begin
    fail("arm: one delayed-ACK event with generation 1 expected");
  end

  // rearm later, across levels
  send_now(arm(2, 1, TimerDack, 20));
  send_now(arm(2, 1, TimerDack, 5000));
  wait_fired(2, 5010);
  if (event_log[2].size() != 1) fail("rearm later: one event expected");

  // rearm earlier than the slot, level 1 to level 0 and level 2 to level 0
  send_now(arm(3, 1, TimerPersist, 900));
  send_now(arm(3, 1, TimerDack, 30));
  send_now(arm(4, 1, TimerPersist, 6000));
  send_now(arm(4, 1, TimerDack, 45));
  wait_fired(3, 910);
  wait_fired(4, 6010);
  if (event_log[3].size() != 2 || event_log[4].size() != 2)
    fail("rearm earlier: two events each expected");

  // neighbours moved back to back, so an unlink reads a link written in the same cycle
  wait_until_tick(ticks + 1);
  for (int conn = 42; conn <= 46; conn++) send(arm(conn, 1, TimerPersist, 900));
  wait_requests_done();
  wait_until_tick(ticks + 1);
  send(arm(43, 1, TimerDack, 30));
  send(arm(42, 1, TimerDack, 31));
  send(arm(45, 1, TimerDack, 32));
  send(arm(46, 1, TimerDack, 33));
  send(arm(44, 1, TimerDack, 34));
  wait_requests_done();
  for (int conn = 42; conn <= 46; conn++) wait_fired(conn, 920);
  for (int conn = 42; conn <= 46; conn++) begin
    if (event_log[conn].size() != 2)
      fail($sformatf("neighbours: connection %0d fired %0d times", conn, event_log[conn].size()));
  end

  // cancel
  send_now(arm(5, 1, TimerDack, 50));
  send_now(cancel(5, 1, TimerDack));
  wait_ticks(200);
  if (event_log.exists(5)) fail("cancel: timer fired");

  // all three timers on one connection, and two timers on one deadline
  send_now(arm(6, 1, TimerRto, 0));
  send_now(arm(6, 1, TimerDack, 40));
  send_now(arm(6, 1, TimerPersist, 700));
  r = arm(7, 1, TimerDack, 100);
  r.timer_op[TimerPersist] = TOP_ARM;
  r.persist_interval = 100;
  send_now(r);
  wait_fired(6, 1100);
  wait_fired(7, 110);
  if (event_log[6].size() != 3) fail("three timers: three events expected");
  if (event_log[7].size() != 1 || event_log[7][0].expired != 3'b110)
    fail("one deadline: one event for both timers");

  // generation change cancels the old timers
  send_now(arm(8, 1, TimerDack, 100));
  send_now(blank(8, 2));
  send_now(arm(8, 2, TimerDack, 150));
  wait_fired(8, 160);
  if (event_log[8].size() != 1 || event_log[8][0].conn.gen != 2)
    fail("generation: one event of generation 2");

  run_persist();
  run_rfc6298();
  run_sack();
  run_many();
  check_end(0);
endtask

// PERSIST BACKOFF
// A zero-window episode on connection 30: the first arm and five re-arms after probes, each
// deadline worked by hand. The interval doubles from 300 ticks and stops at the RTO maximum of
// 4,000. A later first arm starts again from 300.
task automatic run_persist();
  rtx_req_t    r;
  logic [31:0] want[7];
  want = '{300, 600, 1200, 2400, 4000, 4000, 300};
  set_rto_limits(1000, 200, 4000);
  for (int step = 0; step < 7; step++) begin
    r = arm(30, 1, TimerPersist, 300);
    r.persist_backoff = step != 0 && step != 6;
    send_now(r);
    if (armed_deadline(30, TimerPersist) - accept_tick_log[$] != want[step])
      fail($sformatf("persist step %0d: interval %0d, worked by hand %0d", step,
                     armed_deadline(30, TimerPersist) - accept_tick_log[$], want[step]));
    wait_fired(30, want[step] + 10);
  end
  if (event_log[30].size() != 7) fail($sformatf("persist: %0d firings, 7 expected", event_log[30].size()));

  // an interval above the RTO maximum is kept and not doubled
  r = arm(31, 1, TimerPersist, 5000);
  send_now(r);
  r.persist_backoff = 1'b1;
  send_now(r);
  if (armed_deadline(31, TimerPersist) - accept_tick_log[$] != 5000) fail("persist above the RTO maximum");
  wait_fired(31, 5010);
  set_rto_limits(1000, 200, 60000);
endtask

// RFC 6298 SEQUENCES
task automatic timed_sample(int conn, seq_t end_seq, int rtt_ticks, bit retransmit_between);
  rtx_req_t r;
  r = blank(conn, 1);
  r.time_valid = 1'b1;
  r.time_end = end_seq;
  send_now(r);
  if (retransmit_between) begin
    r = blank(conn, 1);
    r.retransmit = 1'b1;
    send_now(r);
  end
  wait_until_tick(accept_tick_log[$] + rtt_ticks);
  r = blank(conn, 1);
  r.ack_valid = 1'b1;
  r.ack = end_seq;
  r.timer_op[TimerRto] = TOP_ARM;
  send_now(r);
endtask

task automatic run_rfc6298();
  rtx_req_t    r;
  logic [31:0] start;
  logic [31:0] echo;
  logic [31:0] age_ticks;
  set_rto_limits(1000, 1, 100000);

  // first sample 100: SRTT 100, RTTVAR 50, RTO 100 + 4 * 50
  timed_sample(20, 32'h0000_1000, 100, 0);
  expect_rto(20, 300, "first sample");
  // 200: RTTVAR 3/4 * 50 + 1/4 * 100 = 62.5, SRTT 112.5, RTO 112 + 250
  timed_sample(20, 32'h0000_2000, 200, 0);
  expect_rto(20, 362, "second sample");
  // 50: RTTVAR 3/4 * 62.5 + 1/4 * 62 = 62.5, SRTT 104.75, RTO 104 + 250
  timed_sample(20, 32'h0000_3000, 50, 0);
  expect_rto(20, 354, "third sample");

  // timestamp sample: the echo names a timestamp value 3 units back
  wait_until_tick(ticks + 5);
  echo = ts_seen - 3;
  age_ticks = ticks - ts_start[int'(echo)];
  r = blank(21, 1);
  r.ts_valid = 1'b1;
  r.ts_echo = echo;
  r.timer_op[TimerRto] = TOP_ARM;
  send_now(r);
  // a first sample R gives R + 2R
  expect_rto(21, 3 * (accept_tick_log[$] - ts_start[int'(echo)]), "timestamp sample");
  if (age_ticks < 30) fail("timestamp sample shorter than three units");

  // an echo older than the history gives no sample
  r = blank(22, 1);
  r.ts_valid = 1'b1;
  r.ts_echo = ts_seen - 5000;
  r.timer_op[TimerRto] = TOP_ARM;
  send_now(r);
  expect_rto(22, 1000, "echo past the history");

  // Karn: the retransmitted segment gives no sample, so the RTO stays at the initial 1000
  timed_sample(23, 32'h0000_4000, 100, 1);
  expect_rto(23, 1000, "Karn");

  // lower limit of one second scaled to 1000 ticks
  set_rto_limits(1000, 1000, 100000);
  timed_sample(24, 32'h0000_5000, 100, 0);
  expect_rto(24, 1000, "minimum RTO");

  // doubling backoff up to the maximum
  set_rto_limits(1000, 1, 2000);
  timed_sample(25, 32'h0000_6000, 100, 0);
  expect_rto(25, 300, "before backoff");
  for (int k = 0; k < 4; k++) begin
    logic [31:0] expected[4] = '{600, 1200, 2000, 2000};
    r = blank(25, 1);
    r.backoff = 1'b1;
    r.timer_op[TimerRto] = TOP_ARM;
    send_now(r);
    expect_rto(25, expected[k], $sformatf("backoff %0d", k + 1));
  end

  // a sample after backoff recomputes from SRTT and RTTVAR: RTTVAR 3/4 * 50, RTO 100 + 150
  timed_sample(25, 32'h0000_7000, 100, 0);
  expect_rto(25, 250, "sample after backoff");
  set_rto_limits(1000, 200, 60000);

  // a start arms a stopped RTO and leaves a running one at its deadline
  r = blank(26, 1);
  r.timer_op[TimerRto] = TOP_START;
  send_now(r);
  expect_rto(26, 1000, "start of a stopped timer");
  if (event_log[26].size() != 1) fail("start of a stopped timer: one firing expected");
  r = blank(27, 1);
  r.timer_op[TimerRto] = TOP_ARM;
  send_now(r);
  start = accept_tick_log[$] + 1000;
  wait_ticks(300);
  r = blank(27, 1);
  r.timer_op[TimerRto] = TOP_START;
  send_now(r);
  if (armed_deadline(27, TimerRto) != start) fail("start of a running timer moved its deadline");
  wait_fired(27, 720);
  if (event_log[27].size() != 1) fail("start of a running timer: one firing expected");
endtask

// SACK SCOREBOARD
task automatic run_sack();
  rtx_req_t r;
  send_now(ack_with_sack(30, 1, 1000, '{2000, 3000, 5000, 6000}));
  expect_answer(make_query(30, 1, 1000, 8000), 1000, 2000, 2, "hole below the blocks");
  expect_answer(make_query(30, 1, 2000, 8000), 3000, 5000, 2, "skip a held block");
  send_now(ack_with_sack(30, 1, 1000, '{7000, 7500}));
  expect_answer(make_query(30, 1, 6000, 9000), 6000, 7000, 3, "most recent block first");
  if (sack[30].board.block[0].left != 7000) fail("newest block not first");
  send_now(ack_with_sack(30, 1, 3500, '{5000, 6500}));
  expect_answer(make_query(30, 1, 3500, 9000), 3500, 5000, 2, "pruned by the ACK and merged");
  expect_answer(make_query(30, 1, 5000, 6000), 6000, 6000, 2, "range held by the peer");
  send_now(ack_with_sack(30, 1, 3500, '{10000, 10100, 11000, 11100, 12000, 12100}));
  expect_answer(make_query(30, 1, 9000, 13000), 9000, 10000, 4, "oldest block dropped at five");
  if (sack[30].board.block[3].left != 5000) fail("fourth block should be the oldest kept");
  // an RTO clears the scoreboard
  r = blank(30, 1);
  r.backoff = 1'b1;
  send_now(r);
  expect_answer(make_query(30, 1, 3500, 9000), 3500, 9000, 0, "cleared at an RTO");
  // a query of another generation sees no blocks
  send_now(ack_with_sack(31, 1, 0, '{100, 200}));
  expect_answer(make_query(31, 2, 100, 300), 100, 300, 0, "stale generation");
endtask

// MANY CONNECTIONS IN ONE SLOT
task automatic run_many();
  int unsigned saved_period;
  logic [31:0] target;
  saved_period = tick_period;
  // no tick while the requests go in, so every connection gets the same deadline
  wait_until_tick(ticks + 1);
  tick_period = 1_000_000;
  for (int conn = 0; conn < Conns; conn++) send(arm(conn, 3, TimerDack, 5));
  wait_requests_done();
  target = accept_tick_log[$] + 5;
  tick_period = saved_period;
  late_limit = int'((2 * Conns + 64) / tick_period) + 1;
  wait_until_tick(target + late_limit + 2);
  wait_cycles(100);
  for (int conn = 0; conn < Conns; conn++) begin
    if (firings.exists(conn) && firings[conn].size() > 0) begin
      fail($sformatf("many: connection %0d did not fire", conn));
      break;
    end
  end
  $display("many: %0d connections in one slot, last event %0d ticks late", Conns, max_late);
  late_limit = 0;
endtask

// WHEEL LEVELS AND THE DESIGN REVIEW CASE
task automatic run_levels();
  rtx_req_t r;
  tick_period = 4;
  late_limit  = 8;
  wait_init();

  // RTO 1 s away at 1 us ticks (level 3), then a delayed ACK 500 us ahead
  set_rto_limits(1_000_000, 200, 2_000_000);
  send_now(arm(1, 1, TimerRto, 0));
  send_now(arm(1, 1, TimerDack, 500));
  wait_until_tick(accept_tick_log[$] + 500 + late_limit + 1);
  wait_cycles(40);
  if (!event_log.exists(1) || event_log[1].size() != 1 || event_log[1][0].expired != 3'b010) begin
    fail("DR9: the delayed ACK did not fire on time");
  end

  // level 2 to level 1, level 3 to level 2, level 1 to level 0
  send_now(arm(2, 1, TimerPersist, 200_000));
  send_now(arm(2, 1, TimerDack, 5_000));
  send_now(arm(3, 1, TimerPersist, 300_000));
  send_now(arm(3, 1, TimerDack, 100_000));
  send_now(arm(4, 1, TimerPersist, 3_000));
  send_now(arm(4, 1, TimerDack, 70));

  // level 4 entry moved to level 0, then cancelled
  send_now(arm(5, 1, TimerPersist, 32'h0100_0100));
  send_now(arm(5, 1, TimerDack, 90));
  send_now(cancel(5, 1, TimerPersist));

  // rearm later from level 0 to level 3
  send_now(arm(6, 1, TimerDack, 40));
  send_now(arm(6, 1, TimerDack, 270_000));

  wait_fired(1, 1_000_020);
  wait_fired(2, 200_020);
  wait_fired(3, 300_020);
  wait_fired(4, 3_020);
  wait_fired(5, 100);
  wait_fired(6, 270_020);
  if (event_log[1].size() != 2 || event_log[2].size() != 2 || event_log[3].size() != 2
      || event_log[4].size() != 2 || event_log[5].size() != 1 || event_log[6].size() != 1) begin
    fail("levels: wrong number of events");
  end
  check_end(0);
endtask

// RANDOM TRAFFIC
typedef struct {
  gen_t gen;
  seq_t snd;
  seq_t una;
} flow_t;

flow_t flows[int];

function automatic rtx_req_t random_request(int conn);
  rtx_req_t r;
  int unsigned roll;
  if (!flows.exists(conn))
    flows[conn] = '{gen: gen_t'($urandom_range(1, 15)), snd: $urandom, una: 0};
  if ($urandom_range(199) == 0) flows[conn].gen = flows[conn].gen + 1;
  r = blank(conn, flows[conn].gen);
  for (int timer = 0; timer < 3; timer++) begin
    roll = $urandom_range(99);
    r.timer_op[timer] = (roll < 45) ? TOP_KEEP : (roll < 85) ? TOP_ARM : TOP_CANCEL;
  end
  r.dack_interval = $urandom_range(0, 300);
  r.persist_interval = ($urandom_range(19) == 0) ? $urandom_range(4096, 300_000) :
      $urandom_range(1, 3000);
  r.persist_backoff = $urandom_range(1) == 1;
  if ($urandom_range(99) < 25) begin
    r.time_valid = 1'b1;
    flows[conn].snd = flows[conn].snd + $urandom_range(1, 9000);
    r.time_end = flows[conn].snd;
  end
  if ($urandom_range(99) < 50) begin
    r.ack_valid = 1'b1;
    r.ack = flows[conn].snd - $urandom_range(0, 4000);
  end
  if ($urandom_range(99) < 30) begin
    r.ts_valid = 1'b1;
    r.ts_echo = ($urandom_range(49) == 0) ? ts_seen - $urandom_range(0, 9000) :
        ts_seen - $urandom_range(0, 40);
  end
  r.retransmit = $urandom_range(99) < 5;
  r.backoff = $urandom_range(99) < 3;
  if ($urandom_range(99) < 35) begin
    r.sack_count = 3'($urandom_range(0, 4));
    for (int i = 0; i < 4; i++) begin
      r.sack[i].left  = r.ack + $urandom_range(0, 20000) - 2000;
      r.sack[i].right = r.sack[i].left + $urandom_range(0, 3000);
    end
  end
  return r;
endfunction

task automatic random_traffic(int count);
  int conn;
  int recent[$];
  for (int n = 0; n < count; n++) begin
    if (recent.size() > 0 && $urandom_range(99) < 30)
      conn = recent[$urandom_range(recent.size()-1)];
    else conn = $urandom_range(Conns - 1);
    recent.push_back(conn);
    if (recent.size() > 16) void'(recent.pop_front());
    send(random_request(conn));
    if ($urandom_range(99) < 8) begin
      int other;
      other = $urandom_range(Conns - 1);
      if (flows.exists(
              other
          ) && last_accept_tick.exists(
              other
          ) && ticks - last_accept_tick[other] > 40 && !req_queue_has(
              other
          )) begin
        query_queue.push_back(make_query(
                              other,
                              flows[other].gen,
                              flows[other].snd - $urandom_range(
                                  0, 20000
                              ),
                              flows[other].snd + $urandom_range(
                                  0, 4000)
                              ));
      end
    end
    if ($urandom_range(999) == 0) req_gap_percent = $urandom_range(0, 1) ? 0 : 60;
    if ($urandom_range(999) == 0) event_ready_percent = $urandom_range(30, 100);
    if (n % 256 == 0) purge(ticks, 4 * late_limit);
    while (req_queue.size() > 8) @(posedge clk);
  end
endtask

function automatic bit req_queue_has(int conn);
  foreach (req_queue[k]) if (int'(req_queue[k].conn.id) == conn) return 1;
  return req_valid && int'(req_data.conn.id) == conn;
endfunction

task automatic run_random();
  int requests;
  if (!$value$plusargs("requests=%d", requests)) requests = 20000;
  if (!$value$plusargs("tick=%d", tick_period)) tick_period = 128;
  set_rto_limits(500, 50, 3000);
  late_limit = 64;
  race_ticks = late_limit;
  event_ready_percent = 80;
  wait_init();
  random_traffic(requests);
  wait_requests_done();
  event_ready_percent = 100;
  wait_ticks(3100);
  check_end(late_limit);
endtask

task automatic run_reset();
  int requests;
  if (!$value$plusargs("requests=%d", requests)) requests = 6000;
  tick_period = 128;
  set_rto_limits(500, 50, 3000);
  late_limit = 64;
  race_ticks = late_limit;
  event_ready_percent = 80;
  wait_init();
  for (int round = 0; round < 3; round++) begin
    random_traffic(requests / 3);
    wait_cycles($urandom_range(0, 20));
    // a request is presented in the first cycle after the release and held through the clear.
    // It is queued only once reset is low, so a request taken in the last cycle before reset
    // cannot pop it from the queue.
    req_queue.delete();
    hold_in_reset = 1;
    query_queue.delete();
    flows.delete();
    rst_ni <= 1'b0;
    @(negedge clk);
    req_queue.push_back(arm(7, 1, TimerDack, 20));
    apply_reset($urandom_range(1, 5));
    @(posedge clk);
    if (!req_valid) fail("request not presented in the first cycle after reset");
    hold_in_reset = 0;
    wait_requests_done();
    if (accept_tick_log.size() == 0) fail("request after reset not taken");
    wait_fired(7, 40);
  end
  random_traffic(requests / 3);
  wait_requests_done();
  event_ready_percent = 100;
  wait_ticks(3100);
  check_end(late_limit);
endtask
