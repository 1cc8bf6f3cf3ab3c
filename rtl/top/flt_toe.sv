// Fairlead-TOE top level, shared by both builds.
module flt_toe
  import flt_pkg::*;
#(
    parameter int unsigned BUILD = 0,
    parameter cfg_t CFG = build_cfg(BUILD),
    localparam int unsigned Ports = CFG.num_ports,
    localparam int unsigned PortBytes = CFG.port_bytes,
    localparam int unsigned IdBits = CFG.axi_id_bits
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    output logic                                   irq_o,
    // MAC receive
    input  logic       [Ports-1:0][PortBytes*8-1:0] s_rx_tdata,
    input  logic       [Ports-1:0][  PortBytes-1:0] s_rx_tkeep,
    input  logic       [Ports-1:0]                  s_rx_tlast,
    input  logic       [Ports-1:0]                  s_rx_tuser,
    input  logic       [Ports-1:0]                  s_rx_tvalid,
    output logic       [Ports-1:0]                  s_rx_tready,
    // MAC transmit
    output logic       [Ports-1:0][PortBytes*8-1:0] m_tx_tdata,
    output logic       [Ports-1:0][  PortBytes-1:0] m_tx_tkeep,
    output logic       [Ports-1:0]                  m_tx_tlast,
    output logic       [Ports-1:0]                  m_tx_tuser,
    output logic       [Ports-1:0]                  m_tx_tvalid,
    input  logic       [Ports-1:0]                  m_tx_tready,
    // host memory
    output logic       [     IdBits-1:0]            m_axi_awid,
    output logic       [AxiAddrBits-1:0]            m_axi_awaddr,
    output logic       [            7:0]            m_axi_awlen,
    output logic       [            2:0]            m_axi_awsize,
    output logic       [            1:0]            m_axi_awburst,
    output logic       [            3:0]            m_axi_awcache,
    output logic       [            2:0]            m_axi_awprot,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic       [AxiDataBits-1:0]            m_axi_wdata,
    output logic       [AxiStrbBits-1:0]            m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    input  logic       [     IdBits-1:0]            m_axi_bid,
    input  logic       [            1:0]            m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    output logic       [     IdBits-1:0]            m_axi_arid,
    output logic       [AxiAddrBits-1:0]            m_axi_araddr,
    output logic       [            7:0]            m_axi_arlen,
    output logic       [            2:0]            m_axi_arsize,
    output logic       [            1:0]            m_axi_arburst,
    output logic       [            3:0]            m_axi_arcache,
    output logic       [            2:0]            m_axi_arprot,
    output logic                                    m_axi_arvalid,
    input  logic                                    m_axi_arready,
    input  logic       [     IdBits-1:0]            m_axi_rid,
    input  logic       [AxiDataBits-1:0]            m_axi_rdata,
    input  logic       [            1:0]            m_axi_rresp,
    input  logic                                    m_axi_rlast,
    input  logic                                    m_axi_rvalid,
    output logic                                    m_axi_rready,
    // registers
    input  logic       [ApbAddrBits-1:0]            paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic       [            2:0]            pprot,
    input  logic       [           31:0]            pwdata,
    input  logic       [            3:0]            pstrb,
    output logic                                    pready,
    output logic       [           31:0]            prdata,
    output logic                                    pslverr
);

  localparam int unsigned AxiWriteClients = 4;
  localparam int unsigned AxiReadClients = 3;

  // RESET
  logic rst_n;

  flt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // REGISTERS
  logic enable;
  logic [BufBits:0] pool_count[Pools];
  logic [Pools-1:0][BufBits:0] pool_count_packed;
  logic buffer_init_done;
  logic lookup_init_done;
  logic conn_init_done;
  logic [$clog2(CFG.conn_count / 32)-1:0] quar_index;
  logic [31:0] quar_word;
  logic [ConnBits:0] quar_count;
  logic cfg_error;
  logic [CounterIncBits-1:0] counter_inc[GlobalCounters];
  logic [IrqSources-1:0] irq_event;
  logic [ErrCauses-1:0] err_event;

  flt_ctrl_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pprot_i        (pprot),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pready_o       (pready),
      .prdata_o       (prdata),
      .pslverr_o      (pslverr),
      .enable_o       (enable),
      .pool_count_o   (pool_count),
      .admit_log2_o   (),
      .tick_cycles_o  (),
      .frag_timeout_o (),
      .irq_mod_count_o(),
      .irq_mod_time_o (),
      .ts_div_o       (),
      .init_done_i    (buffer_init_done && lookup_init_done && conn_init_done),
      .cfg_error_i    (cfg_error),
      .cmd_idle_i     (1'b1),
      .quar_index_o   (quar_index),
      .quar_word_i    (quar_word),
      .quar_count_i   (quar_count),
      .counter_inc_i  (counter_inc),
      .irq_event_i    (irq_event),
      .err_event_i    (err_event),
      .irq_o          (irq_o)
  );

  for (genvar pool = 0; pool < Pools; pool++) begin : g_pool_count
    assign pool_count_packed[pool] = pool_count[pool];
  end

  // The receive path opens only once its tables are initialized
  logic rx_enable;
  assign rx_enable = enable && buffer_init_done && lookup_init_done && conn_init_done;

  // RECEIVE PORTS
  logic [Ports-1:0] port_valid;
  logic [Ports-1:0] port_ready;
  beat_t [Ports-1:0] port_beat;
  logic [Ports-1:0] port_drop;
  logic [Ports-1:0] port_oversize;

  flt_rx_port #(
      .CFG(CFG)
  ) u_rx_port (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (rx_enable),
      .s_tdata_i  (s_rx_tdata),
      .s_tkeep_i  (s_rx_tkeep),
      .s_tlast_i  (s_rx_tlast),
      .s_tuser_i  (s_rx_tuser),
      .s_tvalid_i (s_rx_tvalid),
      .s_tready_o (s_rx_tready),
      .out_valid_o(port_valid),
      .out_ready_i(port_ready),
      .out_beat_o (port_beat),
      .drop_o     (port_drop),
      .oversize_o (port_oversize)
  );

  // PARSERS, ONE PER PORT
  logic [Ports-1:0] parsed_valid;
  logic [Ports-1:0] parsed_ready;
  wr_beat_t [Ports-1:0] parsed_beat;
  logic [Ports-1:0] hdr_valid;
  logic [Ports-1:0] hdr_ready;
  hdr_desc_t [Ports-1:0] hdr;
  logic [Ports-1:0] verdict_valid;
  logic [Ports-1:0] verdict_ready;
  verdict_t [Ports-1:0] verdict;

  for (genvar port = 0; port < Ports; port++) begin : g_parse
    flt_rx_parse #(
        .CFG(CFG)
    ) u_rx_parse (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .in_valid_i     (port_valid[port]),
        .in_ready_o     (port_ready[port]),
        .in_beat_i      (port_beat[port]),
        .out_valid_o    (parsed_valid[port]),
        .out_ready_i    (parsed_ready[port]),
        .out_beat_o     (parsed_beat[port]),
        .hdr_valid_o    (hdr_valid[port]),
        .hdr_ready_i    (hdr_ready[port]),
        .hdr_o          (hdr[port]),
        .verdict_valid_o(verdict_valid[port]),
        .verdict_ready_i(verdict_ready[port]),
        .verdict_o      (verdict[port])
    );
  end

  // BEAT MERGE
  logic ingress_valid;
  logic ingress_ready;
  wr_beat_t ingress_beat;

  flt_rx_merge #(
      .N(Ports),
      .T(wr_beat_t)
  ) u_rx_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (parsed_valid),
      .in_ready_o (parsed_ready),
      .in_data_i  (parsed_beat),
      .out_valid_o(ingress_valid),
      .out_ready_i(ingress_ready),
      .out_data_o (ingress_beat),
      .out_index_o()
  );

  // SEGMENT BUFFER
  logic result_valid;
  alloc_result_t result;
  port_t result_port;
  logic free_valid;
  logic free_ready;
  buf_desc_req_t free_req;
  logic [Pools-1:0] drop_nobuf;
  logic drop_overrun;
  logic [1:0] ecc_corrected;
  logic [1:0] ecc_uncorrectable;
  logic double_free;

  flt_bufmgr #(
      .CFG(CFG)
  ) u_bufmgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .enable_i           (enable),
      .pool_bufs_i        (pool_count_packed),
      .cfg_error_o        (cfg_error),
      .init_done_o        (buffer_init_done),
      .wr_valid_i         (ingress_valid),
      .wr_ready_o         (ingress_ready),
      .wr_beat_i          (ingress_beat),
      .start_valid_o      (),
      .start_o            (),
      .start_port_o       (),
      .result_valid_o     (result_valid),
      .result_o           (result),
      .result_port_o      (result_port),
      // Host-bound reads belong to placement, which is not built yet
      .rd_req_valid_i     (1'b0),
      .rd_req_ready_o     (),
      .rd_req_i           ('0),
      .rd_rsp_valid_o     (),
      .rd_rsp_ready_i     (1'b1),
      .rd_rsp_o           (),
      .desc_req_valid_i   (free_valid),
      .desc_req_ready_o   (free_ready),
      .desc_req_i         (free_req),
      .desc_rsp_valid_o   (),
      .desc_rsp_o         (),
      // Aborts come with the command queue, which is not built yet
      .walk_valid_i       (1'b0),
      .walk_ready_o       (),
      .walk_i             ('0),
      .walk_done_o        (),
      .walk_freed_o       (),
      .walk_stopped_o     (),
      .drop_nobuf_o       (drop_nobuf),
      .drop_overrun_o     (drop_overrun),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable),
      .double_free_o      (double_free),
      .free_count_o       ()
  );

  // LOOKUP
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup_req;
  logic lookup_resp_valid;
  logic lookup_resp_ready;
  lookup_resp_t lookup_resp;
  logic install_fail;

  flt_lookup #(
      .CFG(CFG)
  ) u_lookup (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .init_done_o  (lookup_init_done),
      .req_valid_i  (lookup_valid),
      .req_ready_o  (lookup_ready),
      .req_i        (lookup_req),
      .resp_valid_o (lookup_resp_valid),
      .resp_ready_i (lookup_resp_ready),
      .resp_o       (lookup_resp),
      // Installs and deletes come with the command queue, which is not built yet
      .cmd_valid_i  (1'b0),
      .cmd_ready_o  (),
      .cmd_i        ('0),
      .cmd_done_o   (),
      .cmd_ok_o     (),
      .cache_hit_o  (),
      .stash_use_o  (),
      .insert_fail_o(install_fail)
  );

  // DISPATCH
  logic commit_valid;
  logic commit_ready;
  commit_event_t commit;
  logic [GlobalCounters-1:0] dispatch_pulse;

  flt_rx_dispatch #(
      .CFG(CFG)
  ) u_rx_dispatch (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .hdr_valid_i        (hdr_valid),
      .hdr_ready_o        (hdr_ready),
      .hdr_i              (hdr),
      .verdict_valid_i    (verdict_valid),
      .verdict_ready_o    (verdict_ready),
      .verdict_i          (verdict),
      .result_valid_i     (result_valid),
      .result_i           (result),
      .result_port_i      (result_port),
      .lookup_valid_o     (lookup_valid),
      .lookup_ready_i     (lookup_ready),
      .lookup_o           (lookup_req),
      .lookup_resp_valid_i(lookup_resp_valid),
      .lookup_resp_ready_o(lookup_resp_ready),
      .lookup_resp_i      (lookup_resp),
      .commit_valid_o     (commit_valid),
      .commit_ready_i     (commit_ready),
      .commit_o           (commit),
      // Pass-through placement is not built yet, so the ring counts as full
      .pass_valid_o       (),
      .pass_ready_i       (1'b0),
      .pass_o             (),
      .free_valid_o       (free_valid),
      .free_ready_i       (free_ready),
      .free_o             (free_req),
      .counter_pulse_o    (dispatch_pulse)
  );

  // CONNECTION PIPELINE
  // Commands come with the command queue and decisions go to placement, neither built yet. With no
  // install, no lookup hits, so the pipeline sees no event.
  logic conn_dec_valid;
  logic conn_buf_valid;
  logic conn_ack_valid;
  logic conn_exc_valid;

  flt_conn #(
      .CFG(CFG)
  ) u_conn (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .init_done_o    (conn_init_done),
      .tick_i         ('0),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit),
      .other_valid_i  (1'b0),
      .other_ready_o  (),
      .other_i        ('0),
      .cmd_valid_i    (1'b0),
      .cmd_ready_o    (),
      .cmd_i          ('0),
      .cmd_rsp_valid_o(),
      .cmd_rsp_o      (),
      .dec_valid_o    (conn_dec_valid),
      .dec_o          (),
      .buf_valid_o    (conn_buf_valid),
      .buf_o          (),
      .ack_valid_o    (conn_ack_valid),
      .ack_o          (),
      .exc_credit_i   (1'b0),
      .exc_valid_o    (conn_exc_valid),
      .exc_o          (),
      .quar_index_i   (quar_index),
      .quar_word_o    (quar_word),
      .quar_count_o   (quar_count),
      .stale_o        (),
      .quar_drop_o    (),
      .exc_drop_o     (),
      .ecc_corrected_o(),
      .error_o        ()
  );

  // HOST MEMORY
  // Placement, completions, command fetch and transmit reads are not built yet, so every client is idle.
  logic [AxiWriteClients-1:0] axi_wr_req_ready;
  logic [AxiWriteClients-1:0] axi_wr_beat_ready;
  logic [AxiWriteClients-1:0] axi_wr_rsp_valid;
  logic [AxiReadClients-1:0] axi_rd_req_ready;
  logic [AxiReadClients-1:0] axi_rd_rsp_valid;
  axi_wr_req_t axi_wr_req[AxiWriteClients];
  axi_wr_beat_t axi_wr_beat[AxiWriteClients];
  axi_rd_req_t axi_rd_req[AxiReadClients];

  for (genvar client = 0; client < AxiWriteClients; client++) begin : g_axi_wr_idle
    assign axi_wr_req[client] = '0;
    assign axi_wr_beat[client] = '0;
  end

  for (genvar client = 0; client < AxiReadClients; client++) begin : g_axi_rd_idle
    assign axi_rd_req[client] = '0;
  end

  flt_axi #(
      .CFG (CFG),
      .N_WR(AxiWriteClients),
      .N_RD(AxiReadClients)
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_req_valid_i ('0),
      .wr_req_ready_o (axi_wr_req_ready),
      .wr_req_i       (axi_wr_req),
      .wr_beat_valid_i('0),
      .wr_beat_ready_o(axi_wr_beat_ready),
      .wr_beat_i      (axi_wr_beat),
      .wr_rsp_valid_o (axi_wr_rsp_valid),
      .wr_rsp_o       (),
      .rd_req_valid_i ('0),
      .rd_req_ready_o (axi_rd_req_ready),
      .rd_req_i       (axi_rd_req),
      .rd_rsp_valid_o (axi_rd_rsp_valid),
      .rd_rsp_o       (),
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
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready)
  );

  // ACK GENERATION
  // ACK requests come from the connection pipeline and templates from install, neither wired yet.
  logic [EgressClasses-1:0] egress_valid;
  logic [EgressClasses-1:0] egress_ready;
  beat_t egress_beat[EgressClasses];
  logic ack_sent;
  logic ack_stale;

  flt_ackgen #(
      .CFG(CFG)
  ) u_ackgen (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .req_valid_i       (1'b0),
      .req_ready_o       (),
      .req_i             ('0),
      .tpl_wr_valid_i    (1'b0),
      .tpl_wr_ready_o    (),
      .tpl_wr_conn_i     ('0),
      .tpl_wr_data_i     ('0),
      .tpl_rd_valid_i    (1'b0),
      .tpl_rd_ready_o    (),
      .tpl_rd_conn_i     ('0),
      .tpl_rd_rsp_valid_o(),
      .tpl_rd_rsp_data_o (),
      .out_valid_o       (egress_valid[EG_ACK]),
      .out_ready_i       (egress_ready[EG_ACK]),
      .out_beat_o        (egress_beat[EG_ACK]),
      .sent_o            (ack_sent),
      .stale_o           (ack_stale),
      .coalesced_o       ()
  );

  // EGRESS
  // Retransmission, segmentation and pass-through transmit are not built yet.
  logic [PortBytes*8-1:0] tx_data[Ports];
  logic [PortBytes-1:0] tx_keep[Ports];

  for (genvar class_index = int'(EG_RTX); class_index < EgressClasses; class_index++) begin : g_egress_idle
    assign egress_valid[class_index] = 1'b0;
    assign egress_beat[class_index] = '0;
  end

  flt_egress #(
      .CFG(CFG)
  ) u_egress (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .in_valid_i   (egress_valid),
      .in_ready_o   (egress_ready),
      .in_beat_i    (egress_beat),
      .m_tdata      (tx_data),
      .m_tkeep      (tx_keep),
      .m_tlast      (m_tx_tlast),
      .m_tuser      (m_tx_tuser),
      .m_tvalid     (m_tx_tvalid),
      .m_tready     (m_tx_tready),
      .port_credit_o()
  );

  for (genvar port = 0; port < Ports; port++) begin : g_tx_port
    assign m_tx_tdata[port] = tx_data[port];
    assign m_tx_tkeep[port] = tx_keep[port];
  end

  // COUNTERS AND INTERRUPTS
  always_comb begin
    for (int unsigned index = 0; index < GlobalCounters; index++) begin
      counter_inc[index] = CounterIncBits'(dispatch_pulse[index]);
    end
    counter_inc[CTR_RX_DROP_FIFO] = CounterIncBits'($countones(port_drop));
    counter_inc[CTR_RX_DROP_OVERSIZE] = CounterIncBits'($countones(port_oversize));
    counter_inc[CTR_RX_DROP_NOBUF] = CounterIncBits'($countones(drop_nobuf));
    counter_inc[CTR_RX_DROP_OVERRUN] = CounterIncBits'(drop_overrun);
    counter_inc[CTR_ECC_CORRECTED] = CounterIncBits'($countones(ecc_corrected));
    counter_inc[CTR_ECC_UNCORRECTABLE] = CounterIncBits'($countones(ecc_uncorrectable));
    counter_inc[CTR_DOUBLE_FREE] = CounterIncBits'(double_free);
    counter_inc[CTR_INSTALL_FAIL] = CounterIncBits'(install_fail);
    counter_inc[CTR_TX_ACKS] = CounterIncBits'(ack_sent);
    counter_inc[CTR_STALE_GEN] = CounterIncBits'(ack_stale);
  end

  assign irq_event = '0;
  always_comb begin
    err_event = '0;
    err_event[1] = |ecc_uncorrectable;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Nothing is installed before the command queue lands, so no frame may reach the connection pipeline
  a_no_commit_yet :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !commit_valid && !conn_dec_valid && !conn_buf_valid && !conn_ack_valid && !conn_exc_valid);

  a_axi_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !(|axi_wr_rsp_valid) && !(|axi_rd_rsp_valid) && !m_axi_awvalid && !m_axi_arvalid);

  a_egress_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(|egress_valid));
`endif

endmodule
