// Send-side update of the connection pipeline, from the check stage to the update stage.
module flt_conn_send (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // CHECK STAGE
    input  flt_sched_pkg::send_op_e           op_i,
    input  flt_pkg::seq_t                     ack_i,
    input  logic                       [15:0] window_i,       // as on the wire, not yet scaled
    input  logic                              plain_i,        // no payload, SYN or FIN
    input  flt_pkg::seq_t                     tail_i,         // doorbell value
    input  flt_pkg::seq_t                     sent_start_i,   // first byte of a segment sent
    input  flt_pkg::seq_t                     sent_end_i,     // end of a segment sent
    input  logic                       [16:0] budget_i,       // grant request, 1 to 65,536
    input  flt_sched_pkg::send_state_t        state_i,        // merged state
    input  logic                              probe_new_i,    // the last probe sent a new byte
    // UPDATE STAGE
    output flt_sched_pkg::send_state_t        state_o,
    output logic                              probe_new_o,
    output logic                       [16:0] grant_bytes_o,
    output flt_pkg::seq_t                     grant_seq_o,
    output logic                              grant_more_o,
    output logic                              wake_new_o,
    output logic                              wake_retx_o,
    output logic                              rtx_valid_o,
    output flt_rtx_pkg::rtx_req_t             rtx_o,          // connection left zero
    output logic                              dupack_o,       // duplicate ACK
    output logic                              fast_retx_o,    // recovery entered
    output logic                              timeout_o       // RTO acted on
);

  import flt_pkg::*;
  import flt_rtx_pkg::*;
  import flt_sched_pkg::*;
  import flt_conn_pkg::add_prefix;
  import flt_conn_pkg::add_three;
  import flt_conn_pkg::add_four;

  localparam int unsigned W = WindowBits;  // short name for the window widths
  localparam int unsigned Steps = 7;  // grants of 1 to 64 whole segments

  // CHECK STAGE
  // Every value here is one add, subtract or compare against the merged state. Sums of three or
  // four operands are carry-save rows ahead of one prefix adder. All are taken modulo 2^32, which
  // is exact because the flight and the peer window stay below 2^30.
  typedef struct packed {
    seq_t        ack;
    logic [31:0] wnd_new;
    logic        wnd_new_zero;
    logic        plain;
    seq_t        tail;
    logic [16:0] budget;
    logic [31:0] ack_una;        // ack - snd_una
    logic [31:0] ack_nxt;        // ack - snd_nxt
    logic [31:0] ack_max;        // ack - snd_max
    seq_t        sent_end;
    logic [31:0] sent_una;       // sent_end - snd_una
    logic [31:0] start_una;      // sent_start - snd_una
    logic [31:0] sent_max;       // sent_end - snd_max
    logic [31:0] max_una;        // snd_max - snd_una
    logic [31:0] max_recover;    // snd_max - recover
    logic [31:0] ack_recover;    // ack - recover
    logic [31:0] una_recover;    // snd_una - recover
    logic [31:0] nxt_recover;    // snd_nxt - recover
    logic [31:0] nxt_max;        // snd_nxt - snd_max
    logic [31:0] flight;         // snd_nxt - snd_una
    logic [31:0] tail_ahead;     // doorbell - send_tail
    logic        wnd_same;
    logic        wnd_zero;
    logic        tail_ne_una;
    logic        tail_ne_ack;
    logic        tail_ne_nxt;
    logic        bell_ne_una;
    logic        bell_ne_nxt;
    logic [W:0]  cwnd_mss;       // cwnd + mss
    logic        cwnd_below;     // cwnd < ssthresh
    logic [31:0] slow_sum;       // cwnd + ack - snd_una
    logic [31:0] acked_mss;      // ack - snd_una - mss
    logic [31:0] counted;        // bytes_acked + ack - snd_una
    logic [31:0] counted_over;   // bytes_acked + ack - snd_una - cwnd
    logic [31:0] deflate;        // cwnd - ack + snd_una
    logic [31:0] deflate_mss;    // cwnd - ack + snd_una + mss
    logic [31:0] full_sum;       // snd_nxt - ack + mss
    logic        two_mss_above;  // 2 * mss > ssthresh
    logic [17:0] three_mss;
    logic [18:0] five_mss;
    logic [31:0] room_tail;      // send_tail - snd_nxt
    logic [31:0] room_wnd;       // snd_una + snd_wnd - snd_nxt
    logic [31:0] room_cwnd;      // snd_una + cwnd - snd_nxt
    seq_t        edge_budget;    // snd_nxt + budget
    seq_t        edge_wnd;       // snd_una + snd_wnd
    seq_t        edge_cwnd;      // snd_una + cwnd
    seq_t        nxt_one;        // snd_nxt + 1
    logic [Steps-1:0][22:0] whole;       // mss << k
    logic [Steps-1:0][22:0] whole_next;  // (mss << k) + mss
    seq_t [Steps-1:0]       edge_whole;  // snd_nxt + (mss << k)
    logic        probe_new;
    send_state_t state;
  } checks_t;

  checks_t  check_d;
  checks_t  check_q;
  send_op_e op_q;

  always_comb begin
    send_state_t st;
    logic [31:0] wnd_new;
    logic [31:0] two_mss;
    logic [31:0] limited;
    st                    = state_i;
    wnd_new               = 32'(window_i) << st.snd_wscale;
    two_mss               = 32'(st.mss) << 1;

    check_d               = '0;
    check_d.ack           = ack_i;
    check_d.wnd_new       = wnd_new;
    check_d.wnd_new_zero  = window_i == '0;
    check_d.plain         = plain_i;
    check_d.tail          = tail_i;
    check_d.budget        = budget_i;
    check_d.state         = st;
    check_d.probe_new     = probe_new_i;

    check_d.ack_una       = ack_i - st.snd_una;
    check_d.ack_nxt       = ack_i - st.snd_nxt;
    check_d.ack_max       = ack_i - st.snd_max;
    check_d.sent_end      = sent_end_i;
    check_d.sent_una      = sent_end_i - st.snd_una;
    check_d.start_una     = sent_start_i - st.snd_una;
    check_d.sent_max      = sent_end_i - st.snd_max;
    check_d.max_una       = st.snd_max - st.snd_una;
    check_d.max_recover   = st.snd_max - st.recover;
    check_d.ack_recover   = ack_i - st.recover;
    check_d.una_recover   = st.snd_una - st.recover;
    check_d.nxt_recover   = st.snd_nxt - st.recover;
    check_d.nxt_max       = st.snd_nxt - st.snd_max;
    check_d.flight        = st.snd_nxt - st.snd_una;
    check_d.tail_ahead    = tail_i - st.send_tail;
    check_d.wnd_same      = wnd_new == st.snd_wnd;
    check_d.wnd_zero      = st.snd_wnd == '0;
    check_d.tail_ne_una   = st.send_tail != st.snd_una;
    check_d.tail_ne_ack   = st.send_tail != ack_i;
    check_d.tail_ne_nxt   = st.send_tail != st.snd_nxt;
    check_d.bell_ne_una   = tail_i != st.snd_una;
    check_d.bell_ne_nxt   = tail_i != st.snd_nxt;

    check_d.cwnd_mss      = (W + 1)'(st.cwnd) + (W + 1)'(st.mss);
    check_d.cwnd_below    = st.cwnd < st.ssthresh;
    check_d.slow_sum      = add_three(32'(st.cwnd), ack_i, ~st.snd_una, 1'b1, 1'b0);
    check_d.acked_mss     = add_three(ack_i, ~st.snd_una, ~32'(st.mss), 1'b1, 1'b1);
    check_d.counted       = add_three(32'(st.bytes_acked), ack_i, ~st.snd_una, 1'b1, 1'b0);
    check_d.counted_over  = add_four(32'(st.bytes_acked), ack_i, ~st.snd_una, ~32'(st.cwnd), 1'b1,
                                     1'b1);
    check_d.deflate       = add_three(32'(st.cwnd), ~ack_i, st.snd_una, 1'b1, 1'b0);
    check_d.deflate_mss   = add_four(32'(st.cwnd), ~ack_i, st.snd_una, 32'(st.mss), 1'b1, 1'b0);
    check_d.full_sum      = add_three(st.snd_nxt, ~ack_i, 32'(st.mss), 1'b1, 1'b0);
    check_d.two_mss_above = two_mss > 32'(st.ssthresh);
    check_d.three_mss     = 18'(add_prefix(two_mss, 32'(st.mss), 1'b0));
    check_d.five_mss      = (19'(st.mss) << 2) + 19'(st.mss);

    check_d.room_tail     = add_prefix(st.send_tail, ~st.snd_nxt, 1'b1);
    check_d.room_wnd      = add_three(st.snd_una, st.snd_wnd, ~st.snd_nxt, 1'b1, 1'b0);

    // Limited transmit of RFC 3042: each duplicate ACK outside recovery lends cwnd one SMSS
    limited               = '0;
    if (!st.in_recovery) begin
      unique case (st.dupacks)
        2'd1: limited = 32'(st.mss);
        2'd2: limited = two_mss;
        2'd3: limited = 32'(check_d.three_mss);
        default: ;
      endcase
    end
    check_d.room_cwnd   = add_four(st.snd_una, 32'(st.cwnd), limited, ~st.snd_nxt, 1'b1, 1'b0);
    check_d.edge_budget = st.snd_nxt + 32'(budget_i);
    check_d.edge_wnd    = st.snd_una + st.snd_wnd;
    check_d.edge_cwnd   = add_three(st.snd_una, 32'(st.cwnd), limited, 1'b0, 1'b0);
    check_d.nxt_one     = st.snd_nxt + 32'd1;

    for (int k = 0; k < Steps; k++) begin
      check_d.whole[k]      = 23'(st.mss) << k;
      check_d.whole_next[k] = (23'(st.mss) << k) + 23'(st.mss);
      check_d.edge_whole[k] = st.snd_nxt + (32'(st.mss) << k);
    end
  end

  // Only the operation is control state, and it is cleared so that nothing acts after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= SEND_NONE;
    end else begin
      op_q <= op_i;
    end
  end

  always_ff @(posedge clk_i) begin
    check_q <= check_d;
  end

  // UPDATE STAGE
  // Each result below is a selection of check values after at most one compare or add.
  send_state_t         st;
  logic                ack_new;
  logic                ack_same;
  logic                ack_past_nxt;  // ack >= snd_nxt
  logic                ack_past_max;  // ack >= snd_max, nothing sent is left unacknowledged
  logic                sent_held;  // bytes sent and not acknowledged before this event
  logic                sent_new;  // a segment sent ends beyond snd_una
  logic                sent_oldest;  // and it starts at or below snd_una
  logic                ack_full;  // ack >= recover
  logic                ack_above_recover;
  logic                outstanding;
  logic                persist_before;
  logic                persist_after;
  logic                duplicate;
  logic                third;
  logic                first_partial;
  logic        [ 31:0] half;
  logic        [ 31:0] half_three;  // half the flight plus 3 * mss
  logic                half_large;  // half the flight >= 2 * mss
  logic        [W-1:0] ssthresh_cut;  // max(FlightSize / 2, 2 * SMSS)
  logic        [W-1:0] recovery_cwnd;  // ssthresh_cut + 3 * SMSS
  logic        [W-1:0] cwnd_inflated;
  logic        [W-1:0] cwnd_slow;
  logic                counted_reach;  // bytes_acked + acked >= cwnd
  logic        [W-1:0] cwnd_avoid;
  logic        [W-1:0] counted_avoid;
  logic        [W-1:0] cwnd_partial;
  logic        [W-1:0] cwnd_full;
  logic                full_above_two;  // snd_nxt - ack + mss > 2 * mss
  logic                full_above_ss;  // snd_nxt - ack + mss > ssthresh
  logic        [ 31:0] room_tail;
  logic        [ 31:0] room_wnd;
  logic        [ 31:0] room_cwnd;
  logic                tail_least;
  logic                wnd_least;
  logic                budget_least;
  logic                flight_short;  // flight < mss
  logic                mss_zero;
  logic        [Steps-1:0] whole_fits;  // mss << k fits budget, window and cwnd
  logic        [Steps-1:0] whole_more;  // and one more segment after it
  logic                whole_any;
  logic        [ 16:0] whole_bytes;
  seq_t                whole_edge;
  logic                whole_left;  // a whole segment is left after the grant
  logic                rto_acts;
  logic                rto_repeat;  // snd_una behind recover outside recovery, a go-back was lost
  logic                granted_ahead;  // snd_nxt beyond snd_max, grants not yet sent
  logic                probe;
  logic                probe_lost;  // persist ends and the new probe byte was not acknowledged

  assign st = check_q.state;

  // ACK CLASS
  assign ack_new = !check_q.ack_una[31] && check_q.ack_una != '0;
  assign ack_same = check_q.ack_una == '0;
  assign ack_past_nxt = !check_q.ack_nxt[31];
  assign ack_past_max = !check_q.ack_max[31];
  assign sent_held = !check_q.max_una[31] && check_q.max_una != '0;
  assign sent_new = !check_q.sent_una[31] && check_q.sent_una != '0;
  assign sent_oldest = sent_new && (check_q.start_una[31] || check_q.start_una == '0);
  assign ack_full = !check_q.ack_recover[31];
  assign ack_above_recover = ack_full && check_q.ack_recover != '0;
  assign outstanding = ack_new ? !ack_past_max : sent_held;
  assign persist_before = check_q.wnd_zero && check_q.tail_ne_una;
  assign persist_after     = check_q.wnd_new_zero && (ack_new ? check_q.tail_ne_ack : check_q.tail_ne_una);
  assign duplicate = ack_same && check_q.plain && check_q.wnd_same && !check_q.wnd_new_zero &&
      check_q.flight != '0;
  assign third = !st.in_recovery && st.dupacks == 2'd2 &&
      !check_q.una_recover[31] && check_q.una_recover != '0;
  assign first_partial = st.dupacks == 2'd3;

  // CONGESTION WINDOW CANDIDATES
  assign half = check_q.flight >> 1;
  assign half_three = half + 32'(check_q.three_mss);
  assign half_large = half >= 32'(st.mss) << 1;

  assign ssthresh_cut = half_large ? (half[31:W] != '0 ? WindowMax : half[W-1:0]) :
      W'({st.mss, 1'b0});
  assign recovery_cwnd = half_large ? (half_three[31:W] != '0 ? WindowMax : half_three[W-1:0]) :
      W'(check_q.five_mss);
  assign cwnd_inflated = check_q.cwnd_mss[W] ? WindowMax : check_q.cwnd_mss[W-1:0];

  always_comb begin
    if (!check_q.acked_mss[31]) cwnd_slow = cwnd_inflated;
    else if (check_q.slow_sum[31:W] != '0) cwnd_slow = WindowMax;
    else cwnd_slow = check_q.slow_sum[W-1:0];
  end

  // Congestion avoidance counts the bytes acknowledged and adds one SMSS each time the count
  // reaches cwnd, keeping the excess. An ACK adds at most one SMSS however much it covers.
  assign counted_reach = !check_q.counted_over[31];
  assign cwnd_avoid = counted_reach ? cwnd_inflated : st.cwnd;
  always_comb begin
    if (!counted_reach) counted_avoid = check_q.counted[W-1:0];
    else if (check_q.counted_over[31:W] != '0) counted_avoid = WindowMax;
    else counted_avoid = check_q.counted_over[W-1:0];
  end

  // A partial ACK larger than cwnd would deflate it below zero, so it is floored at zero
  always_comb begin
    if (!check_q.acked_mss[31]) begin
      if (check_q.deflate[31]) cwnd_partial = W'(st.mss);
      else if (check_q.deflate_mss[31:W] != '0) cwnd_partial = WindowMax;
      else cwnd_partial = check_q.deflate_mss[W-1:0];
    end else begin
      cwnd_partial = check_q.deflate[31] ? '0 : check_q.deflate[W-1:0];
    end
  end

  // min(ssthresh, max(FlightSize, SMSS) + SMSS), as min(ssthresh, max(FlightSize + SMSS, 2 * SMSS))
  assign full_above_two = !check_q.full_sum[31] && check_q.full_sum > 32'(st.mss) << 1;
  assign full_above_ss  = !check_q.full_sum[31] && check_q.full_sum > 32'(st.ssthresh);
  always_comb begin
    if (full_above_two) cwnd_full = full_above_ss ? st.ssthresh : check_q.full_sum[W-1:0];
    else cwnd_full = check_q.two_mss_above ? st.ssthresh : W'({st.mss, 1'b0});
  end

  // GRANT SIZE
  assign room_tail = check_q.room_tail[31] ? '0 : check_q.room_tail;
  assign room_wnd = check_q.room_wnd[31] ? '0 : check_q.room_wnd;
  assign room_cwnd = check_q.room_cwnd[31] ? '0 : check_q.room_cwnd;
  assign budget_least = 32'(check_q.budget) < room_tail && 32'(check_q.budget) < room_wnd &&
      32'(check_q.budget) < room_cwnd;
  assign tail_least   = room_tail <= room_wnd && room_tail <= room_cwnd &&
      room_tail <= 32'(check_q.budget);
  assign wnd_least = room_wnd <= room_cwnd && room_wnd <= 32'(check_q.budget);
  assign flight_short = check_q.flight < 32'(st.mss);

  // SEGMENT ROUNDING
  // A grant that stops short of send_tail is cut to the largest power-of-two number of segments
  // that fits, which needs no divide. The scheduler comes back for the rest through more.
  assign mss_zero = st.mss == '0;

  always_comb begin
    whole_bytes = '0;
    whole_edge  = st.snd_nxt;
    whole_left  = 1'b0;
    for (int k = 0; k < Steps; k++) begin
      whole_fits[k] = !mss_zero && 32'(check_q.budget) >= 32'(check_q.whole[k]) &&
          room_wnd >= 32'(check_q.whole[k]) && room_cwnd >= 32'(check_q.whole[k]);
      whole_more[k] = 32'(check_q.budget) >= 32'(check_q.whole_next[k]) &&
          room_wnd >= 32'(check_q.whole_next[k]) && room_cwnd >= 32'(check_q.whole_next[k]);
      if (whole_fits[k]) begin
        whole_bytes = 17'(check_q.whole[k]);
        whole_edge  = check_q.edge_whole[k];
        whole_left  = whole_more[k];
      end
    end
  end
  assign whole_any = whole_fits[0];

  assign rto_acts = check_q.flight != '0 && !check_q.wnd_zero;
  assign rto_repeat = !st.in_recovery && check_q.una_recover[31];
  assign granted_ahead = !check_q.nxt_max[31] && check_q.nxt_max != '0;
  assign probe = check_q.wnd_zero && check_q.tail_ne_una;
  assign probe_lost = check_q.probe_new && persist_before && !persist_after && !ack_past_nxt;

  assign dupack_o = op_q == SEND_ACK && duplicate;

  // NEW STATE AND REQUESTS
  always_comb begin
    state_o       = st;
    probe_new_o   = check_q.probe_new;
    grant_bytes_o = '0;
    grant_seq_o   = st.snd_nxt;
    grant_more_o  = 1'b0;
    wake_new_o    = 1'b0;
    wake_retx_o   = 1'b0;
    fast_retx_o   = 1'b0;
    timeout_o     = 1'b0;
    rtx_o         = '0;

    unique case (op_q)
      SEND_ACK: begin
        if (ack_new || ack_same) begin
          state_o.snd_wnd = check_q.wnd_new;
        end

        // New data acknowledged
        if (ack_new) begin
          state_o.snd_una = check_q.ack;
          if (ack_past_nxt) state_o.snd_nxt = check_q.ack;
          if (ack_past_max) state_o.snd_max = check_q.ack;
          rtx_o.ack_valid     = 1'b1;
          rtx_o.ack           = check_q.ack;
          wake_new_o          = ack_past_nxt ? check_q.tail_ne_ack : check_q.tail_ne_nxt;
          state_o.dupacks     = '0;
          state_o.bytes_acked = '0;
          if (st.in_recovery && ack_full) begin
            state_o.in_recovery = 1'b0;
            state_o.cwnd        = cwnd_full;
          end else if (st.in_recovery) begin
            state_o.cwnd = cwnd_partial;
            wake_retx_o  = 1'b1;
          end else if (check_q.cwnd_below) begin
            state_o.cwnd = cwnd_slow;
          end else begin
            state_o.cwnd        = cwnd_avoid;
            state_o.bytes_acked = counted_avoid;
          end
          // Recover trails snd_una outside recovery so that a comparison with it never wraps
          if (!st.in_recovery && ack_above_recover) state_o.recover = st.snd_una;
        end

        // Duplicate ACK or window update
        if (ack_same) begin
          wake_new_o = (!check_q.wnd_same || duplicate) && check_q.tail_ne_nxt;
          if (duplicate && st.in_recovery) begin
            state_o.cwnd = cwnd_inflated;
          end else if (duplicate) begin
            state_o.dupacks = st.dupacks == 2'd3 ? 2'd3 : st.dupacks + 2'd1;
            if (third) begin
              state_o.in_recovery = 1'b1;
              state_o.recover     = st.snd_max;
              state_o.ssthresh    = ssthresh_cut;
              state_o.cwnd        = recovery_cwnd;
              state_o.bytes_acked = '0;
              wake_retx_o         = 1'b1;
              fast_retx_o         = 1'b1;
            end
          end else if (!st.in_recovery) begin
            state_o.dupacks = '0;
          end
        end

        // A zero-window receiver drops the new probe byte, so it is sent again from snd_una
        if ((ack_new || ack_same) && !persist_after) probe_new_o = 1'b0;
        if ((ack_new || ack_same) && probe_lost) begin
          state_o.snd_nxt = check_q.ack;
          state_o.snd_max = check_q.ack;
          wake_new_o      = 1'b1;
        end

        // Timers
        if (ack_new || ack_same) begin
          if (persist_after && !persist_before) begin
            rtx_o.timer_op[TimerPersist] = TOP_ARM;
            rtx_o.timer_op[TimerRto]     = TOP_CANCEL;
          end else if (persist_before && !persist_after) begin
            rtx_o.timer_op[TimerPersist] = TOP_CANCEL;
            rtx_o.timer_op[TimerRto]     = outstanding && !probe_lost ? TOP_ARM : TOP_CANCEL;
          end else if (!persist_after && ack_new) begin
            if (ack_past_max) rtx_o.timer_op[TimerRto] = TOP_CANCEL;
            else if (!st.in_recovery || ack_full || first_partial) begin
              rtx_o.timer_op[TimerRto] = TOP_ARM;
            end
          end
        end
      end

      SEND_GRANT: begin
        // Silly window avoidance (RFC 1122 section 4.2.3.4): below one segment only the last bytes
        // posted, or a room with nothing in flight, are granted. A zero mss is not rounded.
        if (tail_least) begin
          grant_bytes_o   = 17'(room_tail);
          state_o.snd_nxt = room_tail == '0 ? st.snd_nxt : st.send_tail;
        end else if (whole_any) begin
          grant_bytes_o   = whole_bytes;
          state_o.snd_nxt = whole_edge;
          grant_more_o    = budget_least || whole_left;
        end else if (budget_least && !mss_zero) begin
          grant_more_o = 1'b1;
        end else if (budget_least) begin
          grant_bytes_o   = check_q.budget;
          state_o.snd_nxt = check_q.edge_budget;
          grant_more_o    = 1'b1;
        end else if (check_q.flight == '0 || mss_zero) begin
          if (wnd_least) begin
            grant_bytes_o   = 17'(room_wnd);
            state_o.snd_nxt = room_wnd == '0 ? st.snd_nxt : check_q.edge_wnd;
          end else begin
            grant_bytes_o   = 17'(room_cwnd);
            state_o.snd_nxt = room_cwnd == '0 ? st.snd_nxt : check_q.edge_cwnd;
          end
        end
        if (grant_bytes_o != '0) begin
          // Bytes below recover were sent before a timeout, so they are not timed (Karn)
          rtx_o.time_valid = !check_q.nxt_recover[31];
          rtx_o.time_end   = state_o.snd_nxt;
          rtx_o.retransmit = check_q.nxt_recover[31];
        end
      end

      // A resend waiting for its grant is dropped when recovery ended before it, because a full ACK
      // or a timeout has taken over from it
      SEND_RETX: begin
        grant_seq_o = st.snd_una;
        if (probe && check_q.flight == '0) begin
          grant_bytes_o   = 17'd1;
          grant_seq_o     = st.snd_nxt;
          state_o.snd_nxt = check_q.nxt_one;
          probe_new_o     = 1'b1;
        end else if (probe) begin
          grant_bytes_o    = 17'd1;
          rtx_o.retransmit = 1'b1;
        end else if (st.in_recovery && !check_q.wnd_zero && check_q.flight != '0) begin
          grant_bytes_o    = flight_short ? 17'(check_q.flight) : 17'(st.mss);
          rtx_o.retransmit = 1'b1;
        end
      end

      SEND_TAIL: begin
        if (!check_q.tail_ahead[31] && check_q.tail_ahead != '0) begin
          state_o.send_tail = check_q.tail;
          wake_new_o        = !check_q.wnd_zero && check_q.bell_ne_nxt;
          if (check_q.wnd_zero && check_q.bell_ne_una && !check_q.tail_ne_una) begin
            rtx_o.timer_op[TimerPersist] = TOP_ARM;
            rtx_o.timer_op[TimerRto]     = TOP_CANCEL;
          end
        end
      end

      SEND_RTO: begin
        if (rto_acts) begin
          // RFC 5681 section 3.1 keeps ssthresh when the timer fires again on a resent segment
          if (!rto_repeat) state_o.ssthresh = ssthresh_cut;
          state_o.cwnd        = W'(st.mss);
          state_o.bytes_acked = '0;
          state_o.snd_nxt     = st.snd_una;
          state_o.in_recovery = 1'b0;
          state_o.dupacks     = '0;
          // Grants made before the timeout still leave after it, so recover covers them as well as
          // the bytes sent, and duplicate ACKs those segments draw cannot start a fast retransmission
          if (granted_ahead) begin
            if (!check_q.nxt_recover[31]) state_o.recover = st.snd_nxt;
          end else if (!check_q.max_recover[31]) begin
            state_o.recover = st.snd_max;
          end
          rtx_o.backoff    = 1'b1;
          rtx_o.retransmit = 1'b1;
          wake_new_o       = 1'b1;
          timeout_o        = 1'b1;
          probe_new_o      = 1'b0;
        end
      end

      // RFC 6298 5.1: a segment sent starts the RTO unless sent bytes are already waiting for an ACK.
      // While persist applies the persist timer covers the probe instead. A timeout leaves the timer
      // stopped, and the segment that resends snd_una starts it again only if nothing else has,
      // because the go-back can wait behind grants that take longer than the RTO to leave.
      SEND_SENT: begin
        if (!check_q.sent_max[31] && check_q.sent_max != '0) state_o.snd_max = check_q.sent_end;
        if (sent_new && !sent_held && !probe) begin
          rtx_o.timer_op[TimerRto] = TOP_ARM;
        end else if (sent_oldest && !probe) begin
          rtx_o.timer_op[TimerRto] = TOP_START;
        end
      end

      SEND_PERSIST: begin
        if (probe) begin
          rtx_o.timer_op[TimerPersist] = TOP_ARM;
          rtx_o.persist_backoff        = 1'b1;
          wake_retx_o                  = 1'b1;
        end
      end

      default: ;
    endcase

    rtx_valid_o = rtx_o.ack_valid || rtx_o.time_valid || rtx_o.retransmit || rtx_o.backoff ||
        rtx_o.timer_op[TimerRto] != TOP_KEEP || rtx_o.timer_op[TimerPersist] != TOP_KEEP;
  end

  // ASSERTIONS
  grant_within_budget_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q == SEND_GRANT |-> grant_bytes_o <= check_q.budget)
  else $error("flt_conn_send: grant above its budget");

  grant_budget_legal_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i == SEND_GRANT |-> budget_i != '0 && budget_i <= MaxGrant)
  else $error("flt_conn_send: grant budget out of range");

  recovery_dupacks_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q != SEND_NONE && !st.in_recovery && state_o.in_recovery |-> state_o.dupacks == 2'd3)
  else $error("flt_conn_send: recovery entered without the third duplicate ACK");

  grant_whole_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q == SEND_GRANT && !mss_zero && grant_bytes_o != '0 && 32'(grant_bytes_o) < 32'(st.mss) &&
      state_o.snd_nxt != st.send_tail |-> check_q.flight == '0)
  else $error("flt_conn_send: part of a segment granted with data in flight");

  sent_max_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q == SEND_SENT |-> state_o.snd_nxt == st.snd_nxt && !wake_new_o && !wake_retx_o)
  else $error("flt_conn_send: a sent record moved snd_nxt or woke the scheduler");

  rto_recover_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_o |-> $signed(32'(state_o.recover - st.snd_nxt)) >= 0 &&
      $signed(32'(state_o.recover - st.snd_max)) >= 0)
  else $error("flt_conn_send: recover behind a byte granted or sent before the timeout");

  one_wake_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q inside {SEND_GRANT, SEND_RETX} |-> !wake_new_o && !wake_retx_o)
  else $error("flt_conn_send: a grant woke the scheduler");

endmodule
