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
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    output logic                                    irq_o,
    // MAC receive
    input  logic [      Ports-1:0][PortBytes*8-1:0] s_rx_tdata,
    input  logic [      Ports-1:0][  PortBytes-1:0] s_rx_tkeep,
    input  logic [      Ports-1:0]                  s_rx_tlast,
    input  logic [      Ports-1:0]                  s_rx_tuser,
    input  logic [      Ports-1:0]                  s_rx_tvalid,
    output logic [      Ports-1:0]                  s_rx_tready,
    // MAC transmit
    output logic [      Ports-1:0][PortBytes*8-1:0] m_tx_tdata,
    output logic [      Ports-1:0][  PortBytes-1:0] m_tx_tkeep,
    output logic [      Ports-1:0]                  m_tx_tlast,
    output logic [      Ports-1:0]                  m_tx_tuser,
    output logic [      Ports-1:0]                  m_tx_tvalid,
    input  logic [      Ports-1:0]                  m_tx_tready,
    // host memory
    output logic [     IdBits-1:0]                  m_axi_awid,
    output logic [AxiAddrBits-1:0]                  m_axi_awaddr,
    output logic [            7:0]                  m_axi_awlen,
    output logic [            2:0]                  m_axi_awsize,
    output logic [            1:0]                  m_axi_awburst,
    output logic [            3:0]                  m_axi_awcache,
    output logic [            2:0]                  m_axi_awprot,
    output logic                                    m_axi_awvalid,
    input  logic                                    m_axi_awready,
    output logic [AxiDataBits-1:0]                  m_axi_wdata,
    output logic [AxiStrbBits-1:0]                  m_axi_wstrb,
    output logic                                    m_axi_wlast,
    output logic                                    m_axi_wvalid,
    input  logic                                    m_axi_wready,
    input  logic [     IdBits-1:0]                  m_axi_bid,
    input  logic [            1:0]                  m_axi_bresp,
    input  logic                                    m_axi_bvalid,
    output logic                                    m_axi_bready,
    output logic [     IdBits-1:0]                  m_axi_arid,
    output logic [AxiAddrBits-1:0]                  m_axi_araddr,
    output logic [            7:0]                  m_axi_arlen,
    output logic [            2:0]                  m_axi_arsize,
    output logic [            1:0]                  m_axi_arburst,
    output logic [            3:0]                  m_axi_arcache,
    output logic [            2:0]                  m_axi_arprot,
    output logic                                    m_axi_arvalid,
    input  logic                                    m_axi_arready,
    input  logic [     IdBits-1:0]                  m_axi_rid,
    input  logic [AxiDataBits-1:0]                  m_axi_rdata,
    input  logic [            1:0]                  m_axi_rresp,
    input  logic                                    m_axi_rlast,
    input  logic                                    m_axi_rvalid,
    output logic                                    m_axi_rready,
    // registers
    input  logic [ApbAddrBits-1:0]                  paddr,
    input  logic                                    psel,
    input  logic                                    penable,
    input  logic                                    pwrite,
    input  logic [            2:0]                  pprot,
    input  logic [           31:0]                  pwdata,
    input  logic [            3:0]                  pstrb,
    output logic                                    pready,
    output logic [           31:0]                  prdata,
    output logic                                    pslverr
);

  // AXI CLIENTS
  localparam int unsigned AxiWriteClients = 3;
  localparam int unsigned AxiReadClients = 5;
  localparam int unsigned WrRing = 0;  // ring data
  localparam int unsigned WrPlace = 1;  // placement records
  localparam int unsigned WrCmd = 2;
  localparam int unsigned RdPlace = 0;  // placement ring entries
  localparam int unsigned RdCmd = 1;
  localparam int unsigned RdSegment = 2;  // send rings, new data
  localparam int unsigned RdRetransmit = 3;  // send rings, retransmissions
  localparam int unsigned RdPassTx = 4;  // pass-through transmit ring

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
  logic place_init_done;
  logic timer_init_done;
  logic [$clog2(CFG.conn_count / 32)-1:0] quar_index;
  logic [31:0] quar_word;
  logic [ConnBits:0] quar_count;
  logic cfg_error;
  logic [15:0] tick_cycles;
  logic [15:0] frag_timeout;
  logic [2:0] admit_log2;
  logic [15:0] irq_mod_count;
  logic [15:0] irq_mod_time;
  logic [15:0] ts_div;
  logic [flt_sched_pkg::GrantBits-1:0] tx_quantum;
  logic [31:0] persist_ticks;
  logic [31:0] dack_ticks;
  logic [31:0] challenge_limit;
  logic [31:0] rto_initial;
  logic [31:0] rto_min;
  logic [31:0] rto_max;
  logic cmd_idle;
  logic [CounterIncBits-1:0] counter_inc[GlobalCounters];
  logic [IrqSources-1:0] irq_event;
  logic [ErrCauses-1:0] err_event;
  ring_cfg_t cmd_ring;
  ring_cfg_t cc_ring;
  ring_cfg_t rc_ring;
  ring_cfg_t ex_ring;
  ring_cfg_t pr_ring;
  ring_cfg_t pt_ring;
  logic [31:0] cmd_prod;
  logic [31:0] cmd_cons;
  logic [31:0] cc_prod;
  logic [31:0] cc_cons;
  logic [31:0] rc_prod;
  logic [31:0] rc_cons;
  logic [31:0] ex_prod;
  logic [31:0] ex_cons;
  logic [31:0] pr_prod;
  logic [31:0] pr_cons;
  logic [31:0] pt_prod;
  logic [31:0] pt_cons;
  logic credit_valid;
  logic credit_ready;
  doorbell_t credit;
  logic send_tail_valid;
  logic send_tail_ready;
  doorbell_t send_tail;
  logic rx_enable_ready;
  logic rx_enable;
  logic [15:0] conn_ctr_sel;
  logic [31:0] conn_ctr_data;
  logic ctr_init_done;
  logic scrub_corrected;
  logic scrub_uncorrectable;
  logic scrub_sweep_done;
  logic audit_checked;
  logic audit_return;
  logic audit_sweep_done;

  flt_ctrl_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .paddr_i              (paddr),
      .psel_i               (psel),
      .penable_i            (penable),
      .pwrite_i             (pwrite),
      .pprot_i              (pprot),
      .pwdata_i             (pwdata),
      .pstrb_i              (pstrb),
      .pready_o             (pready),
      .prdata_o             (prdata),
      .pslverr_o            (pslverr),
      .enable_o             (enable),
      .pool_count_o         (pool_count),
      .admit_log2_o         (admit_log2),
      .tick_cycles_o        (tick_cycles),
      .frag_timeout_o       (frag_timeout),
      .irq_mod_count_o      (irq_mod_count),
      .irq_mod_time_o       (irq_mod_time),
      .ts_div_o             (ts_div),
      .tx_quantum_o         (tx_quantum),
      .persist_ticks_o      (persist_ticks),
      .dack_ticks_o         (dack_ticks),
      .challenge_limit_o    (challenge_limit),
      .rto_initial_o        (rto_initial),
      .rto_min_o            (rto_min),
      .rto_max_o            (rto_max),
      .init_done_i          (rx_enable_ready),
      .cfg_error_i          (cfg_error),
      .cmd_idle_i           (cmd_idle),
      .quar_index_o         (quar_index),
      .quar_word_i          (quar_word),
      .quar_count_i         (quar_count),
      .cmd_ring_o           (cmd_ring),
      .cc_ring_o            (cc_ring),
      .rc_ring_o            (rc_ring),
      .ex_ring_o            (ex_ring),
      .pr_ring_o            (pr_ring),
      .pt_ring_o            (pt_ring),
      .cmd_prod_o           (cmd_prod),
      .cc_cons_o            (cc_cons),
      .rc_cons_o            (rc_cons),
      .ex_prod_o            (ex_prod),
      .pr_prod_o            (pr_prod),
      .pt_prod_o            (pt_prod),
      .cmd_cons_i           (cmd_cons),
      .cc_prod_i            (cc_prod),
      .rc_prod_i            (rc_prod),
      .ex_cons_i            (ex_cons),
      .pr_cons_i            (pr_cons),
      .pt_cons_i            (pt_cons),
      .credit_valid_o       (credit_valid),
      .credit_ready_i       (credit_ready),
      .credit_o             (credit),
      .send_tail_valid_o    (send_tail_valid),
      .send_tail_ready_i    (send_tail_ready),
      .send_tail_o          (send_tail),
      .conn_ctr_sel_o       (conn_ctr_sel),
      .conn_ctr_data_i      (conn_ctr_data),
      .counter_inc_i        (counter_inc),
      .irq_event_i          (irq_event),
      .err_event_i          (err_event),
      .irq_o                (irq_o),
      .scrub_corrected_i    (scrub_corrected),
      .scrub_uncorrectable_i(scrub_uncorrectable),
      .scrub_sweep_done_i   (scrub_sweep_done),
      .audit_checked_i      (audit_checked),
      .audit_return_i       (audit_return),
      .audit_sweep_done_i   (audit_sweep_done)
  );

  for (genvar pool = 0; pool < Pools; pool++) begin : g_pool_count
    assign pool_count_packed[pool] = pool_count[pool];
  end

  // The receive path and the command queue run only once every table is initialized
  assign rx_enable_ready = buffer_init_done && lookup_init_done && conn_init_done && place_init_done &&
      ctr_init_done && timer_init_done;
  assign rx_enable = enable && rx_enable_ready;

  // TIMEBASE
  logic tick;
  logic [31:0] timestamp;

  flt_ctrl_time u_time (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .tick_cycles_i(tick_cycles),
      .ts_div_i     (ts_div),
      .tick_o       (tick),
      .ts_o         (timestamp)
  );

  // RECEIVE PORTS
  logic  [Ports-1:0] port_valid;
  logic  [Ports-1:0] port_ready;
  beat_t [Ports-1:0] port_beat;
  logic  [Ports-1:0] port_drop;
  logic  [Ports-1:0] port_oversize;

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
  logic start_valid;
  buf_ref_t start;
  port_t start_port;
  logic progress_valid;
  buf_progress_t progress;
  logic result_valid;
  alloc_result_t result;
  port_t result_port;
  logic buf_rd_req_valid;
  logic buf_rd_req_ready;
  buf_read_req_t buf_rd_req;
  logic buf_rd_rsp_valid;
  logic buf_rd_rsp_ready;
  buf_read_rsp_t buf_rd_rsp;
  logic desc_valid;
  logic desc_ready;
  buf_desc_req_t desc_req;
  logic desc_rsp_valid;
  buf_desc_rsp_t desc_rsp;
  logic walk_valid;
  logic walk_ready;
  buf_walk_req_t walk;
  logic walk_done;
  logic walker_valid;
  logic walker_ready;
  buf_walk_req_t walker;
  logic walker_done;
  logic frag_query_valid;
  conn_id_t frag_query_id;
  gen_t frag_query_gen;
  logic frag_query_active;
  logic [CFG.frag_contexts-1:0] frag_releasing;
  logic [Pools-1:0] victim_valid;
  flt_bufmgr_ext_pkg::steal_victim_t [Pools-1:0] victim;
  logic hold_valid;
  logic hold_set;
  conn_id_t hold_id;
  logic admit_req_valid;
  logic admit_req_ready;
  flt_bufmgr_ext_pkg::admit_req_t admit_req;
  logic admit_rsp_valid;
  flt_bufmgr_ext_pkg::admit_rsp_t admit_rsp;
  logic [Pools-1:0] drop_nobuf;
  logic drop_overrun;
  logic [2:0] ecc_corrected;
  logic [2:0] ecc_uncorrectable;
  logic double_free;
  logic [Pools-1:0] list_truncated;
  logic gen_valid;
  conn_ref_t gen_ref;

  flt_bufmgr #(
      .CFG(CFG)
  ) u_bufmgr (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .enable_i             (enable),
      .pool_bufs_i          (pool_count_packed),
      .cfg_error_o          (cfg_error),
      .init_done_o          (buffer_init_done),
      .wr_valid_i           (ingress_valid),
      .wr_ready_o           (ingress_ready),
      .wr_beat_i            (ingress_beat),
      .start_valid_o        (start_valid),
      .start_o              (start),
      .start_port_o         (start_port),
      .progress_valid_o     (progress_valid),
      .progress_o           (progress),
      .result_valid_o       (result_valid),
      .result_o             (result),
      .result_port_o        (result_port),
      .rd_req_valid_i       (buf_rd_req_valid),
      .rd_req_ready_o       (buf_rd_req_ready),
      .rd_req_i             (buf_rd_req),
      .rd_rsp_valid_o       (buf_rd_rsp_valid),
      .rd_rsp_ready_i       (buf_rd_rsp_ready),
      .rd_rsp_o             (buf_rd_rsp),
      .desc_req_valid_i     (desc_valid),
      .desc_req_ready_o     (desc_ready),
      .desc_req_i           (desc_req),
      .desc_rsp_valid_o     (desc_rsp_valid),
      .desc_rsp_o           (desc_rsp),
      .walk_valid_i         (walker_valid),
      .walk_ready_o         (walker_ready),
      .walk_i               (walker),
      .walk_done_o          (walker_done),
      .walk_freed_o         (),
      .walk_stopped_o       (),
      .admit_log2_i         (admit_log2),
      .admit_req_valid_i    (admit_req_valid),
      .admit_req_ready_o    (admit_req_ready),
      .admit_req_i          (admit_req),
      .admit_rsp_valid_o    (admit_rsp_valid),
      .admit_rsp_o          (admit_rsp),
      .victim_valid_o       (victim_valid),
      .victim_o             (victim),
      .gen_valid_i          (gen_valid),
      .gen_i                (gen_ref),
      .hold_valid_i         (hold_valid),
      .hold_set_i           (hold_set),
      .hold_kind_i          (OWN_CONN),
      .hold_id_i            (hold_id),
      .frag_query_valid_o   (frag_query_valid),
      .frag_query_id_o      (frag_query_id),
      .frag_query_gen_i     (frag_query_gen),
      .frag_query_active_i  (frag_query_active),
      .frag_releasing_i     (frag_releasing),
      .drop_nobuf_o         (drop_nobuf),
      .drop_overrun_o       (drop_overrun),
      .ecc_corrected_o      (ecc_corrected),
      .ecc_uncorrectable_o  (ecc_uncorrectable),
      .double_free_o        (double_free),
      .truncate_o           (list_truncated),
      .scrub_uncorrectable_o(scrub_uncorrectable),
      .scrub_corrected_o    (scrub_corrected),
      .scrub_sweep_done_o   (scrub_sweep_done),
      .audit_return_o       (audit_return),
      .audit_checked_o      (audit_checked),
      .audit_sweep_done_o   (audit_sweep_done),
      .free_count_o         ()
  );

  // REASSEMBLY
  // Fragments leave dispatch through a skid buffer, and finished datagrams come back to it as their
  // fragment frames. The unit shares the read port with placement and the walker with the store.
  localparam int unsigned ReadClients = 2;
  localparam int unsigned ReadPlace = 0;
  localparam int unsigned ReadFrag = 1;
  localparam int unsigned WalkClients = 2;
  localparam int unsigned WalkStore = 0;
  localparam int unsigned WalkFrag = 1;

  logic dispatch_frag_valid;
  logic dispatch_frag_ready;
  flt_frag_pkg::frag_req_t dispatch_frag;
  logic frag_in_valid;
  logic frag_in_ready;
  flt_frag_pkg::frag_req_t frag_in;
  logic frag_pass_valid;
  logic frag_pass_ready;
  logic frag_pass_taken;
  pass_frame_t frag_pass;
  logic frag_desc_valid;
  logic frag_desc_ready;
  buf_desc_req_t frag_desc;
  logic frag_desc_rsp_valid;
  logic frag_drop;
  logic frag_timeout_event;
  logic dgram_lookup_valid;
  logic dgram_lookup_ready;
  lookup_req_t dgram_lookup;
  logic dgram_answer_valid;
  lookup_resp_t dgram_answer;
  logic dgram_commit_valid;
  logic dgram_commit_ready;
  commit_event_t dgram_commit;
  logic [ReadClients-1:0] read_source_valid;
  logic [ReadClients-1:0] read_source_ready;
  buf_read_req_t [ReadClients-1:0] read_source;
  logic [ReadClients-1:0] read_source_rsp_valid;
  logic [ReadClients-1:0] read_source_rsp_ready;
  buf_read_rsp_t read_source_rsp;
  logic [WalkClients-1:0] walk_source_valid;
  logic [WalkClients-1:0] walk_source_ready;
  buf_walk_req_t [WalkClients-1:0] walk_source;
  logic [WalkClients-1:0] walk_source_done;
  // verilator lint_off UNUSEDSIGNAL
  owner_t walk_owner;  // only the context of a reassembly walk is used
  // verilator lint_on UNUSEDSIGNAL

  flt_skid #(
      .T(flt_frag_pkg::frag_req_t)
  ) u_frag_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (dispatch_frag_valid),
      .in_ready_o (dispatch_frag_ready),
      .in_data_i  (dispatch_frag),
      .out_valid_o(frag_in_valid),
      .out_ready_i(frag_in_ready),
      .out_data_o (frag_in)
  );

  flt_frag_rx #(
      .CFG(CFG)
  ) u_frag (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .tick_i             (tick),
      .timeout_i          (frag_timeout),
      .in_valid_i         (frag_in_valid),
      .in_ready_o         (frag_in_ready),
      .in_i               (frag_in),
      .pass_valid_o       (frag_pass_valid),
      .pass_ready_i       (frag_pass_ready),
      .pass_taken_i       (frag_pass_taken),
      .pass_o             (frag_pass),
      .lookup_valid_o     (dgram_lookup_valid),
      .lookup_ready_i     (dgram_lookup_ready),
      .lookup_o           (dgram_lookup),
      .lookup_resp_valid_i(dgram_answer_valid),
      .lookup_resp_i      (dgram_answer),
      .commit_valid_o     (dgram_commit_valid),
      .commit_ready_i     (dgram_commit_ready),
      .commit_o           (dgram_commit),
      .rd_req_valid_o     (read_source_valid[ReadFrag]),
      .rd_req_ready_i     (read_source_ready[ReadFrag]),
      .rd_req_o           (read_source[ReadFrag]),
      .rd_rsp_valid_i     (read_source_rsp_valid[ReadFrag]),
      .rd_rsp_ready_o     (read_source_rsp_ready[ReadFrag]),
      .rd_rsp_i           (read_source_rsp),
      .desc_valid_o       (frag_desc_valid),
      .desc_ready_i       (frag_desc_ready),
      .desc_o             (frag_desc),
      .desc_rsp_valid_i   (frag_desc_rsp_valid),
      .desc_rsp_i         (desc_rsp),
      .walk_valid_o       (walk_source_valid[WalkFrag]),
      .walk_ready_i       (walk_source_ready[WalkFrag]),
      .walk_o             (walk_source[WalkFrag]),
      .walk_released_i    (walk_source_done[WalkFrag]),
      .walk_released_id_i (walk_owner.id),
      .query_valid_i      (frag_query_valid),
      .query_id_i         (frag_query_id),
      .query_gen_o        (frag_query_gen),
      .query_active_o     (frag_query_active),
      .releasing_o        (frag_releasing),
      .drop_o             (frag_drop),
      .timeout_o          (frag_timeout_event),
      .busy_o             ()
  );

  flt_bufmgr_read_arb #(
      .N(ReadClients)
  ) u_read_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .req_valid_i   (read_source_valid),
      .req_ready_o   (read_source_ready),
      .req_i         (read_source),
      .rsp_valid_o   (read_source_rsp_valid),
      .rsp_ready_i   (read_source_rsp_ready),
      .rsp_o         (read_source_rsp),
      .rd_req_valid_o(buf_rd_req_valid),
      .rd_req_ready_i(buf_rd_req_ready),
      .rd_req_o      (buf_rd_req),
      .rd_rsp_valid_i(buf_rd_rsp_valid),
      .rd_rsp_ready_o(buf_rd_rsp_ready),
      .rd_rsp_i      (buf_rd_rsp)
  );

  // The store keeps its own walk signal names
  assign walk_source_valid[WalkStore] = walk_valid;
  assign walk_source[WalkStore] = walk;
  assign walk_ready = walk_source_ready[WalkStore];
  assign walk_done = walk_source_done[WalkStore];

  flt_bufmgr_walk_arb #(
      .N(WalkClients)
  ) u_walk_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_valid_i (walk_source_valid),
      .req_ready_o (walk_source_ready),
      .req_i       (walk_source),
      .done_o      (walk_source_done),
      .busy_o      (),
      .client_o    (),
      .owner_o     (walk_owner),
      .walk_valid_o(walker_valid),
      .walk_ready_i(walker_ready),
      .walk_o      (walker),
      .walk_done_i (walker_done)
  );

  // LOOKUP
  logic lookup_valid;
  logic lookup_ready;
  lookup_req_t lookup_req;
  logic lookup_resp_valid;
  logic lookup_resp_ready;
  lookup_resp_t lookup_resp;
  logic lookup_cmd_valid;
  logic lookup_cmd_ready;
  lookup_cmd_t lookup_cmd;
  logic lookup_cmd_done;
  logic lookup_cmd_ok;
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
      .cmd_valid_i  (lookup_cmd_valid),
      .cmd_ready_o  (lookup_cmd_ready),
      .cmd_i        (lookup_cmd),
      .cmd_done_o   (lookup_cmd_done),
      .cmd_ok_o     (lookup_cmd_ok),
      .cache_hit_o  (),
      .stash_use_o  (),
      .insert_fail_o(install_fail)
  );

  // DISPATCH
  logic spec_valid;
  place_spec_t spec;
  logic commit_valid;
  logic commit_ready;
  commit_event_t commit;
  logic pass_valid;
  logic pass_ready;
  pass_frame_t pass_frame;
  logic dispatch_free_valid;
  logic dispatch_free_ready;
  buf_desc_req_t dispatch_free;
  logic [GlobalCounters-1:0] dispatch_pulse;

  flt_rx_dispatch #(
      .CFG(CFG)
  ) u_rx_dispatch (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .hdr_valid_i         (hdr_valid),
      .hdr_ready_o         (hdr_ready),
      .hdr_i               (hdr),
      .verdict_valid_i     (verdict_valid),
      .verdict_ready_o     (verdict_ready),
      .verdict_i           (verdict),
      .start_valid_i       (start_valid),
      .start_i             (start),
      .start_port_i        (start_port),
      .result_valid_i      (result_valid),
      .result_i            (result),
      .result_port_i       (result_port),
      .lookup_valid_o      (lookup_valid),
      .lookup_ready_i      (lookup_ready),
      .lookup_o            (lookup_req),
      .lookup_resp_valid_i (lookup_resp_valid),
      .lookup_resp_ready_o (lookup_resp_ready),
      .lookup_resp_i       (lookup_resp),
      .spec_valid_o        (spec_valid),
      .spec_o              (spec),
      .commit_valid_o      (commit_valid),
      .commit_ready_i      (commit_ready),
      .commit_o            (commit),
      .pass_valid_o        (pass_valid),
      .pass_ready_i        (pass_ready),
      .pass_o              (pass_frame),
      .free_valid_o        (dispatch_free_valid),
      .free_ready_i        (dispatch_free_ready),
      .free_o              (dispatch_free),
      .dgram_lookup_valid_i(dgram_lookup_valid),
      .dgram_lookup_ready_o(dgram_lookup_ready),
      .dgram_lookup_i      (dgram_lookup),
      .dgram_answer_valid_o(dgram_answer_valid),
      .dgram_answer_o      (dgram_answer),
      .dgram_commit_valid_i(dgram_commit_valid),
      .dgram_commit_ready_o(dgram_commit_ready),
      .dgram_commit_i      (dgram_commit),
      .frag_valid_o        (dispatch_frag_valid),
      .frag_ready_i        (dispatch_frag_ready),
      .frag_o              (dispatch_frag),
      .frag_pass_valid_i   (frag_pass_valid),
      .frag_pass_ready_o   (frag_pass_ready),
      .frag_pass_taken_o   (frag_pass_taken),
      .frag_pass_i         (frag_pass),
      .frag_drop_i         (frag_drop),
      .frag_timeout_i      (frag_timeout_event),
      .counter_pulse_o     (dispatch_pulse)
  );

  // CONNECTION PIPELINE
  logic other_valid;
  logic other_ready;
  conn_other_t other;
  logic conn_cmd_valid;
  logic conn_cmd_ready;
  conn_cmd_t conn_cmd;
  logic conn_cmd_rsp_valid;
  conn_cmd_rsp_t conn_cmd_rsp;
  logic conn_dec_valid;
  conn_decision_t conn_dec;
  logic conn_buf_valid;
  conn_buf_t conn_buf;
  logic conn_ack_valid;
  ack_req_t conn_ack;
  logic exc_credit;
  logic conn_exc_valid;
  conn_exception_t conn_exc;
  logic conn_stale;
  logic quar_drop;
  logic exc_drop;
  logic state_corrected;
  logic state_error;
  logic drain_valid;
  place_job_t drain;
  flt_ooo_pkg::fence_t drain_fence;
  logic drain_room;
  flt_ooo_pkg::fence_t desc_retired;
  logic steal_valid;
  logic steal_ready;
  flt_ooo_pkg::ooo_steal_req_t steal_req;
  logic steal_done;
  flt_ooo_pkg::ooo_steal_rsp_t steal_rsp;
  logic ooo_drop;
  logic ooo_corrected;
  logic ooo_error;
  logic grant_req_valid;
  logic grant_req_ready;
  flt_sched_pkg::grant_req_t grant_req;
  logic grant_rsp_valid;
  flt_sched_pkg::grant_rsp_t grant_rsp;
  logic wake_valid;
  flt_sched_pkg::sched_wake_t wake;
  logic timer_valid;
  logic timer_ready;
  flt_rtx_pkg::rtx_event_t timer_event;
  logic rtx_req_valid;
  flt_rtx_pkg::rtx_req_t rtx_req;
  logic rtx_almost_full;
  logic tx_error_valid;
  logic tx_error_ready;
  conn_tx_error_t tx_error;
  logic segment_error_valid;
  logic segment_error_ready;
  flt_tso_pkg::tso_error_t segment_error;
  logic place_tx_error_valid;
  logic place_tx_error_ready;
  logic challenge_sent;
  logic challenge_drop;
  logic send_timeout;
  logic send_dupack;
  conn_id_t send_conn;  // of the two pulses above
  logic conn_other_valid;
  logic conn_other_ready;
  conn_other_t conn_other;
  logic conn_sent_valid;
  logic conn_sent_ready;
  flt_tso_pkg::tso_sent_t conn_sent;  // segments started, from segmentation
  logic dack_fire_valid;
  conn_id_t dack_fire;

  // DESCRIPTOR PORT CLIENTS
  // Island writes and steal reads, drained chain reads, frees, and reassembly. Frees alone use no
  // responses.
  localparam int unsigned DescClients = 4;
  localparam int unsigned DescIsland = 0;
  localparam int unsigned DescDrain = 1;
  localparam int unsigned DescFree = 2;
  localparam int unsigned DescFrag = 3;

  logic [DescClients-1:0] desc_source_valid;
  logic [DescClients-1:0] desc_source_ready;
  buf_desc_req_t [DescClients-1:0] desc_source;
  logic [DescClients-1:0] desc_source_rsp_valid;

  flt_conn #(
      .CFG(CFG)
  ) u_conn (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_o      (conn_init_done),
      .tick_i           (timestamp),
      .commit_valid_i   (commit_valid),
      .commit_ready_o   (commit_ready),
      .commit_i         (commit),
      .other_valid_i    (conn_other_valid),
      .other_ready_o    (conn_other_ready),
      .other_i          (conn_other),
      .cmd_valid_i      (conn_cmd_valid),
      .cmd_ready_o      (conn_cmd_ready),
      .cmd_i            (conn_cmd),
      .cmd_rsp_valid_o  (conn_cmd_rsp_valid),
      .cmd_rsp_o        (conn_cmd_rsp),
      .dec_valid_o      (conn_dec_valid),
      .dec_o            (conn_dec),
      .buf_valid_o      (conn_buf_valid),
      .buf_o            (conn_buf),
      .ack_valid_o      (conn_ack_valid),
      .ack_o            (conn_ack),
      .exc_credit_i     (exc_credit),
      .exc_valid_o      (conn_exc_valid),
      .exc_o            (conn_exc),
      .quar_index_i     (quar_index),
      .quar_word_o      (quar_word),
      .quar_count_o     (quar_count),
      .stale_o          (conn_stale),
      .quar_drop_o      (quar_drop),
      .exc_drop_o       (exc_drop),
      .ecc_corrected_o  (state_corrected),
      .error_o          (state_error),
      .hold_i           (1'b0),
      .drain_hold_i     (!drain_room),
      .ooo_enable_i     (1'b1),
      .drain_valid_o    (drain_valid),
      .drain_o          (drain),
      .drain_fence_o    (drain_fence),
      .steal_valid_i    (steal_valid),
      .steal_ready_o    (steal_ready),
      .steal_i          (steal_req),
      .steal_done_o     (steal_done),
      .steal_rsp_o      (steal_rsp),
      .desc_req_valid_o (desc_source_valid[DescIsland]),
      .desc_req_ready_i (desc_source_ready[DescIsland]),
      .desc_req_o       (desc_source[DescIsland]),
      .desc_rsp_valid_i (desc_source_rsp_valid[DescIsland]),
      .desc_rsp_i       (desc_rsp),
      .desc_retired_o   (desc_retired),
      .walk_valid_o     (walk_valid),
      .walk_ready_i     (walk_ready),
      .walk_o           (walk),
      .admit_req_valid_o(admit_req_valid),
      .admit_req_ready_i(admit_req_ready),
      .admit_req_o      (admit_req),
      .admit_rsp_valid_i(admit_rsp_valid),
      .admit_rsp_i      (admit_rsp),
      .ooo_drop_o       (ooo_drop),
      .ooo_corrected_o  (ooo_corrected),
      .ooo_error_o      (ooo_error),
      .grant_valid_i    (grant_req_valid),
      .grant_ready_o    (grant_req_ready),
      .grant_i          (grant_req),
      .grant_rsp_valid_o(grant_rsp_valid),
      .grant_rsp_o      (grant_rsp),
      .wake_valid_o     (wake_valid),
      .wake_o           (wake),
      .timer_valid_i    (timer_valid),
      .timer_ready_o    (timer_ready),
      .timer_i          (timer_event),
      .rtx_valid_o      (rtx_req_valid),
      .rtx_o            (rtx_req),
      .rtx_almost_full_i(rtx_almost_full),
      .dack_ticks_i     (dack_ticks),
      .persist_ticks_i  (persist_ticks),
      .dack_fire_valid_o(dack_fire_valid),
      .dack_fire_o      (dack_fire),
      .tx_error_valid_i (tx_error_valid),
      .tx_error_ready_o (tx_error_ready),
      .tx_error_i       (tx_error),
      .seg_sent_valid_i (conn_sent_valid),
      .seg_sent_ready_o (conn_sent_ready),
      .seg_sent_i       (conn_sent),
      .dupack_o         (send_dupack),
      .fast_retx_o      (),
      .timeout_o        (send_timeout),
      .tx_conn_o        (send_conn),
      .challenge_limit_i(challenge_limit),
      .challenge_o      (challenge_sent),
      .challenge_drop_o (challenge_drop)
  );

  // OTHER EVENTS
  // Send doorbells join the placement events here. The pipeline ignores the generation of a doorbell.
  logic [1:0] other_source_valid;
  logic [1:0] other_source_ready;
  conn_other_t [1:0] other_source;
  conn_other_t doorbell_event;

  assign doorbell_event = '{
          kind: EV_SEND_TAIL,
          conn: '{gen: '0, id: send_tail.id},
          seq: send_tail.value
      };
  assign other_source_valid = {send_tail_valid, other_valid};
  assign other_source = {doorbell_event, other};
  assign other_ready = other_source_ready[0];
  assign send_tail_ready = other_source_ready[1];

  flt_rx_merge #(
      .N(2),
      .T(conn_other_t)
  ) u_other_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (other_source_valid),
      .in_ready_o (other_source_ready),
      .in_data_i  (other_source),
      .out_valid_o(conn_other_valid),
      .out_ready_i(conn_other_ready),
      .out_data_o (conn_other),
      .out_index_o()
  );

  // Every command that changes a generation updates the audit's table
  assign gen_valid = conn_cmd_rsp_valid && conn_cmd_rsp.status == CMD_OK && conn_cmd_rsp.op != CMD_MODIFY;
  assign gen_ref = '{gen: conn_cmd_rsp.gen, id: conn_cmd_rsp.id};

  // HOST MEMORY CLIENTS
  logic [AxiWriteClients-1:0] axi_wr_req_valid;
  logic [AxiWriteClients-1:0] axi_wr_req_ready;
  axi_wr_req_t axi_wr_req[AxiWriteClients];
  logic [AxiWriteClients-1:0] axi_wr_beat_valid;
  logic [AxiWriteClients-1:0] axi_wr_beat_ready;
  axi_wr_beat_t axi_wr_beat[AxiWriteClients];
  logic [AxiWriteClients-1:0] axi_wr_rsp_valid;
  axi_wr_rsp_t axi_wr_rsp;
  logic [AxiReadClients-1:0] axi_rd_req_valid;
  logic [AxiReadClients-1:0] axi_rd_req_ready;
  axi_rd_req_t axi_rd_req[AxiReadClients];
  logic [AxiReadClients-1:0] axi_rd_rsp_valid;
  axi_rd_rsp_t axi_rd_rsp;
  logic [1:0] place_wr_req_valid;
  axi_wr_req_t place_wr_req[2];
  logic [1:0] place_wr_beat_valid;
  axi_wr_beat_t place_wr_beat[2];

  assign axi_wr_req_valid[WrRing] = place_wr_req_valid[0];
  assign axi_wr_req_valid[WrPlace] = place_wr_req_valid[1];
  assign axi_wr_req[WrRing] = place_wr_req[0];
  assign axi_wr_req[WrPlace] = place_wr_req[1];
  assign axi_wr_beat_valid[WrRing] = place_wr_beat_valid[0];
  assign axi_wr_beat_valid[WrPlace] = place_wr_beat_valid[1];
  assign axi_wr_beat[WrRing] = place_wr_beat[0];
  assign axi_wr_beat[WrPlace] = place_wr_beat[1];

  // PLACEMENT
  logic ctx_valid;
  logic ctx_ready;
  place_ctx_cmd_t ctx_cmd;
  logic ctx_done;
  place_ctx_rsp_t ctx_rsp;
  logic ack_valid;
  logic ack_ready;
  ack_req_t ack;
  logic place_free_valid;
  logic place_free_ready;
  buf_desc_req_t place_free;
  logic [IrqSources-1:0] place_irq;
  logic [ErrCauses-1:0] place_err;
  logic place_stale;
  logic segment_ack_lookup_valid;
  conn_ref_t segment_ack_lookup;
  logic segment_ack_answer_valid;
  flt_place_pkg::place_ack_answer_t segment_ack_answer;
  logic segment_ack_sent_valid;
  flt_place_pkg::place_ack_sent_t segment_ack_sent;

  flt_place #(
      .CFG       (CFG),
      .tx_error_t(flt_tso_pkg::tso_error_t)
  ) u_place (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .init_done_o       (place_init_done),
      .tick_i            (tick),
      .rc_ring_i         (rc_ring),
      .ex_ring_i         (ex_ring),
      .pr_ring_i         (pr_ring),
      .rc_cons_i         (rc_cons),
      .ex_prod_i         (ex_prod),
      .pr_prod_i         (pr_prod),
      .rc_prod_o         (rc_prod),
      .ex_cons_o         (ex_cons),
      .pr_cons_o         (pr_cons),
      .irq_mod_count_i   (irq_mod_count),
      .irq_mod_time_i    (irq_mod_time),
      .spec_valid_i      (spec_valid),
      .spec_i            (spec),
      .progress_valid_i  (progress_valid),
      .progress_i        (progress),
      .dec_valid_i       (conn_dec_valid),
      .dec_i             (conn_dec),
      .buf_valid_i       (conn_buf_valid),
      .buf_i             (conn_buf),
      .ack_valid_i       (conn_ack_valid),
      .ack_i             (conn_ack),
      .dack_fire_valid_i (dack_fire_valid),
      .dack_fire_i       (dack_fire),
      .drain_valid_i     (drain_valid),
      .drain_i           (drain),
      .drain_fence_i     (drain_fence),
      .drain_room_o      (drain_room),
      .exc_valid_i       (conn_exc_valid),
      .exc_i             (conn_exc),
      .exc_credit_o      (exc_credit),
      .other_valid_o     (other_valid),
      .other_ready_i     (other_ready),
      .other_o           (other),
      .credit_valid_i    (credit_valid),
      .credit_ready_o    (credit_ready),
      .credit_i          (credit),
      .pass_valid_i      (pass_valid),
      .pass_ready_o      (pass_ready),
      .pass_i            (pass_frame),
      .ctx_valid_i       (ctx_valid),
      .ctx_ready_o       (ctx_ready),
      .ctx_i             (ctx_cmd),
      .ctx_done_o        (ctx_done),
      .ctx_rsp_o         (ctx_rsp),
      .ack_valid_o       (ack_valid),
      .ack_ready_i       (ack_ready),
      .ack_o             (ack),
      .ack_lookup_valid_i(segment_ack_lookup_valid),
      .ack_lookup_i      (segment_ack_lookup),
      .ack_lookup_valid_o(segment_ack_answer_valid),
      .ack_lookup_o      (segment_ack_answer),
      .ack_sent_valid_i  (segment_ack_sent_valid),
      .ack_sent_i        (segment_ack_sent),
      .tx_error_valid_i  (place_tx_error_valid),
      .tx_error_ready_o  (place_tx_error_ready),
      .tx_error_i        (segment_error),
      .rd_req_valid_o    (read_source_valid[ReadPlace]),
      .rd_req_ready_i    (read_source_ready[ReadPlace]),
      .rd_req_o          (read_source[ReadPlace]),
      .rd_rsp_valid_i    (read_source_rsp_valid[ReadPlace]),
      .rd_rsp_ready_o    (read_source_rsp_ready[ReadPlace]),
      .rd_rsp_i          (read_source_rsp),
      .free_valid_o      (place_free_valid),
      .free_ready_i      (place_free_ready),
      .free_o            (place_free),
      .desc_retired_i    (desc_retired),
      .desc_valid_o      (desc_source_valid[DescDrain]),
      .desc_ready_i      (desc_source_ready[DescDrain]),
      .desc_o            (desc_source[DescDrain]),
      .desc_rsp_valid_i  (desc_source_rsp_valid[DescDrain]),
      .desc_rsp_i        (desc_rsp),
      .wr_req_valid_o    (place_wr_req_valid),
      .wr_req_ready_i    (axi_wr_req_ready[WrPlace:WrRing]),
      .wr_req_o          (place_wr_req),
      .wr_beat_valid_o   (place_wr_beat_valid),
      .wr_beat_ready_i   (axi_wr_beat_ready[WrPlace:WrRing]),
      .wr_beat_o         (place_wr_beat),
      .wr_rsp_valid_i    (axi_wr_rsp_valid[WrPlace:WrRing]),
      .wr_rsp_i          (axi_wr_rsp),
      .rd_axi_valid_o    (axi_rd_req_valid[RdPlace]),
      .rd_axi_ready_i    (axi_rd_req_ready[RdPlace]),
      .rd_axi_o          (axi_rd_req[RdPlace]),
      .rd_axi_rsp_valid_i(axi_rd_rsp_valid[RdPlace]),
      .rd_axi_rsp_i      (axi_rd_rsp),
      .irq_event_o       (place_irq),
      .err_event_o       (place_err),
      .stale_o           (place_stale)
  );

  // STEALS
  logic steal_free_valid;
  logic steal_free_ready;
  buf_desc_req_t steal_free;
  logic stolen;

  flt_toe_steal u_steal (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .dec_valid_i   (conn_dec_valid),
      .dec_i         (conn_dec),
      .victim_valid_i(victim_valid),
      .victim_i      (victim),
      .steal_valid_o (steal_valid),
      .steal_ready_i (steal_ready),
      .steal_o       (steal_req),
      .steal_done_i  (steal_done),
      .steal_rsp_i   (steal_rsp),
      .free_valid_o  (steal_free_valid),
      .free_ready_i  (steal_free_ready),
      .free_o        (steal_free),
      .stolen_o      (stolen)
  );

  // BUFFER FREES
  // Dispatch frees frames that go nowhere, placement frees the rest, and a steal frees its buffer
  // into the reserve.
  logic [2:0] free_source_valid;
  logic [2:0] free_source_ready;
  buf_desc_req_t [2:0] free_source;

  assign free_source_valid = {steal_free_valid, place_free_valid, dispatch_free_valid};
  assign free_source = {steal_free, place_free, dispatch_free};
  assign dispatch_free_ready = free_source_ready[0];
  assign place_free_ready = free_source_ready[1];
  assign steal_free_ready = free_source_ready[2];

  flt_rx_merge #(
      .N(3),
      .T(buf_desc_req_t)
  ) u_free_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (free_source_valid),
      .in_ready_o (free_source_ready),
      .in_data_i  (free_source),
      .out_valid_o(desc_source_valid[DescFree]),
      .out_ready_i(desc_source_ready[DescFree]),
      .out_data_o (desc_source[DescFree]),
      .out_index_o()
  );

  // DESCRIPTOR PORT
  assign desc_source_valid[DescFrag] = frag_desc_valid;
  assign desc_source[DescFrag] = frag_desc;
  assign frag_desc_ready = desc_source_ready[DescFrag];
  assign frag_desc_rsp_valid = desc_source_rsp_valid[DescFrag];

  flt_toe_desc_arb #(
      .N(DescClients)
  ) u_desc_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .req_valid_i     (desc_source_valid),
      .req_ready_o     (desc_source_ready),
      .req_i           (desc_source),
      .rsp_valid_o     (desc_source_rsp_valid),
      .desc_valid_o    (desc_valid),
      .desc_ready_i    (desc_ready),
      .desc_o          (desc_req),
      .desc_rsp_valid_i(desc_rsp_valid)
  );

  // RELEASE WALKS
  // Only the store's walks count here. A retrieve or abort releases its bit when a walk of its
  // connection ends, or when the walk path has gone quiet, which covers a connection without islands.
  logic walk_busy_q;
  logic walk_held_q;  // the running walk belongs to the connection under release
  logic release_idle;
  logic release_walked;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_held_q <= 1'b0;
    end else if (walk_valid && walk_ready) begin
      walk_busy_q <= 1'b1;
      walk_held_q <= walk.owner.kind == OWN_CONN && walk.owner.id == hold_id;
    end else if (walk_done) begin
      walk_busy_q <= 1'b0;
      walk_held_q <= 1'b0;
    end
  end

  assign release_idle   = !walk_valid && !walk_busy_q && !desc_source_valid[DescIsland];
  assign release_walked = walk_done && walk_held_q;

  // COMMAND QUEUE
  logic tpl_valid;
  logic tpl_ready;
  conn_id_t tpl_conn;
  ack_template_t tpl;
  logic send_ctx_valid;
  logic send_ctx_ready;
  conn_id_t send_ctx_conn;
  flt_tso_pkg::tso_ctx_t send_ctx;
  logic send_ctx_done;
  logic send_resume;
  seq_t send_resume_seq;
  logic cmd_done;
  logic cmd_axi_error;
  logic send_wait_acks;  // the command waits for pure ACKs built before its template write

  flt_ctrl_cmd #(
      .CFG(CFG)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .run_i            (rx_enable),
      .cmd_ring_i       (cmd_ring),
      .cmd_prod_i       (cmd_prod),
      .cmd_cons_o       (cmd_cons),
      .cc_ring_i        (cc_ring),
      .cc_cons_i        (cc_cons),
      .cc_prod_o        (cc_prod),
      .idle_o           (cmd_idle),
      .rd_valid_o       (axi_rd_req_valid[RdCmd]),
      .rd_ready_i       (axi_rd_req_ready[RdCmd]),
      .rd_o             (axi_rd_req[RdCmd]),
      .rd_rsp_valid_i   (axi_rd_rsp_valid[RdCmd]),
      .rd_rsp_i         (axi_rd_rsp),
      .wr_req_valid_o   (axi_wr_req_valid[WrCmd]),
      .wr_req_ready_i   (axi_wr_req_ready[WrCmd]),
      .wr_req_o         (axi_wr_req[WrCmd]),
      .wr_beat_valid_o  (axi_wr_beat_valid[WrCmd]),
      .wr_beat_ready_i  (axi_wr_beat_ready[WrCmd]),
      .wr_beat_o        (axi_wr_beat[WrCmd]),
      .wr_rsp_valid_i   (axi_wr_rsp_valid[WrCmd]),
      .wr_rsp_i         (axi_wr_rsp),
      .lookup_valid_o   (lookup_cmd_valid),
      .lookup_ready_i   (lookup_cmd_ready),
      .lookup_o         (lookup_cmd),
      .lookup_done_i    (lookup_cmd_done),
      .lookup_ok_i      (lookup_cmd_ok),
      .lookup_full_i    (install_fail),
      .conn_valid_o     (conn_cmd_valid),
      .conn_ready_i     (conn_cmd_ready),
      .conn_o           (conn_cmd),
      .conn_rsp_valid_i (conn_cmd_rsp_valid),
      .conn_rsp_i       (conn_cmd_rsp),
      .ctx_valid_o      (ctx_valid),
      .ctx_ready_i      (ctx_ready),
      .ctx_o            (ctx_cmd),
      .ctx_done_i       (ctx_done),
      .ctx_rsp_i        (ctx_rsp),
      .tpl_valid_o      (tpl_valid),
      .tpl_ready_i      (tpl_ready),
      .tpl_conn_o       (tpl_conn),
      .tpl_o            (tpl),
      .send_valid_o     (send_ctx_valid),
      .send_ready_i     (send_ctx_ready),
      .send_conn_o      (send_ctx_conn),
      .send_o           (send_ctx),
      .send_done_i      (send_ctx_done),
      .send_wait_acks_o (send_wait_acks),
      .sent_valid_i     (conn_sent_valid && conn_sent_ready),
      .sent_i           (conn_sent),
      .send_resume_o    (send_resume),
      .send_resume_seq_o(send_resume_seq),
      .hold_valid_o     (hold_valid),
      .hold_set_o       (hold_set),
      .hold_id_o        (hold_id),
      .release_idle_i   (release_idle),
      .release_walked_i (release_walked),
      .done_o           (cmd_done),
      .axi_error_o      (cmd_axi_error)
  );

  // AXI MANAGER
  // Placement writes carry the receive completions that report snd_una, so they wait for the send-ring
  // reads taken before them
  flt_axi #(
      .CFG             (CFG),
      .N_WR            (AxiWriteClients),
      .N_RD            (AxiReadClients),
      .WR_AFTER_READS  (AxiWriteClients'(1 << WrPlace)),
      .RD_BEFORE_WRITES(AxiReadClients'((1 << RdSegment) | (1 << RdRetransmit)))
  ) u_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .wr_req_valid_i (axi_wr_req_valid),
      .wr_req_ready_o (axi_wr_req_ready),
      .wr_req_i       (axi_wr_req),
      .wr_beat_valid_i(axi_wr_beat_valid),
      .wr_beat_ready_o(axi_wr_beat_ready),
      .wr_beat_i      (axi_wr_beat),
      .wr_rsp_valid_o (axi_wr_rsp_valid),
      .wr_rsp_o       (axi_wr_rsp),
      .rd_req_valid_i (axi_rd_req_valid),
      .rd_req_ready_o (axi_rd_req_ready),
      .rd_req_i       (axi_rd_req),
      .rd_rsp_valid_o (axi_rd_rsp_valid),
      .rd_rsp_o       (axi_rd_rsp),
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
  logic [EgressClasses-1:0] egress_valid;
  logic [EgressClasses-1:0] egress_ready;
  beat_t egress_beat[EgressClasses];
  logic ack_sent;
  logic ack_stale;
  logic tpl_rd_valid;
  logic tpl_rd_ready;
  conn_id_t tpl_rd_conn;
  logic tpl_rd_rsp_valid;
  ack_template_t tpl_rd_rsp;
  logic order_query_valid;
  conn_ref_t order_conn;
  seq_t order_ack;
  logic [15:0] order_window;
  logic order_busy;
  logic order_hold;
  logic [1:0] departed_valid;
  conn_ref_t [1:0] departed_conn;
  seq_t [1:0] departed_ack;
  logic [1:0][15:0] departed_window;
  logic [1:0][15:0] departed_part;
  logic [1:0] departed_ts_valid;
  logic [1:0][31:0] departed_ts;
  logic [Ports-1:0][EgressClasses-1:0] port_left;
  logic [Ports-1:0] ack_left;
  logic ack_drained;
  logic ack_ts_valid;
  flt_tso_pkg::tso_ts_sent_t ack_ts;

  for (genvar q = 0; q < Ports; q++) begin : g_ack_left
    assign ack_left[q] = port_left[q][EG_ACK];
  end

  flt_ackgen #(
      .CFG(CFG)
  ) u_ackgen (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .req_valid_i        (ack_valid),
      .req_ready_o        (ack_ready),
      .req_i              (ack),
      .tpl_wr_valid_i     (tpl_valid),
      .tpl_wr_ready_o     (tpl_ready),
      .tpl_wr_conn_i      (tpl_conn),
      .tpl_wr_data_i      (tpl),
      .tpl_rd_valid_i     (tpl_rd_valid),
      .tpl_rd_ready_o     (tpl_rd_ready),
      .tpl_rd_conn_i      (tpl_rd_conn),
      .tpl_rd_rsp_valid_o (tpl_rd_rsp_valid),
      .tpl_rd_rsp_data_o  (tpl_rd_rsp),
      .order_query_valid_o(order_query_valid),
      .order_conn_o       (order_conn),
      .order_ack_o        (order_ack),
      .order_window_o     (order_window),
      .order_busy_i       (order_busy),
      .order_hold_i       (order_hold),
      .departed_valid_i   (departed_valid),
      .departed_conn_i    (departed_conn),
      .departed_ack_i     (departed_ack),
      .departed_window_i  (departed_window),
      .departed_part_i    (departed_part),
      .departed_ts_valid_i(departed_ts_valid),
      .departed_ts_i      (departed_ts),
      .out_valid_o        (egress_valid[EG_ACK]),
      .out_ready_i        (egress_ready[EG_ACK]),
      .out_beat_o         (egress_beat[EG_ACK]),
      .ts_sent_valid_o    (ack_ts_valid),
      .ts_sent_conn_o     (ack_ts.conn),
      .ts_sent_val_o      (ack_ts.ts_val),
      .ts_sent_sum_o      (ack_ts.ts_sum),
      .left_i             (ack_left),
      .drained_o          (ack_drained),
      .sent_o             (ack_sent),
      .stale_o            (ack_stale),
      .coalesced_o        (),
      .superseded_o       ()
  );

  // TIMERS
  logic rtx_req_ready;
  logic sack_query_valid;
  logic sack_query_ready;
  flt_rtx_pkg::rtx_query_t sack_query;
  logic sack_answer_valid;
  flt_rtx_pkg::rtx_answer_t sack_answer;

  flt_rtx #(
      .CFG(CFG)
  ) u_rtx (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .init_done_o      (timer_init_done),
      .tick_i           (tick),
      .ts_i             (timestamp),
      .rto_initial_i    (rto_initial),
      .rto_min_i        (rto_min),
      .rto_max_i        (rto_max),
      .req_valid_i      (rtx_req_valid),
      .req_ready_o      (rtx_req_ready),
      .req_almost_full_o(rtx_almost_full),
      .req_i            (rtx_req),
      .event_valid_o    (timer_valid),
      .event_ready_i    (timer_ready),
      .event_o          (timer_event),
      .query_valid_i    (sack_query_valid),
      .query_ready_o    (sack_query_ready),
      .query_i          (sack_query),
      .answer_valid_o   (sack_answer_valid),
      .answer_o         (sack_answer),
      .now_o            (),
      .wheel_time_o     ()
  );

  // SCHEDULER
  logic [Ports-1:0] port_credit;
  logic job_valid;
  logic job_ready;
  flt_tso_pkg::tso_grant_t job;
  logic retx_job_valid;
  logic retx_job_ready;
  flt_tso_pkg::tso_grant_t retx_job;

  flt_sched #(
      .CFG      (CFG),
      .SACK_SKIP(1'b1)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .quantum_i          (tx_quantum),
      .port_credit_i      (port_credit),
      .port_wr_valid_i    (tpl_valid && tpl_ready),
      .port_wr_conn_i     (tpl_conn),
      .port_wr_port_i     (tpl.port),
      .wake_valid_i       (wake_valid),
      .wake_i             (wake),
      .req_valid_o        (grant_req_valid),
      .req_ready_i        (grant_req_ready),
      .req_o              (grant_req),
      .rsp_valid_i        (grant_rsp_valid),
      .rsp_i              (grant_rsp),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .retx_job_valid_o   (retx_job_valid),
      .retx_job_ready_i   (retx_job_ready),
      .retx_job_o         (retx_job),
      .sack_query_valid_o (sack_query_valid),
      .sack_query_ready_i (sack_query_ready),
      .sack_query_o       (sack_query),
      .sack_answer_valid_i(sack_answer_valid),
      .sack_answer_i      (sack_answer),
      .waiting_o          ()
  );

  // SEGMENTATION
  // New data and retransmissions have a path each, with a read client and an egress class of their own.
  logic segment_sent;
  conn_id_t segment_sent_conn;
  logic segment_stale;
  logic retransmit_sent;
  conn_id_t retransmit_sent_conn;
  logic retransmit_stale;


  flt_tso_pair #(
      .CFG         (CFG),
      .ack_answer_t(flt_place_pkg::place_ack_answer_t),
      .ack_sent_t  (flt_place_pkg::place_ack_sent_t)
  ) u_tso (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .grant_valid_i      (job_valid),
      .grant_ready_o      (job_ready),
      .grant_i            (job),
      .retx_grant_valid_i (retx_job_valid),
      .retx_grant_ready_o (retx_job_ready),
      .retx_grant_i       (retx_job),
      .ctx_wr_valid_i     (send_ctx_valid),
      .ctx_wr_ready_o     (send_ctx_ready),
      .ctx_wr_conn_i      (send_ctx_conn),
      .ctx_wr_data_i      (send_ctx),
      .ctx_done_o         (send_ctx_done),
      .ctx_done_conn_o    (),
      .ack_drained_i      (ack_drained || !send_wait_acks),
      .ack_ts_valid_i     (ack_ts_valid),
      .ack_ts_i           (ack_ts),
      .resume_valid_i     (send_resume),
      .resume_conn_i      (send_ctx_conn),
      .resume_seq_i       (send_resume_seq),
      .una_valid_i        (rtx_req_valid && rtx_req.ack_valid),
      .una_conn_i         (rtx_req.conn),
      .una_i              (rtx_req.ack),
      .tpl_rd_valid_o     (tpl_rd_valid),
      .tpl_rd_ready_i     (tpl_rd_ready),
      .tpl_rd_conn_o      (tpl_rd_conn),
      .tpl_rd_rsp_valid_i (tpl_rd_rsp_valid),
      .tpl_rd_rsp_data_i  (tpl_rd_rsp),
      .ack_lookup_valid_o (segment_ack_lookup_valid),
      .ack_lookup_o       (segment_ack_lookup),
      .ack_answer_valid_i (segment_ack_answer_valid),
      .ack_answer_i       (segment_ack_answer),
      .ack_sent_valid_o   (segment_ack_sent_valid),
      .ack_sent_o         (segment_ack_sent),
      .order_query_valid_i(order_query_valid),
      .order_conn_i       (order_conn),
      .order_ack_i        (order_ack),
      .order_window_i     (order_window),
      .order_busy_o       (order_busy),
      .order_hold_o       (order_hold),
      .departed_valid_o   (departed_valid),
      .departed_conn_o    (departed_conn),
      .departed_ack_o     (departed_ack),
      .departed_window_o  (departed_window),
      .departed_part_o    (departed_part),
      .departed_ts_valid_o(departed_ts_valid),
      .departed_ts_o      (departed_ts),
      .rd_req_valid_o     (axi_rd_req_valid[RdSegment]),
      .rd_req_ready_i     (axi_rd_req_ready[RdSegment]),
      .rd_req_o           (axi_rd_req[RdSegment]),
      .rd_rsp_valid_i     (axi_rd_rsp_valid[RdSegment]),
      .rd_rsp_i           (axi_rd_rsp),
      .retx_rd_req_valid_o(axi_rd_req_valid[RdRetransmit]),
      .retx_rd_req_ready_i(axi_rd_req_ready[RdRetransmit]),
      .retx_rd_req_o      (axi_rd_req[RdRetransmit]),
      .retx_rd_rsp_valid_i(axi_rd_rsp_valid[RdRetransmit]),
      .retx_rd_rsp_i      (axi_rd_rsp),
      .out_valid_o        (egress_valid[EG_NEW]),
      .out_ready_i        (egress_ready[EG_NEW]),
      .out_beat_o         (egress_beat[EG_NEW]),
      .retx_out_valid_o   (egress_valid[EG_RTX]),
      .retx_out_ready_i   (egress_ready[EG_RTX]),
      .retx_out_beat_o    (egress_beat[EG_RTX]),
      .port_left_i        (port_left),
      .seg_sent_valid_o   (conn_sent_valid),
      .seg_sent_ready_i   (conn_sent_ready),
      .seg_sent_o         (conn_sent),
      .err_valid_o        (segment_error_valid),
      .err_ready_i        (segment_error_ready),
      .err_o              (segment_error),
      .sent_o             (segment_sent),
      .sent_conn_o        (segment_sent_conn),
      .stale_o            (segment_stale),
      .refused_o          (),
      .retx_sent_o        (retransmit_sent),
      .retx_sent_conn_o   (retransmit_sent_conn),
      .retx_stale_o       (retransmit_stale),
      .retx_refused_o     ()
  );

  // READ ERROR FORK
  // The pipeline pauses the connection and placement writes its error completion. Each side takes
  // the record once, and segmentation sees it taken only when both have.
  logic [1:0] error_taken_q;  // [0] pipeline, [1] placement

  assign tx_error_valid = segment_error_valid && !error_taken_q[0];
  assign tx_error = '{conn: segment_error.conn, seq: segment_error.seq};
  assign place_tx_error_valid = segment_error_valid && !error_taken_q[1];
  assign segment_error_ready = (error_taken_q[0] || tx_error_ready) &&
      (error_taken_q[1] || place_tx_error_ready);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      error_taken_q <= '0;
    end else if (segment_error_valid && segment_error_ready) begin
      error_taken_q <= '0;
    end else if (segment_error_valid) begin
      error_taken_q <= error_taken_q | {place_tx_error_ready, tx_error_ready};
    end
  end

  // PASS-THROUGH TRANSMIT
  logic pass_tx_sent;
  logic pass_tx_error;

  flt_tso_pass u_tso_pass (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (rx_enable),
      .ring_i        (pt_ring),
      .prod_i        (pt_prod),
      .cons_o        (pt_cons),
      .rd_req_valid_o(axi_rd_req_valid[RdPassTx]),
      .rd_req_ready_i(axi_rd_req_ready[RdPassTx]),
      .rd_req_o      (axi_rd_req[RdPassTx]),
      .rd_rsp_valid_i(axi_rd_rsp_valid[RdPassTx]),
      .rd_rsp_i      (axi_rd_rsp),
      .out_valid_o   (egress_valid[EG_PASS]),
      .out_ready_i   (egress_ready[EG_PASS]),
      .out_beat_o    (egress_beat[EG_PASS]),
      .stopped_o     (),
      .error_o       (pass_tx_error),
      .sent_o        (pass_tx_sent),
      .bad_length_o  ()
  );

  // EGRESS
  logic [PortBytes*8-1:0] tx_data[Ports];
  logic [  PortBytes-1:0] tx_keep[Ports];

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
      .port_credit_o(port_credit),
      .port_left_o  (port_left)
  );

  for (genvar port = 0; port < Ports; port++) begin : g_tx_port
    assign m_tx_tdata[port] = tx_data[port];
    assign m_tx_tkeep[port] = tx_keep[port];
  end

  // PER-CONNECTION COUNTERS
  logic install_done;

  flt_ctrl_ctr #(
      .CFG(CFG)
  ) u_counters (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .init_done_o     (ctr_init_done),
      .dec_valid_i     (conn_dec_valid),
      .dec_i           (conn_dec),
      .dec_freed_i     (conn_buf_valid && !conn_buf.keep),
      .send_dupack_i   (send_dupack),
      .send_timeout_i  (send_timeout),
      .send_conn_i     (send_conn),
      .seg_sent_i      (segment_sent),
      .seg_sent_conn_i (segment_sent_conn),
      .retx_sent_i     (retransmit_sent),
      .retx_sent_conn_i(retransmit_sent_conn),
      .clear_valid_i   (install_done),
      .clear_id_i      (conn_cmd_rsp.id),
      .conn_ctr_sel_i  (conn_ctr_sel),
      .conn_ctr_data_o (conn_ctr_data)
  );

  assign install_done = conn_cmd_rsp_valid && conn_cmd_rsp.op == CMD_INSTALL &&
      conn_cmd_rsp.status == CMD_OK;

  // COUNTERS AND INTERRUPTS
  always_comb begin
    for (int unsigned index = 0; index < GlobalCounters; index++) begin
      counter_inc[index] = CounterIncBits'(dispatch_pulse[index]);
    end
    counter_inc[CTR_RX_DROP_FIFO] = CounterIncBits'($countones(port_drop));
    counter_inc[CTR_RX_DROP_OVERSIZE] = CounterIncBits'($countones(port_oversize));
    counter_inc[CTR_RX_DROP_NOBUF] = CounterIncBits'($countones(drop_nobuf));
    counter_inc[CTR_RX_DROP_OVERRUN] = CounterIncBits'(drop_overrun);
    counter_inc[CTR_EXC_DROP] = CounterIncBits'(exc_drop);
    counter_inc[CTR_STALE_GEN] = CounterIncBits'(conn_stale) + CounterIncBits'(place_stale) +
        CounterIncBits'(ack_stale) + CounterIncBits'(segment_stale) + CounterIncBits'(retransmit_stale);
    counter_inc[CTR_QUAR_DROP] = CounterIncBits'(quar_drop);
    counter_inc[CTR_ECC_CORRECTED] = CounterIncBits'(ecc_corrected) + CounterIncBits'(state_corrected) +
        CounterIncBits'(ooo_corrected);
    counter_inc[CTR_ECC_UNCORRECTABLE] = CounterIncBits'(ecc_uncorrectable) + CounterIncBits'(state_error) +
        CounterIncBits'(ooo_error);
    counter_inc[CTR_DOUBLE_FREE] = CounterIncBits'(double_free);
    counter_inc[CTR_OOO_DROP] = CounterIncBits'(ooo_drop);
    counter_inc[CTR_STEALS] = CounterIncBits'(stolen);
    counter_inc[CTR_AUDIT_RETURNED] = CounterIncBits'(audit_return);
    counter_inc[CTR_INSTALL_FAIL] = CounterIncBits'(install_fail);
    counter_inc[CTR_CHALLENGE_SENT] = CounterIncBits'(challenge_sent);
    counter_inc[CTR_CHALLENGE_DROP] = CounterIncBits'(challenge_drop);
    counter_inc[CTR_TX_ACKS] = CounterIncBits'(ack_sent);
    counter_inc[CTR_TX_FRAMES] = CounterIncBits'(segment_sent) + CounterIncBits'(retransmit_sent) +
        CounterIncBits'(pass_tx_sent);
    counter_inc[CTR_TX_RETRANSMITS] = CounterIncBits'(retransmit_sent) + CounterIncBits'(send_timeout);
  end

  always_comb begin
    irq_event = place_irq;
    irq_event[0] = cmd_done;
    irq_event[4] = pass_tx_sent;
    err_event = place_err;
    err_event[0] = state_error;
    err_event[1] = (|ecc_uncorrectable) || ooo_error;
    err_event[2] = |list_truncated;
    err_event[5] = pass_tx_error;
    err_event[7] = cmd_axi_error;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A send context write waits for the frames segmentation had decided before it. They hold their
  // bytes already and wait only for the egress, so with every MAC port ready the wait is a few
  // thousand cycles, and 2^17 such cycles mean a hang.
  localparam int unsigned SendWaitLimit = 1 << 17;

  logic send_waiting_q;
  logic [$clog2(SendWaitLimit):0] send_wait_ready_q;  // cycles of the wait with the MAC ready

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      send_waiting_q    <= 1'b0;
      send_wait_ready_q <= '0;
    end else begin
      if (send_ctx_valid && send_ctx_ready) send_waiting_q <= 1'b1;
      else if (send_ctx_done) send_waiting_q <= 1'b0;
      if (!send_waiting_q || send_ctx_done) send_wait_ready_q <= '0;
      else if (&m_tx_tready) send_wait_ready_q <= send_wait_ready_q + 1'b1;
    end
  end

  a_send_wait_ends :
  assert property (@(posedge clk_i) disable iff (!rst_n) 32'(send_wait_ready_q) < SendWaitLimit);

  a_send_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_n) send_ctx_done |-> send_waiting_q);

  // The pipeline sends timer requests only while the queue has room
  a_timer_request_taken :
  assert property (@(posedge clk_i) disable iff (!rst_n) rtx_req_valid |-> rtx_req_ready);

  a_error_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      segment_error_valid && !segment_error_ready |=> segment_error_valid);

  a_error_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      segment_error_valid && !segment_error_ready |=> $stable(
      segment_error
  ));

  a_error_taken_while_valid :
  assert property (@(posedge clk_i) disable iff (!rst_n) !segment_error_valid |-> error_taken_q == '0);

  a_walk_one :
  assert property (@(posedge clk_i) disable iff (!rst_n) walk_done |-> walk_busy_q);

  a_place_irq_sources :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !place_irq[0] && !place_irq[4] && !place_irq[IrqError]);
`endif

endmodule
