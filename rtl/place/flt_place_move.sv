// Ring-data mover: buffer rows to host bursts, realigned, with CRC-32C.
module flt_place_move
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type burst_t = flt_pkg::place_burst_t,
    parameter type burst_rsp_t = flt_pkg::place_burst_rsp_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // ingress writer progress
    input  logic          progress_valid_i,
    input  buf_progress_t progress_i,
    // bursts in issue order
    input  logic          burst_valid_i,
    output logic          burst_ready_o,
    input  burst_t        burst_i,
    // one response per burst, in issue order, no ready
    output logic          rsp_valid_o,
    output burst_rsp_t    rsp_o,
    // segment buffer reads; tag bit 7 stays zero
    output logic          rd_req_valid_o,
    input  logic          rd_req_ready_i,
    output buf_read_req_t rd_req_o,
    input  logic          rd_rsp_valid_i,
    output logic          rd_rsp_ready_o,
    input  buf_read_rsp_t rd_rsp_i,
    // AXI write client, one ID
    output logic          wr_req_valid_o,
    input  logic          wr_req_ready_i,
    output axi_wr_req_t   wr_req_o,
    output logic          wr_beat_valid_o,
    input  logic          wr_beat_ready_i,
    output axi_wr_beat_t  wr_beat_o,
    input  logic          wr_rsp_valid_i,
    input  axi_wr_rsp_t   wr_rsp_i
);

endmodule
