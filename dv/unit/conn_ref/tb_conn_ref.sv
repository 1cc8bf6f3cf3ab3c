module tb_conn_ref;
  import flt_pkg::*;
  import flt_ref_pkg::*;
  import flt_sched_pkg::send_state_t;
  import flt_sched_pkg::SEND_ACK;

  parameter int unsigned BUILD = 2;
  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Conns = CFG.conn_count;
  localparam int unsigned QuarIndexBits = $clog2(Conns / 32);
  localparam int unsigned OutputDelay = 5;
  localparam int unsigned CreditDelay = 2;
  localparam int unsigned LateLimit = 12;
  localparam int unsigned PayloadOffset = 66;
  localparam int unsigned ActiveConns = 24;
  localparam int unsigned CreditCap = 24;

  // CLOCK AND DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  // Half period of two leaves the ready probe a step to settle before the edge
  always #2 clk_i = ~clk_i;

  logic                                init_done_o;
  logic            [             31:0] tick_i;
  logic                                commit_valid_i;
  logic                                commit_ready_o;
  commit_event_t                       commit_i;
  logic                                other_valid_i;
  logic                                other_ready_o;
  conn_other_t                         other_i;
  logic                                cmd_valid_i;
  logic                                cmd_ready_o;
  conn_cmd_t                           cmd_i;
  logic                                cmd_rsp_valid_o;
  conn_cmd_rsp_t                       cmd_rsp_o;
  logic                                dec_valid_o;
  conn_decision_t                      dec_o;
  logic                                buf_valid_o;
  conn_buf_t                           buf_o;
  logic                                ack_valid_o;
  ack_req_t                            ack_o;
  logic                                exc_credit_i;
  logic                                exc_valid_o;
  conn_exception_t                     exc_o;
  logic            [QuarIndexBits-1:0] quar_index_i;
  logic            [             31:0] quar_word_o;
  logic            [       ConnBits:0] quar_count_o;
  logic                                stale_o;
  logic                                quar_drop_o;
  logic                                exc_drop_o;
  logic                                ecc_corrected_o;
  logic                                error_o;
  logic            [             31:0] challenge_limit_i = 32'h03E8_03E8;
  logic                                challenge_o;
  logic                                challenge_drop_o;

  flt_conn #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done_o),
      .tick_i         (tick_i),
      .commit_valid_i (commit_valid_i),
      .commit_ready_o (commit_ready_o),
      .commit_i       (commit_i),
      .drain_hold_i   (1'b0),
      .other_valid_i  (other_valid_i),
      .other_ready_o  (other_ready_o),
      .other_i        (other_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_ready_o    (cmd_ready_o),
      .cmd_i          (cmd_i),
      .cmd_rsp_valid_o(cmd_rsp_valid_o),
      .cmd_rsp_o      (cmd_rsp_o),
      .dec_valid_o    (dec_valid_o),
      .dec_o          (dec_o),
      .buf_valid_o    (buf_valid_o),
      .buf_o          (buf_o),
      .ack_valid_o    (ack_valid_o),
      .ack_o          (ack_o),
      .exc_credit_i   (exc_credit_i),
      .exc_valid_o    (exc_valid_o),
      .exc_o          (exc_o),
      .quar_index_i   (quar_index_i),
      .quar_word_o    (quar_word_o),
      .quar_count_o   (quar_count_o),
      .stale_o        (stale_o),
      .quar_drop_o    (quar_drop_o),
      .exc_drop_o     (exc_drop_o),
      .ecc_corrected_o(ecc_corrected_o),
      .error_o        (error_o),
      .hold_i          (1'b0),
      .ooo_enable_i    (1'b0),
      .drain_valid_o   (),
      .drain_o         (),
      .drain_fence_o   (),
      .steal_valid_i   (1'b0),
      .steal_ready_o   (),
      .steal_i         ('0),
      .steal_done_o    (),
      .steal_rsp_o     (),
      .desc_req_valid_o(),
      .desc_req_ready_i(1'b1),
      .desc_req_o      (),
      .desc_rsp_valid_i(1'b0),
      .desc_rsp_i      ('0),
      .desc_retired_o  (),
      .walk_valid_o    (),
      .walk_ready_i    (1'b1),
      .walk_o          (),
      .admit_req_valid_o(),
      .admit_req_ready_i(1'b0),
      .admit_req_o      (),
      .admit_rsp_valid_i(1'b0),
      .admit_rsp_i      ('0),
      .ooo_drop_o      (),
      .ooo_corrected_o (),
      .ooo_error_o     (),
      .grant_valid_i    (1'b0),
      .grant_ready_o    (),
      .grant_i          ('0),
      .grant_rsp_valid_o(),
      .grant_rsp_o      (),
      .wake_valid_o     (),
      .wake_o           (),
      .timer_valid_i    (1'b0),
      .timer_ready_o    (),
      .timer_i          ('0),
      .rtx_valid_o      (),
      .rtx_o            (),
      .rtx_almost_full_i(1'b0),
      .dack_ticks_i     (32'd40),
      .persist_ticks_i  (32'd5000),
      .tx_error_valid_i (1'b0),
      .tx_error_ready_o (),
      .tx_error_i       ('0),
      .dupack_o         (),
      .fast_retx_o      (),
      .timeout_o        (),
      .tx_conn_o        (),
      .challenge_limit_i(challenge_limit_i),
      .challenge_o      (challenge_o),
      .challenge_drop_o (challenge_drop_o)
  );

  // MODEL
  // The shared receive model with the send fields through the model of the send-side note,
  // the delayed-ACK bit, cwnd and ssthresh held in 24 bits, recover and snd_max set at install. The
  // out-of-order store is off in this bench.
  class conn_spec_model extends conn_model;

    int unsigned trimmed_count;
    int unsigned right_trimmed_count;
    int unsigned fin_data_count;
    int unsigned window_taken;
    int unsigned window_refused;

    function new(int unsigned count);
      super.new(count);
    endfunction

    function conn_expect_t commit(commit_event_t ev, logic [31:0] tick);
      conn_expect_t e;
      conn_state_t  s;
      s = state[ev.conn.id];
      e = super.commit(ev, tick);
      if (e.dec.outcome == DEC_COMPLETE && e.dec.seq != ev.hdr.tcp.seq) trimmed_count++;
      if (e.dec.outcome == DEC_COMPLETE && e.dec.end_seq != ev.hdr.tcp.seq + 32'(ev.hdr.payload_len))
        right_trimmed_count++;
      if (e.dec.outcome == DEC_COMPLETE && e.exc_valid) fin_data_count++;
      delayed_timer(ev.conn.id, e);
      return e;
    endfunction

    // The ACK field of a commit through the send rules
    function void take_ack(int unsigned id, conn_state_t s, commit_event_t ev, logic [15:0] window,
                           inout conn_expect_t e);
      tcp_info_t tcp;
      tb_conn_send_model_pkg::send_event_t  se;
      tb_conn_send_model_pkg::send_result_t sr;
      send_state_t f;
      tcp = ev.hdr.tcp;
      if (window == tcp.window && !seq_before(tcp.ack, s.snd_una)) window_taken++;
      else if (!seq_before(tcp.ack, s.snd_una)) window_refused++;
      f.snd_una = s.snd_una;
      f.snd_nxt = s.snd_nxt;
      f.snd_max = s.snd_max;
      f.snd_wnd = s.snd_wnd;
      f.send_tail = s.send_tail;
      f.recover = s.recover;
      f.cwnd = s.cwnd;
      f.ssthresh = s.ssthresh;
      f.bytes_acked = s.bytes_acked;
      f.dupacks = s.dupacks;
      f.in_recovery = s.flags.in_recovery;
      f.mss = s.mss;
      f.snd_wscale = s.snd_wscale;
      se = '{op: SEND_ACK, ack: tcp.ack, window: window,
             plain: ev.hdr.payload_len == 0 && !tcp.flags[TcpSyn] && !tcp.flags[TcpFin],
             tail: '0, sent_start: '0, sent_end: '0, budget: 0, probe_new: s.flags.probe_new};
      sr = tb_conn_send_model_pkg::apply(f, se);
      state[id].snd_una = sr.state.snd_una;
      state[id].snd_nxt = sr.state.snd_nxt;
      state[id].snd_max = sr.state.snd_max;
      state[id].snd_wnd = sr.state.snd_wnd;
      state[id].send_tail = sr.state.send_tail;
      state[id].recover = sr.state.recover;
      state[id].cwnd = sr.state.cwnd;
      state[id].ssthresh = sr.state.ssthresh;
      state[id].bytes_acked = sr.state.bytes_acked;
      state[id].dupacks = sr.state.dupacks;
      state[id].flags.in_recovery = sr.state.in_recovery;
      state[id].flags.probe_new = sr.probe_new;
    endfunction

    // Set by a delayed ACK request and cleared only when the timer fires,
    // which this bench never drives
    function void delayed_timer(int unsigned id, conn_expect_t e);
      if (e.ack_valid && !e.ack.immediate) state[id].flags.dack_armed = 1'b1;
    endfunction

    function conn_expect_t other_at(conn_other_t ev, logic [31:0] tick);
      conn_expect_t e;
      conn_state_t  s;
      logic [31:0]  ring, step, growth, new_room, old_room;
      bit           opens;
      s = state[ev.conn.id];
      e = super.other(ev);
      if (e.dec.outcome != DEC_CREDIT) return e;
      ring = 32'd1 << s.rcv_ring_log2;
      step = s.mss == 0 || 32'(s.mss) > ring / 2 ? ring / 2 : 32'(s.mss);
      growth = state[ev.conn.id].rcv_limit - s.rcv_limit;
      new_room = state[ev.conn.id].rcv_limit - s.rcv_nxt;
      old_room = s.rcv_limit - s.rcv_nxt;
      opens = ($signed(growth) >= 0 && growth >= step) ||
          (($signed(old_room) < 0 || old_room < step) && $signed(new_room) >= 0 &&
           new_room >= step);
      if (opens) begin
        state[ev.conn.id].flags.ack_owed = 1'b0;
        state[ev.conn.id].last_ack = s.rcv_nxt;
        e.ack_valid = 1'b1;
        e.ack = '0;
        e.ack.conn = ev.conn;
        e.ack.ack = s.rcv_nxt;
        e.ack.immediate = 1'b1;
        e.ack.window = advertised_window(state[ev.conn.id].rcv_limit, s.rcv_nxt, s.rcv_wscale);
        e.ack.rcv_limit = state[ev.conn.id].rcv_limit;
        e.ack.wscale = s.rcv_wscale;
        e.ack.ts_valid = s.flags.ts_on;
        e.ack.ts_val = tick + s.ts_offset;
        e.ack.ts_ecr = s.ts_recent;
        e.ack.seq = s.snd_nxt;
      end
      delayed_timer(ev.conn.id, e);
      return e;
    endfunction

    function conn_expect_t command(conn_cmd_t cmd);
      conn_expect_t e;
      e = super.command(cmd);
      if (cmd.op == CMD_INSTALL && e.rsp.status == CMD_OK) begin
        state[cmd.id].cwnd = saturated(cmd.block.cwnd);
        state[cmd.id].ssthresh = saturated(cmd.block.ssthresh);
        state[cmd.id].recover = cmd.block.snd_una - 32'd1;
        state[cmd.id].snd_max = cmd.block.snd_nxt;
        e.rsp.state = state[cmd.id];
      end
      // A retrieve writes back the end of the bytes sent, as no segment is sent in this bench
      if (cmd.op == CMD_RETRIEVE) e.rsp.state.snd_nxt = e.rsp.state.snd_max;
      return e;
    endfunction

    static function logic [CwndBits-1:0] saturated(logic [31:0] value);
      return value >= 32'(1 << CwndBits) ? '1 : value[CwndBits-1:0];
    endfunction

  endclass

  // STIMULUS AND BOOKKEEPING
  typedef enum int {
    ITEM_COMMIT,
    ITEM_OTHER,
    ITEM_CMD
  } item_kind_e;

  typedef struct {
    item_kind_e    kind;
    commit_event_t commit;
    conn_other_t   other;
    conn_cmd_t     cmd;
    int unsigned   gap;
    int unsigned   cycle;
    logic [31:0]   tick;
    int unsigned   credit_after;  // one credit this many cycles after acceptance
    bit            has_want;      // the directed test names the outcome
    int            want;          // conn_outcome_e
    string         label;
  } item_t;

  typedef struct {
    conn_expect_t outputs;
    item_t        item;
  } pending_t;

  typedef struct {
    seq_t        seq;
    seq_t        una;
    logic [31:0] ts;
    logic [31:0] word;
    gen_t        gen;
    bit          ts_on;
    int unsigned mss;
  } peer_t;

  typedef struct {
    int unsigned id;
    int unsigned lane;
    int unsigned bits;
  } flip_t;

  conn_spec_model model;
  item_t       commit_q             [    $];
  item_t       other_q              [    $];
  item_t       cmd_q                [    $];
  item_t       accepted_q           [    $];
  pending_t    expect_q             [    $];
  flip_t       flip_q               [    $];
  int unsigned gap_count            [    3];
  bit          presented            [    3];
  int unsigned inflight             [Conns];
  int          last_accept          [Conns];
  bit          cmd_busy             [Conns];
  peer_t       peer                 [Conns];
  int unsigned cycle = 0;
  int          last_any_accept = -8;
  int unsigned errors = 0;
  int unsigned compared = 0;
  int unsigned credit_rate = 0;
  int unsigned credit_budget = 0;
  int unsigned credit_at = 0;
  int unsigned distance_two = 0;
  int unsigned distance_four = 0;
  bit          cmd_pending = 1'b0;
  int unsigned last_command = 0;
  int unsigned outcome_count        [   16];
  int unsigned reason_count         [    8];
  int unsigned rsp_count            [    2];
  int unsigned corrected_count = 0;
  int unsigned challenge_count = 0;
  int unsigned challenge_drop_count = 0;
  int unsigned error_count = 0;
  int unsigned immediate_count = 0;
  int unsigned delayed_count = 0;
  int unsigned buf_number = 0;
  int unsigned max_cycles;
  int unsigned seed;
  int unsigned trace_conn = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("%%Error: cycle %0d: %s", cycle, message);
  endfunction

  function automatic int unsigned item_conn(item_t item);
    unique case (item.kind)
      ITEM_COMMIT: return item.commit.conn.id;
      ITEM_OTHER:  return item.other.conn.id;
      default:     return item.cmd.id;
    endcase
  endfunction

  function automatic string describe(item_t item);
    unique case (item.kind)
      ITEM_COMMIT:
      return $sformatf(
          "%s commit conn %0d gen %0d seq %h len %0d flags %h ack %h word %h ts %0d/%h accepted %0d",
          item.label,
          item.commit.conn.id,
          item.commit.conn.gen,
          item.commit.hdr.tcp.seq,
          item.commit.hdr.payload_len,
          item.commit.hdr.tcp.flags,
          item.commit.hdr.tcp.ack,
          item.commit.hdr.tcp.word4,
          item.commit.hdr.tcp.ts_valid,
          item.commit.hdr.tcp.ts_val,
          item.cycle
      );
      ITEM_OTHER:
      return $sformatf(
          "%s %s conn %0d gen %0d seq %h accepted %0d",
          item.label,
          item.other.kind.name(),
          item.other.conn.id,
          item.other.conn.gen,
          item.other.seq,
          item.cycle
      );
      default:
      return $sformatf(
          "%s %s conn %0d resume %0d accepted %0d",
          item.label,
          item.cmd.op.name(),
          item.cmd.id,
          item.cmd.resume,
          item.cycle
      );
    endcase
  endfunction

  // OUTPUT COMPARISON
  function automatic void compare(pending_t pending);
    conn_expect_t e;
    string what;
    e = pending.outputs;
    what = describe(pending.item);
    compared++;
    if ($test$plusargs("trace") && item_conn(pending.item) == trace_conn)
      $display(
          "trace %0d: %s -> %s %s", cycle, what, dec_o.outcome.name(), cmd_rsp_o.status.name()
      );
    if (cycle - pending.item.cycle != OutputDelay) begin
      fail($sformatf(
           "outputs %0d cycles after acceptance, expected %0d: %s",
           cycle - pending.item.cycle,
           OutputDelay,
           what
           ));
    end

    if (dec_valid_o !== e.dec_valid) begin
      fail($sformatf("dec_valid %0d expected %0d: %s", dec_valid_o, e.dec_valid, what));
    end else if (e.dec_valid) begin
      outcome_count[dec_o.outcome]++;
      if (dec_o.kind !== e.dec.kind || dec_o.conn !== e.dec.conn ||
          dec_o.outcome !== e.dec.outcome || dec_o.rcv_nxt !== e.dec.rcv_nxt ||
          dec_o.snd_una !== e.dec.snd_una || dec_o.seq !== e.dec.seq)
        fail($sformatf(
             "decision %s rcv_nxt %h snd_una %h seq %h, expected %s rcv_nxt %h snd_una %h seq %h: %s",
             dec_o.outcome.name(),
             dec_o.rcv_nxt,
             dec_o.snd_una,
             dec_o.seq,
             e.dec.outcome.name(),
             e.dec.rcv_nxt,
             e.dec.snd_una,
             e.dec.seq,
             what
             ));
      if (e.dec_detail && (dec_o.end_seq !== e.dec.end_seq ||
                           dec_o.payload_offset !== e.dec.payload_offset ||
                           dec_o.payload_len !== e.dec.payload_len ||
                           dec_o.buffer !== e.dec.buffer))
        fail($sformatf("decision range or buffer %p, expected %p: %s", dec_o, e.dec, what));
    end

    if (buf_valid_o !== e.buf_valid) begin
      fail($sformatf("buf_valid %0d expected %0d: %s", buf_valid_o, e.buf_valid, what));
    end else if (e.buf_valid && buf_o !== e.buffer) begin
      fail($sformatf(
           "buffer %p keep %0d, expected %p keep %0d: %s",
           buf_o.buffer,
           buf_o.keep,
           e.buffer.buffer,
           e.buffer.keep,
           what
           ));
    end

    if (ack_valid_o !== e.ack_valid) begin
      fail($sformatf("ack_valid %0d expected %0d: %s", ack_valid_o, e.ack_valid, what));
    end else if (e.ack_valid) begin
      if (ack_o.immediate) immediate_count++;
      else delayed_count++;
      if (ack_o !== e.ack) fail($sformatf("ACK request %p, expected %p: %s", ack_o, e.ack, what));
    end

    if (exc_valid_o !== e.exc_valid) begin
      fail($sformatf("exc_valid %0d expected %0d: %s", exc_valid_o, e.exc_valid, what));
    end else if (e.exc_valid) begin
      reason_count[exc_o.reason]++;
      if (exc_o.reason !== e.exc.reason || exc_o.conn.id !== e.exc.conn.id ||
          exc_o.has_frame !== e.exc.has_frame)
        fail($sformatf(
             "exception %s conn %0d frame %0d, expected %s conn %0d frame %0d: %s",
             exc_o.reason.name(),
             exc_o.conn.id,
             exc_o.has_frame,
             e.exc.reason.name(),
             e.exc.conn.id,
             e.exc.has_frame,
             what
             ));
      else if (e.exc_detail && exc_o !== e.exc)
        fail($sformatf("exception record %p, expected %p: %s", exc_o, e.exc, what));
    end

    if (cmd_rsp_valid_o !== e.rsp_valid) begin
      fail($sformatf("cmd_rsp_valid %0d expected %0d: %s", cmd_rsp_valid_o, e.rsp_valid, what));
    end else if (e.rsp_valid) begin
      cmd_pending = 1'b0;
      rsp_count[cmd_rsp_o.status==CMD_OK?0 : 1]++;
      if (cmd_rsp_o.op !== e.rsp.op || cmd_rsp_o.id !== e.rsp.id ||
          cmd_rsp_o.status !== e.rsp.status || cmd_rsp_o.gen !== e.rsp.gen ||
          cmd_rsp_o.quarantined !== e.rsp.quarantined)
        fail($sformatf(
             "response %s status %s gen %0d quarantined %0d, expected %s gen %0d %0d: %s",
             cmd_rsp_o.op.name(),
             cmd_rsp_o.status.name(),
             cmd_rsp_o.gen,
             cmd_rsp_o.quarantined,
             e.rsp.status.name(),
             e.rsp.gen,
             e.rsp.quarantined,
             what
             ));
      else if (e.rsp_state && cmd_rsp_o.state !== e.rsp.state)
        fail($sformatf("response state %p, expected %p: %s", cmd_rsp_o.state, e.rsp.state, what));
    end

    if (challenge_o !== e.challenge || challenge_drop_o !== e.challenge_drop)
      fail($sformatf("challenge pulses %0d %0d, expected %0d %0d: %s", challenge_o, challenge_drop_o,
                     e.challenge, e.challenge_drop, what));
    challenge_count += challenge_o;
    challenge_drop_count += challenge_drop_o;
    if (stale_o !== e.stale || quar_drop_o !== e.quar_drop || exc_drop_o !== e.exc_drop ||
        ecc_corrected_o !== e.corrected || error_o !== e.error)
      fail($sformatf(
           "pulses stale %0d quar_drop %0d exc_drop %0d corrected %0d error %0d, expected %0d %0d %0d %0d %0d: %s",
           stale_o,
           quar_drop_o,
           exc_drop_o,
           ecc_corrected_o,
           error_o,
           e.stale,
           e.quar_drop,
           e.exc_drop,
           e.corrected,
           e.error,
           what
           ));
    corrected_count += ecc_corrected_o;
    error_count += error_o;
  endfunction

  // ARBITER RULES
  localparam int unsigned CommitRun = 2;
  localparam int unsigned LowerPorts = 2;
  localparam int unsigned CommitBound = 1;
  localparam int unsigned LowerBound = LowerPorts * (CommitRun + 1) - 1;

  int          slot_parity = -1;  // learned after every state clear
  int unsigned commit_run = 0;
  bit          other_last = 1'b0;  // other-event port granted last
  bit          cmd_in_pipeline = 1'b0;
  int unsigned cmd_accepted_at = 0;
  int unsigned waited[3];
  int unsigned longest_wait[3];
  bit          over_bound[3];
  int unsigned turn_grants = 0;
  int unsigned rotation_grants = 0;
  int unsigned first_rotations = 0;  // rotation decided before any lower grant since reset
  bit          lower_granted = 1'b0;
  int unsigned probes = 0;

  function automatic void clear_arbiter();
    slot_parity = -1;
    commit_run = 0;
    other_last = 1'b0;
    lower_granted = 1'b0;
    cmd_in_pipeline = 1'b0;
    waited = '{default: 0};
    over_bound = '{default: 0};
  endfunction

  function automatic void count_wait(int port, string name, bit waiting, bit taken,
                                     int unsigned bound);
    if (taken) begin
      if (waited[port] > longest_wait[port]) longest_wait[port] = waited[port];
      waited[port] = 0;
      over_bound[port] = 1'b0;
    end else if (waiting) begin
      waited[port]++;
      if (waited[port] > bound && !over_bound[port]) begin
        fail($sformatf("%s port waited more than %0d slots", name, bound));
        over_bound[port] = 1'b1;
      end
    end
  endfunction

  // Expected readies from the port rules, built without the port's own valid
  function automatic void check_arbiter();
    bit cmd_busy_now;
    bit other_waiting;
    bit cmd_waiting;
    bit turn;
    bit lower_allowed;
    bit commit_taken;
    bit other_taken;
    bit cmd_taken;
    logic [2:0] expected;
    logic [2:0] seen;
    // Waits of items held through a reset start when the state clear ends
    if (init_done_o !== 1'b1) return;
    seen = {cmd_ready_o, other_ready_o, commit_ready_o};

    // The run count is clear after reset, so the first slot has commit_ready_o high
    if (slot_parity < 0) slot_parity = commit_ready_o === 1'b1 ? cycle % 2 : (cycle + 1) % 2;
    if (cycle % 2 != slot_parity) begin
      if (seen !== 3'b000) fail($sformatf("readies %b outside a slot", seen));
      return;
    end

    cmd_busy_now = cmd_in_pipeline && cycle - cmd_accepted_at < OutputDelay;
    other_waiting = other_valid_i;
    cmd_waiting = cmd_valid_i && !cmd_busy_now;
    turn = commit_run >= CommitRun;
    lower_allowed = turn || !commit_valid_i;
    expected[0] = !(turn && (other_waiting || cmd_waiting));
    expected[1] = lower_allowed && !(cmd_waiting && other_last);
    expected[2] = lower_allowed && !cmd_busy_now && !(other_waiting && !other_last);
    if (seen !== expected)
      fail($sformatf(
           "readies %b (cmd, other, commit), expected %b: valids %b%b%b, run %0d, other last %0d, command busy %0d",
           seen,
           expected,
           cmd_valid_i,
           other_valid_i,
           commit_valid_i,
           commit_run,
           other_last,
           cmd_busy_now
           ));

    // State follows what the unit took
    commit_taken = commit_valid_i && commit_ready_o;
    other_taken = other_valid_i && other_ready_o;
    cmd_taken = cmd_valid_i && cmd_ready_o;
    if ((other_taken || cmd_taken) && commit_valid_i) turn_grants++;
    if ((other_taken || cmd_taken) && other_waiting && cmd_waiting) begin
      rotation_grants++;
      if (!lower_granted) first_rotations++;
    end
    if (commit_taken && (other_waiting || cmd_waiting)) commit_run++;
    if (other_taken || cmd_taken) begin
      commit_run = 0;
      other_last = other_taken;
      lower_granted = 1'b1;
    end
    if (cmd_taken) begin
      cmd_in_pipeline = 1'b1;
      cmd_accepted_at = cycle;
    end

    count_wait(0, "commit", commit_valid_i, commit_taken, CommitBound);
    count_wait(1, "other-event", other_waiting, other_taken, LowerBound);
    count_wait(2, "command", cmd_waiting, cmd_taken, LowerBound);
  endfunction

  // Each cycle one port's valid is inverted for a moment and its ready must hold
  always @(negedge clk_i) begin
    int port;
    logic ready_seen;
    if (rst_ni && init_done_o === 1'b1) begin
      port = cycle % 3;
      unique case (port)
        0: begin
          ready_seen = commit_ready_o;
          commit_valid_i = !commit_valid_i;
          #1;
          if (commit_ready_o !== ready_seen) fail("commit_ready_o follows commit_valid_i");
          commit_valid_i = !commit_valid_i;
        end
        1: begin
          ready_seen = other_ready_o;
          other_valid_i = !other_valid_i;
          #1;
          if (other_ready_o !== ready_seen) fail("other_ready_o follows other_valid_i");
          other_valid_i = !other_valid_i;
        end
        default: begin
          ready_seen = cmd_ready_o;
          cmd_valid_i = !cmd_valid_i;
          #1;
          if (cmd_ready_o !== ready_seen) fail("cmd_ready_o follows cmd_valid_i");
          cmd_valid_i = !cmd_valid_i;
        end
      endcase
      probes++;
    end
  end

  // PORT DRIVERS AND MONITOR
  function automatic bit take(ref item_t queue[$], input int port, output item_t item);
    if (queue.size() == 0) return 1'b0;
    if (gap_count[port] < queue[0].gap) begin
      gap_count[port]++;
      return 1'b0;
    end
    item = queue[0];
    presented[port] = 1'b1;
    return 1'b1;
  endfunction

  always @(posedge clk_i) begin
    item_t item;
    bit any_output;
    int accepts;
    cycle++;
    tick_i <= tick_i + 1;

    if (!rst_ni) begin
      foreach (accepted_q[i]) begin
        inflight[item_conn(accepted_q[i])]--;
        if (accepted_q[i].kind == ITEM_CMD) cmd_busy[item_conn(accepted_q[i])] = 1'b0;
      end
      accepted_q.delete();
      expect_q.delete();
      cmd_pending = 1'b0;
      model.reset();
      presented = '{default: 0};
      gap_count = '{default: 0};

      // A held commit stays valid through the reset
      presented[0] = commit_q.size() != 0;
      if (presented[0]) commit_i <= commit_q[0].commit;
      commit_valid_i <= presented[0];
      other_valid_i <= 1'b0;
      cmd_valid_i <= 1'b0;
      exc_credit_i <= 1'b0;
      credit_budget = 0;
      credit_at = 0;
      clear_arbiter();
      if (commit_ready_o === 1'b1 || other_ready_o === 1'b1 || cmd_ready_o === 1'b1)
        fail("ready asserted in reset");
    end else begin
      // Credits of this cycle
      if (exc_credit_i) model.give_credit();

      // Handshake rules
      if (!init_done_o && (commit_ready_o || other_ready_o || cmd_ready_o))
        fail("ready before init_done");
      check_arbiter();

      // Acceptance
      accepts = 0;
      if (commit_valid_i && commit_ready_o) begin
        item = commit_q.pop_front();
        item.cycle = cycle;
        item.tick = tick_i;
        accepted_q.push_back(item);
        presented[0] = 1'b0;
        gap_count[0] = 0;
        accepts++;
      end
      if (other_valid_i && other_ready_o) begin
        item = other_q.pop_front();
        item.cycle = cycle;
        item.tick = tick_i;
        accepted_q.push_back(item);
        presented[1] = 1'b0;
        gap_count[1] = 0;
        accepts++;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        // The next command may enter while the previous response is out
        if (cmd_pending && cycle - last_command < OutputDelay)
          fail($sformatf("command accepted %0d cycles after the previous one", cycle - last_command
               ));
        last_command = cycle;
        cmd_pending = 1'b1;
        item = cmd_q.pop_front();
        item.cycle = cycle;
        item.tick = tick_i;
        accepted_q.push_back(item);
        presented[2] = 1'b0;
        gap_count[2] = 0;
        accepts++;
      end
      if (accepts > 1) fail("two ports accepted in one cycle");
      if (accepts != 0) begin
        if (accepted_q[$].credit_after != 0) credit_at = cycle + accepted_q[$].credit_after;
        if (cycle - last_any_accept < 2) fail("events accepted in adjacent cycles");
        last_any_accept = cycle;
        if (cycle - last_accept[item_conn(accepted_q[$])] == 2) distance_two++;
        if (cycle - last_accept[item_conn(accepted_q[$])] == 4) distance_four++;
        last_accept[item_conn(accepted_q[$])] = cycle;
      end

      // Fault injection away from the connection's own write-backs
      if (init_done_o && flip_q.size() != 0 && cycle - last_accept[flip_q[0].id] >= 8) begin
        flip_t flip;
        int unsigned first;
        flip  = flip_q.pop_front();
        first = $urandom_range(71);
        dut.u_state.flip_bit(flip.id, flip.lane * 72 + first);
        if (flip.bits > 1)
          dut.u_state.flip_bit(flip.id, flip.lane * 72 + (first + 1 + $urandom_range(70)) % 72);
        repeat (flip.bits) model.flip(flip.id, flip.lane);
        if ($test$plusargs("trace"))
          $display("flip conn %0d lane %0d bits %0d at %0d", flip.id, flip.lane, flip.bits, cycle);
      end

      // Model at the credit decision of each event
      while (accepted_q.size() != 0 && accepted_q[0].cycle + CreditDelay <= cycle) begin
        pending_t pending;
        item = accepted_q.pop_front();
        pending.item = item;
        unique case (item.kind)
          ITEM_COMMIT: begin
            pending.outputs = model.commit(item.commit, item.tick);
            if (item.has_want && int'(pending.outputs.dec.outcome) != item.want)
              fail($sformatf("model gives %s, the directed test expects outcome %0d: %s",
                             pending.outputs.dec.outcome.name(), item.want, describe(item)));
          end
          ITEM_OTHER:  pending.outputs = model.other_at(item.other, item.tick);
          default:     pending.outputs = model.command(item.cmd);
        endcase
        inflight[item_conn(item)]--;
        if (item.kind == ITEM_CMD) cmd_busy[item_conn(item)] = 1'b0;
        expect_q.push_back(pending);
      end

      // Outputs in order
      any_output = dec_valid_o || buf_valid_o || ack_valid_o || exc_valid_o || cmd_rsp_valid_o ||
          stale_o || quar_drop_o || exc_drop_o || ecc_corrected_o || error_o || challenge_o || challenge_drop_o;
      if (any_output) begin
        if (expect_q.size() == 0) fail("output without an accepted event");
        else compare(expect_q.pop_front());
      end else if (expect_q.size() != 0 && cycle > expect_q[0].item.cycle + LateLimit) begin
        fail($sformatf("no output for %s", describe(expect_q[0].item)));
        void'(expect_q.pop_front());
      end

      // Next inputs
      if (!presented[0]) begin
        if (take(commit_q, 0, item)) commit_i <= item.commit;
      end
      commit_valid_i <= presented[0];
      if (!presented[1]) begin
        if (take(other_q, 1, item)) other_i <= item.other;
      end
      other_valid_i <= presented[1];
      if (!presented[2]) begin
        if (take(cmd_q, 2, item)) cmd_i <= item.cmd;
      end
      cmd_valid_i <= presented[2];

      if (credit_at != 0) begin
        exc_credit_i <= cycle + 1 == credit_at;
        if (cycle + 1 >= credit_at) credit_at = 0;
      end else if (credit_budget != 0) begin
        exc_credit_i <= 1'b1;
        credit_budget--;
      end else begin
        exc_credit_i <= init_done_o && model.credits < CreditCap &&
            $urandom_range(99) < credit_rate;
      end
    end
  end

  // STIMULUS BUILDERS
  function automatic void push(item_t item);
    int unsigned id;
    id = item_conn(item);
    inflight[id]++;
    unique case (item.kind)
      ITEM_COMMIT: commit_q.push_back(item);
      ITEM_OTHER:  other_q.push_back(item);
      default: begin
        cmd_busy[id] = 1'b1;
        cmd_q.push_back(item);
      end
    endcase
  endfunction

  function automatic conn_block_t make_block(seq_t rcv_nxt, bit ts_on, int unsigned mss,
                                             logic [31:0] snd_wnd, logic [3:0] snd_wscale,
                                             logic [4:0] ring_log2, logic [31:0] ts_recent);
    conn_block_t block;
    block = '0;
    block.ts_on = ts_on;
    block.sack_ok = $urandom_range(1);
    block.irs = rcv_nxt - 1;
    block.iss = $urandom();
    block.rcv_nxt = rcv_nxt;
    block.snd_una = block.iss + 1;
    block.snd_nxt = block.snd_una + 32'd200000;
    block.snd_wnd = snd_wnd;
    block.snd_wscale = snd_wscale;
    block.rcv_wscale = $urandom_range(7);
    block.mss = 16'(mss);
    block.ts_recent = ts_recent;
    block.ts_offset = $urandom();
    block.cwnd = $urandom();
    block.ssthresh = $urandom();
    block.rcv_ring_log2 = ring_log2;
    block.send_tail = $urandom();
    block.rcv_credit = rcv_nxt;
    return block;
  endfunction

  function automatic item_t make_cmd(conn_cmd_op_e op, int unsigned id, conn_block_t block,
                                     bit resume = 1'b0);
    item_t item;
    item = '{kind: ITEM_CMD, label: "", default: '0};
    item.cmd.op = op;
    item.cmd.id = conn_id_t'(id);
    item.cmd.resume = resume;
    item.cmd.block = block;
    return item;
  endfunction

  // Peer view copied from the model once the connection is quiet
  function automatic void sync(int unsigned id);
    conn_state_t state;
    state = model.state[id];
    peer[id].seq = state.rcv_nxt;
    peer[id].una = state.snd_una;
    if (seq_after(state.ts_recent, peer[id].ts) || !peer[id].ts_on) peer[id].ts = state.ts_recent;
    peer[id].word  = predicted_word(state.flags.ts_on, state.snd_wnd, state.snd_wscale);
    peer[id].gen   = state.gen;
    peer[id].ts_on = state.flags.ts_on;
    peer[id].mss   = state.mss;
  endfunction

  int unsigned overlap_rate = 0;  // percent of in-order data resent from below rcv_nxt
  int unsigned provisional_rate = 0;  // percent of frames from the pool reserve

  function automatic item_t make_commit(int unsigned id, seq_t seq, int unsigned length,
                                        logic [8:0] flags, seq_t ack, logic [31:0] word,
                                        bit ts_valid, logic [31:0] ts_val);
    item_t item;
    commit_event_t ev;
    item = '{kind: ITEM_COMMIT, label: "", default: '0};
    ev = '0;
    ev.conn.id = conn_id_t'(id);
    ev.conn.gen = peer[id].gen;
    ev.hdr.port = port_t'($urandom_range(3));
    ev.hdr.cls = CLS_TCP;
    ev.hdr.l3_offset = 5'd14;
    ev.hdr.l4_offset = 8'd34;
    ev.hdr.payload_offset = 8'(PayloadOffset);
    ev.hdr.payload_len = frame_len_t'(length);
    ev.hdr.ip_len = 16'(length + PayloadOffset - 14);
    ev.hdr.ip_proto = 8'd6;
    ev.hdr.tcp.seq = seq;
    ev.hdr.tcp.ack = ack;
    ev.hdr.tcp.word4 = word;
    ev.hdr.tcp.word4[24:16] = flags;
    ev.hdr.tcp.data_offset = word[31:28];
    ev.hdr.tcp.flags = flags;
    ev.hdr.tcp.window = word[15:0];
    ev.hdr.tcp.ts_valid = ts_valid;
    ev.hdr.tcp.ts_val = ts_val;
    ev.hdr.tcp.ts_ecr = $urandom();
    ev.verdict.frame_len = frame_len_t'(length + PayloadOffset + 4);
    ev.verdict.fcs_ok = 1'b1;
    ev.verdict.ip_csum_ok = 1'b1;
    ev.verdict.l4_csum_ok = 1'b1;
    ev.verdict.len_ok = 1'b1;
    ev.verdict.l4_sum = $urandom();
    ev.buffer.buffer.pool = pool_t'(length > 2000 ? 2 : (length > 150 ? 1 : 0));
    ev.buffer.buffer.num = buf_num_t'(buf_number++);
    ev.buffer.length = frame_len_t'(length + PayloadOffset + 4);
    ev.buffer.provisional = provisional_rate != 0 && $urandom_range(99) < provisional_rate;
    item.commit = ev;
    return item;
  endfunction

  localparam logic [8:0] FlagsAck = 9'h010;
  localparam logic [8:0] FlagsPsh = 9'h018;

  // In-order data from the peer view
  function automatic item_t data_segment(int unsigned id, int unsigned length, bit psh = 1'b0);
    item_t item;
    peer[id].ts += $urandom_range(2);
    item = make_commit(
        id,
        peer[id].seq,
        length,
        psh ? FlagsPsh : FlagsAck,
        peer[id].una,
        peer[id].word,
        peer[id].ts_on,
        peer[id].ts
    );
    peer[id].seq += length;
    item.label = "data";
    return item;
  endfunction

  // URG set in the flags and in the fourth header word
  function automatic item_t urgent(item_t item);
    item.commit.hdr.tcp.flags[5] = 1'b1;
    item.commit.hdr.tcp.word4[21] = 1'b1;
    item.label = {"urgent ", item.label};
    return item;
  endfunction

  function automatic item_t pure_ack(int unsigned id, int unsigned advance);
    item_t item;
    peer[id].una += advance;
    item = make_commit(id, peer[id].seq, 0, FlagsAck, peer[id].una, peer[id].word, peer[id].ts_on,
                       peer[id].ts);
    item.label = "ack";
    return item;
  endfunction

  function automatic item_t make_other(event_kind_e kind, int unsigned id, seq_t seq);
    item_t item;
    item = '{kind: ITEM_OTHER, label: "", default: '0};
    item.other.kind = kind;
    item.other.conn.id = conn_id_t'(id);
    item.other.conn.gen = peer[id].gen;
    item.other.seq = seq;
    return item;
  endfunction

  function automatic void clear_drive();
    foreach (commit_q[i]) inflight[item_conn(commit_q[i])]--;
    foreach (other_q[i]) inflight[item_conn(other_q[i])]--;
    foreach (cmd_q[i]) begin
      inflight[item_conn(cmd_q[i])]--;
      cmd_busy[item_conn(cmd_q[i])] = 1'b0;
    end
    commit_q.delete();
    other_q.delete();
    cmd_q.delete();
    flip_q.delete();
  endfunction

  // TEST TASKS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  task automatic drain();
    int unsigned start;
    start = cycle;
    while (commit_q.size() != 0 || other_q.size() != 0 || cmd_q.size() != 0 ||
           accepted_q.size() != 0 || expect_q.size() != 0 || flip_q.size() != 0 ||
           credit_budget != 0) begin
      @(posedge clk_i);
      if (cycle - start > 200000) begin
        fail("pipeline did not drain");
        break;
      end
    end
    wait_cycles(8);
  endtask

  task automatic do_reset(int unsigned length);
    @(posedge clk_i);
    rst_ni <= 1'b0;
    wait_cycles(length);
    rst_ni <= 1'b1;
  endtask

  task automatic wait_init();
    int unsigned start;
    start = cycle;
    while (init_done_o !== 1'b1) begin
      @(posedge clk_i);
      if (cycle - start > Conns + 100) begin
        fail("init_done_o did not rise");
        break;
      end
    end
    if (cycle - start < Conns - 2) fail($sformatf("state clear took %0d cycles", cycle - start));
  endtask

  task automatic check_quarantine();
    int unsigned expected_count;
    for (int unsigned index = 0; index < Conns / 32; index++) begin
      @(posedge clk_i);
      quar_index_i <= QuarIndexBits'(index);
      @(posedge clk_i);
      @(negedge clk_i);
      if (quar_word_o !== model.quarantine_word(index))
        fail($sformatf(
             "quarantine word %0d %h, expected %h", index, quar_word_o, model.quarantine_word(index)
             ));
    end
    expected_count = model.quarantine_count();
    if (quar_count_o !== (ConnBits + 1)'(expected_count))
      fail($sformatf("quar_count_o %0d, expected %0d", quar_count_o, expected_count));
  endtask

  task automatic install(int unsigned id, seq_t rcv_nxt, bit ts_on, int unsigned mss = 1000,
                         logic [31:0] snd_wnd = 32'h0002_0000, logic [3:0] snd_wscale = 4'd2,
                         logic [4:0] ring_log2 = 5'd16, logic [31:0] ts_recent = 32'h1000);
    push(make_cmd(
         CMD_INSTALL, id, make_block(rcv_nxt, ts_on, mss, snd_wnd, snd_wscale, ring_log2, ts_recent)
         ));
  endtask

  task automatic give_credits(int unsigned count);
    @(posedge clk_i);
    credit_budget = count;
  endtask

  task automatic expect_credits_spent();
    drain();
    if (model.credits != 0) fail($sformatf("%0d credits left in the model", model.credits));
  endtask

  // DIRECTED
  task automatic run_directed();
    int unsigned a, b, c, d, q;
    item_t item;
    a = 5;
    b = Conns - 1;
    c = 37;
    d = 64;
    q = 100;

    // Reset with all three ports waiting from the first cycle after the release
    peer[a] = '{default: '0};
    push(make_commit(a, 32'd0, 10, FlagsAck, 32'd0, 32'd0, 1'b0, 32'd0));
    push(make_other(EV_CREDIT, a, 32'd0));
    push(make_cmd(CMD_MODIFY, a, '0, 1'b1));
    do_reset(3);
    wait_init();
    drain();
    if (first_rotations == 0) fail("no rotation decided before the first lower grant");

    // Installs, a second install refused, a modify and a retrieve of nothing
    install(a, 32'h1000_0000, 1'b1);
    install(b, 32'h7FFF_FF00, 1'b1, 1460, 32'h0000_FFFF, 4'd0);
    install(c, 32'h2000_0000, 1'b0, 536, 32'h0001_0001, 4'd3, 5'd12);
    install(d, 32'hFFFF_FF00, 1'b1, 1000, 32'h0004_0000, 4'd4, 5'd14, 32'hFFFF_FFF0);
    install(q, 32'h3000_0000, 1'b1);
    install(a, 32'h5, 1'b1);
    push(make_cmd(CMD_MODIFY, 200, '0, 1'b1));
    push(make_cmd(CMD_RETRIEVE, 201, '0));
    push(make_cmd(CMD_ABORT, 202, '0));
    drain();
    foreach (peer[i]) sync(i);

    // A, B, A two cycles apart and one connection back to back
    push(data_segment(a, 10));
    push(data_segment(b, 10));
    push(data_segment(a, 10));
    push(data_segment(b, 10));
    push(data_segment(a, 10));
    repeat (8) push(data_segment(a, 10));
    repeat (8) push(data_segment(c, 100));
    drain();

    // ACK pattern of full-sized segments and PSH
    repeat (4) push(data_segment(b, 1460));
    push(data_segment(b, 100));
    push(data_segment(b, 1460));
    push(data_segment(b, 100, 1'b1));
    push(data_segment(b, 1460));
    push(data_segment(b, 1460));
    drain();

    // Commit backlog with both lower ports waiting
    sync(b);
    repeat (24) push(data_segment(b, 10));
    repeat (6) push(make_other(EV_CREDIT, d, model.state[d].rcv_nxt + 32'd4000));
    repeat (4) push(make_cmd(CMD_MODIFY, q, '0, 1'b1));
    drain();
    if (longest_wait[0] != CommitBound || longest_wait[1] != LowerBound ||
        longest_wait[2] != LowerBound)
      fail($sformatf(
           "longest waits %0d %0d %0d under a commit backlog, expected %0d %0d %0d",
           longest_wait[0],
           longest_wait[1],
           longest_wait[2],
           CommitBound,
           LowerBound,
           LowerBound
           ));

    // Pure ACKs, one past snd_nxt without and with a credit
    push(pure_ack(a, 100));
    push(pure_ack(a, 1));
    push(pure_ack(a, 5000));
    item = pure_ack(a, 300000);
    item.label = "ack past snd_nxt";
    push(item);
    drain();
    sync(a);

    // An exception without and with a credit
    item = urgent(pure_ack(a, 0));
    push(item);
    drain();
    give_credits(1);
    drain();
    push(item);
    expect_credits_spent();
    sync(a);

    // Sequence wrap across 2^32 and TSval wrap
    peer[d].ts = 32'hFFFF_FFFE;
    repeat (6) push(data_segment(d, 100));
    peer[d].ts = 32'h0000_0003;
    repeat (4) push(data_segment(d, 100, 1'b1));
    drain();
    if (!seq_after(model.state[d].rcv_nxt, 32'h0000_0000) || model.state[d].rcv_nxt > 32'h1000)
      fail($sformatf("wrap test ended at rcv_nxt %h", model.state[d].rcv_nxt));

    // PAWS: equal, one behind, missing, and a RST that skips it
    sync(a);
    push(data_segment(a, 10, 1'b1));
    drain();
    sync(a);
    peer[a].ts = model.state[a].ts_recent;
    item = make_commit(a, peer[a].seq, 20, FlagsPsh, peer[a].una, peer[a].word, 1'b1, peer[a].ts);
    item.label = "TSval equal";
    push(item);
    drain();
    sync(a);
    item = make_commit(a, peer[a].seq, 20, FlagsAck, peer[a].una, peer[a].word, 1'b1,
                       model.state[a].ts_recent - 1);
    item.label = "TSval one behind";
    push(item);
    item = make_commit(a, peer[a].seq, 20, FlagsAck, peer[a].una, peer[a].word, 1'b0, 32'd0);
    item.label = "no timestamp";
    push(item);
    item = make_commit(
        a,
        peer[a].seq,
        20,
        FlagsAck,
        peer[a].una,
        peer[a].word,
        1'b1,
        model.state[a].ts_recent + 32'h8000_0000
    );
    item.label = "TSval half the space ahead";
    push(item);
    drain();

    // Failed verdicts and a dropped buffer leave the state alone
    sync(a);
    item = data_segment(a, 30);
    item.commit.verdict.fcs_ok = 1'b0;
    push(item);
    item.commit.verdict.fcs_ok = 1'b1;
    item.commit.verdict.l4_csum_ok = 1'b0;
    push(item);
    item.commit.verdict.l4_csum_ok = 1'b1;
    item.commit.verdict.truncated  = 1'b1;
    push(item);
    item.commit.verdict.truncated = 1'b0;
    item.commit.verdict.mac_error = 1'b1;
    push(item);
    item.commit.verdict.mac_error = 1'b0;
    item.commit.buffer.dropped = 1'b1;
    item.label = "dropped buffer";
    push(item);
    item.commit.buffer.dropped = 1'b0;
    item.label = "retransmission";
    push(item);
    drain();

    // Stale generation
    sync(a);
    item = data_segment(a, 10);
    item.commit.conn.gen = peer[a].gen + 1'b1;
    item.label = "stale";
    push(item);
    item = make_other(EV_CREDIT, a, peer[a].seq);
    item.other.conn.gen = peer[a].gen - 1'b1;
    push(item);
    drain();
    sync(a);

    // Exceptions with and without a credit
    item = urgent(data_segment(a, 10));
    push(item);
    drain();
    give_credits(2);
    drain();
    push(item);
    item = make_commit(a, peer[a].seq + 1000, 10, FlagsAck, peer[a].una, peer[a].word, 1'b1,
                       peer[a].ts);
    item.label = "out of order";
    push(item);
    push(item);
    expect_credits_spent();

    // Credit arriving in the last cycle the check can see, then one cycle late
    item = urgent(make_commit(a, peer[a].seq, 10, FlagsAck, peer[a].una, peer[a].word, 1'b1,
                              peer[a].ts));
    item.label = "credit at t+2";
    item.credit_after = CreditDelay;
    push(item);
    drain();
    item.label = "credit at t+3";
    item.credit_after = CreditDelay + 1;
    push(item);
    drain();
    item.label = "credit left over";
    item.credit_after = 0;
    push(item);
    expect_credits_spent();

    // Window edge and receive credit
    sync(c);
    while (seq_before(
        peer[c].seq + 536, model.state[c].rcv_limit
    )) begin
      push(data_segment(c, 536));
      drain();
    end
    push(data_segment(c, model.state[c].rcv_limit - peer[c].seq));
    drain();
    item = data_segment(c, 1);
    item.label = "one byte past rcv_limit";
    push(item);
    push(item);
    push(make_other(EV_CREDIT, c, model.state[c].rcv_nxt));
    peer[c].seq -= 1;
    drain();
    push(item);
    peer[c].seq += 1;
    drain();

    // RST and FIN at rcv_nxt stop the connection, away from it they do not. The RST away from
    // rcv_nxt draws a challenge ACK and needs no credit.
    sync(a);
    give_credits(2);
    drain();
    item = make_commit(a, peer[a].seq + 50, 0, 9'h004, peer[a].una, peer[a].word, 1'b1, 32'd0);
    item.label = "RST away from rcv_nxt";
    push(item);
    item = make_commit(a, peer[a].seq, 0, 9'h004, peer[a].una, peer[a].word, 1'b1, 32'd0);
    item.label = "RST with an old timestamp";
    push(item);
    push(data_segment(a, 10));
    item = make_commit(b, peer[b].seq, 0, 9'h011, peer[b].una, peer[b].word, 1'b1, peer[b].ts);
    item.label = "FIN";
    push(item);
    push(data_segment(b, 10));
    drain();
    expect_credits_spent();

    // Placement and read failures, resume
    sync(c);
    push(data_segment(c, 100));
    push(make_other(EV_PLACE_FAIL, c, peer[c].seq - 100));
    peer[c].seq -= 100;
    push(data_segment(c, 100));
    drain();
    push(make_cmd(CMD_MODIFY, c, '0, 1'b0));
    push(make_cmd(CMD_MODIFY, c, '0, 1'b1));
    drain();
    sync(c);
    push(data_segment(c, 100));
    push(data_segment(c, 100));
    push(make_other(EV_READ_FAIL, c, peer[c].seq - 100));
    peer[c].seq -= 100;
    push(data_segment(c, 100));
    drain();

    // Single-bit error
    sync(q);
    push(data_segment(q, 100));
    drain();
    flip_q.push_back('{id: q, lane: 2, bits: 1});
    drain();
    push(data_segment(q, 100));
    push(data_segment(q, 100));
    drain();

    // Double-bit error with traffic: quarantine, neighbours unaffected, abort and reinstall
    sync(q);
    sync(a);
    repeat (6) push(data_segment(q, 200));
    drain();
    flip_q.push_back('{id: q, lane: 3, bits: 2});
    drain();
    give_credits(1);
    drain();
    push(data_segment(q, 200));
    push(data_segment(c, 10));
    push(data_segment(q, 200));
    push(make_other(EV_CREDIT, q, peer[q].seq));
    drain();
    check_quarantine();
    install(q, 32'h4000_0000, 1'b1);
    push(make_cmd(CMD_MODIFY, q, '0, 1'b1));
    push(make_cmd(CMD_RETRIEVE, q, '0));
    push(data_segment(q, 200));
    install(q, 32'h4000_0000, 1'b1);
    push(make_cmd(CMD_ABORT, q, '0));
    drain();
    check_quarantine();
    push(make_cmd(CMD_ABORT, q, '0));
    install(q, 32'h4000_0000, 1'b1);
    drain();
    sync(q);
    repeat (4) push(data_segment(q, 200));
    drain();

    // Double-bit error found by a credit event, with no exception credit
    flip_q.push_back('{id: b, lane: 7, bits: 2});
    drain();
    push(make_other(EV_CREDIT, b, peer[b].seq));
    push(data_segment(b, 10));
    drain();
    check_quarantine();
    push(make_cmd(CMD_ABORT, b, '0));
    drain();

    // Retrieve, then the connection is gone
    sync(c);
    push(make_cmd(CMD_RETRIEVE, c, '0));
    push(data_segment(c, 10));
    drain();
    check_quarantine();

    // Reset in traffic with a commit in the first cycle after the release
    sync(a);
    repeat (6) push(data_segment(a, 10));
    wait_cycles(5);
    clear_drive();
    push(data_segment(a, 10));
    do_reset(2);
    wait_init();
    drain();
    check_quarantine();
  endtask

  // SLOW PATH
  task automatic set_challenge_limit(logic [31:0] value);
    drain();
    challenge_limit_i = value;
    model.challenge_limit = value;
  endtask

  // One directed case per rule of the section Commit events, each with the
  // outcome it must have, settled before the next so that the peer view holds.
  localparam logic [8:0] FlagsFin = 9'h011;
  localparam logic [8:0] FlagsFinPsh = 9'h019;
  localparam logic [8:0] FlagsRst = 9'h004;
  localparam logic [8:0] FlagsSyn = 9'h002;
  localparam logic [8:0] FlagsUrg = 9'h030;

  // A commit of the given shape from the peer view, with its expected outcome
  task automatic slow_case(int unsigned id, string label, longint offset, int unsigned length,
                           logic [8:0] flags, conn_outcome_e want, logic [31:0] ack_delta = '0,
                           logic [15:0] window_delta = '0, logic [31:0] ts_delta = 32'd1);
    item_t item;
    logic [31:0] word;
    peer[id].ts += ts_delta;
    word = peer[id].word;
    word[15:0] += window_delta;
    item = make_commit(id, peer[id].seq + 32'(offset), length, flags, peer[id].una + ack_delta, word,
                       peer[id].ts_on, peer[id].ts);
    item.label = label;
    item.has_want = 1'b1;
    item.want = int'(want);
    push(item);
    drain();
    sync(id);
  endtask

  // Receive limit moved to rcv_nxt plus room
  task automatic slow_room(int unsigned id, longint room);
    conn_state_t state;
    state = model.state[id];
    push(make_other(EV_CREDIT, id, state.rcv_nxt + 32'(room) - (32'd1 << state.rcv_ring_log2)));
    drain();
    sync(id);
  endtask

  task automatic run_slow();
    int unsigned a, b, c, d;
    a = 7;
    b = 8;
    c = 9;
    d = 10;
    give_credits(CreditCap);
    drain();

    // Scale 0, timestamps off, 4 KiB ring, bytes in flight so the ACK range is open
    install(a, 32'hFFFF_F000, 1'b0, 1000, 32'h0000_8000, 4'd0, 5'd12);
    install(b, 32'h1234_0000, 1'b1, 1460, 32'h0040_0000, 4'd14, 5'd16, 32'h100);
    install(c, 32'h8000_0000, 1'b0, 500, 32'h0001_0000, 4'd0, 5'd14);
    install(d, 32'h0000_0100, 1'b1, 1000, 32'h0002_0000, 4'd2, 5'd14, 32'h200);
    drain();
    foreach (peer[i]) sync(i);

    // Acceptability with a window above zero
    slow_case(a, "in order", 0, 500, FlagsPsh, DEC_COMPLETE);
    slow_case(a, "pure ACK inside the window", 100, 0, FlagsAck, DEC_ACK);
    slow_case(a, "pure ACK at the right edge", 4096 - 500, 0, FlagsAck, DecUnaccept);
    slow_case(a, "pure ACK below rcv_nxt", -1, 0, FlagsAck, DEC_OLD);
    slow_case(a, "data above rcv_nxt, islands off", 200, 100, FlagsAck, DEC_EXCEPTION);
    slow_case(a, "data wholly below", -300, 200, FlagsAck, DEC_OLD);
    slow_case(a, "data ending at rcv_nxt", -200, 200, FlagsAck, DEC_OLD);
    slow_case(a, "data wholly past the window", 4096, 100, FlagsAck, DecUnaccept);
    slow_case(a, "left trim", -100, 300, FlagsAck, DEC_COMPLETE);
    slow_case(a, "below rcv_nxt and past the edge", -10, 4000, FlagsAck, DecUnaccept);

    // Right trim at the edge, ACKed at once, then a zero window
    slow_room(a, 700);
    slow_case(a, "right trim", 0, 1000, FlagsAck, DEC_COMPLETE);
    slow_case(a, "probe at a zero window", 0, 1, FlagsAck, DecUnaccept);
    slow_case(a, "pure ACK at a zero window", 0, 0, FlagsAck, DEC_ACK);
    slow_case(a, "pure ACK past a zero window", 1, 0, FlagsAck, DecUnaccept);
    slow_case(a, "data below at a zero window", -100, 100, FlagsAck, DEC_OLD);
    slow_case(a, "RST at a zero window, one past", 1, 0, FlagsRst, DecDrop);
    slow_room(a, -300);
    slow_case(a, "probe at a negative window", 0, 1, FlagsAck, DecUnaccept);
    slow_case(a, "pure ACK at a negative window", 0, 0, FlagsAck, DEC_ACK);
    slow_room(a, 3000);
    slow_case(a, "data after the credit", 0, 1000, FlagsAck, DEC_COMPLETE);
    slow_case(a, "full-sized after the trim", -500, 1500, FlagsAck, DEC_COMPLETE);

    // Data with a new ACK, then ACKs out of range (RFC 5961 section 5.2)
    slow_case(a, "data with a new ACK", 0, 200, FlagsAck, DEC_COMPLETE, 32'd5000);
    slow_case(a, "pure ACK with a new ACK", 0, 0, FlagsAck, DEC_ACK, 32'd1000);
    slow_case(a, "data with ACK past snd_nxt", 0, 200, FlagsAck, DecChallenge, 32'd300_000);
    slow_case(a, "pure ACK past snd_nxt", 0, 0, FlagsAck, DecChallenge, 32'd300_000);
    slow_case(a, "ACK below snd_una inside MAX.SND.WND", 0, 200, FlagsAck, DEC_COMPLETE, -32'd100);
    slow_case(a, "ACK below snd_una past MAX.SND.WND", 0, 200, FlagsAck, DecChallenge, -32'd40_000);
    slow_case(a, "no ACK flag", 0, 100, 9'h008, DEC_EXCEPTION);

    // Duplicate ACKs: same ACK and window with bytes in flight, then one with a new window
    for (int k = 0; k < 4; k++) slow_case(a, $sformatf("duplicate ACK %0d", k), 0, 0, FlagsAck, DEC_ACK);
    slow_case(a, "same ACK, new window", 0, 0, FlagsAck, DEC_ACK, 32'd0, 16'd10);
    slow_case(a, "new ACK ends recovery", 0, 0, FlagsAck, DEC_ACK, 32'd150_000);

    // Window by the SND.WL1 rule, scale 0: a newer segment takes the field, an older one does not
    slow_case(a, "new window on data", 0, 100, FlagsAck, DEC_COMPLETE, 32'd0, 16'd100);
    slow_case(a, "older than SND.WL1, other window", -150, 200, FlagsAck, DEC_COMPLETE, 32'd0, 16'd500);
    slow_case(a, "pure ACK newer than SND.WL1", 0, 0, FlagsAck, DEC_ACK, 32'd0, -16'd200);
    slow_case(a, "smaller window on a pure ACK", 0, 0, FlagsAck, DEC_ACK, 32'd0, -16'd3000);

    // Scale 14: MAX.SND.WND is the largest field shifted by 14
    slow_case(b, "in order, scale 14", 0, 1460, FlagsAck, DEC_COMPLETE);
    slow_case(b, "window grows, scale 14", 0, 1460, FlagsAck, DEC_COMPLETE, 32'd1000, 16'd3);
    slow_case(b, "window shrinks, scale 14", 0, 0, FlagsAck, DEC_ACK, 32'd1000, -16'd5);
    slow_case(b, "ACK below snd_una within MAX.SND.WND", 0, 100, FlagsPsh, DEC_COMPLETE, -32'h0010_0000);
    slow_case(b, "ACK below snd_una past MAX.SND.WND", 0, 100, FlagsPsh, DecChallenge, -32'h0800_0000);
    slow_case(b, "ACK past snd_nxt, scale 14", 0, 100, FlagsPsh, DecChallenge, 32'd400_000);

    // RST at rcv_nxt, inside and outside the window; SYN anywhere
    slow_case(c, "data", 0, 500, FlagsPsh, DEC_COMPLETE);
    slow_case(c, "RST inside the window", 100, 0, FlagsRst, DecChallenge);
    slow_case(c, "RST past the right edge", 16384, 0, FlagsRst, DecDrop);
    slow_case(c, "RST below rcv_nxt", -1, 0, FlagsRst, DecDrop);
    slow_case(c, "SYN at rcv_nxt", 0, 0, FlagsSyn, DecChallenge);
    slow_case(c, "SYN with data", 0, 100, FlagsSyn | FlagsAck, DecChallenge);
    slow_case(c, "SYN far away", 32'h4000_0000, 0, FlagsSyn, DecChallenge);
    slow_case(c, "SYN and RST at rcv_nxt", 0, 0, FlagsSyn | FlagsRst, DEC_EXCEPTION);
    sync(c);
    slow_case(c, "data after the RST", 0, 100, FlagsPsh, DEC_STOPPED);

    // URG and FIN
    slow_case(d, "data", 0, 1000, FlagsPsh, DEC_COMPLETE);
    slow_case(d, "URG", 0, 10, FlagsUrg, DEC_EXCEPTION);
    slow_case(d, "FIN above rcv_nxt", 100, 0, FlagsFin, DEC_EXCEPTION);
    slow_case(d, "FIN with data above rcv_nxt", 100, 100, FlagsFin, DEC_EXCEPTION);
    slow_room(d, 500);
    slow_case(d, "FIN with data needing a right trim", 0, 1000, FlagsFin, DEC_EXCEPTION);
    slow_room(d, 8000);
    slow_case(d, "FIN with data below and at rcv_nxt", -100, 300, FlagsFinPsh, DEC_COMPLETE);
    slow_case(d, "data after the FIN", 0, 100, FlagsPsh, DEC_STOPPED);
    push(make_cmd(CMD_RETRIEVE, d, '0));
    install(d, 32'h0000_0100, 1'b1, 1000, 32'h0002_0000, 4'd2, 5'd14, 32'h200);
    drain();
    sync(d);

    // FIN with data and no credit: the whole segment goes
    expect_credits_spent_after_fill(d);
    slow_case(d, "FIN with data, no credit", 0, 100, FlagsFin, DEC_EXC_DROP);
    give_credits(2);
    drain();
    slow_case(d, "FIN with data again", 0, 100, FlagsFin, DEC_COMPLETE);
    give_credits(CreditCap);
    drain();

    // PAWS and TS.Recent: delayed ACKs leave Last.ACK.sent behind, so the second
    // small segment's TSval is not taken; a PSH segment moves it
    slow_case(b, "small, delayed", 0, 100, FlagsAck, DEC_COMPLETE, 32'd0, 16'd0, 32'd5);
    slow_case(b, "small, delayed, newer TSval", 0, 100, FlagsAck, DEC_COMPLETE, 32'd0, 16'd0, 32'd5);
    slow_case(b, "PSH", 0, 100, FlagsPsh, DEC_COMPLETE, 32'd0, 16'd0, 32'd5);
    slow_case(b, "TSval one behind", 0, 100, FlagsPsh, DEC_PAWS, 32'd0, 16'd0, -32'd100);
    slow_case(b, "RST skips PAWS", 30, 0, FlagsRst, DecChallenge, 32'd0, 16'd0, -32'd1000);
    slow_case(b, "TSval equal to TS.Recent", 0, 100, FlagsPsh, DEC_COMPLETE, 32'd0, 16'd0, 32'd0);

    // Challenge-ACK limit: three in an interval of 300 ticks, the rest held back
    wait_cycles(1100);
    set_challenge_limit(32'd300 << 16 | 32'd3);
    for (int k = 0; k < 6; k++) slow_case(a, $sformatf("RST burst %0d", k), 10 + k, 0, FlagsRst, DecChallenge);
    wait_cycles(320);
    slow_case(a, "RST in the next interval", 30, 0, FlagsRst, DecChallenge);
    set_challenge_limit(32'd0);
    slow_case(a, "SYN with a zero limit", 0, 0, FlagsSyn, DecChallenge);
    set_challenge_limit(32'h03E8_03E8);

    // The retrieved state holds the window, SND.WL1, MAX.SND.WND and the send fields
    foreach (peer[i]) if (i inside {a, b, c}) push(make_cmd(CMD_RETRIEVE, i, '0));
    drain();
    $display("slow path: %0d left trims, %0d right trims, %0d FIN with data, windows taken %0d refused %0d",
             model.trimmed_count, model.right_trimmed_count, model.fin_data_count, model.window_taken,
             model.window_refused);
  endtask

  // Leaves the model with no exception credit
  task automatic expect_credits_spent_after_fill(int unsigned d);
    int unsigned left;
    left = model.credits;
    for (int unsigned k = 0; k < left; k++)
      slow_case(d, $sformatf("URG spends credit %0d", k), 0, 0, FlagsUrg, DEC_EXCEPTION);
    expect_credits_spent();
  endtask

  // RANDOM
  int unsigned active[ActiveConns];
  bit double_pending[Conns];
  int unsigned credit_hold = 0;  // events at the start of a run without credits

  int unsigned slow_mix = 0;  // percent of commits drawn from the slow-path shapes

  // Segments around the window, ACKs out of range, RST, SYN and FIN with data
  function automatic item_t slow_commit(int unsigned id, int unsigned length);
    item_t item;
    conn_state_t state;
    logic [31:0] room;
    logic [31:0] word;
    state = model.state[id];
    room = state.rcv_limit - state.rcv_nxt;
    word = peer[id].word;
    peer[id].ts += $urandom_range(2);
    unique case ($urandom_range(11))
      0: begin
        item = make_commit(id, peer[id].seq - 32'($urandom_range(1, 3000)), length, FlagsAck, peer[id].una, word,
                           peer[id].ts_on, peer[id].ts);
        item.label = "slow: around rcv_nxt";
      end
      1: begin
        item = make_commit(id, state.rcv_limit - 32'($urandom_range(0, 2 * length)), length, FlagsAck,
                           peer[id].una, word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: around the right edge";
      end
      2: begin
        item = make_commit(id, peer[id].seq, length, FlagsPsh, peer[id].una + 32'($urandom_range(1, 400_000)),
                           word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: new or too new ACK";
      end
      3: begin
        item = make_commit(id, peer[id].seq, $urandom_range(1) ? 0 : length, FlagsAck,
                           peer[id].una - 32'($urandom_range(1, 1 << $urandom_range(8, 28))), word, peer[id].ts_on,
                           peer[id].ts);
        item.label = "slow: ACK below snd_una";
      end
      4: begin
        item = make_commit(id, peer[id].seq + ($urandom_range(1) ? 32'($urandom_range(1, 2 * room)) : 32'd0), 0,
                           FlagsRst, peer[id].una, word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: RST";
      end
      5: begin
        item = make_commit(id, peer[id].seq + 32'($urandom()), $urandom_range(1) ? 0 : length,
                           $urandom_range(1) ? FlagsSyn : FlagsSyn | FlagsAck, peer[id].una, word, peer[id].ts_on,
                           peer[id].ts);
        item.label = "slow: SYN";
      end
      6: begin
        item = make_commit(id, peer[id].seq - 32'($urandom_range(0, length / 2)), length, FlagsFin, peer[id].una,
                           word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: FIN with data";
      end
      7: begin
        word[15:0] = 16'($urandom());
        item = make_commit(id, peer[id].seq - 32'($urandom_range(0, 1)) * 32'(length / 2), length, FlagsAck,
                           peer[id].una + 32'($urandom_range(0, 3000)), word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: new window on data";
      end
      8: begin
        word[15:0] = 16'($urandom());
        item = make_commit(id, peer[id].seq, 0, FlagsAck, peer[id].una, word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: new window on a pure ACK";
      end
      9: begin
        item = make_commit(id, peer[id].seq, 1, FlagsAck, peer[id].una, word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: one byte";
      end
      10: begin
        item = make_commit(id, peer[id].seq + 32'($urandom_range(0, 2)), 0, FlagsAck, peer[id].una, word,
                           peer[id].ts_on, peer[id].ts);
        item.label = "slow: pure ACK near rcv_nxt";
      end
      default: begin
        item = make_commit(id, peer[id].seq, length, 9'h008, peer[id].una, word, peer[id].ts_on, peer[id].ts);
        item.label = "slow: no ACK flag";
      end
    endcase
    return item;
  endfunction

  function automatic item_t random_commit(int unsigned id);
    item_t item;
    int unsigned pick;
    int unsigned length;
    conn_state_t state;
    state  = model.state[id];
    pick   = $urandom_range(999);
    length = $urandom_range(1, peer[id].mss);
    if ($urandom_range(3) == 0) length = peer[id].mss;
    if (slow_mix != 0 && $urandom_range(99) < slow_mix) begin
      item = slow_commit(id, length);
    end else if (pick < 450) begin
      item = data_segment(id, length, $urandom_range(9) == 0);
      // resent from up to 500 bytes back, so it starts below rcv_nxt
      if (overlap_rate != 0 && $urandom_range(99) < overlap_rate) begin
        length = $urandom_range(1, 500);
        item.commit.hdr.tcp.seq -= length;
        item.commit.hdr.payload_len += frame_len_t'(length);
        item.label = "overlap";
      end
    end else if (pick < 560) begin
      item = pure_ack(id, $urandom_range(1, 3000));
    end else if (pick < 600) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      unique case ($urandom_range(
          4
      ))
        0: item.commit.verdict.fcs_ok = 1'b0;
        1: item.commit.verdict.ip_csum_ok = 1'b0;
        2: item.commit.verdict.l4_csum_ok = 1'b0;
        3: item.commit.verdict.len_ok = 1'b0;
        default: item.commit.verdict.truncated = 1'b1;
      endcase
      item.label = "bad verdict";
    end else if (pick < 630) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.buffer.dropped = 1'b1;
      item.label = "dropped";
    end else if (pick < 670) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.hdr.tcp.ts_val = state.ts_recent - $urandom_range(1, 1000);
      item.label = "old timestamp";
    end else if (pick < 690) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.hdr.tcp.ts_valid = 1'b0;
      item.label = "no timestamp";
    end else if (pick < 750) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.hdr.tcp.seq += $urandom_range(1) ? length : -length;
      item.label = "out of order";
    end else if (pick < 780) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.conn.gen += 4'($urandom_range(1, 15));
      item.label = "stale";
    end else if (pick < 810) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.hdr.tcp.word4[15:0] ^= 16'(1 << $urandom_range(15));
      item.commit.hdr.tcp.window = item.commit.hdr.tcp.word4[15:0];
      item.label = "window change";
      // Window changes no longer reach the exception ring, so half of them carry URG to keep
      // exceptions frequent enough to use up the credits
      if ($urandom_range(1) == 0) item = urgent(item);
    end else if (pick < 840) begin
      item = data_segment(id, length);
      peer[id].seq -= length;
      item.commit.hdr.tcp.ack += $urandom_range(1, 500);
      item.label = "new ACK with data";
    end else begin
      logic [8:0] flags;
      unique case ($urandom_range(
          4
      ))
        0: flags = 9'h014;
        1: flags = 9'h002;
        2: flags = 9'h011;
        3: flags = 9'h030;
        default: flags = 9'h019;
      endcase
      item = make_commit(
          id,
          peer[id].seq + ($urandom_range(
              2
          ) == 0 ? 32'd7 : 32'd0),
          $urandom_range(
              2
          ) == 0 ? 0 : length,
          flags,
          peer[id].una,
          peer[id].word,
          peer[id].ts_on,
          peer[id].ts + 1
      );
      item.label = "control flags";
    end
    return item;
  endfunction

  // One fault per word until an event has read it
  function automatic bit flipped(int unsigned id);
    foreach (model.flips[id][l]) if (model.flips[id][l] != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic run_random(int unsigned events);
    int unsigned previous;
    int unsigned id;
    int unsigned pick;
    conn_state_t state;
    item_t item;

    foreach (active[i]) begin
      active[i] = (i * 97 + 3) % Conns;
      if (i == ActiveConns - 1) active[i] = Conns - 1;
    end
    foreach (active[i]) begin
      if (!model.state[active[i]].flags.installed && !model.quarantined[active[i]])
        install(active[i], $urandom(), $urandom_range(3) != 0, $urandom_range(200, 1460),
                $urandom_range(1000, 200000), 4'($urandom_range(6)), 5'($urandom_range(12, 18)),
                $urandom());
    end
    drain();
    foreach (peer[i]) sync(i);
    previous = active[0];

    for (int unsigned n = 0; n < events; n++) begin
      // Periods without credits and input gaps
      if (n % 2000 == 0 || n == credit_hold)
        credit_rate = n < credit_hold || $urandom_range(3) == 0 ? 0 : $urandom_range(5, 40);
      if (n % 5000 == 4999) begin
        drain();
        check_quarantine();
      end
      id = $urandom_range(99) < 40 ? previous : active[$urandom_range(ActiveConns-1)];
      if (cmd_busy[id] || (flip_q.size() != 0 && flip_q[0].id == id)) continue;
      previous = id;
      if (inflight[id] == 0) sync(id);
      state = model.state[id];
      pick  = $urandom_range(999);

      if (double_pending[id] && model.quarantined[id]) double_pending[id] = 1'b0;
      if ((state.flags.fin_seen || state.flags.rst_seen) && inflight[id] == 0 && !double_pending[id] &&
          $urandom_range(
              3
          ) == 0)
        pick = 900;
      if (pick < 830 || double_pending[id]) begin
        item = random_commit(id);
      end else if (pick < 866) begin
        item = make_other(EV_CREDIT, id, state.rcv_nxt + $urandom_range(20000));
      end else if (pick < 870) begin
        // Credit that leaves rcv_limit below rcv_nxt, so the advertised window is negative
        item = make_other(EV_CREDIT, id,
                          state.rcv_nxt - (32'd1 << state.rcv_ring_log2) - $urandom_range(1, 3000));
      end else if (pick < 880) begin
        item = make_other(EV_PLACE_FAIL, id, peer[id].seq - $urandom_range(2000));
        peer[id].seq = item.other.seq;
      end else if (pick < 890) begin
        item = make_other(EV_READ_FAIL, id, peer[id].seq - $urandom_range(2000));
        peer[id].seq = item.other.seq;
      end else if (pick < 950) begin
        // Commands only on a quiet connection
        if (inflight[id] != 0) continue;
        if ($urandom_range(7) == 0) begin
          // Refused: install over a live connection, modify of one never installed
          if ($urandom_range(1)) push(make_cmd(CMD_MODIFY, 1, '0, 1'b1));
          else if (state.flags.installed)
            push(make_cmd(
                 CMD_INSTALL,
                 id,
                 make_block(
                     $urandom(), 1'b1, 1000, 32'h10000, 4'd0, 5'd14, $urandom())
                 ));
        end else if (model.quarantined[id] || state.flags.fin_seen || state.flags.rst_seen ||
                     $urandom_range(
                9
            ) == 0) begin
          push(make_cmd(
               !model.quarantined[id] && $urandom_range(3) == 0 ? CMD_RETRIEVE : CMD_ABORT, id, '0
               ));
          install(id, $urandom(), $urandom_range(3) != 0, $urandom_range(200, 1460), $urandom_range(
                  1000, 200000), 4'($urandom_range(6)), 5'($urandom_range(12, 18)), $urandom());
        end else begin
          push(make_cmd(CMD_MODIFY, id, '0, state.flags.paused || $urandom_range(1)));
        end
        continue;
      end else if (pick < 960) begin
        if (inflight[id] != 0 || model.quarantined[id] || double_pending[id] || flip_q.size() != 0 ||
            flipped(
                id
            ))
          continue;
        flip_q.push_back('{id: id, lane: $urandom_range(7), bits: 1});
        continue;
      end else if (pick < 963) begin
        if (inflight[id] != 0 || model.quarantined[id] || double_pending[id] || flip_q.size() != 0 ||
            flipped(
                id
            ))
          continue;
        flip_q.push_back('{id: id, lane: $urandom_range(1, 7), bits: 2});
        double_pending[id] = 1'b1;
        continue;
      end else begin
        item = make_commit($urandom_range(Conns - 1), $urandom(), 10, FlagsAck, 0, 0, 1'b0, 0);
        item.commit.conn.gen = $urandom();
        item.label = "unknown connection";
      end
      item.gap = $urandom_range(9) < 6 ? 0 : $urandom_range(1, 6);
      push(item);

      // Keep the queues short so the peer view stays close to the model
      while (commit_q.size() + other_q.size() + cmd_q.size() > 6) @(posedge clk_i);
    end
    drain();
  endtask

  // MAIN
  initial begin
    string test;
    int unsigned events;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace_conn=%d", trace_conn));
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("events=%d", events)) events = 5000;
    void'($value$plusargs("overlap=%d", overlap_rate));
    void'($value$plusargs("provisional=%d", provisional_rate));
    void'($value$plusargs("slow_mix=%d", slow_mix));
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 2000000;
    process::self().srandom(seed);
    model = new(Conns);
    tick_i = 32'hFFFF_F000 + $urandom_range(4000);
    quar_index_i = '0;
    exc_credit_i = 1'b0;
    commit_valid_i = 1'b0;
    other_valid_i = 1'b0;
    cmd_valid_i = 1'b0;
    foreach (last_accept[c]) last_accept[c] = -100;
    foreach (peer[c]) peer[c] = '{default: '0};
    wait_cycles(3);
    rst_ni = 1'b1;
    wait_init();

    unique case (test)
      "directed": run_directed();
      "random": run_random(events);
      "slow": run_slow();
      "reset": begin
        // Exceptions just after a reset must find the credit count cleared
        credit_hold = events / 8;
        for (int unsigned round = 0; round < 3; round++) begin
          fork
            run_random(events);
            begin
              wait_cycles($urandom_range(500, 3000));
              clear_drive();
              push(make_commit(active[0], 32'd0, 10, FlagsAck, 32'd0, 32'd0, 1'b0, 32'd0));
              do_reset($urandom_range(1, 4));
            end
          join_any
          disable fork;
          wait_init();
          foreach (double_pending[c]) double_pending[c] = 1'b0;
          drain();
        end
        run_random(events);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    drain();
    check_quarantine();

    $display("outcomes: complete %0d ack %0d reject %0d paws %0d exception %0d exc_drop %0d",
             outcome_count[DEC_COMPLETE], outcome_count[DEC_ACK], outcome_count[DEC_REJECT],
             outcome_count[DEC_PAWS], outcome_count[DEC_EXCEPTION], outcome_count[DEC_EXC_DROP]);
    $display("outcomes: stale %0d quarantine %0d stopped %0d rollback %0d credit %0d",
             outcome_count[DEC_STALE], outcome_count[DEC_QUARANTINE], outcome_count[DEC_STOPPED],
             outcome_count[DEC_ROLLBACK], outcome_count[DEC_CREDIT]);
    $display("ACK requests: immediate %0d delayed %0d, commands ok %0d refused %0d",
             immediate_count, delayed_count, rsp_count[0], rsp_count[1]);
    $display("ECC: corrected %0d uncorrectable %0d, events compared %0d", corrected_count,
             error_count, compared);
    $display("exception reasons: RST %0d FIN %0d SYN %0d URG %0d UNCLASSIFIED %0d QUARANTINE %0d",
             reason_count[EXC_RST], reason_count[EXC_FIN], reason_count[EXC_SYN],
             reason_count[EXC_URG], reason_count[EXC_UNCLASSIFIED], reason_count[EXC_QUARANTINE]);
    $display("same connection at distance two %0d, four %0d", distance_two, distance_four);
    $display("outcomes: old %0d unacceptable %0d challenge %0d drop %0d, challenge ACKs sent %0d suppressed %0d",
             outcome_count[DEC_OLD], outcome_count[DEC_UNACCEPT], outcome_count[DEC_CHALLENGE],
             outcome_count[DEC_DROP], challenge_count, challenge_drop_count);
    if (test == "slow" && (challenge_count == 0 || challenge_drop_count == 0 || outcome_count[DEC_UNACCEPT] == 0 ||
                           outcome_count[DEC_DROP] == 0 || model.right_trimmed_count == 0 ||
                           model.fin_data_count == 0 || model.window_refused == 0))
      fail("a slow-path case was never seen");
    $display("longest waits in slots: commit %0d other %0d command %0d, turn grants %0d, rotation grants %0d, probes %0d",
             longest_wait[0], longest_wait[1], longest_wait[2], turn_grants, rotation_grants,
             probes);
    if (overlap_rate != 0) begin
      $display("overlapping segments trimmed %0d", model.trimmed_count);
      if (model.trimmed_count == 0) fail("no overlapping segment was trimmed");
    end
    if (compared == 0) fail("nothing compared");
    if (probes == 0) fail("no ready probe");
    // The slow-path test is directed at the commit rules alone and has its own case check above
    if (test != "slow") begin
      if (distance_two == 0 || distance_four == 0) fail("no forwarding case");
      if (turn_grants == 0 || rotation_grants == 0) fail("no lower-port turn or rotation case");
      for (int o = DEC_COMPLETE; o <= DEC_CREDIT; o++)
      if (outcome_count[o] == 0) fail($sformatf("outcome %s never seen", conn_outcome_e'(o)));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk_i) begin
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

endmodule
