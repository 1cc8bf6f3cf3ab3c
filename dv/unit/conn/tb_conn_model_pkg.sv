package tb_conn_model_pkg;

  import flt_pkg::*;
  import flt_ooo_pkg::ooo_result_t;
  import flt_rtx_pkg::*;
  import flt_sched_pkg::*;

  typedef enum int {
    SRC_COMMIT,
    SRC_OTHER,
    SRC_CMD,
    SRC_GRANT,
    SRC_TIMER,
    SRC_ERROR,
    SRC_SENT
  } source_e;

  typedef struct {
    source_e        source;
    commit_event_t  commit;
    conn_other_t    other;
    conn_cmd_t      cmd;
    grant_req_t     grant;
    rtx_event_t     timer;
    conn_tx_error_t tx_error;
    flt_tso_pkg::tso_sent_t sent;
    logic [31:0]    tick;
  } request_t;

  typedef struct {
    bit              dec_valid;
    conn_decision_t  dec;
    bit              buf_valid;
    conn_buf_t       buffer;
    bit              ack_valid;
    ack_req_t        ack;
    bit              exc_valid;
    conn_exception_t exc;
    bit              rsp_valid;
    conn_cmd_rsp_t   rsp;
    bit              stale;
    bit              quar_drop;
    bit              exc_drop;
    bit              corrected;
    bit              error;
    bit              drain_valid;
    place_job_t      drain;
    bit              ooo_drop;
    bit              rtx_valid;
    rtx_req_t        rtx;
    bit              wake_valid;
    sched_wake_t     wake;
    bit              grant_valid;
    grant_rsp_t      grant;
    bit              dupack;
    bit              fast_retx;
    bit              timeout;
    bit              dack_fire;
    bit              challenge;
    bit              challenge_drop;
  } expect_t;

  // A drained chain as placement must find it behind the fence
  typedef struct {
    owner_t                    owner;
    tb_ooo_model_pkg::piece_t  pieces[$];
  } chain_t;

  typedef logic [ConnStateLanes-1:0][EccCodeBits-1:0] flip_map_t;

  // MODEL STATE
  // The state RAM is cleared after reset, so an absent entry reads as zero.
  conn_state_t state[int];
  bit quarantined[int];
  flip_map_t flips[int];  // code bits flipped in the stored word, by lane
  int credits;
  bit ooo_enable;
  chain_t chains[$];  // drains in output order
  bit admit_answers[$];  // the testbench's admission answers, in request order
  int admit_missing;  // commits that asked and found no answer
  int trimmed;  // in-order segments that started below rcv_nxt
  int right_trimmed;  // in-order segments that ended beyond rcv_limit
  logic [31:0] challenge_limit = 32'h03E8_03E8;
  logic [31:0] challenge_start;
  int challenge_count;
  logic [31:0] dack_ticks = 32'd40;
  logic [31:0] persist_ticks = 32'd5000;

  function automatic void reset_model();
    state.delete();
    quarantined.delete();
    flips.delete();
    credits = 0;
    challenge_start = '0;
    challenge_count = 0;
    chains.delete();
    admit_answers.delete();
    tb_ooo_model_pkg::reset_model();
  endfunction

  function automatic logic [CwndBits-1:0] saturate(logic [31:0] value);
    return value >= 32'(1 << CwndBits) ? '1 : value[CwndBits-1:0];
  endfunction

  // Island result of one event, with rcv_nxt as the connection pipeline holds it
  function automatic ooo_result_t islands(int id, conn_ref_t conn, flt_ooo_pkg::ooo_act_e act,
                                          seq_t rcv_nxt, seq_t seq, int unsigned length,
                                          int unsigned offset, int unsigned buffer);
    tb_ooo_model_pkg::conn_c   c;
    tb_ooo_model_pkg::island_c drained;
    ooo_result_t               r;
    chain_t                    chain;
    c = tb_ooo_model_pkg::conn_of(id);
    c.rcv_nxt = rcv_nxt;
    case (act)
      flt_ooo_pkg::ACT_ADVANCE: begin
        r = tb_ooo_model_pkg::advance(id, conn, seq, length, offset, drained);
        if (drained != null) begin
          chain.owner = '{kind: OWN_CONN, id: conn_id_t'(id), gen: c.gen};
          foreach (drained.pieces[p]) chain.pieces.push_back(drained.pieces[p]);
          chains.push_back(chain);
        end
      end
      flt_ooo_pkg::ACT_INSERT: r = tb_ooo_model_pkg::insert(id, conn, seq, length, offset, buffer);
      flt_ooo_pkg::ACT_CLEAR: r = tb_ooo_model_pkg::clear(id, conn, offset, length);
      default: r = tb_ooo_model_pkg::nothing(id, conn, seq, offset, length);
    endcase
    return r;
  endfunction

  // Window update after a credit, receiver SWS avoidance
  function automatic bit opens_window(conn_state_t s, seq_t new_limit);
    logic [31:0] ring, step, growth, new_room, old_room;
    ring = 32'd1 << s.rcv_ring_log2;
    step = (s.mss == 0 || 32'(s.mss) > ring / 2) ? ring / 2 : 32'(s.mss);
    growth = new_limit - s.rcv_limit;
    new_room = new_limit - s.rcv_nxt;
    old_room = s.rcv_limit - s.rcv_nxt;
    if ($signed(growth) >= 0 && growth >= step) return 1;
    return ($signed(old_room) < 0 || old_room < step) && $signed(new_room) >= 0 && new_room >= step;
  endfunction

  function automatic conn_state_t read_state(int id);
    return state.exists(id) ? state[id] : '0;
  endfunction

  function automatic bit is_quarantined(int id);
    return quarantined.exists(id) && quarantined[id];
  endfunction

  // Worst error in the stored word: 0 none, 1 single-bit, 2 double-bit
  function automatic int fault_of(int id);
    int worst;
    worst = 0;
    if (flips.exists(id)) begin
      for (int lane = 0; lane < ConnStateLanes; lane++) begin
        if ($countones(flips[id][lane]) > worst) worst = $countones(flips[id][lane]);
      end
    end
    return worst;
  endfunction

  function automatic bit has_single(int id);
    if (flips.exists(id)) begin
      for (int lane = 0; lane < ConnStateLanes; lane++) begin
        if ($countones(flips[id][lane]) == 1) return 1;
      end
    end
    return 0;
  endfunction

  function automatic void flip(int id, int unsigned lane, int unsigned bit_index);
    if (!flips.exists(id)) flips[id] = '0;
    flips[id][lane][bit_index] = !flips[id][lane][bit_index];
  endfunction

  function automatic bit seq_before(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) < 0;
  endfunction

  // rcv_nxt <= x < rcv_limit
  function automatic bit in_window(conn_state_t s, seq_t x);
    return !seq_before(x, s.rcv_nxt) && seq_before(x, s.rcv_limit);
  endfunction

  function automatic logic [15:0] advertise(logic [31:0] limit, logic [31:0] ack,
                                            logic [3:0] scale);
    logic [31:0] room;
    room = limit - ack;
    if ($signed(room) < 0) return 16'd0;
    room = room >> scale;
    return room > 32'hffff ? 16'hffff : room[15:0];
  endfunction

  // SEND SIDE
  function automatic send_state_t send_of(conn_state_t s);
    send_state_t f;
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
    return f;
  endfunction

  // The send-side note's rules on the send fields, with the request, wakes and pulses they make
  function automatic tb_conn_send_model_pkg::send_result_t send_rules(
      ref expect_t e, ref conn_state_t n, input conn_state_t s, input send_op_e op,
      input seq_t ack = '0, input logic [15:0] window = '0, input bit plain = 0,
      input seq_t tail = '0, input int unsigned budget = 0, input seq_t sent_end = '0,
      input seq_t sent_start = '0);
    tb_conn_send_model_pkg::send_event_t  se;
    tb_conn_send_model_pkg::send_result_t sr;
    se = '{op: op, ack: ack, window: window, plain: plain, tail: tail, sent_start: sent_start,
           sent_end: sent_end, budget: budget, probe_new: s.flags.probe_new};
    sr = tb_conn_send_model_pkg::apply(send_of(s), se);
    n.snd_una = sr.state.snd_una;
    n.snd_nxt = sr.state.snd_nxt;
    n.snd_max = sr.state.snd_max;
    n.snd_wnd = sr.state.snd_wnd;
    n.send_tail = sr.state.send_tail;
    n.recover = sr.state.recover;
    n.cwnd = sr.state.cwnd;
    n.ssthresh = sr.state.ssthresh;
    n.bytes_acked = sr.state.bytes_acked;
    n.dupacks = sr.state.dupacks;
    n.flags.in_recovery = sr.state.in_recovery;
    n.flags.probe_new = sr.probe_new;
    e.rtx = sr.rtx;
    e.rtx_valid = sr.rtx_valid;
    e.wake.new_data = sr.wake_new;
    e.wake.retransmit = sr.wake_retx;
    e.dupack = sr.dupack;
    e.fast_retx = sr.fast_retx;
    e.timeout = sr.timeout;
    return sr;
  endfunction

  // Install and modify restart the timers and the scheduler from the new state
  function automatic void restart(ref expect_t e, input conn_state_t n);
    if (n.flags.tx_paused) return;
    if (n.snd_wnd == 0 && n.send_tail != n.snd_una) begin
      e.rtx.timer_op[TimerPersist] = TOP_ARM;
      e.rtx.timer_op[TimerRto] = TOP_CANCEL;
      e.rtx_valid = 1;
    end else if (n.snd_nxt != n.snd_una) begin
      e.rtx.timer_op[TimerRto] = TOP_ARM;
      e.rtx_valid = 1;
    end
    e.wake.new_data = n.send_tail != n.snd_nxt;
  endfunction

  // Delayed-ACK timer, request fields and wake gating common to every event
  function automatic void finish_send(ref expect_t e, ref conn_state_t n, input int id);
    timer_op_e dack;
    dack = TOP_KEEP;
    // Armed by a delayed request while clear, never cancelled, cleared by its firing
    if (e.ack_valid && !e.ack.immediate && !n.flags.dack_armed) begin
      dack = TOP_ARM;
      n.flags.dack_armed = 1;
    end
    e.rtx.timer_op[TimerDack] = dack;
    e.rtx.conn = '{gen: n.gen, id: conn_id_t'(id)};
    e.rtx.dack_interval = dack_ticks;
    e.rtx.persist_interval = persist_ticks;
    e.rtx_valid = e.rtx_valid || dack != TOP_KEEP || e.rtx.sack_count != 0;
    e.wake.conn = conn_id_t'(id);
    if (n.flags.tx_paused) begin
      e.wake.new_data = 0;
      e.wake.retransmit = 0;
    end
    e.wake_valid = e.wake.new_data || e.wake.retransmit;
  endfunction

  // CHALLENGE ACK LIMIT
  // One count for every connection, an interval starting at the first challenge after the last one
  function automatic bit challenge_allowed(logic [31:0] tick);
    logic [31:0] elapsed;
    bit expired, allow;
    elapsed = tick - challenge_start;
    expired = elapsed >= 32'(challenge_limit[31:16]);
    allow = expired ? challenge_limit[15:0] != 0 : challenge_count < int'(challenge_limit[15:0]);
    if (expired) begin
      challenge_start = tick;
      challenge_count = 0;
    end
    if (allow) challenge_count++;
    return allow;
  endfunction

  // COMMIT
  // Slow-path rules of the connection pipeline note, section Commit events, in their order
  function automatic void commit(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                 input request_t r, input bit dropped);
    commit_event_t c;
    logic [7:0]    flags;
    seq_t          seq, ack, end_seq, max_window;
    logic [31:0]   wnd;
    logic [15:0]   window_field, window_given;
    bit stale, verdict_ok, paws_fail, seq_match, wnd_zero, acceptable, ends_old, in_order;
    bit right_trim, rst_in_window, ack_in_range, fin_data, full, psh, immediate, holds, posted;
    bit asks, admitted, refused, wl1_ok, takes_send, allow, datagram, flagged, fits;
    int unsigned len, left, right;
    tb_conn_send_model_pkg::send_result_t sr;
    conn_outcome_e outcome;
    exc_reason_e   reason;
    ooo_result_t   r_ooo;
    flt_ooo_pkg::ooo_act_e act;

    c = r.commit;
    flags = c.hdr.tcp.word4[23:16];
    psh = flags[TcpPsh];
    seq = c.hdr.tcp.seq;
    ack = c.hdr.tcp.ack;
    len = int'(c.hdr.payload_len);
    end_seq = seq + 32'(len);
    window_field = c.hdr.tcp.word4[15:0];
    stale = !s.flags.installed || s.gen != c.conn.gen;
    verdict_ok = c.verdict.fcs_ok && c.verdict.ip_csum_ok && c.verdict.l4_csum_ok &&
        c.verdict.len_ok && !c.verdict.truncated && !c.verdict.mac_error && !c.buffer.dropped;
    paws_fail = s.flags.ts_on && !flags[TcpRst] &&
        (!c.hdr.tcp.ts_valid || seq_before(c.hdr.tcp.ts_val, s.ts_recent));
    seq_match = seq == s.rcv_nxt;
    holds = tb_ooo_model_pkg::holds(int'(c.conn.id));
    posted = credits > 0 && !c.buffer.provisional;

    // acceptability, RFC 9293 section 3.10.7.4
    wnd = s.rcv_limit - s.rcv_nxt;
    wnd_zero = wnd == 0 || wnd[31];
    if (len == 0) begin
      acceptable = wnd_zero ? seq_match : in_window(s, seq);
    end else begin
      acceptable = !wnd_zero && (in_window(s, seq) ||
          (seq_before(s.rcv_nxt, end_seq) && !seq_before(s.rcv_limit, end_seq)));
    end
    ends_old = !seq_before(s.rcv_nxt, end_seq);
    in_order = len != 0 && !seq_before(s.rcv_nxt, seq) && seq_before(s.rcv_nxt, end_seq);
    right_trim = in_order && seq_match && seq_before(s.rcv_limit, end_seq);
    rst_in_window = !wnd_zero && seq_before(s.rcv_nxt, seq) && seq_before(seq, s.rcv_limit);
    max_window = 32'(s.expected_word[15:0]) << s.snd_wscale;
    ack_in_range = (!seq_before(s.snd_nxt, ack) || !seq_before(s.recover, ack) ||
        !seq_before(s.snd_max, ack)) &&
        !seq_before(ack, s.snd_una - max_window);
    fin_data = flags[TcpFin] && in_order && !right_trim;

    // A reassembled datagram is taken whole at rcv_nxt with no island held, or rejected
    datagram = c.hdr.cls == CLS_IPV4_FRAG;
    flagged = flags[TcpRst] || flags[TcpSyn] || flags[TcpFin] || flags[TcpUrg] || !flags[TcpAck];
    fits = seq_match && len != 0 && !seq_before(s.rcv_limit, end_seq) && !holds;

    // every commit with payload and a buffer asks for admission while islands are on
    asks = ooo_enable && len != 0 && !c.buffer.dropped && !datagram;
    admitted = 1;
    if (asks) begin
      if (admit_answers.size() == 0) admit_missing++;
      else admitted = admit_answers.pop_front();
    end

    reason = EXC_UNCLASSIFIED;
    if (dropped) outcome = DEC_QUARANTINE;
    else if (stale) outcome = DEC_STALE;
    else if (!verdict_ok) outcome = DEC_REJECT;
    else if (s.flags.fin_seen || s.flags.rst_seen || s.flags.paused) outcome = DEC_STOPPED;
    else if (paws_fail) outcome = DEC_PAWS;
    else if (datagram && flagged) outcome = DEC_REJECT;
    else if (flags[TcpRst]) begin
      reason = EXC_RST;
      if (seq_match) outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
      else if (rst_in_window) outcome = DEC_CHALLENGE;
      else outcome = DEC_DROP;
    end else if (flags[TcpSyn]) outcome = DEC_CHALLENGE;
    else if (!flags[TcpAck]) outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
    else if (!acceptable) outcome = ends_old ? DEC_OLD : DEC_UNACCEPT;
    else if (!ack_in_range) outcome = DEC_CHALLENGE;
    else if (datagram) outcome = fits ? DEC_COMPLETE : DEC_REJECT;
    else if (flags[TcpUrg]) begin
      reason = EXC_URG;
      outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
    end else if (flags[TcpFin]) begin
      if (len == 0 && seq_match) begin
        reason = EXC_FIN;
        outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
      end else if (fin_data) begin
        reason = EXC_FIN;
        outcome = posted ? DEC_COMPLETE : DEC_EXC_DROP;
      end else outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
    end else if (in_order) outcome = holds && right_trim ? DEC_UNACCEPT : DEC_COMPLETE;
    else if (len == 0) outcome = DEC_ACK;
    else if (ooo_enable) outcome = DEC_ISLAND;
    else outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;

    allow = 0;
    if (outcome == DEC_CHALLENGE) begin
      allow = challenge_allowed(r.tick);
      e.challenge = allow;
      e.challenge_drop = !allow;
    end
    refused = outcome == DEC_ISLAND &&
        (c.buffer.provisional || !admitted || seq_before(s.rcv_limit, end_seq));

    // trims, on the in-order payload only
    left = 0;
    right = 0;
    if (outcome == DEC_COMPLETE && seq_before(seq, s.rcv_nxt)) left = int'(s.rcv_nxt - seq);
    if (outcome == DEC_COMPLETE && right_trim) right = int'(end_seq - s.rcv_limit);
    if (left != 0) trimmed++;
    if (right != 0) right_trimmed++;

    full = s.mss != 0 && len - left - right >= int'(s.mss);
    immediate = psh || (full && s.flags.ack_owed) || holds || right_trim;

    // ACK field and window
    takes_send = outcome inside {DEC_COMPLETE, DEC_ACK, DEC_ISLAND};
    wl1_ok = !(16'(seq[15:0] - s.expected_word[31:16]) >= 16'h8000);
    window_given = wl1_ok ? window_field : 16'(s.snd_wnd >> s.snd_wscale);
    if (takes_send) begin
      if (s.flags.ts_on && !seq_before(s.last_ack, seq)) n.ts_recent = c.hdr.tcp.ts_val;
      sr = send_rules(e, n, s, SEND_ACK, ack, window_given,
                      len == 0 && !flags[TcpSyn] && !flags[TcpFin]);
      if (s.flags.ts_on && c.hdr.tcp.ts_valid && sr.rtx.ack_valid) begin
        e.rtx.ts_valid = 1;
        e.rtx.ts_echo = c.hdr.tcp.ts_ecr - s.ts_offset;
      end
      if (s.flags.sack_ok && c.hdr.tcp.sack_count != 0) begin
        e.rtx.sack_count = c.hdr.tcp.sack_count;
        e.rtx.sack = c.hdr.tcp.sack;
      end
      if (!seq_before(ack, s.snd_una) && wl1_ok) begin
        n.expected_word[31:16] = seq[15:0];
        if (window_field > s.expected_word[15:0]) n.expected_word[15:0] = window_field;
      end
    end

    // state
    if (outcome == DEC_COMPLETE) begin
      n.rcv_nxt = end_seq - 32'(right);
      if (immediate) begin
        n.flags.ack_owed = 0;
        n.last_ack = n.rcv_nxt;
      end else if (full) n.flags.ack_owed = 1;
      if (fin_data) n.flags.fin_seen = 1;
    end
    if ((outcome == DEC_PAWS && c.hdr.tcp.ts_valid) || outcome inside {DEC_ISLAND, DEC_OLD,
        DEC_UNACCEPT} || (outcome == DEC_CHALLENGE && allow)) begin
      n.flags.ack_owed = 0;
      n.last_ack = s.rcv_nxt;
    end
    if (outcome == DEC_EXCEPTION) begin
      credits--;
      if (reason == EXC_RST) n.flags.rst_seen = 1;
      if (reason == EXC_FIN) n.flags.fin_seen = 1;
      e.exc_valid = 1;
      e.exc = '{
          reason: reason,
          conn: c.conn,
          port: c.hdr.port,
          has_frame: 1,
          buffer: c.buffer.buffer,
          frame_len: c.verdict.frame_len,
          ip_csum_ok: c.verdict.ip_csum_ok,
          l4_csum_ok: c.verdict.l4_csum_ok,
          len_ok: c.verdict.len_ok,
          state: s
      };
    end
    if (outcome == DEC_COMPLETE && fin_data) begin
      credits--;
      e.exc_valid = 1;
      e.exc = '0;
      e.exc.reason = EXC_FIN;
      e.exc.conn = c.conn;
      e.exc.port = c.hdr.port;
      e.exc.state = s;
    end

    // decision and buffer
    e.dec_valid = 1;
    e.dec = '{
        kind: EV_COMMIT,
        conn: c.conn,
        outcome: outcome,
        seq: seq + 32'(left),
        end_seq: end_seq - 32'(right),
        rcv_nxt: dropped ? '0 : n.rcv_nxt,
        snd_una: dropped ? '0 : n.snd_una,
        payload_offset: frame_len_t'(int'(c.hdr.payload_offset) + left),
        payload_len: frame_len_t'(len - left - right),
        buffer: c.buffer
    };
    if (datagram) begin
      e.dec.buffer.dropped = 1;
      if (outcome == DEC_COMPLETE) begin
        e.dec.seq = s.rcv_nxt;
        e.dec.end_seq = s.rcv_nxt;
        e.dec.payload_len = '0;
      end
    end
    e.buf_valid = !c.buffer.dropped && !datagram;
    e.buffer = '{
        buffer: c.buffer.buffer,
        keep: (outcome == DEC_COMPLETE && len != 0) || outcome == DEC_EXCEPTION
    };
    e.stale = outcome == DEC_STALE;
    e.quar_drop = outcome == DEC_QUARANTINE;
    e.exc_drop = outcome == DEC_EXC_DROP;

    // islands
    act = flt_ooo_pkg::ACT_NONE;
    if (outcome == DEC_COMPLETE && len != 0 && !datagram) act = flt_ooo_pkg::ACT_ADVANCE;
    if (outcome == DEC_ISLAND && !refused) act = flt_ooo_pkg::ACT_INSERT;
    r_ooo = islands(int'(c.conn.id), c.conn, act, s.rcv_nxt, seq, len,
                    int'(c.hdr.payload_offset), int'(c.buffer.buffer.num));
    if (r_ooo.jump) begin
      n.rcv_nxt = r_ooo.rcv_nxt;
      n.last_ack = r_ooo.rcv_nxt;
      e.dec.rcv_nxt = r_ooo.rcv_nxt;
    end
    if (r_ooo.keep) e.buf_valid = 0;
    e.ooo_drop = r_ooo.ooo_drop || refused;
    e.drain_valid = r_ooo.drain_valid;
    e.drain = r_ooo.drain;

    // Every datagram hands its chain to placement as a drain job
    if (datagram) begin
      e.drain_valid = 1;
      e.drain = '{
          destination: JOB_RING,
          conn: c.conn,
          head: c.buffer.buffer.num,
          offset: c.hdr.payload_offset,
          seq: seq,
          length: frame_len_t'(len),
          chain: 1,
          end_seq: end_seq,
          datagram: 1
      };
    end

    // ACK request
    if (outcome inside {DEC_COMPLETE, DEC_ISLAND, DEC_OLD, DEC_UNACCEPT} ||
        (outcome == DEC_PAWS && c.hdr.tcp.ts_valid) || (outcome == DEC_CHALLENGE && allow)) begin
      e.ack_valid = 1;
      e.ack = '0;
      e.ack.conn = c.conn;
      e.ack.ack = outcome == DEC_COMPLETE ? n.rcv_nxt : s.rcv_nxt;
      e.ack.immediate = outcome != DEC_COMPLETE || immediate;
      e.ack.window = advertise(s.rcv_limit, e.ack.ack, s.rcv_wscale);
      e.ack.rcv_limit = n.rcv_limit;
      e.ack.wscale = s.rcv_wscale;
      e.ack.ts_valid = s.flags.ts_on;
      e.ack.ts_val = r.tick + s.ts_offset;
      e.ack.ts_ecr = n.ts_recent;
      e.ack.seq = s.snd_nxt;
      if (s.flags.sack_ok) begin
        e.ack.sack_count = r_ooo.sack_count;
        e.ack.sack = r_ooo.sack;
      end
    end
  endfunction

  // OTHER EVENTS
  function automatic void other(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                input request_t r, input bit dropped);
    conn_outcome_e outcome;
    ooo_result_t   r_ooo;
    seq_t          new_limit;
    if (r.other.kind == EV_SEND_TAIL) begin
      // The doorbell names no generation
      e.quar_drop = dropped;
      e.stale = !dropped && !s.flags.installed;
      if (!dropped && s.flags.installed) void'(send_rules(e, n, s, SEND_TAIL, '0, '0, 0, r.other.seq));
      return;
    end
    if (dropped) outcome = DEC_QUARANTINE;
    else if (!s.flags.installed || s.gen != r.other.conn.gen) outcome = DEC_STALE;
    else if (r.other.kind == EV_CREDIT) outcome = DEC_CREDIT;
    else outcome = DEC_ROLLBACK;
    if (outcome == DEC_ROLLBACK) begin
      n.rcv_nxt = r.other.seq;
      n.flags.ack_owed = 0;
      if (r.other.kind == EV_PLACE_FAIL) n.flags.paused = 1;
    end
    new_limit = r.other.seq + (32'd1 << s.rcv_ring_log2);
    r_ooo = islands(int'(r.other.conn.id), r.other.conn, flt_ooo_pkg::ACT_NONE, s.rcv_nxt,
                    r.other.seq, 0, 0, 0);
    if (outcome == DEC_CREDIT) begin
      n.rcv_limit = new_limit;
      if (opens_window(s, new_limit)) begin
        n.flags.ack_owed = 0;
        n.last_ack = s.rcv_nxt;
        e.ack_valid = 1;
        e.ack = '0;
        e.ack.conn = r.other.conn;
        e.ack.ack = s.rcv_nxt;
        e.ack.immediate = 1;
        e.ack.window = advertise(new_limit, s.rcv_nxt, s.rcv_wscale);
        e.ack.rcv_limit = new_limit;
        e.ack.wscale = s.rcv_wscale;
        e.ack.ts_valid = s.flags.ts_on;
        e.ack.ts_val = r.tick + s.ts_offset;
        e.ack.ts_ecr = s.ts_recent;
        e.ack.seq = s.snd_nxt;
        if (s.flags.sack_ok) begin
          e.ack.sack_count = r_ooo.sack_count;
          e.ack.sack = r_ooo.sack;
        end
      end
    end
    e.dec_valid = 1;
    e.dec = '0;
    e.dec.kind = r.other.kind;
    e.dec.conn = r.other.conn;
    e.dec.outcome = outcome;
    e.dec.seq = r.other.seq;
    e.dec.end_seq = r.other.seq;
    e.dec.rcv_nxt = dropped ? '0 : n.rcv_nxt;
    e.dec.snd_una = dropped ? '0 : n.snd_una;
    e.stale = outcome == DEC_STALE;
    e.quar_drop = outcome == DEC_QUARANTINE;
  endfunction

  // TRANSMIT EVENTS
  function automatic void grant(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                input request_t r, input bit dropped);
    tb_conn_send_model_pkg::send_result_t sr;
    bit taken;
    taken = !dropped && s.flags.installed;
    e.quar_drop = dropped;
    e.stale = !dropped && !s.flags.installed;
    e.grant_valid = 1;
    e.grant = '0;
    e.grant.conn = '{gen: s.gen, id: r.grant.conn};
    e.grant.kind = r.grant.kind;
    e.grant.ack = s.rcv_nxt;
    e.grant.window = advertise(s.rcv_limit, s.rcv_nxt, s.rcv_wscale);
    e.grant.ts_val = r.tick + s.ts_offset;
    e.grant.ts_ecr = s.ts_recent;
    if (taken && !s.flags.tx_paused) begin
      sr = send_rules(e, n, s, r.grant.kind == GRANT_RETX ? SEND_RETX : SEND_GRANT, '0, '0, 0, '0,
                      int'(r.grant.budget));
      e.grant.bytes = 17'(sr.bytes);
      e.grant.more = sr.more;
      e.grant.seq = sr.seq;
    end
  endfunction

  function automatic void timer(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                input request_t r, input bit dropped);
    bit taken;
    taken = !dropped && s.flags.installed && s.gen == r.timer.conn.gen;
    e.quar_drop = dropped;
    e.stale = !dropped && !taken;
    if (!taken) return;
    if (!s.flags.tx_paused && r.timer.expired[TimerRto]) void'(send_rules(e, n, s, SEND_RTO));
    else if (!s.flags.tx_paused && r.timer.expired[TimerPersist])
      void'(send_rules(e, n, s, SEND_PERSIST));
    if (r.timer.expired[TimerDack]) n.flags.dack_armed = 0;
    // A delayed ACK is owed while rcv_nxt is ahead of the last immediate ACK number
    e.dack_fire = r.timer.expired[TimerDack] && s.rcv_nxt != s.last_ack;
  endfunction

  // A segment handed to egress
  function automatic void sent(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                               input request_t r, input bit dropped);
    bit taken;
    taken = !dropped && s.flags.installed && s.gen == r.sent.conn.gen;
    e.quar_drop = dropped;
    e.stale = !dropped && !taken;
    if (!taken) return;
    void'(send_rules(e, n, s, SEND_SENT, '0, '0, 0, '0, 0, r.sent.seq_end, r.sent.seq));
  endfunction

  // A send-ring read error stops the connection at the first byte not sent
  function automatic void tx_error(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                   input request_t r, input bit dropped);
    bit taken;
    taken = !dropped && s.flags.installed && s.gen == r.tx_error.conn.gen;
    e.quar_drop = dropped;
    e.stale = !dropped && !taken;
    if (!taken) return;
    if (!seq_before(r.tx_error.seq, s.snd_una) && !seq_before(s.snd_nxt, r.tx_error.seq))
      n.snd_nxt = r.tx_error.seq;
    n.flags.tx_paused = 1;
  endfunction

  // COMMANDS
  function automatic void command(ref expect_t e, ref conn_state_t n, input conn_state_t s,
                                  input request_t r, input bit quar, input bit bad);
    conn_cmd_t   m;
    conn_block_t b;
    bit          ok;
    m = r.cmd;
    b = m.block;
    case (m.op)
      CMD_INSTALL: begin
        ok = !s.flags.installed && !quar && !bad;
        if (ok) begin
          n = '0;
          n.flags.installed = 1;
          n.flags.ts_on = b.ts_on;
          n.flags.sack_ok = b.sack_ok;
          n.gen = s.gen + 1;
          n.mss = b.mss;
          n.rcv_nxt = b.rcv_nxt;
          n.snd_una = b.snd_una;
          n.snd_nxt = b.snd_nxt;
          n.snd_max = b.snd_nxt;
          n.snd_wnd = b.snd_wnd;
          n.expected_word = {16'(b.rcv_nxt - 1), 16'(b.snd_wnd >> b.snd_wscale)};
          n.ts_recent = b.ts_recent;
          n.ts_offset = b.ts_offset;
          n.cwnd = saturate(b.cwnd);
          n.ssthresh = saturate(b.ssthresh);
          n.recover = b.snd_una - 1;
          n.last_ack = b.rcv_nxt;
          n.rcv_limit = b.rcv_credit + (32'd1 << b.rcv_ring_log2);
          n.send_tail = b.send_tail;
          n.snd_wscale = b.snd_wscale;
          n.rcv_wscale = b.rcv_wscale;
          n.rcv_ring_log2 = b.rcv_ring_log2;
        end
      end
      CMD_MODIFY: begin
        ok = s.flags.installed && !quar && !bad;
        if (ok && m.resume) n.flags.paused = 0;
        if (ok && m.tx_resume) n.flags.tx_paused = 0;
      end
      CMD_RETRIEVE: begin
        ok = s.flags.installed || quar || bad;
        if (ok) n.flags.installed = 0;
      end
      default: begin
        ok = s.flags.installed || quar || fault_of(int'(m.id)) == 2;
        if (ok) begin
          n = '0;
          n.gen = s.gen + 1;
        end
      end
    endcase
    if (ok && m.op inside {CMD_INSTALL, CMD_MODIFY}) restart(e, n);
    if (ok && m.op inside {CMD_RETRIEVE, CMD_ABORT}) begin
      void'(islands(int'(m.id), '{gen: s.gen, id: m.id}, flt_ooo_pkg::ACT_CLEAR, s.rcv_nxt, '0, 0,
                    0, 0));
    end
    // A retrieve writes back the end of the bytes sent, because the grants beyond it are cancelled
    s.snd_nxt = s.snd_max;
    e.rsp_valid = 1;
    e.rsp = '{
        op: m.op,
        id: m.id,
        status: ok ? CMD_OK : CMD_BAD_CONN,
        gen: n.gen,
        quarantined: (quar || bad) && !(m.op == CMD_ABORT && ok),
        state: m.op == CMD_RETRIEVE ? s : n
    };
  endfunction

  // ONE EVENT
  function automatic expect_t process(request_t r);
    expect_t     e;
    int          id;
    conn_state_t s;
    conn_state_t n;
    bit          quar;
    bit          bad;
    bit          is_abort;
    bit          writes;

    e = '{default: 0};
    case (r.source)
      SRC_COMMIT: id = int'(r.commit.conn.id);
      SRC_OTHER: id = int'(r.other.conn.id);
      SRC_GRANT: id = int'(r.grant.conn);
      SRC_TIMER: id = int'(r.timer.conn.id);
      SRC_ERROR: id = int'(r.tx_error.conn.id);
      SRC_SENT: id = int'(r.sent.conn.id);
      default: id = int'(r.cmd.id);
    endcase
    s = read_state(id);
    n = s;
    quar = is_quarantined(id);
    is_abort = r.source == SRC_CMD && r.cmd.op == CMD_ABORT;
    bad = !quar && fault_of(id) == 2 && !is_abort;
    writes = is_abort || (!quar && fault_of(id) != 2);
    e.corrected = !quar && has_single(id);
    e.error = bad;

    case (r.source)
      SRC_COMMIT: commit(e, n, s, r, quar || bad);
      SRC_OTHER: other(e, n, s, r, quar || bad);
      SRC_GRANT: grant(e, n, s, r, quar || bad);
      SRC_TIMER: timer(e, n, s, r, quar || bad);
      SRC_ERROR: tx_error(e, n, s, r, quar || bad);
      SRC_SENT: sent(e, n, s, r, quar || bad);
      default: command(e, n, s, r, quar, bad);
    endcase
    finish_send(e, n, id);

    if (bad) begin
      quarantined[id] = 1;
      if (credits > 0) begin
        credits--;
        e.exc_valid = 1;
        e.exc = '0;
        e.exc.reason = EXC_QUARANTINE;
        e.exc.conn = r.source == SRC_COMMIT ? r.commit.conn :
            r.source == SRC_OTHER ? r.other.conn : '{
            gen: '0,
            id: r.cmd.id
        };
        e.exc.port = r.source == SRC_COMMIT ? r.commit.hdr.port : '0;
      end
    end
    if (is_abort && e.rsp.status == CMD_OK) quarantined[id] = 0;
    if (writes) begin
      state[id] = n;
      flips.delete(id);
    end
    return e;
  endfunction

endpackage
