// Host queues of placement: exception and pass-through records, receive completions.
module flt_place_host
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type exc_t = flt_pkg::conn_exception_t,
    parameter type cmpl_t = flt_pkg::rx_cmpl_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tick_i,
    // configuration
    input  ring_cfg_t                rc_ring_i,
    input  ring_cfg_t                ex_ring_i,
    input  ring_cfg_t                pr_ring_i,
    input  logic      [        31:0] rc_cons_i,
    input  logic      [        31:0] ex_prod_i,
    input  logic      [        31:0] pr_prod_i,
    output logic      [        31:0] rc_prod_o,
    output logic      [        31:0] ex_cons_o,
    output logic      [        31:0] pr_cons_o,
    input  logic      [        15:0] irq_mod_count_i,
    input  logic      [        15:0] irq_mod_time_i,
    // exception posts behind credits
    input  logic                     exc_valid_i,
    input  exc_t                     exc_i,
    output logic                     exc_credit_o,
    // pass-through frames; a frame finding ready low is dropped by dispatch
    input  logic                     pass_valid_i,
    output logic                     pass_ready_o,
    input  pass_frame_t              pass_i,
    // receive completions from placement control
    input  logic                     cmpl_valid_i,
    output logic                     cmpl_ready_o,
    input  cmpl_t                    cmpl_i,
    // segment buffer reads; tag bit 7 stays zero
    output logic                     rd_req_valid_o,
    input  logic                     rd_req_ready_i,
    output buf_read_req_t            rd_req_o,
    input  logic                     rd_rsp_valid_i,
    output logic                     rd_rsp_ready_o,
    input  buf_read_rsp_t            rd_rsp_i,
    // buffer frees after the copy
    output logic                     free_valid_o,
    input  logic                     free_ready_i,
    output buf_desc_req_t            free_o,
    // AXI write client
    output logic                     wr_req_valid_o,
    input  logic                     wr_req_ready_i,
    output axi_wr_req_t              wr_req_o,
    output logic                     wr_beat_valid_o,
    input  logic                     wr_beat_ready_i,
    output axi_wr_beat_t             wr_beat_o,
    input  logic                     wr_rsp_valid_i,
    input  axi_wr_rsp_t              wr_rsp_i,
    // AXI read client, ring entries
    output logic                     rd_axi_valid_o,
    input  logic                     rd_axi_ready_i,
    output axi_rd_req_t              rd_axi_o,
    input  logic                     rd_axi_rsp_valid_i,
    input  axi_rd_rsp_t              rd_axi_rsp_i,
    // events
    output logic      [IrqSources-1:0] irq_event_o,
    output logic      [ ErrCauses-1:0] err_event_o
);

endmodule
