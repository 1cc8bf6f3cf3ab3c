// Pool layout from the buffer counts that software writes before enable.
module flt_bufmgr_cfg #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned BankRowBits = $clog2(CFG.seg_rows / flt_pkg::Banks),
    localparam int unsigned CountBits = flt_pkg::BufBits + 1
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    enable_i,
    input  logic              [flt_pkg::Pools-1:0][  CountBits-1:0] pool_bufs_i,
    output logic                                                    start_o,
    output logic                                                    configured_o,
    output logic                                                    cfg_error_o,
    output logic              [flt_pkg::Pools-1:0][  CountBits-1:0] pool_bufs_o,
    output flt_pkg::buf_num_t [flt_pkg::Pools-1:0]                  pool_base_o,
    output logic              [flt_pkg::Pools-1:0][  CountBits-1:0] pool_end_o,
    output logic              [flt_pkg::Pools-1:0][BankRowBits-1:0] pool_offset_o
);

  import flt_pkg::*;

  localparam int unsigned SumBits = CountBits + 2;
  localparam int unsigned RowSumBits = CountBits + 9;

  typedef enum logic [2:0] {
    CFG_IDLE,
    CFG_SUMS,
    CFG_TOTALS,
    CFG_CHECK,
    CFG_RUN,
    CFG_ERROR
  } cfg_state_e;

  cfg_state_e                   state_q;
  logic       [    SumBits-1:0] base2_q;  // first buffer of pool 2
  logic       [    SumBits-1:0] end2_q;  // one past the last buffer
  logic       [ RowSumBits-1:0] rows01_q;  // rows of pools 0 and 1
  logic       [ RowSumBits-1:0] rows2_q;
  logic       [ RowSumBits-1:0] total_rows_q;
  logic       [BankRowBits-1:0] times36_q;  // bank rows before pool 2 if it started at zero
  logic       [BankRowBits-1:0] offset1_q;
  logic       [BankRowBits-1:0] offset2_q;

  // Offsets are the bank row of buffer zero of each pool as if the pool
  // started at buffer zero, so that the address pipeline needs one add a stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CFG_IDLE;
    end else begin
      unique case (state_q)
        CFG_IDLE: if (enable_i) state_q <= CFG_SUMS;
        CFG_SUMS: state_q <= CFG_TOTALS;
        CFG_TOTALS: state_q <= CFG_CHECK;
        CFG_CHECK: begin
          if (32'(end2_q) <= CFG.buf_count && 32'(total_rows_q) <= CFG.seg_rows) state_q <= CFG_RUN;
          else state_q <= CFG_ERROR;
        end
        default: state_q <= state_q;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      CFG_IDLE: begin
        if (enable_i) pool_bufs_o <= pool_bufs_i;
      end
      CFG_SUMS: begin
        base2_q   <= SumBits'(pool_bufs_o[0]) + SumBits'(pool_bufs_o[1]);
        rows01_q  <= RowSumBits'({pool_bufs_o[0], 2'b0}) + RowSumBits'({pool_bufs_o[1], 5'b0});
        rows2_q   <= RowSumBits'({pool_bufs_o[2], 7'b0}) + RowSumBits'({pool_bufs_o[2], 4'b0});
        offset1_q <= BankRowBits'(pool_bufs_o[0]) - BankRowBits'({pool_bufs_o[0], 3'b0});
      end
      CFG_TOTALS: begin
        end2_q       <= base2_q + SumBits'(pool_bufs_o[2]);
        total_rows_q <= rows01_q + rows2_q;
        times36_q    <= BankRowBits'({base2_q, 5'b0}) + BankRowBits'({base2_q, 2'b0});
      end
      CFG_CHECK: begin
        offset2_q <= BankRowBits'(rows01_q >> 2) - times36_q;
      end
      default: ;
    endcase
  end

  assign start_o      = state_q == CFG_CHECK && 32'(end2_q) <= CFG.buf_count
                     && 32'(total_rows_q) <= CFG.seg_rows;
  assign configured_o = state_q == CFG_RUN;
  assign cfg_error_o = state_q == CFG_ERROR;

  // POOL LAYOUT
  assign pool_base_o[0] = '0;
  assign pool_base_o[1] = buf_num_t'(pool_bufs_o[0]);
  assign pool_base_o[2] = buf_num_t'(base2_q);
  assign pool_end_o[0] = pool_bufs_o[0];
  assign pool_end_o[1] = CountBits'(base2_q);
  assign pool_end_o[2] = CountBits'(end2_q);
  assign pool_offset_o[0] = '0;
  assign pool_offset_o[1] = offset1_q;
  assign pool_offset_o[2] = offset2_q;

  // ASSERTIONS
  a_layout_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    configured_o |-> 32'(end2_q) <= CFG.buf_count && 32'(total_rows_q) <= CFG.seg_rows)
  else $error("flt_bufmgr_cfg: running with a layout that does not fit");

endmodule
