// Receive port adapter: one cut-through beat stream per MAC port.
module flt_rx_port #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  logic                                                     enable_i,
    input  logic           [CFG.num_ports-1:0][CFG.port_bytes*8-1:0] s_tdata_i,
    input  logic           [CFG.num_ports-1:0][  CFG.port_bytes-1:0] s_tkeep_i,
    input  logic           [CFG.num_ports-1:0]                       s_tlast_i,
    input  logic           [CFG.num_ports-1:0]                       s_tuser_i,
    input  logic           [CFG.num_ports-1:0]                       s_tvalid_i,
    output logic           [CFG.num_ports-1:0]                       s_tready_o,
    output logic           [CFG.num_ports-1:0]                       out_valid_o,
    input  logic           [CFG.num_ports-1:0]                       out_ready_i,
    output flt_pkg::beat_t [CFG.num_ports-1:0]                       out_beat_o,
    output logic           [CFG.num_ports-1:0]                       drop_o,
    output logic           [CFG.num_ports-1:0]                       oversize_o
);

  // PORTS
  for (genvar p = 0; p < CFG.num_ports; p++) begin : g_port
    flt_rx_port_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .enable_i   (enable_i),
        .port_i     (flt_pkg::port_t'(p)),
        .s_tdata_i  (s_tdata_i[p]),
        .s_tkeep_i  (s_tkeep_i[p]),
        .s_tlast_i  (s_tlast_i[p]),
        .s_tuser_i  (s_tuser_i[p]),
        .s_tvalid_i (s_tvalid_i[p]),
        .s_tready_o (s_tready_o[p]),
        .out_valid_o(out_valid_o[p]),
        .out_ready_i(out_ready_i[p]),
        .out_beat_o (out_beat_o[p]),
        .drop_o     (drop_o[p]),
        .oversize_o (oversize_o[p])
    );
  end

  // ASSERTIONS
  initial begin
    assert (CFG.num_ports >= 1 && CFG.num_ports <= flt_pkg::MaxPorts)
    else $fatal(1, "flt_rx_port: %0d ports not supported", CFG.num_ports);
  end

endmodule
