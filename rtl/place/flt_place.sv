// Host placement: ring data, ACK gate, completions, exception and pass-through records.
module flt_place
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type spec_t = flt_pkg::place_spec_t,
    parameter type dec_t = flt_pkg::conn_decision_t,
    parameter type ack_t = flt_pkg::ack_req_t,
    parameter type exc_t = flt_pkg::conn_exception_t,
    parameter type ctx_cmd_t = flt_pkg::place_ctx_cmd_t,
    parameter type ctx_rsp_t = flt_pkg::place_ctx_rsp_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    output logic                               init_done_o,
    input  logic                               tick_i,           // one pulse per timer tick
    // configuration
    input  ring_cfg_t                          rc_ring_i,
    input  ring_cfg_t                          ex_ring_i,
    input  ring_cfg_t                          pr_ring_i,
    input  logic             [           31:0] rc_cons_i,
    input  logic             [           31:0] ex_prod_i,
    input  logic             [           31:0] pr_prod_i,
    output logic             [           31:0] rc_prod_o,
    output logic             [           31:0] ex_cons_o,
    output logic             [           31:0] pr_cons_o,
    input  logic             [           15:0] irq_mod_count_i,
    input  logic             [           15:0] irq_mod_time_i,
    // header phase, from dispatch; a frame not taken is not speculated
    input  logic                               spec_valid_i,
    input  spec_t                              spec_i,
    // ingress writer progress
    input  logic                               progress_valid_i,
    input  buf_progress_t                      progress_i,
    // connection pipeline outputs, one event's worth every two cycles, no ready
    input  logic                               dec_valid_i,
    input  dec_t                               dec_i,
    input  logic                               buf_valid_i,
    input  conn_buf_t                          buf_i,
    input  logic                               ack_valid_i,
    input  ack_t                               ack_i,
    input  logic                               exc_valid_i,
    input  exc_t                               exc_i,
    output logic                               exc_credit_o,
    // placement failures and receive credits towards the connection pipeline
    output logic                               other_valid_o,
    input  logic                               other_ready_i,
    output conn_other_t                        other_o,
    // receive credit doorbells
    input  logic                               credit_valid_i,
    output logic                               credit_ready_o,
    input  doorbell_t                          credit_i,
    // pass-through frames from dispatch; a frame finding ready low is dropped
    input  logic                               pass_valid_i,
    output logic                               pass_ready_o,
    input  pass_frame_t                        pass_i,
    // context commands from the command queue
    input  logic                               ctx_valid_i,
    output logic                               ctx_ready_o,
    input  ctx_cmd_t                           ctx_i,
    output logic                               ctx_done_o,
    output ctx_rsp_t                           ctx_rsp_o,
    // released ACKs
    output logic                               ack_valid_o,
    input  logic                               ack_ready_i,
    output ack_t                               ack_o,
    // segment buffer reads and frees
    output logic                               rd_req_valid_o,
    input  logic                               rd_req_ready_i,
    output buf_read_req_t                      rd_req_o,
    input  logic                               rd_rsp_valid_i,
    output logic                               rd_rsp_ready_o,
    input  buf_read_rsp_t                      rd_rsp_i,
    output logic                               free_valid_o,
    input  logic                               free_ready_i,
    output buf_desc_req_t                      free_o,
    // AXI write clients: 0 ring data, 1 records and frames
    output logic             [            1:0] wr_req_valid_o,
    input  logic             [            1:0] wr_req_ready_i,
    output axi_wr_req_t                        wr_req_o       [2],
    output logic             [            1:0] wr_beat_valid_o,
    input  logic             [            1:0] wr_beat_ready_i,
    output axi_wr_beat_t                       wr_beat_o      [2],
    input  logic             [            1:0] wr_rsp_valid_i,
    input  axi_wr_rsp_t                        wr_rsp_i,
    // AXI read client: ring entries of the exception and pass-through rings
    output logic                               rd_axi_valid_o,
    input  logic                               rd_axi_ready_i,
    output axi_rd_req_t                        rd_axi_o,
    input  logic                               rd_axi_rsp_valid_i,
    input  axi_rd_rsp_t                        rd_axi_rsp_i,
    // events
    output logic             [IrqSources-1:0]  irq_event_o,      // RX_COMPLETION, EXCEPTION, PASS_RX
    output logic             [ ErrCauses-1:0]  err_event_o,      // EXC_AXI, PASS_RX_AXI, COMPLETION_AXI
    output logic                               stale_o
);

endmodule
