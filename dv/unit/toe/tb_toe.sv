module tb_toe #(
    parameter int unsigned BUILD = 0
);

  import flt_pkg::*;
  import flt_frame_pkg::*;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned PortBytes = CFG.port_bytes;
  localparam int unsigned IdBits = CFG.axi_id_bits;
  localparam real ClockMhz = 533.0;
  localparam real PortGbps = (Ports == 1) ? 100.0 : 25.0;
  localparam int unsigned OversizeBytes = 9216;
  localparam int unsigned BufferBytes[3] = '{256, 2048, 9216};
  localparam string PcapFiles[4] = '{"egress_p0.pcap", "egress_p1.pcap", "egress_p2.pcap", "egress_p3.pcap"};

  // REGISTER MAP
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegBuild = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegStatus = 16'h00C;
  localparam logic [15:0] RegPoolCount0 = 16'h010;
  localparam logic [15:0] RegPoolCount1 = 16'h014;
  localparam logic [15:0] RegPoolCount2 = 16'h018;
  localparam logic [15:0] RegAdmit = 16'h01C;
  localparam logic [15:0] RegTickCycles = 16'h020;
  localparam logic [15:0] RegFragTimeout = 16'h024;
  localparam logic [15:0] RegIrqModCount = 16'h028;
  localparam logic [15:0] RegIrqModTime = 16'h02C;
  localparam logic [15:0] RegIrqStatus = 16'h030;
  localparam logic [15:0] RegIrqMask = 16'h034;
  localparam logic [15:0] RegErrCause = 16'h038;
  localparam logic [15:0] RegTsDiv = 16'h03C;
  localparam logic [15:0] RegCounters = 16'h100;

  localparam logic [31:0] IdValue = 32'h464C_5401;
  localparam logic [31:0] BuildValue = {8'h0, 8'($clog2(CFG.seg_rows)), 8'($clog2(CFG.conn_count)),
                                        4'h0, 4'(Ports)};
  localparam int unsigned StatusInitDone = 0;
  localparam int unsigned StatusCfgError = 1;
  localparam logic [31:0] StatusCmdIdle = 32'h4;

  // Capture files of a run go under the prefix the test script gives each run, else into build/test/toe
  // under the build's name. A string ternary would be padded to the longer name, so the prefix is assigned.
  function automatic string capture_path(string name);
    string prefix;
    if (!$value$plusargs("pcap_prefix=%s", prefix)) begin
      void'($system("mkdir -p build/test/toe"));
      if (BUILD == 0) prefix = "build/test/toe/b100_";
      else prefix = "build/test/toe/b4x25_";
    end
    return {prefix, name};
  endfunction

  // Counter names without the enum prefix, as the register map spells them
  function automatic string counter_name(int unsigned index);
    counter_e counter;
    string name;
    counter = counter_e'(index);
    name = counter.name();
    return name.substr(4, name.len() - 1);
  endfunction

  typedef logic [GlobalCounters-1:0] effect_t;
  typedef int unsigned counters_t[GlobalCounters];

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mac_rst_n = 1'b1;
  bit   reset_seen = 1'b0;
  logic bench_rst_n;  // host memory and transmit monitors
  longint unsigned cycle = 0;
  longint unsigned watchdog = 2_000_000;
  bit              powered_up = 1'b0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // Hold rst_ni high for three edges before the first reset. Verilator acts
  // on reset edges only, and the internal synchronizer must first fill with
  // ones or the flops behind it see no falling edge. The bench models stay in
  // reset and assertions stay off until that edge.
  assign bench_rst_n = rst_n && reset_seen;

  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b0;
    mac_rst_n = 1'b0;
    reset_seen = 1'b1;
    $asserton;
    powered_up = 1'b1;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic                                   irq;
  logic [Ports-1:0][PortBytes*8-1:0]      rx_tdata;
  logic [Ports-1:0][  PortBytes-1:0]      rx_tkeep;
  logic [Ports-1:0]                       rx_tlast;
  logic [Ports-1:0]                       rx_tuser;
  logic [Ports-1:0]                       rx_tvalid;
  logic [Ports-1:0]                       rx_tready;
  logic [Ports-1:0][PortBytes*8-1:0]      tx_tdata;
  logic [Ports-1:0][  PortBytes-1:0]      tx_tkeep;
  logic [Ports-1:0]                       tx_tlast;
  logic [Ports-1:0]                       tx_tuser;
  logic [Ports-1:0]                       tx_tvalid;
  logic [Ports-1:0]                       tx_tready;

  logic [     IdBits-1:0] awid;
  logic [AxiAddrBits-1:0] awaddr;
  logic [            7:0] awlen;
  logic [            2:0] awsize;
  logic [            1:0] awburst;
  logic [            3:0] awcache;
  logic [            2:0] awprot;
  logic                   awvalid;
  logic                   awready;
  logic [AxiDataBits-1:0] wdata;
  logic [AxiStrbBits-1:0] wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic [     IdBits-1:0] bid;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [     IdBits-1:0] arid;
  logic [AxiAddrBits-1:0] araddr;
  logic [            7:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic                   arvalid;
  logic                   arready;
  logic [     IdBits-1:0] rid;
  logic [AxiDataBits-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;

  logic [ApbAddrBits-1:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [            2:0] pprot;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic                   pready;
  logic [           31:0] prdata;
  logic                   pslverr;

  // DUT
  flt_toe #(
      .BUILD(BUILD)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .irq_o        (irq),
      .s_rx_tdata   (rx_tdata),
      .s_rx_tkeep   (rx_tkeep),
      .s_rx_tlast   (rx_tlast),
      .s_rx_tuser   (rx_tuser),
      .s_rx_tvalid  (rx_tvalid),
      .s_rx_tready  (rx_tready),
      .m_tx_tdata   (tx_tdata),
      .m_tx_tkeep   (tx_tkeep),
      .m_tx_tlast   (tx_tlast),
      .m_tx_tuser   (tx_tuser),
      .m_tx_tvalid  (tx_tvalid),
      .m_tx_tready  (tx_tready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pprot        (pprot),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  // HOST MEMORY AND REGISTERS
  flt_host_bfm #(
      .ID_BITS(IdBits)
  ) host (
      .clk_i    (clk),
      .rst_ni   (bench_rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awcache_i(awcache),
      .awprot_i (awprot),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arcache_i(arcache),
      .arprot_i (arprot),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready),
      .paddr_o  (paddr),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .pprot_o  (pprot),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pready_i (pready),
      .prdata_i (prdata),
      .pslverr_i(pslverr)
  );

  // MAC PORTS
  // Each port has its own BFM. The testbench can take a port over for a
  // frame that must start in an exact cycle.
  bytes_t          port_queue[Ports][$];
  bit              port_error_queue[Ports][$];
  int unsigned     port_id_queue[Ports][$];
  longint          port_rate[Ports];
  longint unsigned port_frames[Ports];
  longint unsigned port_bytes[Ports];
  longint unsigned port_first[Ports];
  longint unsigned port_last[Ports];
  int unsigned     port_pending[Ports];
  real             port_gbps[Ports];
  int unsigned     port_monitor_errors[Ports];
  bit              port_clear[Ports];
  bit              port_flush[Ports];
  bit              tx_hold[Ports];  // MAC transmit ready held low
  int unsigned     completed_ids[$];

  bit                              direct = 1'b0;
  logic [Ports-1:0][PortBytes*8-1:0] direct_tdata;
  logic [Ports-1:0][  PortBytes-1:0] direct_tkeep;
  logic [Ports-1:0]                  direct_tlast;
  logic [Ports-1:0]                  direct_tvalid;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic [PortBytes*8-1:0] bfm_tdata;
    logic [  PortBytes-1:0] bfm_tkeep;
    logic                   bfm_tlast;
    logic                   bfm_tuser;
    logic                   bfm_tvalid;

    flt_mac_bfm #(
        .WIDTH_BYTES(PortBytes),
        .CLOCK_MHZ  (ClockMhz)
    ) bfm (
        .clk_i   (clk),
        .rst_ni  (mac_rst_n),
        .tdata_o (bfm_tdata),
        .tkeep_o (bfm_tkeep),
        .tlast_o (bfm_tlast),
        .tuser_o (bfm_tuser),
        .tvalid_o(bfm_tvalid),
        .tready_i(rx_tready[p] && !direct)
    );

    flt_mac_mon #(
        .WIDTH_BYTES(PortBytes),
        .CLOCK_MHZ  (ClockMhz),
        .PCAP_FILE  (PcapFiles[p])
    ) monitor (
        .clk_i   (clk),
        .rst_ni  (bench_rst_n),
        .tdata_i (tx_tdata[p]),
        .tkeep_i (tx_tkeep[p]),
        .tlast_i (tx_tlast[p]),
        .tuser_i (tx_tuser[p]),
        .tvalid_i(tx_tvalid[p]),
        .tready_i(tx_tready[p])
    );

    assign rx_tdata[p]  = direct ? direct_tdata[p] : bfm_tdata;
    assign rx_tkeep[p]  = direct ? direct_tkeep[p] : bfm_tkeep;
    assign rx_tlast[p]  = direct ? direct_tlast[p] : bfm_tlast;
    assign rx_tuser[p]  = direct ? 1'b0 : bfm_tuser;
    assign rx_tvalid[p] = direct ? direct_tvalid[p] : bfm_tvalid;
    assign tx_tready[p] = !tx_hold[p];

    always @(posedge clk) begin
      while (port_queue[p].size() != 0) begin
        bfm.send(port_queue[p].pop_front(), port_error_queue[p].pop_front(),
                 port_id_queue[p].pop_front());
      end
      while (bfm.completed_ids.size() != 0) completed_ids.push_back(bfm.completed_ids.pop_front());
      bfm.aborted_ids.delete();
      if (port_clear[p]) begin
        bfm.clear_statistics();
        port_clear[p] = 1'b0;
      end
      if (port_flush[p]) begin
        bfm.flush();
        port_flush[p] = 1'b0;
      end
      bfm.rate = port_rate[p];
      port_frames[p] = bfm.frames_sent;
      port_bytes[p] = bfm.bytes_sent;
      port_first[p] = bfm.first_cycle;
      port_last[p] = bfm.last_cycle;
      port_pending[p] = bfm.pending();
      port_gbps[p] = bfm.measured_gbps();
      port_monitor_errors[p] = monitor.errors;
    end
  end

  // FAILURE AND WATCHDOG
  task automatic error(string message);
    $display("[%0d] ERROR %s", cycle, message);
    errors++;
  endtask

  task automatic finish();
    int unsigned total;
    total = errors + host.apb.errors + host.memory.errors + host.errors;
    for (int p = 0; p < Ports; p++) total += port_monitor_errors[p];
    total += tb_toe_own_pkg::errors;
    tb_toe_own_pkg::summary();
    $display("simulated cycles %0d", cycle);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", total);
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("[%0d] ERROR watchdog expired", cycle);
      tb_toe_watch_pkg::report("watchdog");
      $display("TEST FAILED");
      $finish;
    end
  end

  // IDLE OUTPUTS
  // Nothing drives the host bus or the MAC transmit side yet, and in reset
  // every output named by the reset rules must be low.
  int unsigned internal_reset_cycles = 0;  // rising edges since rst_n rose, before this one
  bit          receive_on = 1'b0;          // a receive test has programmed rings
  bit          pass_egress_on = 1'b0;      // a test checks egress frames itself

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) internal_reset_cycles <= 0;
    else if (internal_reset_cycles < 1000) internal_reset_cycles <= internal_reset_cycles + 1;
  end

  always @(posedge clk) begin
    if (powered_up) begin
      if (!rst_n || internal_reset_cycles < 2) begin
        if (rx_tready != '0) error("s_rx_tready high in reset");
        if (bready || rready) error("bready or rready high in reset");
      end
      if ((!rst_n || internal_reset_cycles < 3) && pready) error("pready high in reset");
      if (!rst_n || internal_reset_cycles < 2) begin
        if (tx_tvalid != '0 || awvalid || wvalid || arvalid || irq)
          error("m_tx_tvalid, an AXI valid or irq_o high in reset");
      end
      // Without rings or connections nothing may reach the host or the wire.
      if (!receive_on && !tx_active() && !pass_egress_on) begin
        if (tx_tvalid != '0) error("m_tx_tvalid raised with no transmit source");
        if (awvalid || wvalid || arvalid) error("AXI request with no client");
        if (irq) error("irq_o high with no interrupt source");
      end
    end
  end

  // ENABLE TRACKING
  // tready must not rise before a STATUS read has shown INIT_DONE, nor before
  // CTRL.ENABLE was written.
  longint unsigned enable_write_cycle = 0;
  longint unsigned init_zero_cycle = 0;
  longint unsigned first_ready_cycle[Ports];
  bit              ready_seen[Ports];
  bit              taken_at_first_ready[Ports];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Ports; p++) ready_seen[p] = 1'b0;
    end else if (powered_up) begin
      for (int p = 0; p < Ports; p++) begin
        if (ready_seen[p] && !rx_tready[p]) error($sformatf("port %0d: s_rx_tready fell", p));
        if (rx_tready[p] && !ready_seen[p]) begin
          ready_seen[p] = 1'b1;
          first_ready_cycle[p] = cycle;
          taken_at_first_ready[p] = rx_tvalid[p];
        end
      end
    end
  end

  // The shared steps run as static class methods. Verilator compiles a class method once, where it would
  // inline a module task into every test process that calls it.
  typedef class bench_steps;

  // REGISTER HELPERS
  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bench_steps::reg_read(addr, data);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    bench_steps::reg_write(addr, data);
  endtask

  // Background sweeps count on their own time, so no frame predicts them
  function automatic bit background_counter(int unsigned index);
    return counter_name(index) inside {"SCRUB_SWEEPS", "AUDIT_SWEEPS", "AUDIT_CHECKED"};
  endfunction

  task automatic read_counters(output counters_t values);
    bench_steps::read_counters(values);
  endtask

  // Sets ENABLE and waits for INIT_DONE. The cycle of the last read that still
  // saw INIT_DONE clear is kept for the tready check.
  task automatic enable_engine(int unsigned timeout = 100_000);
    bench_steps::enable_engine(timeout);
  endtask

  task automatic apply_reset(int unsigned cycles, bit with_mac = 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    if (with_mac) mac_rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    mac_rst_n = 1'b1;
  endtask

  // MODEL
  // Expected counter increments of every frame in flight, by frame number.
  effect_t         frame_effect[int unsigned];
  counters_t       expected;
  int unsigned     next_id = 0;
  int unsigned     lone_fragments = 0;  // datagrams left open in reassembly
  int              dump_file = 0;  // frames as hex lines, for an outside check of the builder

  task automatic clear_model();
    foreach (expected[i]) expected[i] = 0;
    completed_ids.delete();
  endtask

  always @(posedge clk) begin
    while (completed_ids.size() != 0) begin
      int unsigned id;
      id = completed_ids.pop_front();
      for (int i = 0; i < GlobalCounters; i++) if (frame_effect[id][i]) expected[i]++;
      frame_effect.delete(id);
      if (segments.exists(id) && int'(segments[id].number) == trace_acks)
        $display("[%0d] trace: conn %0d frame %0d to %0d taken", cycle, segments[id].number,
                 segments[id].start, segments[id].stop);
      follow_segment(id);
      segment_delivered(id);
    end
  end

  // FRAME KINDS
  typedef enum int unsigned {
    K_TCP4,
    K_UDP4,
    K_TCP6,
    K_UDP6_EXT,
    K_TCP4_VLAN,
    K_UDP4_QINQ,
    K_TCP4_OPTIONS,
    K_TCP6_QINQ_EXT,
    K_ICMP4,
    K_ICMP6,
    K_ARP,
    K_RAW,
    K_UDP4_NO_CSUM,
    K_FRAG_FIRST,
    K_FRAG_LATER,
    K_BAD_FCS_TCP,
    K_BAD_FCS_UDP6,
    K_MAC_ERROR,
    K_MAC_ERROR_BAD_FCS,
    K_BAD_IP_TCP,
    K_BAD_IP_UDP,
    K_BAD_L4_TCP4,
    K_BAD_L4_UDP4,
    K_BAD_L4_TCP6,
    K_BAD_L4_UDP6,
    K_BAD_IP_AND_L4,
    K_BAD_FCS_AND_IP,
    K_TRUNC_V6_EXT,
    K_TRUNC_TCP_OPTIONS,
    K_RUNT_UDP,
    K_RUNT_ARP,
    K_IP_LEN_V4,
    K_IP_LEN_V6,
    K_TRAILING_PAD,
    K_TRAILING_PAD_FITS,
    K_TRAILING_PAD_2K,
    K_OVERSIZE,
    K_OVERSIZE_RAW,
    K_LIMIT_9216,
    K_COUNT
  } kind_e;

  typedef struct {
    frame_spec_t spec;
    bit          mac_error;
    bit          truncated;  // ends inside its headers
    bit          tcp;        // TCP with its ports present, not a fragment
    bit          l4_checked;
  } frame_plan_t;

  function automatic frame_plan_t plan_frame(kind_e kind, int unsigned length,
                                             int unsigned port, int unsigned id);
    frame_plan_t plan;
    frame_spec_t spec;
    spec = default_spec();
    spec.src_mac = 48'h02_00_00_00_10_00 | 48'(id);
    spec.src_ip = (128'hC0A8_0000 | 128'(id % 250 + 2));
    spec.src_port = 16'(1024 + id % 60000);
    spec.seq = 32'(id) * 32'h0001_0003;
    spec.payload_seed = id;
    spec.ip_id = 16'(id);
    plan.mac_error = 1'b0;

    case (kind)
      K_UDP4, K_UDP4_QINQ, K_UDP4_NO_CSUM, K_BAD_IP_UDP, K_BAD_L4_UDP4, K_RUNT_UDP: spec.l4 = L4_UDP;
      K_UDP6_EXT, K_BAD_FCS_UDP6, K_BAD_L4_UDP6: begin
        spec.l3 = L3_IPV6;
        spec.l4 = L4_UDP;
      end
      K_TCP6, K_TCP6_QINQ_EXT, K_BAD_L4_TCP6, K_TRUNC_V6_EXT, K_IP_LEN_V6: spec.l3 = L3_IPV6;
      K_ICMP4: spec.l4 = L4_ICMP;
      K_ICMP6: begin
        spec.l3 = L3_IPV6;
        spec.l4 = L4_ICMP;
      end
      K_ARP, K_RUNT_ARP: spec.l3 = L3_ARP;
      K_RAW, K_OVERSIZE_RAW: spec.l3 = L3_RAW;
      K_FRAG_FIRST: begin
        spec.l4 = L4_UDP;
        spec.more_frags = 1'b1;
      end
      K_FRAG_LATER: begin
        spec.l4 = L4_UDP;
        spec.frag_offset = 185;
      end
      default: ;
    endcase
    if (spec.l3 == L3_IPV6) begin
      spec.src_ip = 128'h2001_0DB8_0000_0000_0000_0000_0000_0000 | 128'(id + 2);
      spec.dst_ip = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
    end

    // headers and faults
    case (kind)
      K_UDP6_EXT:      spec.ext_bytes = 128;
      K_TCP4_VLAN:     spec.vlans = 1;
      K_UDP4_QINQ:     spec.vlans = 2;
      K_TCP4_OPTIONS: begin
        spec.ip_opt_bytes = 40;
        spec.tcp_opt_bytes = 40;
      end
      K_TCP6_QINQ_EXT: begin
        spec.vlans = 2;
        spec.ext_bytes = 72;
        spec.tcp_opt_bytes = 12;
      end
      K_UDP4_NO_CSUM:  spec.udp_no_csum = 1'b1;
      K_BAD_FCS_TCP, K_BAD_FCS_UDP6: spec.bad_fcs = 1'b1;
      K_MAC_ERROR:     plan.mac_error = 1'b1;
      K_MAC_ERROR_BAD_FCS: begin
        plan.mac_error = 1'b1;
        spec.bad_fcs = 1'b1;
      end
      K_BAD_IP_TCP, K_BAD_IP_UDP: spec.bad_ip_csum = 1'b1;
      K_BAD_L4_TCP4, K_BAD_L4_UDP4, K_BAD_L4_TCP6, K_BAD_L4_UDP6: spec.bad_l4_csum = 1'b1;
      K_BAD_IP_AND_L4: begin
        spec.bad_ip_csum = 1'b1;
        spec.bad_l4_csum = 1'b1;
      end
      K_BAD_FCS_AND_IP: begin
        spec.bad_fcs = 1'b1;
        spec.bad_ip_csum = 1'b1;
      end
      K_TRUNC_V6_EXT: begin
        spec.vlans = 1;
        spec.ext_bytes = 128;
        spec.truncate_to = 18 + 40 + 100;
      end
      K_TRUNC_TCP_OPTIONS: begin
        spec.ip_opt_bytes = 20;
        spec.tcp_opt_bytes = 40;
        spec.truncate_to = 14 + 40 + 30;
      end
      K_RUNT_UDP: begin
        spec.no_pad = 1'b1;
        spec.payload_len = 10;
      end
      K_RUNT_ARP:      spec.no_pad = 1'b1;
      K_IP_LEN_V4, K_IP_LEN_V6: spec.ip_len_extra = 40;
      K_TRAILING_PAD:  spec.pad_extra = 1000;
      K_TRAILING_PAD_FITS: spec.pad_extra = 40;
      K_TRAILING_PAD_2K: spec.pad_extra = 100;
      default: ;
    endcase

    // length
    case (kind)
      K_RUNT_UDP, K_RUNT_ARP, K_ARP: ;
      K_OVERSIZE, K_OVERSIZE_RAW: spec.payload_len = payload_for(spec, OversizeBytes + 1 + id % 300);
      K_LIMIT_9216: spec.payload_len = payload_for(spec, OversizeBytes);
      K_TRAILING_PAD, K_TRAILING_PAD_FITS: spec.payload_len = 60;
      K_TRAILING_PAD_2K: spec.payload_len = payload_for(spec, 2000);
      default:      spec.payload_len = payload_for(spec, length);
    endcase

    plan.spec = spec;
    // A frame cut after the TCP ports still names its connection, so it counts
    // as a TCP frame.
    plan.truncated = spec.truncate_to != 0 && spec.truncate_to < header_bytes(spec);
    plan.tcp = (spec.l3 == L3_IPV4 || spec.l3 == L3_IPV6) && spec.l4 == L4_TCP &&
               !spec.more_frags && spec.frag_offset == 0 &&
               (spec.truncate_to == 0 ||
                spec.truncate_to >= l2_bytes(spec) + l3_header_bytes(spec) + 4);
    plan.l4_checked = (spec.l3 == L3_IPV4 || spec.l3 == L3_IPV6) && spec.l4 != L4_ICMP &&
                      !spec.more_frags && spec.frag_offset == 0;
    return plan;
  endfunction

  // Buffer chosen from the first beat
  function automatic int unsigned buffer_bytes(const ref frame_spec_t spec);
    int unsigned needed;
    if (spec.l3 != L3_IPV4 && spec.l3 != L3_IPV6) return BufferBytes[1];
    needed = l2_bytes(spec) + l3_header_bytes(spec) + l4_header_bytes(spec) + spec.payload_len +
             spec.ip_len_extra + 4;
    foreach (BufferBytes[i]) if (needed <= BufferBytes[i]) return BufferBytes[i];
    return BufferBytes[2];
  endfunction

  // Counter increments of one frame. A frame that passes every check has no
  // ring to go to yet, so it ends in PASS_DROP when it holds a buffer.
  function automatic effect_t frame_effect_of(const ref frame_plan_t plan,
                                              input int unsigned length);
    effect_t effect;
    bit ip;
    bit mac_error;
    bit overrun;
    effect = '0;
    mac_error = plan.mac_error;

    // oversize frames are cut and carry on with the MAC error flag
    if (length > OversizeBytes) begin
      effect[CTR_RX_DROP_OVERSIZE] = 1'b1;
      mac_error = 1'b1;
      length = OversizeBytes;
    end

    ip = plan.spec.l3 == L3_IPV4 || plan.spec.l3 == L3_IPV6;
    overrun = length > buffer_bytes(plan.spec);
    effect[CTR_RX_FRAMES] = 1'b1;
    effect[CTR_RX_DROP_OVERRUN] = overrun;
    effect[CTR_LOOKUP_MISS] = plan.tcp;

    // first failing check
    if (mac_error) effect[CTR_RX_MAC_ERROR] = 1'b1;
    else if (plan.spec.bad_fcs) effect[CTR_RX_BAD_FCS] = 1'b1;
    else if (plan.truncated || length < 64 || (ip && plan.spec.ip_len_extra != 0))
      effect[CTR_RX_BAD_LENGTH] = 1'b1;
    else if (plan.spec.l3 == L3_IPV4 && plan.spec.bad_ip_csum) begin
      effect[CTR_PASS_DROP] = !overrun;
      effect[CTR_RX_BAD_IP_CSUM] = 1'b1;
    end else if (plan.spec.l3 == L3_IPV4 && (plan.spec.more_frags || plan.spec.frag_offset != 0)) begin
      // a fragment with a buffer goes to reassembly, where a lone one waits for the timeout
      if (!overrun) begin
        if (fragment_malformed(plan.spec)) effect[CTR_FRAG_DROP] = 1'b1;
        else lone_fragments++;
      end
    end else begin
      effect[CTR_PASS_DROP] = !overrun;
      if (plan.l4_checked && plan.spec.bad_l4_csum) effect[CTR_RX_BAD_L4_CSUM] = 1'b1;
    end
    return effect;
  endfunction

  // Reassembly refuses an empty fragment, one ending past 65,535, and one
  // with MF set whose IP payload is not a whole number of 8-byte units
  function automatic bit fragment_malformed(const ref frame_spec_t spec);
    int unsigned ip_payload;
    ip_payload = l4_header_bytes(spec) + spec.payload_len;
    if (ip_payload == 0 || 8 * spec.frag_offset + ip_payload > 65535) return 1'b1;
    return spec.more_frags && ip_payload % 8 != 0;
  endfunction

  // Queues one frame on a port and records what it must do to the counters.
  task automatic send_frame(kind_e kind, int unsigned length, int unsigned port);
    bench_steps::send_frame(kind, length, port);
  endtask

  function automatic int unsigned pending_frames();
    int unsigned total;
    total = 0;
    for (int p = 0; p < Ports; p++) total += port_queue[p].size() + port_pending[p];
    return total;
  endfunction

  // Waits until the MAC side is empty and the counters stop moving.
  task automatic drain(int unsigned quiet_cycles = 600, int unsigned timeout = 400_000);
    bench_steps::drain(quiet_cycles, timeout);
  endtask

  // Compares every global counter with the model and names each difference.
  task automatic check_counters(string label, const ref counters_t base, input bit quiet = 1'b0);
    bench_steps::check_counters(label, base, quiet);
  endtask

  function automatic int unsigned random_length(int unsigned low, int unsigned high);
    return low + $urandom_range(high - low);
  endfunction

  // Mixed lengths from 64 to 9,018 bytes, weighted towards short frames so that
  // 20,000 frames fit the run time.
  function automatic int unsigned mixed_length();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 70) return random_length(64, 255);
    if (pick < 90) return random_length(256, 1518);
    if (pick < 97) return random_length(1519, 4096);
    if (pick < 99) return random_length(4097, MaxFrameBytes - 1);
    return MaxFrameBytes;
  endfunction

  function automatic kind_e good_kind();
    kind_e good[10] = '{K_TCP4, K_UDP4, K_TCP6, K_UDP6_EXT, K_TCP4_VLAN, K_UDP4_QINQ,
                        K_TCP4_OPTIONS, K_TCP6_QINQ_EXT, K_ICMP4, K_RAW};
    return good[$urandom_range(9)];
  endfunction

  // Line-rate traffic is TCP and UDP only, and every frame is exactly as long
  // as its IP datagram, so no frame may overrun its buffer.
  function automatic kind_e rate_kind();
    kind_e rate[8] = '{K_TCP4, K_UDP4, K_TCP6, K_UDP6_EXT, K_TCP4_VLAN, K_UDP4_QINQ,
                       K_TCP4_OPTIONS, K_TCP6_QINQ_EXT};
    return rate[$urandom_range(7)];
  endfunction

  task automatic set_rate(real gbps);
    for (int p = 0; p < Ports; p++) begin
      port_rate[p] = (gbps <= 0.0) ? 0 : longint'(gbps * 1.0e3 / 8.0 / ClockMhz * 65536.0);
    end
  endtask

  task automatic start_up();
    set_rate(PortGbps);
    apply_reset(20);
    enable_engine();
    clear_model();
  endtask

  // SHARED STEPS
  class bench_steps;
    static task reg_read(logic [15:0] addr, output logic [31:0] data);
      logic slverr;
      host.apb.read(addr, data, slverr);
      if (slverr) error($sformatf("pslverr on read of 0x%04h", addr));
    endtask

    static task reg_write(logic [15:0] addr, logic [31:0] data);
      host.apb.write_check(addr, data);
    endtask

    static task read_counters(output counters_t values);
      for (int i = 0; i < GlobalCounters; i++) begin
        logic [31:0] data;
        reg_read(RegCounters + 16'(4 * i), data);
        values[i] = data;
      end
    endtask

    static task enable_engine(int unsigned timeout = 100_000);
      logic [31:0] status;
      longint unsigned start;
      longint unsigned init_one_cycle;
      reg_write(RegCtrl, 32'h1);
      enable_write_cycle = host.apb.last_done_cycle;
      start = cycle;
      forever begin
        reg_read(RegStatus, status);
        if (status[StatusInitDone]) break;
        init_zero_cycle = host.apb.last_done_cycle;
        if (status[StatusCfgError]) error("CFG_ERROR with the default pool sizes");
        if (cycle - start > timeout) begin
          error("INIT_DONE not set");
          break;
        end
      end
      // tready must be up in the cycle after the one that showed INIT_DONE
      init_one_cycle = host.apb.last_done_cycle;
      repeat (2) @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        if (!ready_seen[p] || first_ready_cycle[p] > init_one_cycle + 1)
          error($sformatf("port %0d: tready not up in the cycle after INIT_DONE was read", p));
        if (ready_seen[p] && first_ready_cycle[p] <= init_zero_cycle)
          error($sformatf("port %0d tready rose in cycle %0d, INIT_DONE read clear in cycle %0d", p,
                          first_ready_cycle[p], init_zero_cycle));
        if (ready_seen[p] && first_ready_cycle[p] <= enable_write_cycle)
          error($sformatf("port %0d tready rose before CTRL.ENABLE was written", p));
      end
      $display("[%0d] enabled: INIT_DONE read %0d cycles after CTRL.ENABLE", cycle,
               init_one_cycle - enable_write_cycle);
    endtask

    static task send_frame(kind_e kind, int unsigned length, int unsigned port);
      frame_plan_t plan;
      bytes_t frame;
      int unsigned id;
      id = next_id++;
      plan = plan_frame(kind, length, port, id);
      frame = build_frame(plan.spec);
      if (dump_file != 0) begin
        $fwrite(dump_file, "%s %0d ", kind.name(), plan.mac_error);
        foreach (frame[i]) $fwrite(dump_file, "%02h", frame[i]);
        $fwrite(dump_file, "\n");
      end
      frame_effect[id] = frame_effect_of(plan, frame.size());
      port_queue[port].push_back(frame);
      port_error_queue[port].push_back(plan.mac_error);
      port_id_queue[port].push_back(id);
    endtask

    static task drain(int unsigned quiet_cycles = 600, int unsigned timeout = 400_000);
      longint unsigned start;
      logic [31:0] frames;
      logic [31:0] last_frames;
      longint unsigned last_change;
      start = cycle;
      while (pending_frames() != 0) begin
        @(negedge clk);
        if (cycle - start > timeout) begin
          error("MAC queues did not drain");
          return;
        end
      end
      last_frames = '1;
      last_change = cycle;
      while (cycle - last_change < quiet_cycles) begin
        logic [31:0] value;
        frames = 0;
        reg_read(RegCounters + 16'(4 * CTR_RX_FRAMES), value);
        frames += value;
        reg_read(RegCounters + 16'(4 * CTR_RX_DROP_FIFO), value);
        frames += value;
        reg_read(RegCounters + 16'(4 * CTR_RX_DROP_OVERSIZE), value);
        frames += value;
        if (frames != last_frames) begin
          last_frames = frames;
          last_change = cycle;
        end
        if (cycle - start > timeout) begin
          error("counters did not settle");
          return;
        end
      end
    endtask

    static task check_counters(string label, const ref counters_t base, input bit quiet = 1'b0);
      counters_t seen;
      int unsigned mismatches;
      read_counters(seen);
      mismatches = 0;
      for (int i = 0; i < GlobalCounters; i++) begin
        int unsigned delta;
        delta = seen[i] - base[i];
        if (delta != expected[i] && !background_counter(i)) begin
          error($sformatf("%s: %s expected %0d, seen %0d", label, counter_name(i), expected[i],
                          delta));
          mismatches++;
        end
      end
      if (!quiet || mismatches != 0) begin
        $write("[%0d] %s counters:", cycle, label);
        for (int i = 0; i < GlobalCounters; i++)
          if (seen[i] - base[i] != 0 || expected[i] != 0)
            $write(" %s=%0d", counter_name(i), seen[i] - base[i]);
        $write("\n");
      end
    endtask
  endclass

  // TEST 1: REGISTERS
  typedef enum int unsigned {
    ACC_RO,
    ACC_RW,
    ACC_W1C
  } reg_access_e;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    reg_access_e access;
  } reg_entry_t;

  // Every register of the map outside the counters and doorbell windows
  function automatic void register_table(ref reg_entry_t entries[$]);
    logic [15:0] ring_blocks[6] = '{16'h040, 16'h060, 16'h080, 16'h0A0, 16'h0C0, 16'h0E0};
    // producer at +0x0C and consumer at +0x10, host side RW
    reg_access_e producer[6] = '{ACC_RW, ACC_RO, ACC_RO, ACC_RW, ACC_RW, ACC_RW};
    reg_access_e consumer[6] = '{ACC_RO, ACC_RW, ACC_RW, ACC_RO, ACC_RO, ACC_RO};
    entries.delete();
    entries.push_back('{RegId, IdValue, ACC_RO});
    entries.push_back('{RegBuild, BuildValue, ACC_RO});
    entries.push_back('{RegCtrl, 32'h0, ACC_RW});
    entries.push_back('{RegStatus, StatusCmdIdle, ACC_RO});
    entries.push_back('{RegPoolCount0, 32'd1024, ACC_RW});
    entries.push_back('{RegPoolCount1, 32'd160, ACC_RW});
    entries.push_back('{RegPoolCount2, 32'd49, ACC_RW});
    entries.push_back('{RegAdmit, 32'h0, ACC_RW});
    entries.push_back('{RegTickCycles, 32'd533, ACC_RW});
    entries.push_back('{RegFragTimeout, 32'd30000, ACC_RW});
    entries.push_back('{RegIrqModCount, 32'd1, ACC_RW});
    entries.push_back('{RegIrqModTime, 32'h0, ACC_RW});
    entries.push_back('{RegIrqStatus, 32'h0, ACC_W1C});
    entries.push_back('{RegIrqMask, 32'h0, ACC_RW});
    entries.push_back('{RegErrCause, 32'h0, ACC_W1C});
    entries.push_back('{RegTsDiv, 32'd1000, ACC_RW});
    foreach (ring_blocks[i]) begin
      for (int offset = 0; offset < 12; offset += 4)
        entries.push_back('{ring_blocks[i] + 16'(offset), 32'h0, ACC_RW});
      entries.push_back('{ring_blocks[i] + 16'h0C, 32'h0, producer[i]});
      entries.push_back('{ring_blocks[i] + 16'h10, 32'h0, consumer[i]});
    end
    entries.push_back('{16'h054, 32'd65536, ACC_RW});
    entries.push_back('{16'h058, 32'd200000, ACC_RW});
    entries.push_back('{16'h05C, 32'd40, ACC_RW});
    entries.push_back('{16'h074, 32'd1000000, ACC_RW});
    entries.push_back('{16'h078, 32'd1000000, ACC_RW});
    entries.push_back('{16'h07C, 32'd60000000, ACC_RW});
    entries.push_back('{16'h180, 32'h0, ACC_RW});
    entries.push_back('{16'h188, 32'h0, ACC_RO});
    for (logic [15:0] addr = 16'h190; addr <= 16'h1A4; addr += 4) entries.push_back('{addr, 32'h0, ACC_RO});
    entries.push_back('{16'h1A8, 32'h03E8_03E8, ACC_RW});
    entries.push_back('{16'h1000, 32'h0, ACC_RO});
    entries.push_back('{16'h1100, 32'h0, ACC_RO});
    entries.push_back('{16'h11FC, 32'h0, ACC_RO});
  endfunction

  task automatic test_registers();
    localparam logic [15:0] TxQuantum = 16'h054;
    localparam logic [15:0] PersistTicks = 16'h058;
    localparam logic [15:0] DackTicks = 16'h05C;
    localparam logic [15:0] RtoTicks[3] = '{16'h074, 16'h078, 16'h07C};
    localparam logic [31:0] RtoReset[3] = '{32'd1000000, 32'd1000000, 32'd60000000};
    localparam logic [15:0] CmdSize = 16'h048;
    localparam logic [15:0] ConnCtrSel = 16'h180;
    localparam logic [15:0] ConnCtrData = 16'h184;
    reg_entry_t entries[$];
    logic [31:0] data;
    logic [15:0] unmapped[12] = '{16'h0094, 16'h009C, 16'h00B4, 16'h00F4, 16'h018C, 16'h01AC,
                                  16'h0200, 16'h0FFC, 16'h1200, 16'h3FFC, 16'hC000, 16'hFFFC};
    logic [15:0] doorbells[4] = '{16'h4000, 16'h7FFC, 16'h8000, 16'hBFFC};
    logic [31:0] refused_quantum[4] = '{32'h0, 32'd65537, 32'h0002_0000, 32'hFFFF_FFFF};
    int unsigned counter_probe[3] = '{0, GlobalCounters - 1, 31};
    logic slverr;

    apply_reset(20);
    repeat (4) @(negedge clk);
    register_table(entries);

    // reset values
    foreach (entries[i]) host.apb.read_check(entries[i].addr, entries[i].reset);
    host.apb.read_check(RegId + 1, IdValue);
    host.apb.read_check(RegId + 3, IdValue);
    for (int i = 0; i < 32; i++) host.apb.read_check(RegCounters + 16'(4 * i), 32'h0);
    foreach (doorbells[i]) host.apb.read_check(doorbells[i], 32'h0);

    // field widths: reserved bits read as zero
    host.apb.write_check(RegAdmit, 32'hFFFF_FFFF);
    host.apb.read_check(RegAdmit, 32'h7);
    host.apb.write_check(RegFragTimeout, 32'hFFFF_FFFF);
    host.apb.read_check(RegFragTimeout, 32'hFFFF);
    host.apb.write_check(RegIrqModCount, 32'hFFFF_FFFF);
    host.apb.read_check(RegIrqModCount, 32'hFFFF);
    host.apb.write_check(RegIrqModTime, 32'hFFFF_FFFF);
    host.apb.read_check(RegIrqModTime, 32'hFFFF);
    host.apb.write_check(RegIrqMask, 32'hFFFF_FFFF);
    host.apb.read_check(RegIrqMask, 32'h3F);
    host.apb.write_check(CmdSize, 32'hFFFF_FFFF);
    host.apb.read_check(CmdSize, 32'h1F);
    host.apb.write_check(ConnCtrSel, 32'hFFFF_FFFF);
    host.apb.read_check(ConnCtrSel, 32'h000F_0FFF);
    foreach (RtoTicks[i]) begin
      host.apb.write_check(RtoTicks[i], 32'hFFFF_FFFF);
      host.apb.read_check(RtoTicks[i], 32'h0FFF_FFFF);
    end
    host.apb.write_check(RegCtrl, 32'h0);
    host.apb.read_check(RegCtrl, 32'h0);

    // read and write of every RW field
    for (int round = 0; round < 4; round++) begin
      logic [31:0] value;
      value = $urandom;
      host.apb.write_check(RegAdmit, value & 32'h7);
      host.apb.read_check(RegAdmit, value & 32'h7);
      host.apb.write_check(RegFragTimeout, value & 32'hFFFF);
      host.apb.read_check(RegFragTimeout, value & 32'hFFFF);
      host.apb.write_check(RegIrqModCount, value >> 16);
      host.apb.read_check(RegIrqModCount, value >> 16);
      host.apb.write_check(RegIrqModTime, value & 32'h0F0F);
      host.apb.read_check(RegIrqModTime, value & 32'h0F0F);
      host.apb.write_check(RegIrqMask, value & 32'h3F);
      host.apb.read_check(RegIrqMask, value & 32'h3F);
      host.apb.write_check(TxQuantum, 32'd1 + (value & 32'hFFFF));
      host.apb.read_check(TxQuantum, 32'd1 + (value & 32'hFFFF));
      host.apb.write_check(PersistTicks, value);
      host.apb.read_check(PersistTicks, value);
      host.apb.write_check(DackTicks, ~value);
      host.apb.read_check(DackTicks, ~value);
      foreach (RtoTicks[i]) begin
        host.apb.write_check(RtoTicks[i], value ^ 32'(i));
        host.apb.read_check(RtoTicks[i], (value ^ 32'(i)) & 32'h0FFF_FFFF);
      end
    end
    foreach (entries[i]) begin
      // producer doorbells have their own test, because a held doorbell acts at enable
      if (entries[i].access == ACC_RW && entries[i].addr >= 16'h040 && entries[i].addr < 16'h100 &&
          !(entries[i].addr inside {TxQuantum, PersistTicks, DackTicks, RtoTicks[0], RtoTicks[1],
                                  RtoTicks[2], CmdSize, 16'h04C, 16'h0AC, 16'h0CC, 16'h0EC})) begin
        logic [31:0] value;
        value = (entries[i].addr[3:0] == 4'h8) ? 32'd9 : 32'h0001_2000 + 32'(entries[i].addr);
        host.apb.write_check(entries[i].addr, value);
        host.apb.read_check(entries[i].addr, value);
      end
    end
    host.apb.write_check(RegPoolCount0, 32'd1000);
    host.apb.write_check(RegPoolCount1, 32'd150);
    host.apb.write_check(RegPoolCount2, 32'd40);
    host.apb.write_check(RegTickCycles, 32'd600);
    host.apb.write_check(RegTsDiv, 32'd900);
    host.apb.read_check(RegPoolCount0, 32'd1000);
    host.apb.read_check(RegPoolCount1, 32'd150);
    host.apb.read_check(RegPoolCount2, 32'd40);
    host.apb.read_check(RegTickCycles, 32'd600);
    host.apb.read_check(RegTsDiv, 32'd900);

    // the quantum takes 1 to 65,536 and refuses the rest
    host.apb.write_check(TxQuantum, 32'd65536);
    host.apb.read_check(TxQuantum, 32'd65536);
    host.apb.write_check(TxQuantum, 32'd1);
    host.apb.read_check(TxQuantum, 32'd1);
    host.apb.write_check(TxQuantum, 32'd1460);
    foreach (refused_quantum[i]) begin
      host.apb.write_check(TxQuantum, refused_quantum[i], 1'b1);
      host.apb.read_check(TxQuantum, 32'd1460);
    end
    host.apb.write_check(TxQuantum, 32'd2048, 1'b1, 4'h3);
    host.apb.read_check(TxQuantum, 32'd1460);

    // timer intervals keep every bit, limits act only on use
    host.apb.write_check(PersistTicks, 32'h0);
    host.apb.read_check(PersistTicks, 32'h0);
    host.apb.write_check(DackTicks, 32'hFFFF_FFFF);
    host.apb.read_check(DackTicks, 32'hFFFF_FFFF);

    // per-connection counter selects above 7 read zero
    host.apb.write_check(ConnCtrSel, 32'h0008_0000);
    host.apb.read_check(ConnCtrData, 32'h0);
    host.apb.write_check(ConnCtrSel, 32'h000F_0123);
    host.apb.read_check(ConnCtrData, 32'h0);
    host.apb.write_check(ConnCtrData, 32'h1, 1'b1);

    // read-only registers refuse writes
    foreach (entries[i]) begin
      logic [31:0] old_value;
      if (entries[i].access != ACC_RO) continue;
      host.apb.read(entries[i].addr, old_value, slverr);
      host.apb.write_check(entries[i].addr, ~old_value, 1'b1);
      host.apb.read_check(entries[i].addr, old_value);
    end
    foreach (counter_probe[i]) begin
      host.apb.write_check(RegCounters + 16'(4 * counter_probe[i]), 32'h1234, 1'b1);
      host.apb.read_check(RegCounters + 16'(4 * counter_probe[i]), 32'h0);
    end

    // W1C registers with nothing pending
    host.apb.write_check(RegIrqStatus, 32'hFFFF_FFFF);
    host.apb.read_check(RegIrqStatus, 32'h0);
    host.apb.write_check(RegErrCause, 32'hFFFF_FFFF);
    host.apb.read_check(RegErrCause, 32'h0);

    // unmapped addresses
    foreach (unmapped[i]) begin
      host.apb.read_check(unmapped[i], 32'h0, 32'h0, 1'b1);
      host.apb.write_check(unmapped[i], 32'h1, 1'b1);
    end

    // partial strobes are refused and ignored
    host.apb.write_check(RegIrqMask, 32'h0);
    host.apb.write_check(RegIrqMask, 32'h3F, 1'b1, 4'h1);
    host.apb.write_check(RegIrqMask, 32'h3F, 1'b1, 4'hE);
    host.apb.write_check(RegIrqMask, 32'h3F, 1'b1, 4'h0);
    host.apb.read_check(RegIrqMask, 32'h0);
    host.apb.write_check(RegPoolCount0, 32'd7, 1'b1, 4'h7);
    host.apb.read_check(RegPoolCount0, 32'd1000);
    host.apb.write_check(PersistTicks, 32'd77, 1'b1, 4'hB);
    host.apb.read_check(PersistTicks, 32'h0);

    // pool sizes beyond the segment buffer keep the engine disabled
    apply_reset(5);
    host.apb.write_check(RegPoolCount2, 32'd200);
    host.apb.write_check(RegCtrl, 32'h1);
    repeat (5000) @(negedge clk);
    host.apb.read_check(RegStatus, StatusCmdIdle | 32'h2);
    if (rx_tready != '0) error("s_rx_tready high with CFG_ERROR");

    // before-enable registers are frozen once enabled
    apply_reset(5);
    foreach (entries[i]) if (entries[i].addr inside {TxQuantum, PersistTicks, DackTicks})
      host.apb.read_check(entries[i].addr, entries[i].reset);
    enable_engine();
    host.apb.read_check(RegCtrl, 32'h1);
    host.apb.read_check(RegStatus, StatusCmdIdle | 32'h1);
    host.apb.write_check(RegPoolCount0, 32'd5);
    host.apb.write_check(RegPoolCount1, 32'd6);
    host.apb.write_check(RegPoolCount2, 32'd7);
    host.apb.write_check(RegTickCycles, 32'd8);
    host.apb.write_check(RegTsDiv, 32'd9);
    host.apb.write_check(CmdSize, 32'd3);
    foreach (RtoTicks[i]) host.apb.write_check(RtoTicks[i], 32'd10 + 32'(i));
    host.apb.read_check(RegPoolCount0, 32'd1024);
    host.apb.read_check(RegPoolCount1, 32'd160);
    host.apb.read_check(RegPoolCount2, 32'd49);
    host.apb.read_check(RegTickCycles, 32'd533);
    host.apb.read_check(RegTsDiv, 32'd1000);
    host.apb.read_check(CmdSize, 32'd0);
    foreach (RtoTicks[i]) host.apb.read_check(RtoTicks[i], RtoReset[i]);

    // the rest stays writable
    host.apb.write_check(RegAdmit, 32'h6);
    host.apb.read_check(RegAdmit, 32'h6);
    host.apb.write_check(RegFragTimeout, 32'd100);
    host.apb.read_check(RegFragTimeout, 32'd100);
    host.apb.write_check(RegIrqModCount, 32'd8);
    host.apb.read_check(RegIrqModCount, 32'd8);
    host.apb.write_check(RegIrqMask, 32'h3F);
    host.apb.read_check(RegIrqMask, 32'h3F);
    host.apb.write_check(TxQuantum, 32'd9000);
    host.apb.read_check(TxQuantum, 32'd9000);
    host.apb.write_check(TxQuantum, 32'd0, 1'b1);
    host.apb.read_check(TxQuantum, 32'd9000);
    host.apb.write_check(PersistTicks, 32'd1234);
    host.apb.read_check(PersistTicks, 32'd1234);
    host.apb.write_check(DackTicks, 32'd12);
    host.apb.read_check(DackTicks, 32'd12);
    repeat (50) @(negedge clk);
  endtask

  // TEST: DOORBELLS BEFORE ENABLE
  // Every ring gets a base, a size and one posted entry before CTRL.ENABLE.
  // A doorbell written before INIT_DONE is held, so nothing may be read from
  // host memory and no consumer count may move while the engine is disabled.
  task automatic test_doorbell_hold();
    logic [15:0] producers[4] = '{16'h04C, 16'h0AC, 16'h0CC, 16'h0EC};
    logic [15:0] consumers[4] = '{16'h050, 16'h0B0, 16'h0D0, 16'h0F0};
    apply_reset(20);
    repeat (4) @(negedge clk);
    foreach (producers[i]) begin
      reg_write(producers[i] - 16'h0C, 32'h0010_0000 * (i + 1));
      reg_write(producers[i] - 16'h04, 32'd4);
      reg_write(producers[i], 32'd1);
    end
    repeat (3000) @(negedge clk);
    foreach (consumers[i]) host.apb.read_check(consumers[i], 32'h0);
    apply_reset(20);
    repeat (20) @(negedge clk);
  endtask

  // TEST 2: RESET
  // Offers a frame word by word from the testbench, starting on the falling
  // edge the caller is on.
  task automatic direct_frame(int unsigned port, bytes_t frame);
    int unsigned offset;
    offset = 0;
    direct = 1'b1;
    direct_tvalid = '0;
    while (offset < frame.size()) begin
      int unsigned bytes;
      bytes = (frame.size() - offset > PortBytes) ? PortBytes : frame.size() - offset;
      direct_tdata[port] = '0;
      direct_tkeep[port] = '0;
      for (int unsigned i = 0; i < bytes; i++) begin
        direct_tdata[port][8*i+:8] = frame[offset+i];
        direct_tkeep[port][i] = 1'b1;
      end
      direct_tlast[port] = offset + bytes == frame.size();
      direct_tvalid[port] = 1'b1;
      @(posedge clk);
      if (rx_tready[port]) offset += bytes;
      @(negedge clk);
    end
    direct_tvalid = '0;
    direct = 1'b0;
  endtask

  // Reads a register with its setup phase in the cycle the caller is on,
  // which must be the first one after rst_ni rose.
  task automatic first_access(logic [15:0] addr, logic [31:0] value);
    logic [31:0] data;
    logic slverr;
    host.apb.access(1'b0, addr, 32'h0, 4'h0, data, slverr, 1'b1);
    $display("[%0d] first access after reset: %0d wait states, done %0d cycles after setup", cycle,
             host.apb.last_waits, host.apb.last_done_cycle - host.apb.last_setup_cycle);
    if (data !== value || slverr)
      error($sformatf("first access to 0x%04h read 0x%08h pslverr %b", addr, data, slverr));
    if (host.apb.last_done_cycle - host.apb.last_setup_cycle != 3 || host.apb.last_waits != 2)
      error($sformatf("first access: %0d wait states, done %0d cycles after setup, expected 2 and 3",
                      host.apb.last_waits, host.apb.last_done_cycle - host.apb.last_setup_cycle));
  endtask

  task automatic test_reset();
    counters_t zero;
    foreach (zero[i]) zero[i] = 0;

    // frames wait on every port through reset and before enable
    rst_n = 1'b0;
    mac_rst_n = 1'b0;
    set_rate(PortGbps);
    repeat (3) @(negedge clk);
    mac_rst_n = 1'b1;
    clear_model();
    for (int p = 0; p < Ports; p++) send_frame(K_TCP4, 64 + p, p);
    repeat (30) @(negedge clk);
    if (rx_tvalid != '1) error("MAC BFM not offering in reset");

    // access in the first cycle after rst_ni rises
    rst_n = 1'b1;
    first_access(RegId, IdValue);

    // an access started in reset waits for it and completes normally
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fork
      host.apb.write_check(RegIrqMask, 32'h15);
      begin
        repeat (8) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    host.apb.read_check(RegIrqMask, 32'h15);
    host.apb.write_check(RegIrqMask, 32'h0);

    // held off while disabled
    repeat (300) @(negedge clk);
    if (rx_tready != '0) error("s_rx_tready high before enable");
    for (int p = 0; p < Ports; p++) if (ready_seen[p]) error("tready seen before enable");
    check_counters("before enable", zero);
    enable_engine();
    for (int p = 0; p < Ports; p++) begin
      if (!taken_at_first_ready[p]) error($sformatf("port %0d: held word not taken when tready rose", p));
    end
    drain();
    check_counters("held frames", zero);

    // a word offered in the first cycle tready is high
    apply_reset(10);
    reg_write(RegCtrl, 32'h1);
    clear_model();
    while (rx_tready[Ports-1] == 1'b0) @(negedge clk);
    begin
      frame_plan_t plan;
      bytes_t frame;
      int unsigned id;
      id = next_id++;
      plan = plan_frame(K_UDP4, 80, Ports - 1, id);
      frame = build_frame(plan.spec);
      direct_frame(Ports - 1, frame);
      if (!taken_at_first_ready[Ports-1]) error("word offered with the first tready not taken");
      expected[CTR_RX_FRAMES]++;
      expected[CTR_PASS_DROP]++;
    end
    drain();
    check_counters("first-cycle frame", zero);
  endtask

  // TEST 3: MIXED TRAFFIC
  task automatic test_mixed(int unsigned frames);
    kind_e boundary_kinds[10] = '{K_TCP4, K_UDP4, K_TCP6, K_UDP6_EXT, K_TCP4_VLAN, K_UDP4_QINQ,
                                  K_TCP4_OPTIONS, K_TCP6_QINQ_EXT, K_ICMP4, K_RAW};
    int unsigned boundary_lengths[12] = '{252, 256, 258, 260, 264, 274, 2048, 2052, 2066, 2080,
                                          MaxFrameBytes, OversizeBytes};
    counters_t base;
    counters_t zero;
    foreach (zero[i]) zero[i] = 0;
    start_up();
    lone_fragments = 0;

    // each kind alone, so that a difference names its kind
    for (int kind = 0; kind < K_COUNT; kind++) begin
      kind_e this_kind;
      this_kind = kind_e'(kind);
      read_counters(base);
      clear_model();
      for (int k = 0; k < 2; k++) begin
        send_frame(kind_e'(kind), random_length(64, 600), $urandom_range(Ports - 1));
      end
      drain(300);
      check_counters($sformatf("kind %s", this_kind.name()), base, 1'b1);
    end

    // one frame at a time around the pool sizes
    foreach (boundary_kinds[k]) begin
      foreach (boundary_lengths[i]) begin
        read_counters(base);
        clear_model();
        send_frame(boundary_kinds[k], boundary_lengths[i], $urandom_range(Ports - 1));
        drain(200);
        check_counters($sformatf("%s of %0d bytes", boundary_kinds[k].name(), boundary_lengths[i]),
                       base, 1'b1);
      end
    end

    // then all of them mixed, at line rate
    read_counters(base);
    clear_model();
    for (int i = 0; i < frames; i++) begin
      kind_e kind;
      kind = ($urandom_range(99) < 60) ? good_kind() : kind_e'($urandom_range(K_COUNT - 1));
      send_frame(kind, random_length(64, 1518), $urandom_range(Ports - 1));
    end
    drain();
    check_counters("mixed", base);

    // lone fragments wait in reassembly until a zero timeout frees them
    read_counters(base);
    clear_model();
    expected[CTR_FRAG_TIMEOUT] = lone_fragments;
    reg_write(RegFragTimeout, 32'h0);
    repeat (2000) @(negedge clk);
    check_counters("fragment timeout", base);
  endtask

  // TEST 4: LINE RATE
  localparam counter_e NoDrop[3] = '{CTR_RX_DROP_FIFO, CTR_RX_DROP_NOBUF, CTR_RX_DROP_OVERRUN};

  task automatic run_rate(string label, int unsigned frames, bit short_frames);
    counters_t base;
    real total_gbps;
    longint unsigned first;
    longint unsigned last;
    longint unsigned bytes;
    longint unsigned sent;
    logic [31:0] accepted;
    int unsigned drops;
    read_counters(base);
    clear_model();
    for (int p = 0; p < Ports; p++) port_clear[p] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    for (int i = 0; i < frames; i++) begin
      int unsigned port;
      port = i % Ports;
      if (short_frames) send_frame(($urandom_range(1)) ? K_UDP4 : K_TCP4, 64 + $urandom_range(1), port);
      else send_frame(rate_kind(), mixed_length(), port);
    end
    drain(600, 20_000_000);
    check_counters(label, base);

    // no drop anywhere in the receive path
    drops = 0;
    foreach (NoDrop[i]) begin
      logic [31:0] value;
      reg_read(RegCounters + 16'(4 * NoDrop[i]), value);
      drops += value - base[NoDrop[i]];
      if (value != base[NoDrop[i]])
        error($sformatf("%s: %s counted %0d frames", label, counter_name(NoDrop[i]),
                        value - base[NoDrop[i]]));
    end
    reg_read(RegCounters + 16'(4 * CTR_RX_FRAMES), accepted);
    accepted -= base[CTR_RX_FRAMES];

    first = port_first[0];
    last = port_last[0];
    bytes = 0;
    sent = 0;
    total_gbps = 0.0;
    for (int p = 0; p < Ports; p++) begin
      if (port_first[p] < first) first = port_first[p];
      if (port_last[p] > last) last = port_last[p];
      bytes += port_bytes[p];
      sent += port_frames[p];
      total_gbps += port_gbps[p];
      $display("[%0d] %s port %0d: %0d frames, %0d bytes, %.2f Gb/s with preamble and gap", cycle,
               label, p, port_frames[p], port_bytes[p], port_gbps[p]);
      if (port_gbps[p] < 0.99 * PortGbps)
        error($sformatf("%s: port %0d ran at %.2f Gb/s, below line rate", label, p, port_gbps[p]));
    end
    $display("[%0d] %s: %0d frames, %0d bytes in %0d cycles, %.2f Gb/s offered and taken", cycle,
             label, sent, bytes, last - first + 1, total_gbps);
    $display("[%0d] %s: RX_FRAMES %0d of %0d sent, %0d dropped at the FIFO, buffer or pool size",
             cycle, label, accepted, sent, drops);
    if (sent != frames) error($sformatf("%s: %0d frames sent of %0d", label, sent, frames));
  endtask

  task automatic test_linerate(int unsigned frames, int unsigned small_frames);
    start_up();
    if (frames != 0) run_rate("linerate", frames, 1'b0);
    if (small_frames != 0) run_rate("64/65-byte", small_frames, 1'b1);
  endtask

  // TEST 5: RESET IN MID-TRAFFIC
  task automatic test_midreset(int unsigned frames);
    counters_t zero;
    foreach (zero[i]) zero[i] = 0;
    start_up();
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < frames; i++) begin
        kind_e kind;
        kind = ($urandom_range(99) < 70) ? good_kind() : kind_e'($urandom_range(K_COUNT - 1));
        send_frame(kind, mixed_length() % 3000 + 64, $urandom_range(Ports - 1));
      end
      begin
        int unsigned threshold;
        threshold = frames / 4 + $urandom_range(frames / 2);
        while (pending_frames() > threshold) @(negedge clk);
        repeat ($urandom_range(40)) @(negedge clk);
      end
      $display("[%0d] reset %0d with %0d frames waiting", cycle, round, pending_frames());
      apply_reset(3 + $urandom_range(10));
      first_access(RegStatus, StatusCmdIdle);
      clear_model();
      repeat (5) @(negedge clk);
      check_counters($sformatf("after reset %0d", round), zero, 1'b1);
      enable_engine();
      drain();
      check_counters($sformatf("traffic after reset %0d", round), zero);
    end
  endtask

`include "tb_toe_peer.svh"
`include "tb_toe_score.svh"
`include "tb_toe_rx.svh"
`include "tb_toe_wire.svh"
`include "tb_toe_contain.svh"
`include "tb_toe_impair.svh"
`include "tb_toe_ooo.svh"
`include "tb_toe_tx.svh"
`include "tb_toe_buf.svh"
`include "tb_toe_pass.svh"
`include "tb_toe_frag.svh"
`include "tb_toe_slow.svh"
`include "tb_toe_review.svh"
`include "tb_toe_order.svh"
`include "tb_toe_cmd.svh"
`include "tb_toe_dack.svh"
`include "tb_toe_cut.svh"
`include "tb_toe_recov.svh"
`include "tb_toe_rcut.svh"
`include "tb_toe_timer.svh"
`include "tb_toe_tsval.svh"
`include "tb_toe_rto.svh"
`include "tb_toe_seam.svh"

  int unsigned base_code = 0;
  int unsigned base_frames;
  int unsigned base_small;
  string       base_test;
  bit          base_done = 1'b0;

  // One process per test group, so that each group is compiled as its own C++ function
  initial begin
    wait (base_code == 1);
    test_registers();
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 2);
    test_reset();
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 3);
    test_mixed(base_frames);
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 4);
    test_linerate(base_frames, base_small);
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 5);
    test_midreset(base_frames);
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 6);
    test_rx_wire();
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 7);
    run_receive_test_body(base_test, base_frames);
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 8);
    run_contain_test(base_test, base_frames);
    base_done = 1'b1;
  end

  initial begin
    wait (base_code == 9);
    test_doorbell_hold();
    base_done = 1'b1;
  end

  // MAIN
  initial begin
    string test;
    int unsigned seed;
    int unsigned frames;
    int unsigned small_frames;
    string dump_name;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("frames=%d", frames)) frames = 200;
    if (!$value$plusargs("small=%d", small_frames)) small_frames = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if ($value$plusargs("dump=%s", dump_name)) dump_file = $fopen(dump_name, "w");
    void'($urandom(seed));
    for (int p = 0; p < Ports; p++) begin
      port_rate[p] = 0;
      port_clear[p] = 1'b0;
      port_flush[p] = 1'b0;
      tx_hold[p] = 1'b0;
      ready_seen[p] = 1'b0;
    end
    direct_tvalid = '0;
    direct_tdata = '0;
    direct_tkeep = '0;
    direct_tlast = '0;
    $display("tb_toe BUILD=%0d test=%s seed=%0d", BUILD, test, seed);
    wait (reset_seen);

    base_frames = frames;
    base_small = small_frames;
    base_test = test;
    case (test)
      "registers": base_code = 1;
      "reset":     base_code = 2;
      "mixed":     base_code = 3;
      "linerate":  base_code = 4;
      "midreset":  base_code = 5;
      "rx_wire":   base_code = 6;
      "doorbell_hold": base_code = 9;
      default:     if (is_receive_test(test)) base_code = 7;
                   else if (is_contain_test(test)) base_code = 8;
                   else if (is_impair_test(test)) run_impair_test(test);
                   else if (is_ooo_test(test)) run_ooo_test(test, frames);
                   else if (is_buf_test(test)) run_buf_test(test);
                   else if (is_transmit_test(test)) run_transmit_test(test);
                   else if (is_pass_test(test)) run_pass_test(test);
                   else if (is_frag_test(test)) run_frag_test(test);
                   else if (is_slow_test(test)) run_slow_test(test, frames);
                   else if (is_review_test(test)) run_review_test(test, frames);
                   else if (is_order_test(test)) run_order_test(test);
                   else if (is_cmd_test(test)) run_cmd_test(test);
                   else if (is_dack_test(test)) run_dack_test(test);
                   else if (is_cut_test(test)) run_cut_test(test);
                   else if (is_recov_test(test)) run_recov_test(test);
                   else if (is_rcut_test(test)) run_rcut_test(test);
                   else if (is_timer_test(test)) run_timer_test(test);
                   else if (is_tsval_test(test)) run_tsval_test(test);
                   else if (is_rto_test(test)) run_rto_test(test);
                   else if (is_seam_test(test)) run_seam_test(test);
                   else error($sformatf("unknown test %s", test));
    endcase
    if (base_code != 0) wait (base_done);
    finish();
  end

endmodule
