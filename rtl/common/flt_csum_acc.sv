// One's-complement sum over a stream of beats, folded once per message.
module flt_csum_acc #(
    parameter int unsigned DATA_BYTES = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    in_valid_i,
    input  logic                    in_first_i,
    input  logic                    in_last_i,
    input  logic [DATA_BYTES*8-1:0] in_data_i,
    input  logic [  DATA_BYTES-1:0] in_mask_i,
    output logic                    out_valid_o,
    output logic [            15:0] out_sum_o
);

  localparam int unsigned Words = DATA_BYTES / 2;
  localparam int unsigned SumBits = 16 + $clog2(Words);
  localparam int unsigned AccBits = 32;

  localparam int unsigned Levels = flt_pkg::csa_levels(Words);

  // STAGE 1: WORDS TO TWO VECTORS
  logic [SumBits-1:0] beat_sum;
  logic [SumBits-1:0] beat_carry;
  logic [SumBits-1:0] tree_sum;
  logic [SumBits-1:0] tree_carry;
  logic               beat_valid;
  logic               beat_first;
  logic               beat_last;

  // Byte 2w is the high byte of word w, as on the wire.
  always_comb begin
    logic [SumBits-1:0] rows     [Words];
    logic [SumBits-1:0] next_rows[Words];
    logic [SumBits-1:0] a;
    logic [SumBits-1:0] b;
    logic [SumBits-1:0] c;
    logic [        7:0] high;
    logic [        7:0] low;
    for (int unsigned w = 0; w < Words; w++) begin
      high = in_mask_i[2*w] ? in_data_i[16*w+:8] : 8'h00;
      low = in_mask_i[2*w+1] ? in_data_i[16*w+8+:8] : 8'h00;
      rows[w] = SumBits'({high, low});
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      next_rows = rows;
      for (int unsigned g = 0; g < flt_pkg::csa_rows_at(Words, level) / 3; g++) begin
        a = rows[3*g];
        b = rows[3*g+1];
        c = rows[3*g+2];
        next_rows[2*g] = a ^ b ^ c;
        next_rows[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int unsigned r = 0; r < flt_pkg::csa_rows_at(Words, level) % 3; r++) begin
        next_rows[2*(flt_pkg::csa_rows_at(Words, level)/3)+r] = rows[3*(flt_pkg::csa_rows_at(Words, level)/3)+r];
      end
      rows = next_rows;
    end
    tree_sum   = rows[0];
    tree_carry = rows[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      beat_first <= in_first_i;
      beat_last  <= in_last_i;
      beat_sum   <= tree_sum;
      beat_carry <= tree_carry;
    end
  end

  // STAGE 2: ACCUMULATE
  // The carry out of bit 31 is added back at bit 0 one beat later, because 2^32 is 1 modulo 0xFFFF.
  logic [AccBits-1:0] acc;
  logic               acc_carry;
  logic               acc_last;
  logic [AccBits-1:0] acc_base;
  logic [AccBits-1:0] merge_sum;
  logic [AccBits-1:0] merge_carry;
  logic [  AccBits:0] acc_next;

  always_comb begin
    acc_base = beat_first ? '0 : acc;
    merge_sum = acc_base ^ AccBits'(beat_sum) ^ AccBits'(beat_carry);
    merge_carry = ((acc_base & AccBits'(beat_sum)) | (acc_base & AccBits'(beat_carry))
                 | (AccBits'(beat_sum) & AccBits'(beat_carry))) << 1;
    acc_next = {1'b0, merge_sum} + {1'b0, merge_carry} + (AccBits + 1)'(!beat_first && acc_carry);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_last <= 1'b0;
    end else begin
      acc_last <= beat_valid && beat_last;
    end
  end

  // The shift of merge_carry drops nothing, because the beat vectors are only SumBits wide.
  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      acc       <= acc_next[AccBits-1:0];
      acc_carry <= acc_next[AccBits];
    end
  end

  // STAGE 3: FOLD
  logic [16:0] fold_sum;
  logic [16:0] fold_wrapped;

  always_comb begin
    fold_sum     = {1'b0, acc[31:16]} + {1'b0, acc[15:0]} + 17'(acc_carry);
    fold_wrapped = {1'b0, fold_sum[15:0]} + 17'(fold_sum[16]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= acc_last;
    end
  end

  // A wrapped result of 0x10000 stands for 1.
  always_ff @(posedge clk_i) begin
    if (acc_last) begin
      out_sum_o <= fold_wrapped[15:0] | 16'(fold_wrapped[16]);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DATA_BYTES >= 4 && DATA_BYTES % 2 == 0 && SumBits < AccBits)
    else $fatal(1, "flt_csum_acc: DATA_BYTES must be even and at least 4");
  end

  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o))
  else $error("flt_csum_acc: out_valid_o unknown");
`endif

endmodule
