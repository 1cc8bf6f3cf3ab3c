module tb_conn_send;

  timeunit 1ns; timeprecision 100ps;

  import flt_pkg::*;
  import flt_rtx_pkg::*;
  import flt_sched_pkg::*;
  import tb_conn_send_model_pkg::*;

  // CLOCK AND RESET
  logic        clk = 1'b0;
  logic        rst_ni = 1'b0;
  int          errors = 0;
  int          checks = 0;
  string       test_name;
  int unsigned seed;

  always #1 clk = !clk;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, message);
  endfunction

  // DUT
  send_op_e    op;
  seq_t        ack;
  logic [15:0] window;
  logic        plain;
  seq_t        tail;
  seq_t        sent_start;
  seq_t        sent_end;
  logic [16:0] budget;
  send_state_t state_in;
  send_state_t state_out;
  logic        probe_in;
  logic        probe_out;
  logic [16:0] grant_bytes;
  seq_t        grant_seq;
  logic        grant_more;
  logic        wake_new;
  logic        wake_retx;
  logic        rtx_valid;
  rtx_req_t    rtx;
  logic        dupack;
  logic        fast_retx;
  logic        timeout;

  flt_conn_send u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .op_i         (op),
      .ack_i        (ack),
      .window_i     (window),
      .plain_i       (plain),
      .tail_i       (tail),
      .sent_start_i (sent_start),
      .sent_end_i   (sent_end),
      .budget_i     (budget),
      .state_i      (state_in),
      .state_o      (state_out),
      .probe_new_i  (probe_in),
      .probe_new_o  (probe_out),
      .grant_bytes_o(grant_bytes),
      .grant_seq_o  (grant_seq),
      .grant_more_o (grant_more),
      .wake_new_o   (wake_new),
      .wake_retx_o  (wake_retx),
      .rtx_valid_o  (rtx_valid),
      .rtx_o        (rtx),
      .dupack_o     (dupack),
      .fast_retx_o  (fast_retx),
      .timeout_o    (timeout)
  );

  // STEPPING
  // Inputs change at the falling edge, and the outputs of an event are compared one cycle later.
  send_state_t  current;
  send_result_t expected;
  send_event_t  expected_event;
  bit           current_probe = 1'b0;
  bit           pending = 1'b0;

  function automatic string show(send_state_t s);
    return $sformatf(
        "una %h nxt %h max %h wnd %0d tail %h recover %h cwnd %0d ssthresh %0d counted %0d dup %0d rec %0d mss %0d",
        s.snd_una, s.snd_nxt, s.snd_max, s.snd_wnd, s.send_tail, s.recover, s.cwnd, s.ssthresh, s.bytes_acked,
        s.dupacks, s.in_recovery, s.mss);
  endfunction

  task automatic compare();
    send_result_t x;
    string        where;
    x = expected;
    where = $sformatf("%s after %s from %s", expected_event.op.name(), show(x.state), "");
    checks++;
    if (state_out.snd_una != x.state.snd_una) fail($sformatf("snd_una %h, expected %h (%s)", state_out.snd_una, x.state.snd_una, where));
    if (state_out.snd_nxt != x.state.snd_nxt) fail($sformatf("snd_nxt %h, expected %h (%s)", state_out.snd_nxt, x.state.snd_nxt, where));
    if (state_out.snd_max != x.state.snd_max) fail($sformatf("snd_max %h, expected %h (%s)", state_out.snd_max, x.state.snd_max, where));
    if (state_out.snd_wnd != x.state.snd_wnd) fail($sformatf("snd_wnd %0d, expected %0d (%s)", state_out.snd_wnd, x.state.snd_wnd, where));
    if (state_out.send_tail != x.state.send_tail) fail($sformatf("send_tail %h, expected %h (%s)", state_out.send_tail, x.state.send_tail, where));
    if (state_out.recover != x.state.recover) fail($sformatf("recover %h, expected %h (%s)", state_out.recover, x.state.recover, where));
    if (state_out.cwnd != x.state.cwnd) fail($sformatf("cwnd %0d, expected %0d (%s)", state_out.cwnd, x.state.cwnd, where));
    if (state_out.ssthresh != x.state.ssthresh) fail($sformatf("ssthresh %0d, expected %0d (%s)", state_out.ssthresh, x.state.ssthresh, where));
    if (state_out.bytes_acked != x.state.bytes_acked) fail($sformatf("bytes_acked %0d, expected %0d (%s)", state_out.bytes_acked, x.state.bytes_acked, where));
    if (state_out.dupacks != x.state.dupacks) fail($sformatf("dupacks %0d, expected %0d (%s)", state_out.dupacks, x.state.dupacks, where));
    if (state_out.in_recovery != x.state.in_recovery) fail($sformatf("in_recovery %0d, expected %0d (%s)", state_out.in_recovery, x.state.in_recovery, where));
    if (state_out.mss != x.state.mss || state_out.snd_wscale != x.state.snd_wscale) fail("mss or scale changed");
    if (int'(grant_bytes) != x.bytes) fail($sformatf("grant bytes %0d, expected %0d (%s)", grant_bytes, x.bytes, where));
    if (x.bytes != 0 && grant_seq != x.seq) fail($sformatf("grant seq %h, expected %h (%s)", grant_seq, x.seq, where));
    if (grant_more != x.more) fail($sformatf("grant more %0d, expected %0d (%s)", grant_more, x.more, where));
    if (wake_new != x.wake_new) fail($sformatf("wake_new %0d, expected %0d (%s)", wake_new, x.wake_new, where));
    if (wake_retx != x.wake_retx) fail($sformatf("wake_retx %0d, expected %0d (%s)", wake_retx, x.wake_retx, where));
    if (dupack != x.dupack) fail($sformatf("dupack %0d, expected %0d (%s)", dupack, x.dupack, where));
    if (fast_retx != x.fast_retx) fail($sformatf("fast_retx %0d, expected %0d (%s)", fast_retx, x.fast_retx, where));
    if (timeout != x.timeout) fail($sformatf("timeout %0d, expected %0d (%s)", timeout, x.timeout, where));
    if (rtx_valid != x.rtx_valid) fail($sformatf("rtx_valid %0d, expected %0d (%s)", rtx_valid, x.rtx_valid, where));
    if (rtx != x.rtx) fail($sformatf("rtx request %p, expected %p (%s)", rtx, x.rtx, where));
    if (probe_out != x.probe_new) fail($sformatf("probe flag %0d, expected %0d (%s)", probe_out, x.probe_new, where));
  endtask

  task automatic step(send_event_t e);
    @(negedge clk);
    if (pending) compare();
    op             = e.op;
    ack            = e.ack;
    window         = e.window;
    plain           = e.plain;
    tail           = e.tail;
    sent_start     = e.sent_start;
    sent_end       = e.sent_end;
    budget         = 17'(e.budget);
    state_in       = current;
    e.probe_new    = current_probe;
    probe_in       = current_probe;
    expected       = apply(current, e);
    expected_event = e;
    current        = expected.state;
    current_probe  = expected.probe_new;
    pending        = 1'b1;
  endtask

  task automatic settle();
    @(negedge clk);
    if (pending) compare();
    pending = 1'b0;
    op = SEND_NONE;
  endtask

  function automatic send_event_t ev(send_op_e kind, seq_t ack_value = '0, int window_value = 0,
                                     bit plain_value = 1'b1, seq_t tail_value = '0,
                                     int unsigned budget_value = 65536);
    send_event_t e;
    e.op = kind;
    e.ack = ack_value;
    e.window = 16'(window_value);
    e.plain = plain_value;
    e.tail = tail_value;
    e.sent_start = '0;
    e.sent_end = '0;
    e.budget = budget_value;
    return e;
  endfunction

  // Segmentation hands a segment ending at end_value to the egress, by default one byte long
  function automatic send_event_t sent(seq_t end_value, seq_t start_value = end_value - 1);
    send_event_t e;
    e = ev(SEND_SENT);
    e.sent_start = start_value;
    e.sent_end = end_value;
    return e;
  endfunction

  // Hand-worked values, checked against the model state after each step
  task automatic expect_value(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: %0d, worked by hand %0d", what, got, want));
  endtask

  task automatic expect_flag(string what, bit got, bit want);
    checks++;
    if (got != want) fail($sformatf("%s: %0d, worked by hand %0d", what, got, want));
  endtask

  function automatic send_state_t base_state(seq_t una, seq_t nxt, seq_t tail_value,
                                             int unsigned window_bytes, int unsigned cwnd,
                                             int unsigned ssthresh, int unsigned mss);
    send_state_t s;
    s = '0;
    s.snd_una = una;
    s.snd_nxt = nxt;
    s.snd_max = nxt;
    s.send_tail = tail_value;
    s.snd_wnd = window_bytes;
    s.recover = una;
    s.cwnd = 24'(cwnd);
    s.ssthresh = 24'(ssthresh);
    s.mss = 16'(mss);
    return s;
  endfunction

  // DIRECTED
  task automatic directed();
    send_result_t r;

    // Slow start, RFC 5681 equation 2
    current = base_state(1000, 5000, 20000, 60000, 2000, 10000, 1000);
    step(ev(SEND_ACK, 2000, 60000));
    expect_value("slow start, 1000 acked", current.cwnd, 3000);
    step(ev(SEND_ACK, 2500, 60000));
    expect_value("slow start, 500 acked", current.cwnd, 3500);
    step(ev(SEND_ACK, 5000, 60000));
    expect_value("slow start, 2500 acked adds one SMSS", current.cwnd, 4500);
    r = expected;
    expect_flag("all acknowledged cancels the RTO", r.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    expect_flag("data waiting wakes", r.wake_new, 1);
    settle();

    // Congestion avoidance: one SMSS each time the bytes acknowledged reach cwnd, excess kept
    current = base_state(0, 40000, 90000, 60000, 10000, 10000, 1000);
    step(ev(SEND_ACK, 4000, 60000));
    expect_value("avoidance count", current.bytes_acked, 4000);
    expect_value("cwnd below the count", current.cwnd, 10000);
    expect_flag("partial flight rearms", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(ev(SEND_ACK, 8000, 60000));
    step(ev(SEND_ACK, 12000, 60000));
    expect_value("count reaches cwnd", current.cwnd, 11000);
    expect_value("excess kept", current.bytes_acked, 2000);
    current.bytes_acked = 24'd15000;
    current.cwnd = 24'd16384;
    current.ssthresh = 24'd16384;
    step(ev(SEND_ACK, 16000, 60000));
    expect_value("count of 19,000 against 16,384", current.cwnd, 17384);
    expect_value("excess 2,616", current.bytes_acked, 2616);
    current.cwnd = 24'd3000;
    current.ssthresh = 24'd2000;
    current.bytes_acked = 24'd0;
    step(ev(SEND_ACK, 23000, 60000));
    expect_value("an ACK of 7,000 adds one SMSS only", current.cwnd, 4000);
    expect_value("and keeps 4,000", current.bytes_acked, 4000);
    step(ev(SEND_ACK, 23001, 60000));
    expect_value("one more byte reaches the count", current.cwnd, 5000);
    expect_value("count after it", current.bytes_acked, 1);
    current.ssthresh = 24'd10000;
    step(ev(SEND_ACK, 24001, 60000));
    expect_value("slow start clears the count", current.bytes_acked, 0);
    settle();

    // Grants limited by cwnd, budget, tail and window, in whole segments of 1,460
    current = base_state(0, 0, 100000, 30000, 20000, 65535, 1460);
    step(ev(SEND_GRANT));
    expect_value("cwnd-limited grant of eight segments", expected.bytes, 11680);
    expect_flag("cwnd room for more segments stays", expected.more, 1);
    expect_flag("a grant leaves the RTO alone", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    expect_flag("first grant is timed", expected.rtx.time_valid, 1);
    expect_value("timed end", expected.rtx.time_end, 11680);
    step(sent(1460));
    expect_flag("first segment sent arms the RTO", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    expect_value("highest byte sent", current.snd_max, 1460);
    step(sent(2920));
    expect_flag("second segment finds the RTO running", expected.rtx_valid, 0);
    step(ev(SEND_GRANT));
    expect_value("cwnd-limited grant of four segments", expected.bytes, 5840);
    expect_flag("room for one more segment stays", expected.more, 1);
    step(ev(SEND_GRANT));
    expect_value("cwnd-limited grant of one segment", expected.bytes, 1460);
    expect_flag("1,020 bytes of cwnd room leave the round", expected.more, 0);
    step(ev(SEND_GRANT));
    expect_value("cwnd room below one segment with data in flight", expected.bytes, 0);
    expect_flag("nothing to time", expected.rtx_valid, 0);
    current.cwnd = 24'(200000);
    step(ev(SEND_GRANT, 0, 0, 1, 0, 5000));
    expect_value("budget-limited grant of two segments", expected.bytes, 2920);
    expect_flag("budget-limited grant stays", expected.more, 1);
    expect_flag("RTO already running", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(ev(SEND_GRANT, 0, 0, 1, 0, 1000));
    expect_value("budget below one segment", expected.bytes, 0);
    expect_flag("budget below one segment stays in the deficit", expected.more, 1);
    step(ev(SEND_GRANT));
    expect_value("window-limited grant of four segments", expected.bytes, 5840);
    expect_flag("window room for one more segment stays", expected.more, 1);
    step(ev(SEND_GRANT));
    expect_value("window-limited grant of one segment", expected.bytes, 1460);
    expect_value("snd_nxt below the window edge", current.snd_nxt, 29200);
    step(ev(SEND_GRANT));
    expect_value("window room of 800 with data in flight", expected.bytes, 0);
    current.snd_una = 29200;
    current.snd_wnd = 800;
    step(ev(SEND_GRANT));
    expect_value("window room of 800 with nothing in flight", expected.bytes, 800);
    expect_value("snd_nxt at the window edge", current.snd_nxt, 30000);
    current.snd_wnd = 200000;
    step(ev(SEND_GRANT));
    expect_value("budget-limited grant of 32 segments", expected.bytes, 46720);
    expect_flag("full budget stays", expected.more, 1);
    step(ev(SEND_GRANT));
    expect_value("tail-limited grant is not rounded", expected.bytes, 23280);
    expect_value("snd_nxt at the tail", current.snd_nxt, 100000);
    step(ev(SEND_TAIL, 0, 0, 1, 100500));
    step(ev(SEND_GRANT));
    expect_value("500 bytes up to the tail with data in flight", expected.bytes, 500);
    expect_flag("tail-limited grant leaves the round", expected.more, 0);
    settle();

    // Fast retransmit and NewReno: three duplicates, inflation, two partial ACKs, full ACK
    current = base_state(10000, 30000, 50000, 60000, 20000, 64000, 1000);
    current.recover = 5000;
    step(ev(SEND_ACK, 10000, 60000));
    step(ev(SEND_ACK, 10000, 60000));
    expect_value("two duplicates", current.dupacks, 2);
    expect_flag("duplicate pulse", expected.dupack, 1);
    expect_flag("no recovery yet", current.in_recovery, 0);
    step(ev(SEND_ACK, 10000, 60000));
    expect_flag("third duplicate enters recovery", current.in_recovery, 1);
    expect_flag("fast retransmit", expected.fast_retx, 1);
    expect_flag("retransmission requested", expected.wake_retx, 1);
    expect_value("ssthresh is half the flight", current.ssthresh, 10000);
    expect_value("cwnd is ssthresh plus three segments", current.cwnd, 13000);
    expect_value("recover is the highest byte sent", current.recover, 30000);
    step(ev(SEND_ACK, 10000, 60000));
    expect_value("inflation", current.cwnd, 14000);
    step(ev(SEND_RETX));
    expect_value("retransmit length", expected.bytes, 1000);
    expect_value("retransmit start", expected.seq, 10000);
    expect_flag("Karn", expected.rtx.retransmit, 1);
    step(ev(SEND_ACK, 15000, 60000));
    expect_value("partial ACK deflates and adds one segment", current.cwnd, 10000);
    expect_flag("partial ACK retransmits", expected.wake_retx, 1);
    expect_flag("first partial ACK rearms", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(ev(SEND_ACK, 15500, 60000));
    expect_value("small partial ACK deflates only", current.cwnd, 9500);
    expect_flag("later partial ACK keeps the RTO", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(ev(SEND_ACK, 30000, 60000));
    expect_flag("full ACK leaves recovery", current.in_recovery, 0);
    expect_value("full ACK cwnd", current.cwnd, 2000);
    expect_flag("full ACK cancels", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    settle();

    // Recovery that begins while grants run ahead of the bytes sent: recover is the highest byte sent
    // (RFC 6582 section 3.2 step 2), so the ACK of the resend and every later one are full ACKs
    current = base_state(4380, 68132, 116800, 262144, 58400, 65535, 1460);
    current.snd_wscale = 4'd3;
    current.snd_max = 8760;
    current.recover = 4379;
    step(ev(SEND_ACK, 4380, 32768, 1'b1));
    step(sent(10220));
    step(ev(SEND_ACK, 4380, 32768, 1'b1));
    step(sent(11680));
    step(ev(SEND_ACK, 4380, 32768, 1'b1));
    expect_flag("third duplicate enters recovery", current.in_recovery, 1);
    expect_value("recover at the highest byte sent", current.recover, 11680);
    step(ev(SEND_RETX));
    expect_value("resend of the lost segment", expected.seq, 4380);
    step(sent(5840, 4380));
    expect_value("a resend leaves snd_max", current.snd_max, 11680);
    step(sent(13140));
    step(sent(14600));
    step(ev(SEND_ACK, 14600, 32768, 1'b1));
    expect_flag("ACK of the resend ends recovery", current.in_recovery, 0);
    expect_flag("no resend after a full ACK", expected.wake_retx, 0);
    expect_flag("all sent bytes acknowledged, RTO off", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    step(sent(16060));
    expect_flag("next segment sent restarts the RTO", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(sent(17520));
    step(ev(SEND_ACK, 16060, 32768, 1'b1));
    expect_flag("new ACK below snd_max, no resend", expected.wake_retx, 0);
    expect_flag("new ACK restarts the RTO", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    settle();

    // The RTO runs from the first segment sent (RFC 6298 rules 5.1 to 5.3), not from the grant
    current = base_state(0, 0, 100000, 60000, 40000, 65535, 4000);
    step(ev(SEND_GRANT));
    expect_value("grant of eight segments", expected.bytes, 32000);
    expect_flag("grant does not arm", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(sent(4000));
    expect_flag("first segment arms", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(sent(8000));
    expect_flag("timer already running", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(ev(SEND_ACK, 4000, 60000, 1'b1));
    expect_flag("ACK of new data restarts", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(ev(SEND_ACK, 8000, 60000, 1'b1));
    expect_flag("ACK of every byte sent stops the timer", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    step(sent(12000));
    expect_flag("next segment sent starts it again", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(sent(7000));
    expect_flag("a record below snd_una changes nothing", expected.rtx_valid, 0);
    step(ev(SEND_RTO));
    expect_value("go-back", current.snd_nxt, 8000);
    expect_value("recover at the end of the grants made before the timeout", current.recover, 32000);
    step(ev(SEND_ACK, 12000, 60000, 1'b1));
    expect_value("ACK of bytes sent before the go-back", current.snd_nxt, 12000);
    expect_flag("nothing sent is left, RTO off", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    settle();

    // A timeout while the flight is still leaving: the segments granted before it do not start the
    // timer again, the go-back segment that resends snd_una does
    current = base_state(0, 0, 100000, 60000, 40000, 65535, 4000);
    step(ev(SEND_GRANT));
    step(sent(4000, 0));
    expect_flag("first segment arms", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(ev(SEND_RTO));
    expect_flag("timeout with the flight queued", expected.timeout, 1);
    expect_flag("timeout leaves the timer stopped", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    expect_flag("timeout backs off", expected.rtx.backoff, 1);
    step(ev(SEND_GRANT));
    expect_value("go-back grant of one segment", expected.bytes, 4000);
    expect_value("go-back from snd_una", expected.seq, 0);
    step(sent(8000, 4000));
    expect_value("a segment granted before the timeout moves snd_max", current.snd_max, 8000);
    expect_flag("and does not start the timer", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(sent(12000, 8000));
    expect_flag("nor does the next one", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    step(sent(4000, 0));
    expect_flag("the go-back segment starts a stopped timer", expected.rtx.timer_op[TimerRto] == TOP_START, 1);
    step(ev(SEND_ACK, 4000, 60000, 1'b1));
    expect_flag("ACK of new data restarts", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    step(sent(8000, 4000));
    expect_flag("a later resend of snd_una asks for a start only", expected.rtx.timer_op[TimerRto] == TOP_START, 1);
    step(ev(SEND_ACK, 12000, 60000, 1'b1));
    expect_flag("every byte sent acknowledged", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    settle();

    // A third duplicate that does not cover recover (RFC 6582 step 2)
    current = base_state(10000, 30000, 50000, 60000, 20000, 64000, 1000);
    current.recover = 20000;
    repeat (4) step(ev(SEND_ACK, 10000, 60000));
    expect_flag("no recovery below recover", current.in_recovery, 0);
    expect_value("count saturates", current.dupacks, 3);
    step(ev(SEND_ACK, 10000, 60000, 0));
    expect_value("ACK with data clears the count", current.dupacks, 0);
    step(ev(SEND_ACK, 10000, 0));
    step(ev(SEND_ACK, 10000, 0));
    step(ev(SEND_ACK, 10000, 0));
    expect_value("zero-window ACKs are not duplicates", current.dupacks, 0);
    settle();

    // Full ACK with data still in flight
    current = base_state(10000, 30000, 50000, 60000, 20000, 8000, 1000);
    current.recover = 20000;
    current.in_recovery = 1'b1;
    current.dupacks = 2'd3;
    step(ev(SEND_ACK, 24000, 60000));
    expect_value("full ACK, flight 6000", current.cwnd, 7000);
    expect_flag("full ACK below snd_nxt rearms", expected.rtx.timer_op[TimerRto] == TOP_ARM, 1);
    settle();

    // Timeout, go-back, resend below recover, ACK past snd_nxt
    current = base_state(10000, 30000, 50000, 60000, 20000, 64000, 1000);
    step(ev(SEND_RTO));
    expect_flag("RTO acts", expected.timeout, 1);
    expect_value("RTO ssthresh", current.ssthresh, 10000);
    expect_value("RTO cwnd", current.cwnd, 1000);
    expect_value("RTO go-back", current.snd_nxt, 10000);
    expect_value("RTO recover", current.recover, 30000);
    expect_flag("RTO backoff", expected.rtx.backoff, 1);
    expect_flag("RTO leaves the timer stopped", expected.rtx.timer_op[TimerRto] == TOP_KEEP, 1);
    expect_flag("RTO wakes", expected.wake_new, 1);
    step(ev(SEND_GRANT));
    expect_value("one segment after RTO", expected.bytes, 1000);
    expect_flag("resend is not timed", expected.rtx.time_valid, 0);
    expect_flag("resend is marked", expected.rtx.retransmit, 1);
    step(ev(SEND_ACK, 11000, 60000));
    expect_value("slow start after RTO", current.cwnd, 2000);
    step(ev(SEND_GRANT));
    expect_value("two segments", expected.bytes, 2000);
    step(ev(SEND_ACK, 30000, 60000));
    expect_value("ACK past snd_nxt moves it", current.snd_nxt, 30000);
    expect_value("ACK past snd_nxt", current.snd_una, 30000);
    step(ev(SEND_RTO));
    expect_flag("RTO with nothing in flight is ignored", expected.timeout, 0);
    settle();

    // A resend whose grant comes after recovery ended sends nothing, because a full ACK or the go-back
    // of a timeout has taken over from it
    current = base_state(10000, 30000, 50000, 60000, 20000, 64000, 1000);
    current.snd_max = 30000;
    current.recover = 5000;
    repeat (3) step(ev(SEND_ACK, 10000, 60000));
    expect_flag("resend asked for", expected.wake_retx, 1);
    step(ev(SEND_ACK, 30000, 60000));
    expect_flag("full ACK before the grant", current.in_recovery, 0);
    step(ev(SEND_TAIL, 0, 0, 1, 60000));
    step(ev(SEND_GRANT));
    expect_value("new data after the full ACK", expected.bytes, 2000);
    step(ev(SEND_RETX));
    expect_value("no resend of the bytes after a full ACK", expected.bytes, 0);
    expect_flag("no request for an empty resend", expected.rtx_valid, 0);
    settle();
    current = base_state(10000, 30000, 50000, 60000, 20000, 64000, 1000);
    current.recover = 5000;
    repeat (3) step(ev(SEND_ACK, 10000, 60000));
    expect_flag("recovery before the timeout", current.in_recovery, 1);
    step(ev(SEND_RTO));
    expect_value("go-back after the timeout", current.snd_nxt, 10000);
    step(ev(SEND_GRANT));
    expect_value("go-back segment", expected.bytes, 1000);
    step(ev(SEND_RETX));
    expect_value("no second copy on the retransmission path", expected.bytes, 0);
    settle();

    // Duplicate ACKs drawn by segments granted before a timeout and sent after it start no fast
    // retransmission (RFC 6582 section 4), because recover covers those grants
    current = base_state(0, 0, 100000, 60000, 40000, 65535, 4000);
    step(ev(SEND_GRANT));
    expect_value("grant of eight segments", current.snd_nxt, 32000);
    step(sent(4000, 0));
    step(sent(8000, 4000));
    step(sent(12000, 8000));
    step(ev(SEND_RTO));
    expect_value("recover covers the grants", current.recover, 32000);
    step(ev(SEND_GRANT));
    expect_value("go-back segment", expected.bytes, 4000);
    step(sent(4000, 0));
    step(ev(SEND_ACK, 16000, 60000));
    expect_value("ACK past the go-back", current.snd_nxt, 16000);
    expect_value("slow start after the timeout", current.cwnd, 8000);
    expect_value("recover kept", current.recover, 32000);
    step(ev(SEND_GRANT));
    expect_value("two segments in slow start", expected.bytes, 8000);
    step(sent(20000, 16000));
    step(sent(24000, 20000));
    step(sent(28000, 24000));
    step(sent(32000, 28000));
    expect_value("the last grant before the timeout has left", current.snd_max, 32000);
    repeat (3) step(ev(SEND_ACK, 16000, 60000));
    expect_value("three duplicates counted", current.dupacks, 3);
    expect_flag("no recovery below recover", current.in_recovery, 0);
    expect_flag("no fast retransmission", expected.fast_retx, 0);
    expect_flag("no resend asked for", expected.wake_retx, 0);
    step(ev(SEND_ACK, 32000, 60000));
    step(ev(SEND_GRANT));
    step(sent(36000, 32000));
    step(sent(40000, 36000));
    step(ev(SEND_ACK, 36000, 60000));
    repeat (3) step(ev(SEND_ACK, 36000, 60000));
    expect_flag("a later loss above recover still recovers", current.in_recovery, 1);
    settle();

    // Zero window, persist and probes
    current = base_state(1000, 1000, 1000, 0, 20000, 64000, 1000);
    step(ev(SEND_TAIL, 0, 0, 1, 5000));
    expect_flag("persist armed", expected.rtx.timer_op[TimerPersist] == TOP_ARM, 1);
    expect_flag("no wake into a zero window", expected.wake_new, 0);
    step(ev(SEND_TAIL, 0, 0, 1, 4000));
    expect_value("tail behind is ignored", current.send_tail, 5000);
    step(ev(SEND_GRANT));
    expect_value("zero window grant", expected.bytes, 0);
    step(ev(SEND_PERSIST));
    expect_flag("persist asks for a probe", expected.wake_retx, 1);
    expect_flag("persist rearm backs off", expected.rtx.persist_backoff, 1);
    step(ev(SEND_RETX));
    expect_value("probe byte", expected.bytes, 1);
    expect_value("probe at snd_nxt", expected.seq, 1000);
    expect_value("probe advances snd_nxt", current.snd_nxt, 1001);
    step(ev(SEND_PERSIST));
    step(ev(SEND_RETX));
    expect_value("second probe resends", expected.seq, 1000);
    expect_flag("second probe is a retransmission", expected.rtx.retransmit, 1);
    step(ev(SEND_ACK, 1001, 0));
    expect_flag("still closed, timers kept", expected.rtx.timer_op == '0, 1);
    step(ev(SEND_ACK, 1001, 8000));
    expect_flag("window opens, persist cancelled", expected.rtx.timer_op[TimerPersist] == TOP_CANCEL, 1);
    expect_flag("window opens, wake", expected.wake_new, 1);
    step(ev(SEND_GRANT));
    expect_value("grant after the window opens", expected.bytes, 3999);
    step(ev(SEND_ACK, 3000, 0));
    expect_flag("window closes with data in flight, persist", expected.rtx.timer_op[TimerPersist] == TOP_ARM, 1);
    expect_flag("window closes with data in flight, RTO off", expected.rtx.timer_op[TimerRto] == TOP_CANCEL, 1);
    step(ev(SEND_RTO));
    expect_flag("RTO in a closed window is ignored", expected.timeout, 0);
    settle();

    // Sequence wrap
    current = base_state(32'hFFFF_F000, 32'h0000_1000, 32'h0001_0000, 60000, 8000, 4000, 1000);
    current.bytes_acked = 24'd4000;
    step(ev(SEND_ACK, 32'h0000_0000, 60000));
    expect_value("ACK across the wrap", current.snd_una, 0);
    expect_value("avoidance across the wrap", current.cwnd, 9000);
    expect_value("count across the wrap", current.bytes_acked, 96);
    step(ev(SEND_GRANT));
    expect_value("grant across the wrap, four segments", expected.bytes, 4000);
    expect_flag("904 bytes of cwnd room leave the round", expected.more, 0);
    settle();
  endtask

  // RANDOM SEQUENCES
  function automatic send_state_t random_state(bit wrap_near);
    send_state_t s;
    int unsigned flight;
    s = '0;
    s.mss = 16'($urandom_range(512, 9000));
    s.snd_wscale = 4'($urandom_range(0, 7));
    s.snd_una = wrap_near ? 32'hFFFF_FFFF - $urandom_range(0, 200000) : $urandom;
    flight = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 400000);
    s.snd_nxt = s.snd_una + flight;
    // snd_max trails the grants, or after a go-back leads them
    if ($urandom_range(0, 3) == 0) s.snd_max = s.snd_nxt + $urandom_range(0, 60000);
    else s.snd_max = s.snd_una + $urandom_range(0, flight);
    s.send_tail = s.snd_nxt + ($urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 2000000));
    s.snd_wnd = 32'($urandom_range(0, 65535)) << s.snd_wscale;
    s.recover = s.snd_una - $urandom_range(0, 100000);
    s.cwnd = 24'($urandom_range(s.mss, 2000000));
    s.ssthresh = 24'($urandom_range(2 * s.mss, 3000000));
    s.bytes_acked = 24'($urandom_range(0, s.cwnd - 1));
    return s;
  endfunction

  function automatic send_event_t random_event(send_state_t s);
    send_event_t e;
    int unsigned pick;
    int unsigned flight;
    flight = s.snd_nxt - s.snd_una;
    e = ev(SEND_NONE);
    e.window = $urandom_range(0, 9) < 7 ? 16'(s.snd_wnd >> s.snd_wscale) : 16'($urandom_range(0, 65535));
    if ($urandom_range(0, 19) == 0) e.window = 0;
    pick = $urandom_range(0, 99);
    if (pick < 30) begin
      e.op = SEND_ACK;
      e.ack = s.snd_una;
      e.plain = $urandom_range(0, 9) != 0;
    end else if (pick < 55) begin
      e.op = SEND_ACK;
      e.ack = s.snd_una + $urandom_range(0, flight + (flight == 0 ? 0 : 1));
      if ($urandom_range(0, 9) == 0) e.ack = s.snd_una - $urandom_range(1, 5000);
      if (diff(s.recover, s.snd_nxt) > 0 && $urandom_range(0, 3) == 0) begin
        e.ack = s.snd_una + $urandom_range(0, s.recover - s.snd_una);
      end
      e.plain = $urandom_range(0, 3) != 0;
    end else if (pick < 66) begin
      e.op = SEND_GRANT;
      e.budget = $urandom_range(0, 3) == 0 ? 65536 : $urandom_range(1, 65536);
    end else if (pick < 75) begin
      // a new segment up to snd_nxt, a resend below snd_max, or a record the ACKs already passed
      e.op = SEND_SENT;
      if (diff(s.snd_nxt, s.snd_max) > 0 && $urandom_range(0, 2) != 0) begin
        e.sent_end = s.snd_max + $urandom_range(1, s.snd_nxt - s.snd_max);
      end else if ($urandom_range(0, 4) == 0) begin
        e.sent_end = s.snd_una - $urandom_range(0, 3000);
      end else begin
        e.sent_end = s.snd_una + $urandom_range(1, 10000);
      end
      // the resend of snd_una, or a segment that starts anywhere below its end
      if ($urandom_range(0, 2) == 0) e.sent_start = s.snd_una - $urandom_range(0, 1);
      else e.sent_start = e.sent_end - $urandom_range(1, 9000);
    end else if (pick < 82) begin
      e.op = SEND_RETX;
    end else if (pick < 90) begin
      e.op = SEND_TAIL;
      e.tail = s.send_tail + ($urandom_range(0, 4) == 0 ? -$urandom_range(0, 1000) : $urandom_range(1, 200000));
    end else if (pick < 95) begin
      e.op = SEND_RTO;
    end else begin
      e.op = SEND_PERSIST;
    end
    return e;
  endfunction

  task automatic random_sequences(int unsigned events, bit all_grants = 1'b1);
    int unsigned count = 0;
    int unsigned recoveries = 0;
    int unsigned timeouts = 0;
    int unsigned partials = 0;
    int unsigned whole = 0;     // rounded grants that stop short of the tail
    int unsigned short_room = 0;  // a room below one segment with nothing in flight
    int unsigned deferred = 0;  // a budget below one segment kept in the deficit
    while (count < events) begin
      current = random_state($urandom_range(0, 3) == 0);
      current_probe = $urandom_range(0, 7) == 0;
      repeat ($urandom_range(20, 400)) begin
        step(random_event(current));
        if (expected.fast_retx) recoveries++;
        if (expected.timeout) timeouts++;
        if (expected_event.op == SEND_ACK && expected.wake_retx) partials++;
        if (expected_event.op == SEND_GRANT && expected.bytes != 0 && current.snd_nxt != current.send_tail) begin
          if (expected.bytes % current.mss == 0) whole++;
          else if (expected.bytes < current.mss) short_room++;
        end
        if (expected_event.op == SEND_GRANT && expected.bytes == 0 && expected.more) deferred++;
        count++;
      end
    end
    settle();
    $display("random: %0d events, %0d recoveries entered, %0d partial-ACK retransmissions, %0d timeouts",
             count, recoveries, partials, timeouts);
    $display("random: %0d grants rounded to whole segments, %0d short rooms with nothing in flight, %0d budgets kept",
             whole, short_room, deferred);
    if (recoveries == 0 || timeouts == 0 || partials == 0) fail("a retransmission trigger never occurred");
    if (all_grants && (whole == 0 || short_room == 0 || deferred == 0)) fail("a grant rounding case never occurred");
  endtask

  // CONGESTION AVOIDANCE OVER MANY ROUND TRIPS
  // Each round trip grants what cwnd allows and then acknowledges it in ACKs of two segments. A
  // cwnd of whole segments is granted in full, so every round trip acknowledges exactly one
  // window and must add exactly one SMSS.
  task automatic avoidance_rounds(int unsigned rounds, int unsigned mss);
    longint start;
    current = base_state(32'hFFF0_0000, 32'hFFF0_0000, 32'hFFF0_0000, 0, 10 * mss, 10 * mss, mss);
    current.snd_wscale = 4'd7;
    current.snd_wnd = 32'd65535 << 7;
    step(ev(SEND_TAIL, 0, 0, 1'b1, 32'hFFF0_0000 + 32'd400_000_000));
    start = longint'(current.cwnd);
    for (int round = 0; round < rounds; round++) begin
      seq_t target;
      int   grants;
      grants = 0;
      do begin
        step(ev(SEND_GRANT));
        grants++;
      end while (expected.bytes != 0 && grants < 100);
      target = current.snd_nxt;
      while (current.snd_una != target) begin
        seq_t next_ack;
        next_ack = diff(target, current.snd_una) > 2 * mss ? current.snd_una + 32'(2 * mss) : target;
        step(ev(SEND_ACK, next_ack, 65535));
      end
    end
    settle();
    expect_value($sformatf("cwnd after %0d round trips in avoidance", rounds), longint'(current.cwnd),
                 start + longint'(rounds) * mss);
    $display("avoidance: cwnd %0d after %0d round trips from %0d, SMSS %0d", current.cwnd, rounds, start, mss);
  endtask

  // Any state in the stated ranges, not only those a sequence reaches
  task automatic random_states(int unsigned events);
    repeat (events) begin
      send_event_t e;
      current = random_state($urandom_range(0, 3) == 0);
      current.dupacks = 2'($urandom_range(0, 3));
      current.in_recovery = 1'($urandom_range(0, 1));
      current.recover = current.snd_una + $urandom_range(0, 800000) - 400000;
      current.snd_max = current.snd_una + $urandom_range(0, 800000) - 400000;
      current.cwnd = 24'($urandom);
      current.ssthresh = 24'($urandom);
      current.bytes_acked = 24'($urandom);
      current_probe = 1'($urandom_range(0, 1));
      e = random_event(current);
      if ($urandom_range(0, 3) == 0) e.ack = current.snd_una + $urandom_range(0, 1000000) - 500000;
      step(e);
    end
    settle();
  endtask

  // RESET
  task automatic reset_test(int unsigned events);
    repeat (3) begin
      random_sequences(events / 3, 1'b0);
      current = random_state(1'b0);
      step(random_event(current));
      pending = 1'b0;
      #0.5 rst_ni = 1'b0;
      repeat (3) @(negedge clk);
      op = SEND_GRANT;
      budget = 17'd2000;
      state_in = base_state(0, 0, 100000, 60000, 20000, 20000, 1000);
      rst_ni = 1'b1;
      #0.1;
      checks++;
      if (grant_bytes != '0 || rtx_valid || wake_new || wake_retx || timeout || fast_retx) begin
        fail("outputs active in the first cycle after reset");
      end
      @(negedge clk);
      checks++;
      if (grant_bytes != 17'd2000) fail("grant offered in the first cycle after reset was lost");
      op = SEND_NONE;
    end
  endtask

  initial begin
    op       = SEND_NONE;
    ack      = '0;
    window   = '0;
    plain     = 1'b0;
    tail     = '0;
    sent_start = '0;
    sent_end = '0;
    budget   = 17'd1;
    state_in = '0;
    probe_in = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    case (test_name)
      "directed": directed();
      "avoidance": begin
        avoidance_rounds(120, 1460);
        avoidance_rounds(100, 8920);
      end
      "random": random_sequences(200000);
      "states": random_states(200000);
      "reset": reset_test(30000);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (3) @(negedge clk);
    if (checks == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED: %s, %0d checks", test_name, checks);
    else $display("TEST FAILED: %s, %0d errors in %0d checks", test_name, errors, checks);
    $finish;
  end

endmodule
