// AXI4 manager towards host memory, shared by the write and read clients.
module flt_axi #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter int unsigned N_WR = 4,
    parameter int unsigned N_RD = 3,
    parameter int unsigned WR_OUTSTANDING = 32,  // per write client
    parameter logic [N_WR-1:0] WR_AFTER_READS = '1,  // write clients ordered behind earlier reads
    parameter logic [N_RD-1:0] RD_BEFORE_WRITES = '1,  // read clients those writes wait for
    parameter type wr_req_t = flt_pkg::axi_wr_req_t,
    parameter type wr_rsp_t = flt_pkg::axi_wr_rsp_t,
    parameter type rd_req_t = flt_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = flt_pkg::axi_rd_rsp_t,
    localparam int unsigned IdBits = CFG.axi_id_bits,
    localparam int unsigned AddrBits = flt_pkg::AxiAddrBits,
    localparam int unsigned DataBits = flt_pkg::AxiDataBits,
    localparam int unsigned StrbBits = flt_pkg::AxiStrbBits
) (
    input logic clk_i,
    input logic rst_ni,

    // WRITE CLIENTS
    input  logic                  [N_WR-1:0] wr_req_valid_i,
    output logic                  [N_WR-1:0] wr_req_ready_o,
    input  wr_req_t                          wr_req_i       [N_WR],
    input  logic                  [N_WR-1:0] wr_beat_valid_i,
    output logic                  [N_WR-1:0] wr_beat_ready_o,
    input  flt_pkg::axi_wr_beat_t            wr_beat_i      [N_WR],
    output logic                  [N_WR-1:0] wr_rsp_valid_o,
    output wr_rsp_t                          wr_rsp_o,

    // READ CLIENTS
    input  logic    [N_RD-1:0] rd_req_valid_i,
    output logic    [N_RD-1:0] rd_req_ready_o,
    input  rd_req_t            rd_req_i      [N_RD],
    output logic    [N_RD-1:0] rd_rsp_valid_o,
    output rd_rsp_t            rd_rsp_o,

    // AXI4 MANAGER
    output logic [  IdBits-1:0] m_axi_awid,
    output logic [AddrBits-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [DataBits-1:0] m_axi_wdata,
    output logic [StrbBits-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [  IdBits-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    output logic [  IdBits-1:0] m_axi_arid,
    output logic [AddrBits-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [  IdBits-1:0] m_axi_rid,
    input  logic [DataBits-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready
);

  logic [1:0] ar_held;
  logic       ar_taken;

  flt_axi_wr #(
      .CFG           (CFG),
      .N_WR          (N_WR),
      .WR_OUTSTANDING(WR_OUTSTANDING),
      .WR_AFTER_READS(WR_AFTER_READS),
      .wr_req_t      (wr_req_t),
      .wr_rsp_t      (wr_rsp_t)
  ) u_wr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_beat_valid_i(wr_beat_valid_i),
      .wr_beat_ready_o(wr_beat_ready_o),
      .wr_beat_i      (wr_beat_i),
      .wr_rsp_valid_o (wr_rsp_valid_o),
      .wr_rsp_o       (wr_rsp_o),
      .ar_held_i      (ar_held),
      .ar_taken_i     (ar_taken),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready)
  );

  flt_axi_rd #(
      .CFG             (CFG),
      .N_RD            (N_RD),
      .RD_BEFORE_WRITES(RD_BEFORE_WRITES),
      .rd_req_t        (rd_req_t),
      .rd_rsp_t        (rd_rsp_t)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i      (rd_req_i),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_o      (rd_rsp_o),
      .ar_held_o     (ar_held),
      .ar_taken_o    (ar_taken),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

endmodule
