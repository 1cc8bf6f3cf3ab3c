// Segment buffer address of a buffer row, in two pipeline stages.
module flt_bufmgr_addr #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type payload_t = logic,
    localparam int unsigned BankRowBits = $clog2(CFG.seg_rows / flt_pkg::Banks)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  flt_pkg::buf_num_t [     flt_pkg::Pools-1:1]                  pool_base_i,
    input  logic              [     flt_pkg::Pools-1:0][BankRowBits-1:0] pool_offset_i,
    input  logic                                                         in_valid_i,
    output logic                                                         in_ready_o,
    input  flt_pkg::buf_num_t                                            in_num_i,
    input  logic              [flt_pkg::BufRowBits-1:0]                  in_row_i,
    input  payload_t                                                     in_payload_i,
    output logic                                                         out_valid_o,
    input  logic                                                         out_ready_i,
    output flt_pkg::pool_t                                               out_pool_o,
    output flt_pkg::buf_num_t                                            out_num_o,
    output logic              [flt_pkg::BufRowBits-1:0]                  out_row_o,
    output logic              [                    1:0]                  out_bank_o,
    output logic              [        BankRowBits-1:0]                  out_bank_row_o,
    output payload_t                                                     out_payload_o
);

  import flt_pkg::*;

  // Bank row = offset[pool] + buffer * (pool rows / 4) + row / 4. The offsets
  // are computed at configuration so that no stage needs more than one add.
  logic                                        advance;
  logic                                        valid_q;
  pool_t                                       pool_q;
  buf_num_t                                    num_q;
  logic     [ BufRowBits-1:0]                  row_q;
  logic     [            1:0]                  bank_q;
  logic     [BankRowBits-1:0]                  times36_q;
  logic     [      Pools-1:0][BankRowBits-1:0] partial_q;
  payload_t                                    payload_q;
  logic     [BankRowBits-1:0]                  scaled;

  assign advance    = !out_valid_o || out_ready_i;
  assign in_ready_o = advance;

  // STAGE 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (advance) begin
      valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && in_valid_i) begin
      if (in_num_i >= pool_base_i[2]) pool_q <= 2'd2;
      else if (in_num_i >= pool_base_i[1]) pool_q <= 2'd1;
      else pool_q <= 2'd0;
      num_q     <= in_num_i;
      row_q     <= in_row_i;
      bank_q    <= in_row_i[1:0] + in_num_i[1:0];
      times36_q <= BankRowBits'({in_num_i, 5'b0}) + BankRowBits'({in_num_i, 2'b0});
      for (int unsigned pool = 0; pool < Pools; pool++) begin
        partial_q[pool] <= pool_offset_i[pool] + BankRowBits'(in_row_i[BufRowBits-1:2]);
      end
      payload_q <= in_payload_i;
    end
  end

  // STAGE 2
  always_comb begin
    unique case (pool_q)
      2'd0:    scaled = BankRowBits'(num_q);
      2'd1:    scaled = BankRowBits'({num_q, 3'b0});
      default: scaled = times36_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else if (advance) begin
      out_valid_o <= valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && valid_q) begin
      out_pool_o     <= pool_q;
      out_num_o      <= num_q;
      out_row_o      <= row_q;
      out_bank_o     <= bank_q;
      out_bank_row_o <= scaled + partial_q[pool_q];
      out_payload_o  <= payload_q;
    end
  end

  // ASSERTIONS
  a_pool_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_ready_o |-> 32'(in_row_i) < PoolRows[Pools-1])
  else $error("flt_bufmgr_addr: row %0d beyond every pool", in_row_i);

  a_row_in_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> 32'(out_row_o) < PoolRows[out_pool_o])
  else $error("flt_bufmgr_addr: row %0d beyond a pool %0d buffer", out_row_o, out_pool_o);

  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_bank_row_o
  ) && $stable(
      out_bank_o
  ))
  else $error("flt_bufmgr_addr: output changed while stalled");

endmodule
