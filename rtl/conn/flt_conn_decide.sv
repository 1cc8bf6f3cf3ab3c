// Update stage of the connection pipeline: outcome, new state and outputs of one event.
module flt_conn_decide (
    // The tick field was used up in the check stage
    // verilator lint_off UNUSEDSIGNAL
    input  flt_conn_pkg::conn_event_t  event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  flt_pkg::conn_state_t       state_i,
    input  flt_conn_pkg::conn_checks_t checks_i,
    input  flt_pkg::conn_cmd_t         cmd_i,
    input  logic                       quarantined_i,      // bitmap bit already set
    input  logic                       new_error_i,        // double-bit error found by this event
    input  logic                       ram_error_i,        // double-bit error in the word read
    input  logic                       credit_i,
    input  logic                       holds_i,            // islands held before the event
    input  logic                       admitted_i,         // admission answer for an island insert
    input  logic                       ooo_enable_i,
    // SMSS and the window scale are never changed by the send rules
    // verilator lint_off UNUSEDSIGNAL
    input  flt_sched_pkg::send_state_t send_i,             // send fields after the event
    // verilator lint_on UNUSEDSIGNAL
    output flt_pkg::conn_state_t       state_o,
    output logic                       take_send_o,        // the send fields follow the event
    output flt_ooo_pkg::ooo_act_e      act_o,
    output logic                       take_credit_o,
    output logic                       release_o,          // clear the quarantine bit
    output logic                       decision_valid_o,
    output flt_pkg::conn_decision_t    decision_o,
    output logic                       buf_valid_o,
    output flt_pkg::conn_buf_t         buf_o,
    output logic                       ack_valid_o,
    output flt_pkg::ack_req_t          ack_o,
    output logic                       exception_valid_o,
    output flt_pkg::conn_exception_t   exception_o,
    output logic                       cmd_rsp_valid_o,
    output flt_pkg::conn_cmd_rsp_t     cmd_rsp_o,
    output logic                       stale_o,
    output logic                       quar_drop_o,
    output logic                       exc_drop_o,
    output logic                       refused_o,          // island insert refused, OOO_DROP
    input  logic                       challenge_allow_i,  // the limit lets a challenge ACK out
    output logic                       challenge_o,
    output logic                       challenge_drop_o,
    output logic                       datagram_valid_o,   // chain job of a reassembled datagram
    output flt_pkg::place_job_t        datagram_o
);

  import flt_pkg::*;

  localparam logic [15:0] WindowMax = 16'hffff;

  logic                 is_commit;
  logic                 is_cmd;
  logic                 is_send;  // grant, timer, read error or doorbell
  logic                 is_datagram;
  logic                 datagram_flagged;
  logic                 datagram_fits;
  logic                 checks_gen;
  logic                 dropped;
  logic                 stale;
  logic                 has_payload;
  logic                 flag_ack;
  logic                 flag_rst;
  logic                 flag_syn;
  logic                 flag_fin;
  logic                 flag_urg;
  logic                 flag_psh;
  logic                 acceptable;
  logic                 in_order;
  logic                 right_trim;
  logic                 rst_in_window;
  logic                 ack_in_range;
  logic                 fin_data;
  logic                 window_taken;
  logic                 full_sized;
  logic                 trimmed;
  frame_len_t           trim;
  frame_len_t           trimmed_len;
  seq_t                 trimmed_end;
  logic                 provisional;
  logic                 posted;  // an exception post with a credit
  logic                 window_update;
  logic                 room_short;
  logic                 paws_fail;
  logic                 immediate;
  logic                 send_ack;
  logic          [31:0] room;
  logic          [31:0] room_scaled;
  seq_t                 ack_number;
  exc_reason_e          reason;
  conn_outcome_e        outcome;
  conn_state_t          installed_state;

  // EVENT CLASS
  assign is_commit = event_i.kind == EV_COMMIT;
  assign is_cmd = event_i.kind == EV_COMMAND;
  assign is_send = event_i.kind inside {EV_TX_GRANT, EV_TIMER, EV_SEND_TAIL};
  assign dropped = quarantined_i || new_error_i;

  // Grant requests and doorbells name the connection without its generation
  assign checks_gen = !(event_i.kind inside {EV_TX_GRANT, EV_SEND_TAIL});
  assign stale = !state_i.flags.installed || (checks_gen && state_i.gen != event_i.conn.gen);
  assign has_payload = event_i.payload_len != '0;

  assign flag_ack = event_i.word4[16+TcpAck];
  assign flag_fin = event_i.word4[16+TcpFin];
  assign flag_syn = event_i.word4[16+TcpSyn];
  assign flag_rst = event_i.word4[16+TcpRst];
  assign flag_psh = event_i.word4[16+TcpPsh];
  assign flag_urg = event_i.word4[16+TcpUrg];

  // REASSEMBLED DATAGRAMS
  // A datagram is taken only as the next bytes of the stream, whole, with no island to drain behind
  // it, because its chain can neither be trimmed, kept as an island nor posted. Anything else is
  // rejected and the peer sends it again.
  assign is_datagram = is_commit && event_i.datagram;
  assign datagram_flagged = flag_rst || flag_syn || flag_fin || flag_urg || !flag_ack;
  assign datagram_fits = checks_i.seq_match && has_payload && !checks_i.room_new[31] && !holds_i;

  assign paws_fail = state_i.flags.ts_on && !flag_rst && (!event_i.ts_valid || !checks_i.paws_ok);

  // ACCEPTABILITY
  // RFC 9293 section 3.10.7.4 with SEG.LEN the payload length. The zero-window cases fall out of
  // wnd_zero, and a negative room counts as zero.
  always_comb begin
    if (!has_payload) begin
      acceptable = checks_i.wnd_zero ? checks_i.seq_match :
          !checks_i.seq_behind && checks_i.seq_below_limit;
    end else begin
      acceptable = !checks_i.wnd_zero && ((!checks_i.seq_behind && checks_i.seq_below_limit) ||
          (!checks_i.end_old && !checks_i.room_new[31]));
    end
  end

  // In-order payload reaches rcv_nxt. Only a segment that starts there can pass the right edge
  // and still be acceptable.
  assign in_order = has_payload && !checks_i.seq_ahead && !checks_i.end_old;
  assign right_trim = in_order && checks_i.seq_match && checks_i.room_new[31];
  assign rst_in_window = !checks_i.wnd_zero && checks_i.seq_ahead && checks_i.seq_below_limit;

  // RFC 5961 section 5.2. After a timeout snd_nxt is behind the bytes sent, which recover and
  // snd_max still cover.
  assign ack_in_range = (checks_i.ack_within || checks_i.ack_within_recover ||
      checks_i.ack_within_max) && checks_i.ack_floor_ok;

  assign fin_data = flag_fin && in_order && !right_trim;

  // RESERVE BUFFERS
  // A frame taken from the pool reserve keeps its buffer only as in-order data. Anything else that
  // would hold it is dropped, so that the reserve is left for the segment that fills the hole.
  assign provisional = event_i.buffer.provisional;
  assign posted = credit_i && !provisional;
  assign refused_o = outcome == DEC_ISLAND && (provisional || !admitted_i || checks_i.room_new[31]);

  // CREDIT
  assign room_short = checks_i.room_now[31] || checks_i.room_now < checks_i.credit_step;
  assign window_update = (!checks_i.credit_growth[31] &&
      checks_i.credit_growth >= checks_i.credit_step) || (room_short &&
      !checks_i.credit_room[31] && checks_i.credit_room >= checks_i.credit_step);

  // OUTCOME
  always_comb begin
    reason = EXC_UNCLASSIFIED;
    if (is_commit) begin
      if (dropped) outcome = DEC_QUARANTINE;
      else if (stale) outcome = DEC_STALE;
      else if (!event_i.verdict_ok || event_i.buffer.dropped) outcome = DEC_REJECT;
      else if (state_i.flags.fin_seen || state_i.flags.rst_seen || state_i.flags.paused) begin
        outcome = DEC_STOPPED;
      end else if (paws_fail) outcome = DEC_PAWS;
      else if (is_datagram && datagram_flagged) outcome = DEC_REJECT;
      else if (flag_rst) begin
        // RFC 5961 section 3
        reason = EXC_RST;
        if (checks_i.seq_match) outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
        else if (rst_in_window) outcome = DEC_CHALLENGE;
        else outcome = DEC_DROP;
      end else if (flag_syn) outcome = DEC_CHALLENGE;
      else if (!flag_ack) outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
      else if (!acceptable) outcome = checks_i.end_old ? DEC_OLD : DEC_UNACCEPT;
      else if (!ack_in_range) outcome = DEC_CHALLENGE;
      else if (is_datagram) outcome = datagram_fits ? DEC_COMPLETE : DEC_REJECT;
      else if (flag_urg) begin
        reason  = EXC_URG;
        outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
      end else if (flag_fin) begin
        reason = EXC_FIN;
        if (!has_payload && checks_i.seq_match) outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
        else if (fin_data) outcome = posted ? DEC_COMPLETE : DEC_EXC_DROP;
        else begin
          reason  = EXC_UNCLASSIFIED;
          outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
        end
      end else if (in_order) outcome = holds_i && right_trim ? DEC_UNACCEPT : DEC_COMPLETE;
      else if (!has_payload) outcome = DEC_ACK;
      else if (ooo_enable_i) outcome = DEC_ISLAND;
      else outcome = posted ? DEC_EXCEPTION : DEC_EXC_DROP;
    end else begin
      if (dropped) outcome = DEC_QUARANTINE;
      else if (stale) outcome = DEC_STALE;
      else if (event_i.kind == EV_PLACE_FAIL || event_i.kind == EV_READ_FAIL)
        outcome = DEC_ROLLBACK;
      else if (event_i.kind == EV_CREDIT) outcome = DEC_CREDIT;
      else outcome = DEC_REJECT;
    end
  end

  assign challenge_o = is_commit && outcome == DEC_CHALLENGE && challenge_allow_i;
  assign challenge_drop_o = is_commit && outcome == DEC_CHALLENGE && !challenge_allow_i;

  // TRIM
  // Bytes below rcv_nxt were placed already and bytes past rcv_limit have no room, so the decision
  // names only the rest.
  assign trimmed = outcome == DEC_COMPLETE && checks_i.seq_behind;
  assign trim = trimmed ? checks_i.trim : '0;
  always_comb begin
    trimmed_len = event_i.payload_len;
    trimmed_end = checks_i.end_seq;
    full_sized  = checks_i.full_plain;
    if (checks_i.seq_behind) begin
      trimmed_len = checks_i.len_left;
      full_sized  = checks_i.full_left;
    end else if (right_trim) begin
      trimmed_len = checks_i.len_right;
      trimmed_end = state_i.rcv_limit;
      full_sized  = checks_i.full_right;
    end
  end

  // WINDOW
  // The send rules take the window with any ACK at or above snd_una, and the check stage has already
  // handed them the current field for a segment older than SND.WL1.
  assign window_taken = take_send_o && event_i.kind == EV_COMMIT && flag_ack &&
      (checks_i.ack_zero || checks_i.ack_ahead) && checks_i.wl1_ok;

  // ACK REQUEST
  // A full-sized segment acknowledges itself only when another one is owed. In-order data that
  // meets islands fills part of a gap and is acknowledged at once (RFC 5681 section 4.2).
  assign immediate = flag_psh || (full_sized && state_i.flags.ack_owed) || holds_i || right_trim ||
      outcome != DEC_COMPLETE;
  assign send_ack = (is_commit && (outcome inside {DEC_COMPLETE, DEC_ISLAND, DEC_OLD, DEC_UNACCEPT} ||
      (outcome == DEC_PAWS && event_i.ts_valid) || challenge_o)) ||
      (outcome == DEC_CREDIT && window_update);

  always_comb begin
    ack_number = state_i.rcv_nxt;
    room = checks_i.room_now;
    if (outcome == DEC_COMPLETE) begin
      ack_number = trimmed_end;
      room = right_trim ? '0 : checks_i.room_new;
    end else if (outcome == DEC_CREDIT) begin
      room = checks_i.credit_room;
    end
  end
  assign room_scaled = room >> state_i.rcv_wscale;

  // INSTALLED STATE
  function automatic logic [CwndBits-1:0] saturate(logic [31:0] value);
    return value[31:CwndBits] != '0 ? '1 : value[CwndBits-1:0];
  endfunction

  always_comb begin
    installed_state = '0;
    installed_state.flags.installed = 1'b1;
    installed_state.flags.ts_on = cmd_i.block.ts_on;
    installed_state.flags.sack_ok = cmd_i.block.sack_ok;
    installed_state.gen = state_i.gen + 1'b1;
    installed_state.mss = cmd_i.block.mss;
    installed_state.rcv_nxt = cmd_i.block.rcv_nxt;
    installed_state.snd_una = cmd_i.block.snd_una;
    installed_state.snd_nxt = cmd_i.block.snd_nxt;
    installed_state.snd_max = cmd_i.block.snd_nxt;
    installed_state.snd_wnd = cmd_i.block.snd_wnd;
    installed_state.expected_word = {
      16'(cmd_i.block.rcv_nxt - 32'd1), 16'(cmd_i.block.snd_wnd >> cmd_i.block.snd_wscale)
    };
    installed_state.ts_recent = cmd_i.block.ts_recent;
    installed_state.ts_offset = cmd_i.block.ts_offset;
    installed_state.cwnd = saturate(cmd_i.block.cwnd);
    installed_state.ssthresh = saturate(cmd_i.block.ssthresh);
    installed_state.recover = cmd_i.block.snd_una - 32'd1;  // ISS, RFC 6582 section 3.2 step 1
    installed_state.last_ack = cmd_i.block.rcv_nxt;
    installed_state.rcv_limit = cmd_i.block.rcv_credit + (32'd1 << cmd_i.block.rcv_ring_log2);
    installed_state.send_tail = cmd_i.block.send_tail;
    installed_state.snd_wscale = cmd_i.block.snd_wscale;
    installed_state.rcv_wscale = cmd_i.block.rcv_wscale;
    installed_state.rcv_ring_log2 = cmd_i.block.rcv_ring_log2;
  end

  // NEW STATE
  always_comb begin
    state_o = state_i;
    cmd_rsp_o = '0;
    cmd_rsp_o.op = cmd_i.op;
    cmd_rsp_o.id = cmd_i.id;
    cmd_rsp_o.status = CMD_OK;
    release_o = 1'b0;

    unique case (outcome)
      DEC_COMPLETE: begin
        state_o.rcv_nxt = trimmed_end;
        if (state_i.flags.ts_on && checks_i.seq_acked) state_o.ts_recent = event_i.ts_val;
        if (immediate) begin
          state_o.flags.ack_owed = 1'b0;
          state_o.last_ack = trimmed_end;
        end else if (full_sized) begin
          state_o.flags.ack_owed = 1'b1;
        end
        if (fin_data) state_o.flags.fin_seen = 1'b1;
      end
      DEC_ACK: begin
        if (state_i.flags.ts_on && checks_i.seq_acked) state_o.ts_recent = event_i.ts_val;
      end
      DEC_PAWS: begin
        if (event_i.ts_valid) begin
          state_o.flags.ack_owed = 1'b0;
          state_o.last_ack = state_i.rcv_nxt;
        end
      end
      DEC_ISLAND: begin
        if (state_i.flags.ts_on && checks_i.seq_acked) state_o.ts_recent = event_i.ts_val;
        state_o.flags.ack_owed = 1'b0;
        state_o.last_ack = state_i.rcv_nxt;
      end
      DEC_OLD, DEC_UNACCEPT: begin
        state_o.flags.ack_owed = 1'b0;
        state_o.last_ack = state_i.rcv_nxt;
      end
      DEC_CHALLENGE: begin
        if (challenge_allow_i) begin
          state_o.flags.ack_owed = 1'b0;
          state_o.last_ack = state_i.rcv_nxt;
        end
      end
      DEC_EXCEPTION: begin
        if (reason == EXC_RST) state_o.flags.rst_seen = 1'b1;
        if (reason == EXC_FIN) state_o.flags.fin_seen = 1'b1;
      end
      DEC_ROLLBACK: begin
        state_o.rcv_nxt = event_i.seq;
        state_o.flags.ack_owed = 1'b0;
        if (event_i.kind == EV_PLACE_FAIL) state_o.flags.paused = 1'b1;
      end
      DEC_CREDIT: begin
        state_o.rcv_limit = checks_i.new_limit;
        if (window_update) begin
          state_o.flags.ack_owed = 1'b0;
          state_o.last_ack = state_i.rcv_nxt;
        end
      end
      default: ;
    endcase

    if (window_taken) begin
      state_o.expected_word[31:16] = event_i.seq[15:0];
      if (checks_i.wnd_larger) state_o.expected_word[15:0] = event_i.word4[15:0];
    end

    if (take_send_o) begin
      state_o.snd_una           = send_i.snd_una;
      state_o.snd_nxt           = send_i.snd_nxt;
      state_o.snd_max           = send_i.snd_max;
      state_o.snd_wnd           = send_i.snd_wnd;
      state_o.send_tail         = send_i.send_tail;
      state_o.recover           = send_i.recover;
      state_o.cwnd              = send_i.cwnd;
      state_o.ssthresh          = send_i.ssthresh;
      state_o.bytes_acked       = send_i.bytes_acked;
      state_o.dupacks           = send_i.dupacks;
      state_o.flags.in_recovery = send_i.in_recovery;
    end

    // Commands ignore the generation and act on a quarantined connection only to retrieve or abort it
    if (is_cmd) begin
      unique case (cmd_i.op)
        CMD_INSTALL: begin
          if (state_i.flags.installed || dropped) cmd_rsp_o.status = CMD_BAD_CONN;
          else state_o = installed_state;
        end
        CMD_MODIFY: begin
          if (!state_i.flags.installed || dropped) cmd_rsp_o.status = CMD_BAD_CONN;
          else begin
            if (cmd_i.resume) state_o.flags.paused = 1'b0;
            if (cmd_i.tx_resume) state_o.flags.tx_paused = 1'b0;
          end
        end
        CMD_RETRIEVE: begin
          if (!state_i.flags.installed && !dropped) cmd_rsp_o.status = CMD_BAD_CONN;
          else state_o.flags.installed = 1'b0;
        end
        CMD_ABORT: begin
          if (!state_i.flags.installed && !quarantined_i && !ram_error_i) begin
            cmd_rsp_o.status = CMD_BAD_CONN;
          end else begin
            state_o     = '0;
            state_o.gen = state_i.gen + 1'b1;
            release_o   = 1'b1;
          end
        end
        default: cmd_rsp_o.status = CMD_BAD_CONN;
      endcase
    end

    cmd_rsp_o.quarantined = dropped && !release_o;
    cmd_rsp_o.gen = state_o.gen;
    cmd_rsp_o.state = cmd_i.op == CMD_RETRIEVE ? state_i : state_o;

    // Grants not yet sent are cancelled by the retrieve, so the block gets the end of the bytes sent
    if (cmd_i.op == CMD_RETRIEVE) cmd_rsp_o.state.snd_nxt = state_i.snd_max;
  end

  // OUTPUTS
  assign take_send_o = !dropped && !stale && (is_commit ?
      outcome inside {DEC_COMPLETE, DEC_ACK, DEC_ISLAND} : is_send);
  assign decision_valid_o = !is_cmd && !is_send;
  always_comb begin
    decision_o = '0;
    decision_o.kind = event_i.kind;
    decision_o.conn = event_i.conn;
    decision_o.outcome = outcome;
    decision_o.seq = trimmed ? state_i.rcv_nxt : event_i.seq;
    decision_o.end_seq        = !is_commit ? event_i.seq :
        outcome == DEC_COMPLETE ? trimmed_end : checks_i.end_seq;
    decision_o.rcv_nxt = dropped ? '0 : state_o.rcv_nxt;
    decision_o.snd_una = dropped ? '0 : state_o.snd_una;
    decision_o.payload_offset = frame_len_t'(event_i.payload_offset) + trim;
    decision_o.payload_len = outcome == DEC_COMPLETE ? trimmed_len : event_i.payload_len;
    decision_o.buffer = is_commit ? event_i.buffer : '0;

    // The chain travels as a drain job, so the decision itself names no bytes and no buffer
    if (is_datagram) begin
      decision_o.buffer.dropped = 1'b1;
      if (outcome == DEC_COMPLETE) begin
        decision_o.seq         = state_i.rcv_nxt;
        decision_o.end_seq     = state_i.rcv_nxt;
        decision_o.payload_len = '0;
      end
    end
  end

  assign buf_valid_o = is_commit && !event_i.buffer.dropped && !event_i.datagram;
  assign buf_o = '{
          buffer: event_i.buffer.buffer,
          keep: (outcome == DEC_COMPLETE && has_payload) || outcome == DEC_EXCEPTION
      };

  assign ack_valid_o = send_ack;
  always_comb begin
    ack_o           = '0;
    ack_o.conn      = event_i.conn;
    ack_o.ack       = ack_number;
    ack_o.immediate = immediate;
    ack_o.window    = room[31] ? '0 : (room_scaled[31:16] != '0 ? WindowMax : room_scaled[15:0]);
    ack_o.rcv_limit = state_o.rcv_limit;
    ack_o.wscale    = state_i.rcv_wscale;
    ack_o.ts_valid  = state_i.flags.ts_on;
    ack_o.ts_val    = checks_i.ts_val;
    ack_o.ts_ecr    = state_o.ts_recent;
    ack_o.seq       = state_i.snd_nxt;
  end

  // OUT-OF-ORDER STORE ACTION
  always_comb begin
    act_o = flt_ooo_pkg::ACT_NONE;
    if (outcome == DEC_COMPLETE && has_payload && !is_datagram) act_o = flt_ooo_pkg::ACT_ADVANCE;
    if (outcome == DEC_ISLAND && !refused_o) act_o = flt_ooo_pkg::ACT_INSERT;
    if (is_cmd && cmd_rsp_o.status == CMD_OK && cmd_i.op inside {CMD_RETRIEVE, CMD_ABORT}) begin
      act_o = flt_ooo_pkg::ACT_CLEAR;
    end
  end

  // A FIN with in-order data is completed and posted without its frame, so the buffer stays with
  // placement alone.
  assign take_credit_o = outcome == DEC_EXCEPTION || (outcome == DEC_COMPLETE && fin_data) ||
      (new_error_i && credit_i);
  assign exception_valid_o = take_credit_o;
  always_comb begin
    logic frame;
    frame                  = !new_error_i && outcome == DEC_EXCEPTION;
    exception_o            = '0;
    exception_o.reason     = new_error_i ? EXC_QUARANTINE : reason;
    exception_o.conn       = event_i.conn;
    exception_o.port       = event_i.port;
    exception_o.has_frame  = frame;
    exception_o.buffer     = frame ? event_i.buffer.buffer : '0;
    exception_o.frame_len  = frame ? event_i.frame_len : '0;
    exception_o.ip_csum_ok = frame && event_i.ip_csum_ok;
    exception_o.l4_csum_ok = frame && event_i.l4_csum_ok;
    exception_o.len_ok     = frame && event_i.len_ok;
    exception_o.state      = state_i;
  end

  // DATAGRAM CHAIN
  // Every datagram hands its chain to placement, which places it after DEC_COMPLETE and frees it
  // after any other outcome.
  assign datagram_valid_o = is_datagram;
  always_comb begin
    datagram_o             = '0;
    datagram_o.destination = JOB_RING;
    datagram_o.conn        = event_i.conn;
    datagram_o.head        = event_i.buffer.buffer.num;
    datagram_o.offset      = event_i.payload_offset;
    datagram_o.seq         = event_i.seq;
    datagram_o.length      = event_i.payload_len;
    datagram_o.chain       = 1'b1;
    datagram_o.end_seq     = checks_i.end_seq;
    datagram_o.datagram    = 1'b1;
  end

  assign cmd_rsp_valid_o = is_cmd;
  assign stale_o         = !is_cmd && outcome == DEC_STALE;
  assign quar_drop_o     = !is_cmd && outcome == DEC_QUARANTINE;
  assign exc_drop_o      = outcome == DEC_EXC_DROP;

endmodule
