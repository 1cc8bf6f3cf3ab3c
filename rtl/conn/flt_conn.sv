// Connection state pipeline with header prediction, one event every two cycles.
module flt_conn #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type admit_req_t = flt_bufmgr_ext_pkg::admit_req_t,
    parameter type admit_rsp_t = flt_bufmgr_ext_pkg::admit_rsp_t,
    localparam int unsigned QuarIndexBits = $clog2(CFG.conn_count / 32)
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic [31:0] tick_i,
    // events
    input logic commit_valid_i,
    output logic commit_ready_o,
    input flt_pkg::commit_event_t commit_i,
    input logic other_valid_i,
    output logic other_ready_o,
    input flt_pkg::conn_other_t other_i,
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input flt_pkg::conn_cmd_t cmd_i,
    output logic cmd_rsp_valid_o,
    output flt_pkg::conn_cmd_rsp_t cmd_rsp_o,
    // decisions
    output logic dec_valid_o,
    output flt_pkg::conn_decision_t dec_o,
    output logic buf_valid_o,
    output flt_pkg::conn_buf_t buf_o,
    output logic ack_valid_o,
    output flt_pkg::ack_req_t ack_o,
    // exceptions
    input logic exc_credit_i,
    output logic exc_valid_o,
    output flt_pkg::conn_exception_t exc_o,
    // quarantine and counts
    input logic [QuarIndexBits-1:0] quar_index_i,
    output logic [31:0] quar_word_o,
    output logic [flt_pkg::ConnBits:0] quar_count_o,
    output logic stale_o,
    output logic quar_drop_o,
    output logic exc_drop_o,
    output logic ecc_corrected_o,
    output logic error_o,
    // flow control and straps
    input logic hold_i,
    input logic drain_hold_i = 1'b0,
    input logic ooo_enable_i,
    // island drains, towards flt_place
    output logic drain_valid_o,
    output flt_pkg::place_job_t drain_o,
    output flt_ooo_pkg::fence_t drain_fence_o,
    // steals
    input logic steal_valid_i,
    output logic steal_ready_o,
    input flt_ooo_pkg::ooo_steal_req_t steal_i,
    output logic steal_done_o,
    output flt_ooo_pkg::ooo_steal_rsp_t steal_rsp_o,
    // buffer manager
    output logic desc_req_valid_o,
    input logic desc_req_ready_i,
    output flt_pkg::buf_desc_req_t desc_req_o,
    input logic desc_rsp_valid_i,
    input flt_pkg::buf_desc_rsp_t desc_rsp_i,
    output flt_ooo_pkg::fence_t desc_retired_o,
    output logic walk_valid_o,
    input logic walk_ready_i,
    output flt_pkg::buf_walk_req_t walk_o,
    output logic admit_req_valid_o,
    input logic admit_req_ready_i,
    output admit_req_t admit_req_o,
    input logic admit_rsp_valid_i,
    // Only the decision is used, the held count is for the testbenches
    // verilator lint_off UNUSEDSIGNAL
    input admit_rsp_t admit_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    // island counts
    output logic ooo_drop_o,
    output logic ooo_corrected_o,
    output logic ooo_error_o,
    // transmit scheduler
    input logic grant_valid_i,
    output logic grant_ready_o,
    input flt_sched_pkg::grant_req_t grant_i,
    output logic grant_rsp_valid_o,
    output flt_sched_pkg::grant_rsp_t grant_rsp_o,
    output logic wake_valid_o,
    output flt_sched_pkg::sched_wake_t wake_o,
    // timers
    input logic timer_valid_i,
    output logic timer_ready_o,
    input flt_rtx_pkg::rtx_event_t timer_i,
    output logic rtx_valid_o,
    output flt_rtx_pkg::rtx_req_t rtx_o,
    input logic rtx_almost_full_i,
    input logic [31:0] dack_ticks_i,
    input logic [31:0] persist_ticks_i,
    output logic dack_fire_valid_o,  // release the connection's delayed ACK
    output flt_pkg::conn_id_t dack_fire_o,
    // send-ring read errors of flt_tso
    input logic tx_error_valid_i,
    output logic tx_error_ready_o,
    input flt_pkg::conn_tx_error_t tx_error_i,
    // segments sent, from flt_tso_pair
    input logic seg_sent_valid_i = 1'b0,
    output logic seg_sent_ready_o,
    input flt_tso_pkg::tso_sent_t seg_sent_i = '0,
    // transmit counts
    output logic dupack_o,
    output logic fast_retx_o,
    output logic timeout_o,
    output flt_pkg::conn_id_t tx_conn_o,  // of these pulses
    // challenge ACKs
    input logic [31:0] challenge_limit_i,
    output logic challenge_o,
    output logic challenge_drop_o
);

  import flt_pkg::*;
  import flt_conn_pkg::*;
  import flt_ooo_pkg::ooo_act_e;
  import flt_ooo_pkg::ooo_event_t;
  import flt_ooo_pkg::ooo_result_t;

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned StateBits = $bits(conn_state_t);
  localparam int unsigned CreditBits = 16;

  typedef logic [AddrBits-1:0] addr_t;

  // INIT AND SLOT
  // The state RAM is cleared after reset so that every connection starts uninstalled with generation zero.
  logic  init_busy;
  addr_t init_addr;
  logic  slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy <= 1'b1;
      init_addr <= '0;
      slot      <= 1'b0;
    end else begin
      if (init_busy) begin
        init_addr <= init_addr + 1'b1;
        if (32'(init_addr) == Depth - 1) init_busy <= 1'b0;
      end
      slot <= !slot;
    end
  end

  // STRAP
  // The island strap is static. It is registered so that no path of the update stage starts at
  // an input port.
  logic ooo_enable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ooo_enable <= 1'b0;
    else ooo_enable <= ooo_enable_i;
  end

  // ARBITER
  // Events need room in the island store's queues and no hold from a receiver. In the slot after a
  // steal operation only the event announced in the previous cycle may issue, because the store
  // cannot forward a result one cycle old.
  logic        issue;
  logic        commit_issue;
  conn_event_t issue_event;
  logic        cmd_pending;
  conn_cmd_t   cmd_held;
  logic        arb_cmd_ready;
  logic        arb_slot;
  logic        ooo_init_done;
  logic        ooo_ready;
  logic        ooo_steal_issue;
  logic        steal_last;
  logic        next_valid;
  logic        announced_valid;
  conn_id_t    announced_id;
  logic        commit_open;
  logic        arb_commit_ready;

  // Only a commit can start a drain, so only commits wait for room in placement's walk queue
  assign commit_open = commit_valid_i && !drain_hold_i;

  assign init_done_o = !init_busy && ooo_init_done;
  assign next_valid = commit_open || other_valid_i || (cmd_valid_i && !cmd_pending) ||
      grant_valid_i || timer_valid_i || tx_error_valid_i || seg_sent_valid_i;
  assign arb_slot = slot && !init_busy && ooo_ready && !hold_i && !rtx_almost_full_i &&
      (admit_req_ready_i || !ooo_enable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_last      <= 1'b0;
      announced_valid <= 1'b0;
      announced_id    <= '0;
    end else begin
      steal_last      <= ooo_steal_issue;
      announced_valid <= next_valid;
      announced_id    <= issue_event.conn.id;
    end
  end

  flt_conn_arb u_arb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_i           (arb_slot),
      .tick_i           (tick_i),
      .announce_check_i (steal_last),
      .announced_valid_i(announced_valid),
      .announced_id_i   (announced_id),
      .commit_valid_i   (commit_open),
      .commit_ready_o   (arb_commit_ready),
      .commit_i         (commit_i),
      .other_valid_i    (other_valid_i),
      .other_ready_o    (other_ready_o),
      .other_i          (other_i),
      .cmd_valid_i      (cmd_valid_i && !cmd_pending),
      .cmd_ready_o      (arb_cmd_ready),
      .cmd_id_i         (cmd_i.id),
      .grant_valid_i    (grant_valid_i),
      .grant_ready_o    (grant_ready_o),
      .grant_i          (grant_i),
      .timer_valid_i    (timer_valid_i),
      .timer_ready_o    (timer_ready_o),
      .timer_i          (timer_i),
      .tx_error_valid_i (tx_error_valid_i),
      .tx_error_ready_o (tx_error_ready_o),
      .tx_error_i       (tx_error_i),
      .sent_valid_i     (seg_sent_valid_i),
      .sent_ready_o     (seg_sent_ready_o),
      .sent_i           (seg_sent_i),
      .issue_o          (issue),
      .commit_issue_o   (commit_issue),
      .event_o          (issue_event)
  );

  assign cmd_ready_o = arb_cmd_ready && !cmd_pending;
  assign commit_ready_o = arb_commit_ready && !drain_hold_i;


  // ADMISSION
  // Every commit with payload asks, because the read stage cannot yet tell whether the segment lands
  // above rcv_nxt. The answer comes back in the check stage and is used only for an island insert.
  logic ecc_asks;
  logic check_asks;
  logic update_admitted;

  assign admit_req_valid_o = commit_issue && ooo_enable && commit_i.hdr.payload_len != '0 &&
      !commit_i.buffer.dropped && commit_i.hdr.cls != CLS_IPV4_FRAG;
  assign admit_req_o = '{conn: commit_i.conn.id, pool: commit_i.buffer.buffer.pool};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_asks   <= 1'b0;
      check_asks <= 1'b0;
    end else begin
      ecc_asks   <= admit_req_valid_o;
      check_asks <= ecc_asks;
    end
  end

  always_ff @(posedge clk_i) begin
    update_admitted <= !check_asks || admit_rsp_i.admit;
  end

  // STATE RAM
  logic  [     StateBits-1:0] ram_rdata;
  logic  [ConnStateLanes-1:0] ram_corrected;
  logic  [ConnStateLanes-1:0] ram_uncorrectable;
  logic                       ram_rvalid;
  logic                       ram_we;
  addr_t                      ram_waddr;
  logic  [     StateBits-1:0] ram_wdata;

  flt_ram_ecc_1r1w #(
      .DEPTH(Depth),
      .LANES(ConnStateLanes),
      .SINGLE_PORT(1'b1)
  ) u_state (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_en_i        (issue),
      .rd_addr_i      (addr_t'(issue_event.conn.id)),
      .rd_data_o      (ram_rdata),
      .rd_valid_o     (ram_rvalid),
      .corrected_o    (ram_corrected),
      .uncorrectable_o(ram_uncorrectable),
      .wr_en_i        (ram_we),
      .wr_addr_i      (ram_waddr),
      .wr_data_i      (ram_wdata)
  );

  // PIPELINE REGISTERS
  logic                             ecc_valid;
  conn_event_t                      ecc_event;
  logic                             check_valid;
  conn_event_t                      check_event;
  logic                             check_near;  // take the state of the event two ahead
  logic                             check_far;  // take the state of the event four ahead
  logic                             check_near_n;  // inverted copies
  logic                             check_far_n;
  logic                             check_any;  // either, for the second and fourth quarters
  logic                             check_any_n;
  seq_t                             check_end_seq;
  logic                             update_valid;
  conn_event_t                      update_event;
  conn_state_t                      update_state;
  conn_checks_t                     update_checks;
  logic                             update_quarantined;
  logic                             update_new_error;
  logic                             update_ram_error;
  logic                             update_corrected;
  logic                             update_writes;
  logic                             out_refused;
  logic                             out_valid;
  logic                             out_writes;
  addr_t                            out_addr;
  conn_state_t                      out_state;
  logic                             write_valid;
  addr_t                            write_addr;
  conn_state_t                      write_state;
  conn_state_t                      hold_state;

  logic            [     Depth-1:0] quarantine;
  logic            [CreditBits-1:0] credits;

  // OUTPUT STAGE REGISTERS
  logic                             out_dec_valid;
  conn_decision_t                   out_dec;
  logic                             out_buf_valid;
  conn_buf_t                        out_buf;
  logic                             out_ack_valid;
  ack_req_t                         out_ack;
  logic                             out_exc_valid;
  conn_exception_t                  out_exc;
  logic                             out_rsp_valid;
  conn_cmd_rsp_t                    out_rsp;
  logic            [           6:0] out_pulses;
  logic                             out_send;  // a transmit event, no decision
  logic                             out_datagram_valid;
  place_job_t                       out_datagram;
  conn_state_t                      out_fixed;  // with the island jump

  // ISLAND STORE SIGNALS
  logic                             ooo_res_valid;
  ooo_result_t                      ooo_res;
  logic                             ooo_drop;
  logic                             update_holds;
  ooo_act_e                         update_act;

  // ECC STAGE
  // Forwarding matches are found here, a cycle ahead of the merge, to keep the compare off the state mux.
  logic                             ecc_near;
  logic                             ecc_far;

  assign ecc_near = update_valid && update_writes && update_event.conn.id == ecc_event.conn.id;
  assign ecc_far  = write_valid && write_addr == addr_t'(ecc_event.conn.id);

  // CHECK STAGE
  conn_state_t         merged;
  conn_checks_t        checks;
  logic                forwarded;
  logic                check_quarantined;
  logic                check_ram_error;
  logic                check_new_error;
  logic                check_is_abort;
  seq_t                ack_offset;
  // Only the sign of these differences is used
  // verilator lint_off UNUSEDSIGNAL
  seq_t                snd_room;
  seq_t                recover_room;
  seq_t                max_room;
  logic         [31:0] paws_delta;
  seq_t                acked_delta;
  seq_t                limit_offset;
  seq_t                ack_floor;
  logic         [15:0] wl1_delta;
  // verilator lint_on UNUSEDSIGNAL
  seq_t                seq_offset;
  seq_t                end_offset;
  logic         [31:0] max_window;
  logic         [15:0] window_now;
  logic         [15:0] check_window;
  logic         [31:0] ring_bytes;
  conn_state_t         ram_state;

  assign ram_state = conn_state_t'(ram_rdata);
  assign forwarded = check_near || check_far;

  // Each forwarding select drives every bit of the state. The first select of the mux is kept in
  // four flops, one per quarter of the word, and the second in two. Copies differ in polarity or
  // in function (near, or either match), because the flow merges two equal flops into one.
  always_comb begin
    logic [StateBits-1:0] fixed_bits;
    logic [StateBits-1:0] hold_bits;
    logic [StateBits-1:0] ram_bits;
    logic [StateBits-1:0] merged_bits;
    fixed_bits = out_fixed;
    hold_bits  = hold_state;
    ram_bits   = ram_state;
    for (int unsigned bit_index = 0; bit_index < StateBits; bit_index++) begin
      unique case (bit_index / (StateBits / 4))
        0: begin
          if (check_near) merged_bits[bit_index] = fixed_bits[bit_index];
          else if (check_far) merged_bits[bit_index] = hold_bits[bit_index];
          else merged_bits[bit_index] = ram_bits[bit_index];
        end
        1: begin
          if (!check_any) merged_bits[bit_index] = ram_bits[bit_index];
          else if (check_far) merged_bits[bit_index] = hold_bits[bit_index];
          else merged_bits[bit_index] = fixed_bits[bit_index];
        end
        2: begin
          if (!check_near_n) merged_bits[bit_index] = fixed_bits[bit_index];
          else if (!check_far_n) merged_bits[bit_index] = hold_bits[bit_index];
          else merged_bits[bit_index] = ram_bits[bit_index];
        end
        default: begin
          if (check_any_n) merged_bits[bit_index] = ram_bits[bit_index];
          else if (!check_far_n) merged_bits[bit_index] = hold_bits[bit_index];
          else merged_bits[bit_index] = fixed_bits[bit_index];
        end
      endcase
    end
    merged = conn_state_t'(merged_bits);
  end

  assign check_quarantined = quarantine[addr_t'(check_event.conn.id)];
  assign check_ram_error = !forwarded && |ram_uncorrectable;
  assign check_is_abort = check_event.kind == EV_COMMAND && cmd_held.op == CMD_ABORT;
  assign check_new_error = check_valid && check_ram_error && !check_quarantined && !check_is_abort;

  assign ack_offset = check_event.ack - merged.snd_una;
  assign snd_room = merged.snd_nxt - check_event.ack;
  assign recover_room = merged.recover - check_event.ack;
  assign max_room = merged.snd_max - check_event.ack;
  assign paws_delta = check_event.ts_val - merged.ts_recent;
  assign acked_delta = merged.last_ack - check_event.seq;
  assign seq_offset = check_event.seq - merged.rcv_nxt;
  assign end_offset = check_end_seq - merged.rcv_nxt;
  assign ring_bytes = 32'd1 << merged.rcv_ring_log2;
  assign limit_offset = check_event.seq - merged.rcv_limit;
  assign max_window = 32'(merged.expected_word[15:0]) << merged.snd_wscale;
  assign ack_floor = check_event.ack + max_window - merged.snd_una;
  assign wl1_delta = check_event.seq[15:0] - merged.expected_word[31:16];
  assign window_now = 16'(merged.snd_wnd >> merged.snd_wscale);

  // A segment older than SND.WL1 leaves the window alone, so the send rules see the current one
  assign check_window = wl1_delta[15] ? window_now : check_event.word4[15:0];

  always_comb begin
    checks                    = '0;
    checks.end_seq            = check_end_seq;
    checks.seq_match          = check_event.seq == merged.rcv_nxt;
    checks.ack_zero           = ack_offset == '0;
    checks.ack_ahead          = ack_offset != '0 && !ack_offset[31];
    checks.ack_within         = !snd_room[31];
    checks.ack_within_recover = !recover_room[31];
    checks.ack_within_max     = !max_room[31];
    checks.ack_floor_ok       = !ack_floor[31];
    checks.paws_ok            = !paws_delta[31];
    checks.seq_acked          = !acked_delta[31];
    checks.room_new           = merged.rcv_limit - checks.end_seq;
    checks.room_now           = merged.rcv_limit - merged.rcv_nxt;
    checks.wnd_zero           = checks.room_now == '0 || checks.room_now[31];
    checks.seq_below_limit    = limit_offset[31];
    checks.wl1_ok             = !wl1_delta[15];
    checks.wnd_larger         = check_event.word4[15:0] > merged.expected_word[15:0];
    checks.ts_val             = check_event.tick + merged.ts_offset;
    checks.new_limit          = check_event.seq + ring_bytes;
    checks.seq_ahead          = seq_offset != '0 && !seq_offset[31];
    checks.end_old            = end_offset == '0 || end_offset[31];
    checks.seq_behind         = seq_offset[31];
    checks.trim               = frame_len_t'(merged.rcv_nxt) - frame_len_t'(check_event.seq);

    // Trimmed lengths for the ACK rule, each on the low bits, where the trim is below 2^14
    checks.len_left           = frame_len_t'(end_offset);
    checks.len_right          = frame_len_t'(merged.rcv_limit) - frame_len_t'(check_event.seq);
    checks.full_plain         = merged.mss != '0 && 16'(check_event.payload_len) >= merged.mss;
    checks.full_left          = merged.mss != '0 && 16'(checks.len_left) >= merged.mss;
    checks.full_right         = merged.mss != '0 && 16'(checks.len_right) >= merged.mss;

    // Window update after a credit, receiver SWS avoidance of RFC 1122 section 4.2.3.3
    checks.credit_growth      = check_event.seq + ring_bytes - merged.rcv_limit;
    checks.credit_room        = check_event.seq + ring_bytes - merged.rcv_nxt;
    if (merged.mss == '0 || 32'(merged.mss) > ring_bytes >> 1) checks.credit_step = ring_bytes >> 1;
    else checks.credit_step = 32'(merged.mss);
  end

  // CHALLENGE ACK LIMIT
  // One count for every connection. The event two slots ahead has finished its update when this one
  // is checked, so the elapsed time can be taken a stage early.
  logic [31:0] challenge_start;
  logic [15:0] challenge_count;
  logic [15:0] challenge_next;
  logic [31:0] update_elapsed;
  logic        challenge_expired;
  logic        challenge_allow;
  logic        challenge_sent;
  logic        challenge_dropped;

  always_ff @(posedge clk_i) begin
    update_elapsed <= check_event.tick - challenge_start;
  end

  // The limit is an input port, so its compares are trees and the count is stepped ahead
  assign challenge_expired = update_elapsed[31:16] != '0 || !below(
      32'(update_elapsed[15:0]), 32'(challenge_limit_i[31:16])
  );
  assign challenge_allow = challenge_expired ? challenge_limit_i[15:0] != '0 : below(
      32'(challenge_count), 32'(challenge_limit_i[15:0])
  );
  assign challenge_next = challenge_count + 16'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      challenge_start <= '0;
      challenge_count <= '0;
    end else if (update_valid && (challenge_sent || challenge_dropped)) begin
      if (challenge_expired) begin
        challenge_start <= update_event.tick;
        challenge_count <= 16'(challenge_sent);
      end else begin
        if (challenge_sent) challenge_count <= challenge_next;
      end
    end
  end

  // UPDATE STAGE
  conn_state_t                decided_state;
  conn_state_t                next_state;
  flt_sched_pkg::send_state_t send_next;
  logic                       take_send;
  logic                       take_credit;
  logic                       release_bit;
  logic                       decision_valid;
  conn_decision_t             decision;
  logic                       buf_valid;
  conn_buf_t                  buf_next;
  logic                       ack_valid;
  ack_req_t                   ack_next;
  logic                       exception_valid;
  conn_exception_t            exception_next;
  logic                       cmd_rsp_valid;
  conn_cmd_rsp_t              cmd_rsp_next;
  logic                       stale;
  logic                       quar_drop;
  logic                       exc_drop;
  logic                       refused;
  logic                       datagram_valid;
  place_job_t                 datagram;

  flt_conn_decide u_decide (
      .event_i          (update_event),
      .state_i          (update_state),
      .checks_i         (update_checks),
      .cmd_i            (cmd_held),
      .quarantined_i    (update_quarantined),
      .new_error_i      (update_new_error),
      .ram_error_i      (update_ram_error),
      .credit_i         (credits != '0),
      .holds_i          (update_holds),
      .admitted_i       (update_admitted),
      .ooo_enable_i     (ooo_enable),
      .send_i           (send_next),
      .state_o          (decided_state),
      .take_send_o      (take_send),
      .act_o            (update_act),
      .take_credit_o    (take_credit),
      .release_o        (release_bit),
      .decision_valid_o (decision_valid),
      .decision_o       (decision),
      .buf_valid_o      (buf_valid),
      .buf_o            (buf_next),
      .ack_valid_o      (ack_valid),
      .ack_o            (ack_next),
      .exception_valid_o(exception_valid),
      .exception_o      (exception_next),
      .cmd_rsp_valid_o  (cmd_rsp_valid),
      .cmd_rsp_o        (cmd_rsp_next),
      .stale_o          (stale),
      .quar_drop_o      (quar_drop),
      .exc_drop_o       (exc_drop),
      .refused_o        (refused),
      .challenge_allow_i(challenge_allow),
      .challenge_o      (challenge_sent),
      .challenge_drop_o (challenge_dropped),
      .datagram_valid_o (datagram_valid),
      .datagram_o       (datagram)
  );

  // SEND SIDE
  logic                       tx_rtx_valid;
  flt_rtx_pkg::rtx_req_t      tx_rtx;
  logic                       tx_wake_valid;
  flt_sched_pkg::sched_wake_t tx_wake;
  logic                       tx_rsp_valid;
  flt_sched_pkg::grant_rsp_t  tx_rsp;
  logic                       tx_dupack;
  logic                       tx_fast_retx;
  logic                       tx_timeout;
  logic                       tx_dack_fire;

  flt_conn_tx u_tx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_event_i  (check_event),
      .check_state_i  (merged),
      .check_window_i (check_window),
      .valid_i        (update_valid),
      .event_i        (update_event),
      .state_i        (update_state),
      .send_o         (send_next),
      .decided_i      (decided_state),
      .take_i         (take_send),
      .cmd_ok_i       (cmd_rsp_next.status == CMD_OK),
      .cmd_i          (cmd_held),
      .ack_valid_i    (ack_valid),
      .ack_i          (ack_next),
      .dack_ticks_i   (dack_ticks_i),
      .persist_ticks_i(persist_ticks_i),
      .state_o        (next_state),
      .rtx_valid_o    (tx_rtx_valid),
      .rtx_o          (tx_rtx),
      .wake_valid_o   (tx_wake_valid),
      .wake_o         (tx_wake),
      .rsp_valid_o    (tx_rsp_valid),
      .rsp_o          (tx_rsp),
      .dack_fire_o    (tx_dack_fire),
      .dupack_o       (tx_dupack),
      .fast_retx_o    (tx_fast_retx),
      .timeout_o      (tx_timeout)
  );

  // Send-side outputs take the output and emit stages, as every other output does
  logic                             out_rtx_valid;
  flt_rtx_pkg::rtx_req_t            out_rtx;
  logic                             out_wake_valid;
  flt_sched_pkg::sched_wake_t       out_wake;
  logic                             out_grant_valid;
  flt_sched_pkg::grant_rsp_t        out_grant;
  logic                       [2:0] out_tx_pulses;
  logic                             out_dack_fire;
  flt_pkg::conn_id_t                out_tx_conn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rtx_valid     <= 1'b0;
      out_wake_valid    <= 1'b0;
      out_grant_valid   <= 1'b0;
      out_tx_pulses     <= '0;
      out_dack_fire     <= 1'b0;
      dack_fire_valid_o <= 1'b0;
      rtx_valid_o       <= 1'b0;
      wake_valid_o      <= 1'b0;
      grant_rsp_valid_o <= 1'b0;
      dupack_o          <= 1'b0;
      fast_retx_o       <= 1'b0;
      timeout_o         <= 1'b0;
    end else begin
      out_rtx_valid                      <= tx_rtx_valid;
      out_wake_valid                     <= tx_wake_valid;
      out_grant_valid                    <= tx_rsp_valid;
      out_tx_pulses                      <= {tx_dupack, tx_fast_retx, tx_timeout};
      out_dack_fire                      <= tx_dack_fire;
      dack_fire_valid_o                  <= out_dack_fire;
      rtx_valid_o                        <= out_rtx_valid;
      wake_valid_o                       <= out_wake_valid;
      grant_rsp_valid_o                  <= out_grant_valid;
      {dupack_o, fast_retx_o, timeout_o} <= out_tx_pulses;
    end
  end

  always_ff @(posedge clk_i) begin
    out_rtx     <= tx_rtx;
    out_wake    <= tx_wake;
    out_grant   <= tx_rsp;
    rtx_o       <= out_rtx;
    wake_o      <= out_wake;
    grant_rsp_o <= out_grant;
    out_tx_conn <= update_event.conn.id;
    tx_conn_o   <= out_tx_conn;
    dack_fire_o <= out_tx_conn;
  end

  // CONTROL REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_valid          <= 1'b0;
      check_valid        <= 1'b0;
      update_valid       <= 1'b0;
      out_valid          <= 1'b0;
      write_valid        <= 1'b0;
      check_near         <= 1'b0;
      check_far          <= 1'b0;
      check_near_n       <= 1'b1;
      check_far_n        <= 1'b1;
      check_any          <= 1'b0;
      check_any_n        <= 1'b1;
      update_writes      <= 1'b0;
      out_writes         <= 1'b0;
      cmd_pending        <= 1'b0;
      out_dec_valid      <= 1'b0;
      out_buf_valid      <= 1'b0;
      out_ack_valid      <= 1'b0;
      out_exc_valid      <= 1'b0;
      out_rsp_valid      <= 1'b0;
      out_pulses         <= '0;
      out_refused        <= 1'b0;
      out_send           <= 1'b0;
      out_datagram_valid <= 1'b0;
    end else begin
      ecc_valid     <= issue;
      check_valid   <= ecc_valid;
      update_valid  <= check_valid;
      out_valid     <= update_valid;
      write_valid   <= out_valid && out_writes;

      check_near    <= ecc_valid && ecc_near;
      check_far     <= ecc_valid && !ecc_near && ecc_far;
      check_near_n  <= !(ecc_valid && ecc_near);
      check_far_n   <= !(ecc_valid && !ecc_near && ecc_far);
      check_any     <= ecc_valid && (ecc_near || ecc_far);
      check_any_n   <= !(ecc_valid && (ecc_near || ecc_far));
      update_writes <= check_is_abort || (!check_quarantined && !check_ram_error);
      out_writes    <= update_writes;

      if (cmd_ready_o && cmd_valid_i) cmd_pending <= 1'b1;
      else if (out_rsp_valid) cmd_pending <= 1'b0;

      out_dec_valid <= update_valid && decision_valid;
      out_buf_valid <= update_valid && buf_valid;
      out_ack_valid <= update_valid && ack_valid;
      out_exc_valid <= update_valid && exception_valid;
      out_rsp_valid <= update_valid && cmd_rsp_valid;
      out_pulses    <= {7{update_valid}} & {stale, quar_drop, exc_drop, update_corrected,
          update_new_error, challenge_sent, challenge_dropped};
      out_refused <= update_valid && refused;
      out_send <= update_valid && !decision_valid && !cmd_rsp_valid;
      out_datagram_valid <= update_valid && datagram_valid;
    end
  end

  // DATA REGISTERS
  always_ff @(posedge clk_i) begin
    ecc_event          <= issue_event;
    check_event        <= ecc_event;
    check_end_seq      <= ecc_event.seq + 32'(ecc_event.payload_len);
    update_event       <= check_event;
    update_state       <= merged;
    update_checks      <= checks;
    update_quarantined <= check_quarantined;
    update_new_error   <= check_new_error;
    update_ram_error   <= check_ram_error;
    update_corrected   <= !forwarded && !check_quarantined && |ram_corrected;
    out_addr           <= addr_t'(update_event.conn.id);
    out_state          <= next_state;
    write_addr         <= out_addr;
    write_state        <= out_fixed;
    hold_state         <= write_state;
    out_dec            <= decision;
    out_buf            <= buf_next;
    out_ack            <= ack_next;
    out_exc            <= exception_next;
    out_rsp            <= cmd_rsp_next;
    out_datagram       <= datagram;
    // Loaded while no command is in the pipeline, so the handshake drives no enable
    if (!cmd_pending) cmd_held <= cmd_i;
  end

  // WRITE-BACK
  always_comb begin
    if (init_busy) begin
      ram_we    = 1'b1;
      ram_waddr = init_addr;
      ram_wdata = '0;
    end else begin
      ram_we    = write_valid;
      ram_waddr = write_addr;
      ram_wdata = write_state;
    end
  end

  // ISLAND STORE
  // Every event also reads its connection's island record, in the same slot. A drain moves rcv_nxt
  // past the island in the output stage, where the next event of the connection merges it.
  ooo_event_t ooo_event;

  always_comb begin
    ooo_event        = '0;
    ooo_event.conn   = issue_event.conn;
    ooo_event.seq    = issue_event.seq;
    ooo_event.length = issue_event.payload_len;
    ooo_event.offset = frame_len_t'(issue_event.payload_offset);
    ooo_event.buffer = issue_event.buffer.buffer.num;
  end

  flt_ooo #(
      .CFG(CFG)
  ) u_ooo (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_o        (ooo_init_done),
      .ev_valid_i         (issue),
      .ev_ready_o         (ooo_ready),
      .ev_i               (ooo_event),
      .next_valid_i       (next_valid),
      .next_id_i          (issue_event.conn.id),
      .rcv_nxt_i          (merged.rcv_nxt),
      .act_i              (update_valid ? update_act : flt_ooo_pkg::ACT_NONE),
      .holds_o            (update_holds),
      .res_valid_o        (ooo_res_valid),
      .res_o              (ooo_res),
      .steal_valid_i      (steal_valid_i),
      .steal_ready_o      (steal_ready_o),
      .steal_i            (steal_i),
      .steal_done_o       (steal_done_o),
      .steal_rsp_o        (steal_rsp_o),
      .steal_issue_o      (ooo_steal_issue),
      .desc_req_valid_o   (desc_req_valid_o),
      .desc_req_ready_i   (desc_req_ready_i),
      .desc_req_o         (desc_req_o),
      .desc_rsp_valid_i   (desc_rsp_valid_i),
      .desc_rsp_i         (desc_rsp_i),
      .desc_retired_o     (desc_retired_o),
      .walk_valid_o       (walk_valid_o),
      .walk_ready_i       (walk_ready_i),
      .walk_o             (walk_o),
      .ooo_drop_o         (ooo_drop),
      .ecc_corrected_o    (ooo_corrected_o),
      .ecc_uncorrectable_o(ooo_error_o)
  );

  always_comb begin
    out_fixed = out_state;
    if (ooo_res_valid && ooo_res.jump) begin
      out_fixed.rcv_nxt  = ooo_res.rcv_nxt;
      out_fixed.last_ack = ooo_res.rcv_nxt;
    end
  end

  // OUTPUT STAGE
  logic [6:0] pulses;

  flt_conn_emit u_emit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dec_valid_i     (out_dec_valid),
      .dec_i           (out_dec),
      .buf_valid_i     (out_buf_valid),
      .buf_i           (out_buf),
      .ack_valid_i     (out_ack_valid),
      .ack_i           (out_ack),
      .exc_valid_i     (out_exc_valid),
      .exc_i           (out_exc),
      .cmd_rsp_valid_i (out_rsp_valid),
      .cmd_rsp_i       (out_rsp),
      .send_valid_i    (out_send),
      .pulses_i        (out_pulses),
      .sack_ok_i       (out_state.flags.sack_ok),
      .res_valid_i     (ooo_res_valid),
      .res_i           (ooo_res),
      .ooo_drop_i      (ooo_drop || out_refused),
      .datagram_valid_i(out_datagram_valid),
      .datagram_i      (out_datagram),
      .retired_i       (desc_retired_o),
      .dec_valid_o     (dec_valid_o),
      .dec_o           (dec_o),
      .buf_valid_o     (buf_valid_o),
      .buf_o           (buf_o),
      .ack_valid_o     (ack_valid_o),
      .ack_o           (ack_o),
      .exc_valid_o     (exc_valid_o),
      .exc_o           (exc_o),
      .cmd_rsp_valid_o (cmd_rsp_valid_o),
      .cmd_rsp_o       (cmd_rsp_o),
      .drain_valid_o   (drain_valid_o),
      .drain_o         (drain_o),
      .drain_fence_o   (drain_fence_o),
      .pulses_o        (pulses),
      .ooo_drop_o      (ooo_drop_o)
  );

  assign {stale_o, quar_drop_o, exc_drop_o, ecc_corrected_o, error_o, challenge_o, challenge_drop_o} =
      pulses;

  // QUARANTINE BITMAP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quarantine   <= '0;
      quar_count_o <= '0;
    end else begin
      if (check_new_error) quarantine[addr_t'(check_event.conn.id)] <= 1'b1;
      if (update_valid && release_bit) quarantine[addr_t'(update_event.conn.id)] <= 1'b0;
      quar_count_o <= quar_count_o + (ConnBits + 1)'(check_new_error) -
          (ConnBits + 1)'(update_valid && release_bit && update_quarantined);
    end
  end

  always_ff @(posedge clk_i) begin
    quar_word_o <= quarantine[32*quar_index_i+:32];
  end

  // EXCEPTION CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits <= '0;
    end else begin
      credits <= credits + CreditBits'(exc_credit_i) - CreditBits'(update_valid && take_credit);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (StateBits == ConnStateLanes * EccDataBits)
    else $fatal(1, "flt_conn: state is %0d bits", StateBits);
    assert (Depth % 32 == 0 && Depth >= 64)
    else $fatal(1, "flt_conn: conn_count must be a multiple of 32");
  end

  a_issue_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |=> !issue)
  else $error("flt_conn: events issued in adjacent cycles");

  a_no_issue_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy |-> !issue)
  else $error("flt_conn: event issued during the state clear");

  a_read_returns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid == ram_rvalid)
  else $error("flt_conn: state read out of step with the pipeline");

  a_conn_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> 32'(issue_event.conn.id) < Depth)
  else $error("flt_conn: connection %0d out of range", issue_event.conn.id);

  a_other_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    other_valid_i |-> other_i.kind inside {EV_PLACE_FAIL, EV_READ_FAIL, EV_CREDIT, EV_SEND_TAIL})
  else $error("flt_conn: unsupported event kind %0d", other_i.kind);

  a_commit_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_valid_i && !commit_ready_o |=> commit_valid_i && $stable(
      commit_i
  ))
  else $error("flt_conn: commit event changed while waiting");

  a_other_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    other_valid_i && !other_ready_o |=> other_valid_i && $stable(
      other_i
  ))
  else $error("flt_conn: other event changed while waiting");

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("flt_conn: command changed while waiting");

  a_sent_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_sent_valid_i && !seg_sent_ready_o |=> seg_sent_valid_i && $stable(
      seg_sent_i
  ))
  else $error("flt_conn: sent record changed while waiting");

  a_credit_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) exc_credit_i |-> credits != '1)
  else $error("flt_conn: exception credit counter overflow");

  a_credit_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid && take_credit |-> credits != '0)
  else $error("flt_conn: exception posted without a credit");

  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_rsp_valid_o |-> $past(cmd_pending))
  else $error("flt_conn: command response without a command");

  a_quarantine_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(quar_count_o) == $countones(
      quarantine
  ))
  else $error("flt_conn: quarantine count differs from the bitmap");

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {dec_valid_o, buf_valid_o, ack_valid_o, exc_valid_o, cmd_rsp_valid_o, drain_valid_o}
  ))
  else $error("flt_conn: unknown output valid");

  a_commit_drain_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_ready_o |-> !drain_hold_i)
  else $error("flt_conn: commit taken without room for a drain");

  a_ooo_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> ooo_ready)
  else $error("flt_conn: event issued without room in the island store");

  a_no_issue_on_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> !issue)
  else $error("flt_conn: event issued while a receiver holds");

  a_result_per_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid == ooo_res_valid)
  else $error("flt_conn: island result out of step with the pipeline");

  a_init_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy == !ooo_init_done)
  else $error("flt_conn: state and island clears out of step");

  a_forward_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_near_n == !check_near && check_far_n == !check_far &&
        check_any == (check_near || check_far) && check_any_n == !check_any)
  else $error("flt_conn: forwarding select copies differ");

  a_insert_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_valid && update_act == flt_ooo_pkg::ACT_INSERT |-> ooo_enable)
  else $error("flt_conn: island insert with the store disabled");

  a_admit_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_req_valid_o |-> admit_req_ready_i)
  else $error("flt_conn: admission request without room");

  a_admit_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_rsp_valid_i == check_asks)
  else $error("flt_conn: admission answer out of step with the pipeline");

  a_admit_conn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_asks |-> admit_rsp_i.conn == check_event.conn.id)
  else $error("flt_conn: admission answer for another connection");

  // COVER
  c_forward_near :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_near);

  c_forward_far :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_valid && check_far);

  c_quarantine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check_new_error);
`endif

endmodule
