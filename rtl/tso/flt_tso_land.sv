// Read data into the transmit buffer, with a payload sum per segment.
module flt_tso_land #(
    parameter type rd_rsp_t = flt_pkg::axi_rd_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // READ DATA, TAKEN IN THE CYCLE IT IS VALID
    input logic    rd_rsp_valid_i,
    // Segments count their own beats, so the last flag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input rd_rsp_t rd_rsp_i,
    // verilator lint_on UNUSEDSIGNAL

    // BEATS OF BURSTS NOT READ, ONLY IN CYCLES WITHOUT READ DATA
    input logic                        void_valid_i,
    // The spare bits of the tag are not used
    // verilator lint_off UNUSEDSIGNAL
    input flt_tso_pkg::tso_tag_t       void_tag_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  [3:0] void_beat_i,

    // SEGMENT TABLE
    input logic                  [   flt_tso_pkg::SegSlots-1:0] seg_valid_i,
    input flt_tso_pkg::tso_seg_t [   flt_tso_pkg::SegSlots-1:0] seg_i,
    input logic                                                 alloc_i,       // slot cleared
    input logic                  [flt_tso_pkg::SegSlotBits-1:0] alloc_slot_i,
    input logic                                                 trim_i,        // front trimmed
    input logic                  [flt_tso_pkg::SegSlotBits-1:0] trim_slot_i,

    // BUFFER WRITE
    output logic                                buf_wr_en_o,
    output logic [flt_tso_pkg::BufBeatBits-1:0] buf_wr_addr_o,
    output logic [       flt_pkg::BeatBits-1:0] buf_wr_data_o,

    // SEGMENT STATUS
    output flt_tso_pkg::tso_seg_status_t [flt_tso_pkg::SegSlots-1:0] status_o
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  typedef logic [SegSlotBits-1:0] slot_t;
  typedef logic [BufBeatBits-1:0] buf_index_t;

  // STAGE 1: BUFFER WRITE AND POSITION IN THE SEGMENTS
  logic                      one_valid_q;
  logic       [BeatBits-1:0] one_data_q;
  buf_index_t                one_beat_q;
  slot_t                     one_slot_q;
  axi_resp_e                 one_resp_q;
  // verilator lint_off UNUSEDSIGNAL
  tso_tag_t                  tag;
  // verilator lint_on UNUSEDSIGNAL

  assign tag = tso_tag_t'(rd_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) one_valid_q <= 1'b0;
    else one_valid_q <= rd_rsp_valid_i || void_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      one_data_q <= rd_rsp_i.data;
      one_beat_q <= tag.beat + buf_index_t'(rd_rsp_i.beat);
      one_slot_q <= tag.slot;
      // EXOKAY counts as OKAY
      one_resp_q <= rd_rsp_i.resp == RESP_EXOKAY ? RESP_OKAY : rd_rsp_i.resp;
    end else if (void_valid_i) begin
      one_data_q <= '0;
      one_beat_q <= void_tag_i.beat + buf_index_t'(void_beat_i);
      one_slot_q <= void_tag_i.slot;
      one_resp_q <= RESP_OKAY;
    end
  end

  assign buf_wr_en_o   = one_valid_q;
  assign buf_wr_addr_o = one_beat_q;
  assign buf_wr_data_o = one_data_q;

  // The beat holds bytes of the tag segment, of the one before it, or of
  // both. The tag segment ends in this burst, so it stays live until the
  // burst's last beat. The one before is only looked at when the beat holds
  // its bytes, so it is live as well.
  slot_t    prev_slot;
  tso_seg_t this_seg;
  tso_seg_t prev_seg;

  assign prev_slot = one_slot_q - slot_t'(1);
  assign this_seg  = seg_i[one_slot_q];
  assign prev_seg  = seg_i[prev_slot];

  logic                          two_valid_q;
  logic        [   BeatBits-1:0] two_data_q;
  slot_t                         two_slot_q;
  axi_resp_e                     two_resp_q;
  logic signed [BufBeatBits-1:0] two_this_offset_q;  // -16 to 283
  buf_index_t                    two_prev_offset_q;
  // Only the positions of the two segments are used here
  // verilator lint_off UNUSEDSIGNAL
  tso_seg_t                      two_this_q;
  tso_seg_t                      two_prev_q;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) two_valid_q <= 1'b0;
    else two_valid_q <= one_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (one_valid_q) begin
      two_data_q        <= one_data_q;
      two_slot_q        <= one_slot_q;
      two_resp_q        <= one_resp_q;
      two_this_offset_q <= $signed(one_beat_q - this_seg.buf_start);
      two_prev_offset_q <= one_beat_q - prev_seg.buf_start;
      two_this_q        <= this_seg;
      two_prev_q        <= prev_seg;
    end
  end

  // STAGE 2: MEMBERSHIP, MASKS AND SUMS
  // Membership follows the beats a segment was cut with, and the sum only
  // the bytes it sends, from skip_beats and send_lane on.
  logic                 this_hit;
  logic                 prev_hit;
  logic                 this_sent;  // the beat holds bytes that the segment sends
  logic                 prev_sent;
  logic [BeatBytes-1:0] this_mask;
  logic [BeatBytes-1:0] prev_mask;

  always_comb begin
    this_hit = two_this_offset_q >= 0;
    prev_hit = two_this_offset_q < 0
               || two_this_offset_q == 0 && two_this_q.start_lane != '0 && !two_this_q.first;
    this_sent = two_this_offset_q >= $signed({1'b0, two_this_q.skip_beats});
    prev_sent = two_prev_offset_q >= buf_index_t'(two_prev_q.skip_beats);
    this_mask = this_sent ? '1 : '0;
    if (two_this_offset_q == $signed({1'b0, two_this_q.skip_beats}))
      this_mask &= lanes_from(two_this_q.send_lane);
    if (two_this_offset_q == $signed({1'b0, two_this_q.beats_m1}))
      this_mask &= lanes_to(two_this_q.end_lane);
    prev_mask = prev_sent ? '1 : '0;
    if (two_prev_offset_q == buf_index_t'(two_prev_q.skip_beats))
      prev_mask &= lanes_from(two_prev_q.send_lane);
    if (two_prev_offset_q == buf_index_t'(two_prev_q.beats_m1))
      prev_mask &= lanes_to(two_prev_q.end_lane);
  end

  logic [ SegSlots-1:0] hit;
  logic [ SegSlots-1:0] sent;
  logic [BeatBytes-1:0] mask[SegSlots];

  always_comb begin
    for (int unsigned s = 0; s < SegSlots; s++) begin
      hit[s]  = 1'b0;
      sent[s] = 1'b0;
      mask[s] = '0;
      if (two_valid_q && this_hit && slot_t'(s) == two_slot_q) begin
        hit[s]  = 1'b1;
        sent[s] = this_sent;
        mask[s] = this_mask;
      end
      if (two_valid_q && prev_hit && slot_t'(s) == two_slot_q - slot_t'(1)) begin
        hit[s]  = 1'b1;
        sent[s] = prev_sent;
        mask[s] = prev_mask;
      end
    end
  end

  // RESTART AFTER A TRIM
  // Beats below the new start may already have been summed. The sum
  // therefore starts again with the first beat at or past that start, which
  // is read only after the trim. The flag is set a cycle after the trim, so
  // that a beat still masked by the old start, which hits in that cycle,
  // cannot clear it.
  logic                 trim_q;
  slot_t                trim_slot_q;
  logic  [SegSlots-1:0] restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) trim_q <= 1'b0;
    else trim_q <= trim_i;
  end

  always_ff @(posedge clk_i) begin
    trim_slot_q <= trim_slot_i;
  end

  // PER-SEGMENT STATE
  logic [SegBeatBits-1:0] landed_q  [SegSlots];
  logic [   SegSlots-1:0] sum_valid;
  logic [           15:0] sum       [SegSlots];

  for (genvar s = 0; s < SegSlots; s++) begin : g_slot
    logic first;
    logic last;

    assign first = landed_q[s] == '0 || restart_q[s] && sent[s];
    assign last  = landed_q[s] == seg_i[s].beats_m1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) restart_q[s] <= 1'b0;
      else if (trim_q && trim_slot_q == slot_t'(s)) restart_q[s] <= 1'b1;
      else if (alloc_i && alloc_slot_i == slot_t'(s) || hit[s] && sent[s]) restart_q[s] <= 1'b0;
    end

    // Order does not matter to the sum, so beats are added as they land.
    flt_csum_acc #(
        .DATA_BYTES(BeatBytes)
    ) u_sum (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (hit[s]),
        .in_first_i (first),
        .in_last_i  (last),
        .in_data_i  (two_data_q),
        .in_mask_i  (mask[s]),
        .out_valid_o(sum_valid[s]),
        .out_sum_o  (sum[s])
    );

    logic             ready_q;
    logic             error_q;
    axi_resp_e        resp_q;
    logic      [15:0] sum_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        landed_q[s] <= '0;
        ready_q     <= 1'b0;
        error_q     <= 1'b0;
        resp_q      <= RESP_OKAY;
      end else if (alloc_i && alloc_slot_i == slot_t'(s)) begin
        landed_q[s] <= '0;
        ready_q     <= 1'b0;
        error_q     <= 1'b0;
        resp_q      <= RESP_OKAY;
      end else begin
        if (hit[s]) landed_q[s] <= landed_q[s] + 1'b1;
        if (sum_valid[s]) ready_q <= 1'b1;
        if (hit[s] && two_resp_q != RESP_OKAY && !error_q) begin
          error_q <= 1'b1;
          resp_q  <= two_resp_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (sum_valid[s]) sum_q <= sum[s];
    end

    assign status_o[s] = '{ready: ready_q, error: error_q, resp: resp_q, sum: sum_q};

`ifndef SYNTHESIS
    no_extra_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      hit[s] |-> seg_valid_i[s] && !ready_q && landed_q[s] <= seg_i[s].beats_m1);
`endif
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  prev_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    two_valid_q && prev_hit |-> two_prev_offset_q <= buf_index_t'(two_prev_q.beats_m1))
  else
    $error(
        "flt_tso_land: beat %0d of slot %0d outside the segment before",
        two_prev_offset_q,
        two_slot_q
    );

  this_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    two_valid_q |-> two_this_offset_q >= -16 && two_this_offset_q <= $signed(
      {1'b0, two_this_q.beats_m1}
  ));

  tag_slot_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_valid_q |-> seg_valid_i[one_slot_q]);

  prev_slot_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    two_valid_q && prev_hit |-> seg_valid_i[two_slot_q-slot_t'(1)]);

  void_in_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(void_valid_i && rd_rsp_valid_i));

  alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !hit[alloc_slot_i]);

  trim_before_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trim_i |-> seg_valid_i[trim_slot_i] && !status_o[trim_slot_i].ready && !(alloc_i
                                                                          && alloc_slot_i == trim_slot_i))
  else
    $error(
        "flt_tso_land: trim of slot %0d, valid %0d, ready %0d, landed %0d of %0d",
        trim_slot_i,
        seg_valid_i[trim_slot_i],
        status_o[trim_slot_i].ready,
        landed_q[trim_slot_i],
        seg_i[trim_slot_i].beats_m1
    );
`endif

endmodule
