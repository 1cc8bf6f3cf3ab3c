package tb_conn_send_model_pkg;

  import flt_pkg::*;
  import flt_rtx_pkg::*;
  import flt_sched_pkg::*;

  localparam longint CwndMax = 64'hFF_FFFF;

  typedef struct {
    send_op_e    op;
    bit [31:0]   ack;
    bit [15:0]   window;
    bit          plain;
    bit [31:0]   tail;
    bit [31:0]   sent_start; // first sequence number of a segment sent
    bit [31:0]   sent_end;   // sequence after a segment sent
    int unsigned budget;
    bit          probe_new;  // flag from the state: the last probe sent a new byte
  } send_event_t;

  typedef struct {
    send_state_t state;
    int unsigned bytes;
    bit [31:0]   seq;
    bit          more;
    bit          wake_new;
    bit          wake_retx;
    bit          dupack;
    bit          fast_retx;
    bit          timeout;
    rtx_req_t    rtx;
    bit          rtx_valid;
    bit          probe_new;
  } send_result_t;

  // Sequence difference a - b as a signed number, RFC 9293 style
  function automatic longint diff(bit [31:0] a, bit [31:0] b);
    bit [31:0] d;
    d = a - b;
    return longint'(int'(d));
  endfunction

  function automatic longint min2(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint max2(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic bit [23:0] clip(longint value);
    return value > CwndMax ? 24'hFF_FFFF : 24'(value);
  endfunction

  function automatic int bit_length(longint value);
    int length = 0;
    while (value != 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  function automatic send_result_t apply(send_state_t s, send_event_t e);
    send_result_t r;
    longint       mss;
    longint       flight;
    longint       cut;
    bit [31:0]    wnd;
    r          = '{default: '0};
    r.state    = s;
    r.seq      = s.snd_nxt;
    r.probe_new = e.probe_new;
    mss        = longint'(s.mss);
    flight     = diff(s.snd_nxt, s.snd_una);
    wnd        = 32'(e.window) << s.snd_wscale;
    // RFC 5681 equation 4
    cut        = max2(flight / 2, 2 * mss);

    case (e.op)
      SEND_ACK: begin
        longint acked;
        bit     persist_before;
        bit     persist_after;
        bit     full;
        acked = diff(e.ack, s.snd_una);
        if (acked >= 0) begin
          r.state.snd_wnd = wnd;
          full = 1'b0;
          if (acked > 0) begin
            r.state.snd_una = e.ack;
            if (diff(e.ack, s.snd_nxt) > 0) r.state.snd_nxt = e.ack;
            if (diff(e.ack, s.snd_max) > 0) r.state.snd_max = e.ack;
            r.rtx.ack_valid = 1'b1;
            r.rtx.ack = e.ack;
            r.wake_new = s.send_tail != r.state.snd_nxt;
            r.state.dupacks = 0;
            r.state.bytes_acked = 0;
            if (s.in_recovery) begin
              if (diff(e.ack, s.recover) >= 0) begin
                // RFC 6582 step 6, option 1, with FlightSize after the ACK
                longint after;
                full = 1'b1;
                after = max2(diff(s.snd_nxt, e.ack), 0);
                r.state.in_recovery = 1'b0;
                r.state.cwnd = 24'(min2(longint'(s.ssthresh), max2(after, mss) + mss));
              end else begin
                // RFC 6582 step 5
                longint deflated;
                deflated = max2(longint'(s.cwnd) - acked, 0);
                if (acked >= mss) deflated += mss;
                r.state.cwnd = clip(deflated);
                r.wake_retx = 1'b1;
              end
            end else if (s.cwnd < s.ssthresh) begin
              r.state.cwnd = clip(longint'(s.cwnd) + min2(acked, mss));
            end else begin
              // Congestion avoidance by byte counting, RFC 5681 section 3.1: one SMSS each time the
              // bytes acknowledged reach cwnd, at most one per ACK, and the excess is kept
              longint counted;
              counted = longint'(s.bytes_acked) + acked;
              if (counted >= longint'(s.cwnd)) begin
                r.state.cwnd = clip(longint'(s.cwnd) + mss);
                r.state.bytes_acked = clip(counted - longint'(s.cwnd));
              end else begin
                r.state.bytes_acked = 24'(counted);
              end
            end
            if (!s.in_recovery && diff(e.ack, s.recover) > 0) r.state.recover = s.snd_una;
          end else begin
            bit duplicate;
            duplicate = e.plain && wnd == s.snd_wnd && e.window != 0 && flight != 0;
            r.dupack = duplicate;
            // A duplicate ACK may open room for new data (RFC 5681 section 3.2 step 4, RFC 3042)
            r.wake_new = (wnd != s.snd_wnd || duplicate) && s.send_tail != s.snd_nxt;
            if (duplicate && s.in_recovery) begin
              r.state.cwnd = clip(longint'(s.cwnd) + mss);
            end else if (duplicate) begin
              r.state.dupacks = s.dupacks == 3 ? 2'd3 : s.dupacks + 2'd1;
              if (s.dupacks == 2 && diff(s.snd_una, s.recover) > 0) begin
                r.state.in_recovery = 1'b1;
                // RFC 6582 section 3.2 step 2: the highest sequence number transmitted
                r.state.recover = s.snd_max;
                r.state.ssthresh = clip(cut);
                r.state.cwnd = clip(cut + 3 * mss);
                r.state.bytes_acked = 0;
                r.wake_retx = 1'b1;
                r.fast_retx = 1'b1;
              end
            end else if (!s.in_recovery) begin
              r.state.dupacks = 0;
            end
          end

          persist_before = s.snd_wnd == 0 && s.send_tail != s.snd_una;
          persist_after = e.window == 0 && s.send_tail != r.state.snd_una;

          // The peer drops a probe byte beyond its zero window, so it must be sent again
          if (!persist_after) r.probe_new = 1'b0;
          if (e.probe_new && persist_before && !persist_after && diff(e.ack, s.snd_nxt) < 0) begin
            r.state.snd_nxt = e.ack;
            r.state.snd_max = e.ack;
            r.wake_new = 1'b1;
          end

          if (persist_after && !persist_before) begin
            r.rtx.timer_op[TimerPersist] = TOP_ARM;
            r.rtx.timer_op[TimerRto] = TOP_CANCEL;
          end else if (persist_before && !persist_after) begin
            r.rtx.timer_op[TimerPersist] = TOP_CANCEL;
            // The RTO runs only for bytes already sent (RFC 6298 rules 5.1 and 5.2)
            r.rtx.timer_op[TimerRto] = diff(r.state.snd_max, r.state.snd_una) > 0 ? TOP_ARM : TOP_CANCEL;
          end else if (!persist_after && acked > 0) begin
            if (diff(e.ack, s.snd_max) >= 0) r.rtx.timer_op[TimerRto] = TOP_CANCEL;
            else if (!s.in_recovery || full || s.dupacks == 3) r.rtx.timer_op[TimerRto] = TOP_ARM;
          end
        end
      end

      SEND_GRANT: begin
        longint room_tail;
        longint room_wnd;
        longint room_cwnd;
        longint grant;
        room_tail = max2(diff(s.send_tail, s.snd_nxt), 0);
        room_wnd  = max2(diff(s.snd_una + s.snd_wnd, s.snd_nxt), 0);
        // Limited transmit, one SMSS per duplicate ACK outside recovery (RFC 3042)
        room_cwnd = max2(diff(s.snd_una + 32'(s.cwnd) + (s.in_recovery ? 0 : 32'(s.dupacks) * 32'(s.mss)),
                              s.snd_nxt), 0);
        grant = min2(min2(longint'(e.budget), room_tail), min2(room_wnd, room_cwnd));
        r.more = e.budget < room_tail && e.budget < room_wnd && e.budget < room_cwnd;
        // Silly window avoidance: whole segments unless the grant reaches send_tail, the largest
        // power-of-two count up to 64, and less than a segment only with nothing in flight
        if (grant != room_tail && mss != 0) begin
          if (grant >= mss) begin
            longint whole;
            whole = mss;
            while (2 * whole <= grant && whole < 64 * mss) whole = 2 * whole;
            if (grant - whole >= mss) r.more = 1'b1;
            grant = whole;
          end else if (r.more || flight != 0) begin
            grant = 0;
          end
        end
        r.bytes = int'(grant);
        r.state.snd_nxt = s.snd_nxt + 32'(grant);
        if (grant > 0) begin
          bit resend;
          resend = diff(s.snd_nxt, s.recover) < 0;
          r.rtx.time_valid = !resend;
          r.rtx.time_end = r.state.snd_nxt;
          r.rtx.retransmit = resend;
        end
      end

      SEND_RETX: begin
        r.seq = s.snd_una;
        if (s.snd_wnd == 0 && s.send_tail != s.snd_una) begin
          r.bytes = 1;
          if (flight == 0) begin
            r.seq = s.snd_nxt;
            r.state.snd_nxt = s.snd_nxt + 1;
            r.probe_new = 1'b1;
          end else begin
            r.rtx.retransmit = 1'b1;
          end
        end else if (s.in_recovery && s.snd_wnd != 0 && flight != 0) begin
          r.bytes = int'(min2(flight, mss));
          r.rtx.retransmit = 1'b1;
        end
      end

      SEND_TAIL: begin
        if (diff(e.tail, s.send_tail) > 0) begin
          r.state.send_tail = e.tail;
          r.wake_new = s.snd_wnd != 0 && e.tail != s.snd_nxt;
          if (s.snd_wnd == 0 && s.send_tail == s.snd_una && e.tail != s.snd_una) begin
            r.rtx.timer_op[TimerPersist] = TOP_ARM;
            r.rtx.timer_op[TimerRto] = TOP_CANCEL;
          end
        end
      end

      SEND_RTO: begin
        seq_t highest;
        if (flight != 0 && s.snd_wnd != 0) begin
          // A second timeout on a segment the go-back already resent keeps ssthresh (RFC 5681 section 3.1)
          if (s.in_recovery || diff(s.snd_una, s.recover) >= 0) r.state.ssthresh = clip(cut);
          r.probe_new = 1'b0;
          r.state.cwnd = 24'(s.mss);
          r.state.bytes_acked = 0;
          r.state.snd_nxt = s.snd_una;
          r.state.in_recovery = 1'b0;
          r.state.dupacks = 0;
          // RFC 6582 section 4: recover is the highest sequence number transmitted, here including the
          // grants made before the timeout, which still leave after it
          highest = diff(s.snd_nxt, s.snd_max) > 0 ? s.snd_nxt : s.snd_max;
          if (diff(highest, s.recover) >= 0) r.state.recover = highest;
          // The timer stays stopped until the resend of snd_una leaves
          r.rtx.backoff = 1'b1;
          r.rtx.retransmit = 1'b1;
          r.wake_new = 1'b1;
          r.timeout = 1'b1;
        end
      end

      SEND_SENT: begin
        // RFC 6298 rule 5.1: start the timer unless sent data already waits for an ACK, and leave a
        // zero window to the persist timer
        if (diff(e.sent_end, s.snd_max) > 0) r.state.snd_max = e.sent_end;
        // and the segment that covers snd_una starts a stopped timer, which after a timeout is the go-back
        if (diff(e.sent_end, s.snd_una) > 0 && !(s.snd_wnd == 0 && s.send_tail != s.snd_una)) begin
          if (diff(s.snd_max, s.snd_una) <= 0) r.rtx.timer_op[TimerRto] = TOP_ARM;
          else if (diff(e.sent_start, s.snd_una) <= 0) r.rtx.timer_op[TimerRto] = TOP_START;
        end
      end

      SEND_PERSIST: begin
        if (s.snd_wnd == 0 && s.send_tail != s.snd_una) begin
          r.rtx.timer_op[TimerPersist] = TOP_ARM;
          r.rtx.persist_backoff = 1'b1;
          r.wake_retx = 1'b1;
        end
      end

      default: ;
    endcase

    r.rtx_valid = r.rtx.ack_valid || r.rtx.time_valid || r.rtx.retransmit || r.rtx.backoff ||
        r.rtx.timer_op[TimerRto] != TOP_KEEP || r.rtx.timer_op[TimerPersist] != TOP_KEEP;
    return r;
  endfunction

endpackage
