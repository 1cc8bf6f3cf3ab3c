// Front trim of a read segment that snd_una has entered, with the sum of the bytes it no longer sends.
module flt_tso_front (
    input logic clk_i,
    input logic rst_ni,

    // SEGMENT AT THE DECISION
    input logic [flt_tso_pkg::SegSlotBits-1:0] head_slot_i,
    input flt_tso_pkg::tso_seg_t head_i,
    input logic head_ready_i,  // landed, not to be dropped
    input logic [15:0] head_sum_i,
    input logic una_known_i,  // snd_una of its grant
    input flt_pkg::seq_t una_i,

    // BUFFER READ IN CYCLES THE STREAM LEAVES FREE
    input  logic                                port_free_i,
    output logic                                buf_rd_en_o,
    output logic [flt_tso_pkg::BufBeatBits-1:0] buf_rd_addr_o,
    input  logic [       flt_pkg::BeatBits-1:0] buf_rd_data_i,

    // RESULT
    output logic checked_o,  // the check below is of this head
    output logic trim_o,  // the head must be sent from snd_una
    output logic trim_ready_o,  // trimmed_o and trimmed_sum_o hold that trim
    output flt_tso_pkg::tso_seg_t trimmed_o,
    output logic [15:0] trimmed_sum_o  // payload sum by buffer lane, not yet swapped
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned PosBits = SegBeatBits + 5;  // byte position within the segment's beats

  typedef logic [SegSlotBits-1:0] slot_t;
  typedef logic [BufBeatBits-1:0] buf_index_t;
  typedef logic [PosBits-1:0] pos_t;

  function automatic logic [15:0] fold17(logic [16:0] sum);
    return sum[16] ? sum[15:0] + 16'd1 : sum[15:0];
  endfunction

  // CHECK
  // Three registered stages follow the head slot. A result counts only when
  // every stage saw the same slot and first byte, because a trim of the issue
  // side or a slot write can change the record until the segment has landed.
  logic                   a_valid_q;
  slot_t                  a_slot_q;
  seq_t                   a_seq_q;
  logic                   a_known_q;
  seq_t                   a_una_q;
  logic                   b_valid_q;
  slot_t                  b_slot_q;
  seq_t                   b_seq_q;
  logic                   b_known_q;
  seq_t                   b_una_q;
  seq_t                   b_gap_q;
  logic                   c_valid_q;
  slot_t                  c_slot_q;
  logic                   c_trim_q;
  seq_t                   c_una_q;
  logic  [SegLenBits-1:0] c_length_q;
  pos_t                   c_end_q;  // position of snd_una

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      a_valid_q <= 1'b1;
      b_valid_q <= a_valid_q && a_slot_q == head_slot_i && a_seq_q == head_i.seq;
      c_valid_q <= b_valid_q && b_slot_q == head_slot_i && b_seq_q == head_i.seq;
    end
  end

  always_ff @(posedge clk_i) begin
    a_slot_q <= head_slot_i;
    a_seq_q <= head_i.seq;
    a_known_q <= una_known_i;
    a_una_q <= una_i;

    b_slot_q <= a_slot_q;
    b_seq_q <= a_seq_q;
    b_known_q <= a_known_q;
    b_una_q <= a_una_q;
    b_gap_q <= a_una_q - head_i.seq;

    c_slot_q <= b_slot_q;
    c_una_q <= b_una_q;
    c_trim_q   <= b_known_q && b_gap_q != '0 && b_gap_q[31:SegLenBits] == '0
                  && b_gap_q[SegLenBits-1:0] < head_i.length;
    c_length_q <= head_i.length - b_gap_q[SegLenBits-1:0];
    c_end_q <= {head_i.skip_beats, head_i.send_lane} + PosBits'(b_gap_q[SegLenBits-1:0]);
  end

  assign checked_o = c_valid_q && c_slot_q == head_slot_i;
  assign trim_o    = checked_o && c_trim_q;

  // FRONT SUM
  // The bytes from the first byte sent up to snd_una are read back from the
  // buffer and summed. A walk is not abandoned when its head leaves, and its
  // result is then simply not used.
  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_READ,
    WALK_SUM,
    WALK_DONE
  } walk_state_e;

  walk_state_e                   walk_q;
  slot_t                         walk_slot_q;
  seq_t                          walk_una_q;
  buf_index_t                    walk_base_q;
  logic        [SegBeatBits-1:0] walk_beat_q;
  logic        [SegBeatBits-1:0] walk_first_q;
  logic        [SegBeatBits-1:0] walk_last_q;
  logic        [            4:0] walk_from_q;  // first lane summed
  logic        [            4:0] walk_to_q;  // last lane summed
  tso_seg_t                      trimmed_q;
  logic        [           15:0] rest_q;
  logic                          walk_start;
  logic                          walk_read;
  logic                          walk_end;
  logic                          front_valid;
  logic        [           15:0] front_sum;
  pos_t                          front_last;
  logic                          walk_moved_q;  // the head changed since the walk started

  assign front_last = c_end_q - pos_t'(1);
  assign walk_start = walk_q == WALK_IDLE && trim_o && head_ready_i;
  assign walk_read  = walk_q == WALK_READ && port_free_i;
  assign walk_end   = walk_read && walk_beat_q == walk_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q       <= WALK_IDLE;
      walk_moved_q <= 1'b0;
    end else begin
      if (walk_start) walk_moved_q <= 1'b0;
      else if (head_slot_i != walk_slot_q) walk_moved_q <= 1'b1;
      unique case (walk_q)
        WALK_IDLE: if (walk_start) walk_q <= WALK_READ;
        WALK_READ: if (walk_end) walk_q <= WALK_SUM;
        WALK_SUM:  if (front_valid) walk_q <= WALK_DONE;
        // Taken again when snd_una has moved or the head has changed
        WALK_DONE: if (!trim_ready_o) walk_q <= WALK_IDLE;
        default:   walk_q <= WALK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_start) begin
      walk_slot_q          <= head_slot_i;
      walk_una_q           <= c_una_q;
      walk_base_q          <= head_i.buf_start;
      walk_beat_q          <= head_i.skip_beats;
      walk_first_q         <= head_i.skip_beats;
      walk_last_q          <= front_last[PosBits-1:5];
      walk_from_q          <= head_i.send_lane;
      walk_to_q            <= front_last[4:0];
      trimmed_q            <= head_i;
      trimmed_q.seq        <= c_una_q;
      trimmed_q.length     <= c_length_q;
      trimmed_q.skip_beats <= c_end_q[PosBits-1:5];
      trimmed_q.send_lane  <= c_end_q[4:0];
    end else if (walk_read) begin
      walk_beat_q <= walk_beat_q + SegBeatBits'(1);
    end
    if (walk_q == WALK_SUM && front_valid)
      rest_q <= fold17({1'b0, head_sum_i} + {1'b0, ~front_sum});
  end

  assign buf_rd_en_o   = walk_read;
  assign buf_rd_addr_o = walk_base_q + buf_index_t'(walk_beat_q);

  logic                 sum_valid_q;
  logic                 sum_first_q;
  logic                 sum_last_q;
  logic [BeatBytes-1:0] sum_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sum_valid_q <= 1'b0;
    else sum_valid_q <= walk_read;
  end

  always_ff @(posedge clk_i) begin
    if (walk_read) begin
      logic [BeatBytes-1:0] mask;
      mask = '1;
      if (walk_beat_q == walk_first_q) mask &= lanes_from(walk_from_q);
      if (walk_beat_q == walk_last_q) mask &= lanes_to(walk_to_q);
      sum_first_q <= walk_beat_q == walk_first_q;
      sum_last_q  <= walk_end;
      sum_mask_q  <= mask;
    end
  end

  flt_csum_acc #(
      .DATA_BYTES(BeatBytes)
  ) u_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sum_valid_q),
      .in_first_i (sum_first_q),
      .in_last_i  (sum_last_q),
      .in_data_i  (buf_rd_data_i),
      .in_mask_i  (sum_mask_q),
      .out_valid_o(front_valid),
      .out_sum_o  (front_sum)
  );

  assign trim_ready_o  = walk_q == WALK_DONE && trim_o && !walk_moved_q && walk_slot_q == head_slot_i
                         && walk_una_q == c_una_q;
  assign trimmed_o = trimmed_q;
  assign trimmed_sum_o = rest_q;

`ifndef SYNTHESIS
  // ASSERTIONS
  walk_inside_segment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_start |-> c_end_q[PosBits-1:5] <= head_i.beats_m1 && c_length_q != '0);

  front_sum_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid |-> walk_q == WALK_SUM);
`endif

endmodule
