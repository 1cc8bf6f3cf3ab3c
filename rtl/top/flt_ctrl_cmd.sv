// Command queue: fetches host commands in ring order and carries them out across the units.
module flt_ctrl_cmd
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type ctx_cmd_t = flt_pkg::place_ctx_cmd_t,
    parameter type ctx_rsp_t = flt_pkg::place_ctx_rsp_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 run_i,           // enabled and tables initialized
    // rings
    input  ring_cfg_t            cmd_ring_i,
    input  logic          [31:0] cmd_prod_i,
    output logic          [31:0] cmd_cons_o,
    input  ring_cfg_t            cc_ring_i,
    input  logic          [31:0] cc_cons_i,
    output logic          [31:0] cc_prod_o,
    output logic                 idle_o,          // STATUS.CMD_IDLE
    // AXI read client: command entries and connection blocks
    output logic                 rd_valid_o,
    input  logic                 rd_ready_i,
    output axi_rd_req_t          rd_o,
    input  logic                 rd_rsp_valid_i,
    input  axi_rd_rsp_t          rd_rsp_i,
    // AXI write client: command completions and retrieved blocks
    output logic                 wr_req_valid_o,
    input  logic                 wr_req_ready_i,
    output axi_wr_req_t          wr_req_o,
    output logic                 wr_beat_valid_o,
    input  logic                 wr_beat_ready_i,
    output axi_wr_beat_t         wr_beat_o,
    input  logic                 wr_rsp_valid_i,
    input  axi_wr_rsp_t          wr_rsp_i,
    // lookup table
    output logic                 lookup_valid_o,
    input  logic                 lookup_ready_i,
    output lookup_cmd_t          lookup_o,
    input  logic                 lookup_done_i,
    input  logic                 lookup_ok_i,
    // connection pipeline
    output logic                 conn_valid_o,
    input  logic                 conn_ready_i,
    output conn_cmd_t            conn_o,
    input  logic                 conn_rsp_valid_i,
    input  conn_cmd_rsp_t        conn_rsp_i,
    // placement context
    output logic                 ctx_valid_o,
    input  logic                 ctx_ready_i,
    output ctx_cmd_t             ctx_o,
    input  logic                 ctx_done_i,
    input  ctx_rsp_t             ctx_rsp_i,
    // header template
    output logic                 tpl_valid_o,
    input  logic                 tpl_ready_i,
    output conn_id_t             tpl_conn_o,
    output ack_template_t        tpl_o,
    // release walker, for held island chains
    output logic                 walk_valid_o,
    input  logic                 walk_ready_i,
    output buf_walk_req_t        walk_o,
    input  logic                 walk_done_i,
    // events
    output logic                 done_o,          // IRQ CMD_DONE
    output logic                 axi_error_o      // ERR_CAUSE CMD_AXI
);

endmodule
