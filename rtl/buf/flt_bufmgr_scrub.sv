// Segment buffer scrubber: clears the banks at start, then rewrites corrected rows in idle slots.
module flt_bufmgr_scrub #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned BankRows = CFG.seg_rows / flt_pkg::Banks,
    localparam int unsigned BankRowBits = $clog2(BankRows)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,  // layout accepted
    output logic clear_done_o,
    // idle-slot access to each bank
    output logic [flt_pkg::Banks-1:0] valid_o,
    output logic write_o,
    output logic [BankRowBits-1:0] row_o,
    output logic [flt_pkg::RowBits-1:0] data_o,
    input logic [flt_pkg::Banks-1:0] grant_i,
    // row writes by the ingress writer and the free lists
    input logic [flt_pkg::Banks-1:0] written_valid_i,
    input logic [flt_pkg::Banks-1:0][BankRowBits-1:0] written_row_i,
    // bank read data, two cycles after a grant
    input logic [flt_pkg::Banks-1:0][flt_pkg::RowBits-1:0] rdata_i,
    input logic [flt_pkg::Banks-1:0] corrected_i,
    input logic [flt_pkg::Banks-1:0] uncorrectable_i,
    // events
    output logic corrected_o,
    output logic uncorrectable_o,
    output logic cancelled_o,  // write-back dropped
    output logic sweep_done_o
);

  import flt_pkg::*;

  typedef enum logic [2:0] {
    SCRUB_OFF,
    SCRUB_CLEAR,
    SCRUB_READ,
    SCRUB_WAIT,
    SCRUB_WRITE
  } scrub_state_e;

  scrub_state_e                   state_q;
  logic         [      Banks-1:0] cleared_q;  // banks done with the current row
  logic         [BankRowBits-1:0] row_q;
  logic         [            1:0] bank_q;
  logic                           wait_q;
  logic                           dirty_q;
  logic         [    RowBits-1:0] held_q;
  logic                           hit;
  logic                           arrived;
  logic                           advance;
  logic                           last_row;

  // REQUESTS
  always_comb begin
    valid_o = '0;
    write_o = 1'b0;
    unique case (state_q)
      SCRUB_CLEAR: begin
        valid_o = ~cleared_q;
        write_o = 1'b1;
      end
      SCRUB_READ: valid_o[bank_q] = 1'b1;
      SCRUB_WRITE: begin
        valid_o[bank_q] = !dirty_q;
        write_o = 1'b1;
      end
      default: ;
    endcase
  end

  assign row_o    = row_q;
  assign data_o   = state_q == SCRUB_CLEAR ? '0 : held_q;

  // HAZARD
  // A row written between our read and our write-back holds newer data, so
  // the write-back is dropped. The arbiter never grants us beside another
  // write of the same bank, so the grant cycles need no check.
  assign hit      = written_valid_i[bank_q] && written_row_i[bank_q] == row_q;
  assign arrived  = state_q == SCRUB_WAIT && !wait_q;
  assign last_row = 32'(row_q) == BankRows - 1;

  always_comb begin
    advance = 1'b0;
    if (arrived) begin
      advance = uncorrectable_i[bank_q] || !corrected_i[bank_q] || dirty_q || hit;
    end else if (state_q == SCRUB_WRITE) begin
      advance = dirty_q || grant_i[bank_q];
    end
  end

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SCRUB_OFF;
      cleared_q       <= '0;
      row_q           <= '0;
      bank_q          <= '0;
      wait_q          <= 1'b0;
      dirty_q         <= 1'b0;
      clear_done_o    <= 1'b0;
      corrected_o     <= 1'b0;
      uncorrectable_o <= 1'b0;
      cancelled_o     <= 1'b0;
      sweep_done_o    <= 1'b0;
    end else begin
      corrected_o <= arrived && corrected_i[bank_q];
      uncorrectable_o <= arrived && uncorrectable_i[bank_q];
      cancelled_o     <= (arrived && corrected_i[bank_q] && (dirty_q || hit))
                      || (state_q == SCRUB_WRITE && dirty_q);
      sweep_done_o <= advance && bank_q == 2'd3 && last_row;

      if (state_q == SCRUB_WAIT || state_q == SCRUB_WRITE) begin
        if (hit) dirty_q <= 1'b1;
      end

      unique case (state_q)
        SCRUB_OFF: begin
          if (start_i) begin
            state_q   <= SCRUB_CLEAR;
            cleared_q <= '0;
            row_q     <= '0;
          end
        end
        SCRUB_CLEAR: begin
          if ((cleared_q | grant_i) == '1) begin
            cleared_q <= '0;
            row_q     <= row_q + 1'b1;
            if (last_row) begin
              state_q      <= SCRUB_READ;
              row_q        <= '0;
              bank_q       <= '0;
              clear_done_o <= 1'b1;
            end
          end else begin
            cleared_q <= cleared_q | grant_i;
          end
        end
        SCRUB_READ: begin
          if (grant_i[bank_q]) begin
            state_q <= SCRUB_WAIT;
            wait_q  <= 1'b1;
            dirty_q <= 1'b0;
          end
        end
        SCRUB_WAIT: begin
          wait_q <= 1'b0;
          if (arrived && !advance) state_q <= SCRUB_WRITE;
        end
        default: ;
      endcase

      if (advance) begin
        state_q <= SCRUB_READ;
        bank_q  <= bank_q + 1'b1;
        if (bank_q == 2'd3) row_q <= last_row ? '0 : row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrived) held_q <= rdata_i[bank_q];
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.seg_rows % Banks == 0 && 2 ** BankRowBits == BankRows)
    else $fatal(1, "flt_bufmgr_scrub: bank rows must be a power of two");
  end

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & ~valid_o) == '0)
  else $error("flt_bufmgr_scrub: grant without a request");

  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == SCRUB_CLEAR |-> written_valid_i == '0)
  else $error("flt_bufmgr_scrub: bank written while it is being cleared");

  a_granted_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_i & written_valid_i) == '0)
  else $error("flt_bufmgr_scrub: granted beside another write of the bank");

  a_no_uncorrectable_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arrived && uncorrectable_i[bank_q] |=> state_q != SCRUB_WRITE)
  else $error("flt_bufmgr_scrub: write-back of an uncorrectable row");

  a_done_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_done_o |=> clear_done_o)
  else $error("flt_bufmgr_scrub: clear_done fell without a reset");
`endif

endmodule
