// Write half of the AXI4 manager.
module flt_axi_wr #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter int unsigned N_WR = 4,
    parameter int unsigned WR_OUTSTANDING = 32,  // per client
    parameter int unsigned WR_ORDER_DEPTH = 8,
    parameter logic [N_WR-1:0] WR_AFTER_READS = '1,  // clients ordered behind earlier reads
    parameter type wr_req_t = flt_pkg::axi_wr_req_t,
    parameter type wr_rsp_t = flt_pkg::axi_wr_rsp_t,
    localparam int unsigned IdBits = CFG.axi_id_bits,
    localparam int unsigned AddrBits = flt_pkg::AxiAddrBits,
    localparam int unsigned DataBits = flt_pkg::AxiDataBits,
    localparam int unsigned StrbBits = flt_pkg::AxiStrbBits
) (
    input logic clk_i,
    input logic rst_ni,

    // CLIENTS
    input  logic                  [N_WR-1:0] wr_req_valid_i,
    output logic                  [N_WR-1:0] wr_req_ready_o,
    input  wr_req_t                          wr_req_i       [N_WR],
    input  logic                  [N_WR-1:0] wr_beat_valid_i,
    output logic                  [N_WR-1:0] wr_beat_ready_o,
    input  flt_pkg::axi_wr_beat_t            wr_beat_i      [N_WR],
    output logic                  [N_WR-1:0] wr_rsp_valid_o,
    output wr_rsp_t                          wr_rsp_o,

    // READ ORDER
    input logic [1:0] ar_held_i,
    input logic       ar_taken_i,

    // AXI WRITE CHANNELS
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
    output logic                m_axi_bready
);

  localparam int unsigned ClientBits = N_WR > 1 ? $clog2(N_WR) : 1;

  typedef logic [ClientBits-1:0] client_t;

  typedef struct packed {
    logic [IdBits-1:0]   id;
    logic [AddrBits-1:0] addr;
    logic [3:0]          len;
  } aw_t;

  typedef struct packed {
    client_t    client;
    logic [3:0] len;
  } order_t;

  typedef struct packed {
    logic [DataBits-1:0] data;
    logic [StrbBits-1:0] strb;
    logic                last;
  } w_t;

  // RUN FLAG
  // Clients see ready only from the first edge after reset, so nothing is
  // taken while the tables are held in reset.
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ADDRESS ARBITRATION
  // The client that may be taken in a cycle is picked in the cycle before,
  // from the requests left waiting that can go in the next cycle, so no
  // client ready depends on a request valid. With nothing waiting the pick
  // stays on the client taken last, which lets one client be taken in every
  // cycle.
  logic    [N_WR-1:0] tag_in_ready;
  logic    [N_WR-1:0] reads_clear;
  logic    [N_WR-1:0] reads_clear_next;
  logic               order_in_ready;
  logic               aw_in_ready;
  logic               take_ready;
  logic    [N_WR-1:0] waiting;
  logic               grant_valid;
  client_t            grant_q;
  client_t            grant_next;
  client_t            last_grant;
  client_t            last_grant_q;

  assign take_ready = run_q && order_in_ready && aw_in_ready;

  always_comb begin
    wr_req_ready_o = '0;
    wr_req_ready_o[grant_q] = take_ready && tag_in_ready[grant_q] && reads_clear[grant_q];
  end

  assign grant_valid = wr_req_valid_i[grant_q] && wr_req_ready_o[grant_q];
  assign waiting = wr_req_valid_i & ~wr_req_ready_o & tag_in_ready & reads_clear_next;
  assign last_grant = grant_valid ? grant_q : last_grant_q;

  // READ ORDER
  // An ordered client's request is taken only once every read that the
  // read half took before the request was offered has left on AR. The
  // count is taken from a register when the request is first offered, so
  // ARREADY reaches only flops. Reads never wait for writes.
  for (genvar c = 0; c < N_WR; c++) begin : g_read_order
    if (WR_AFTER_READS[c]) begin : g_ordered
      logic       armed_q;
      logic [1:0] ahead_q;
      logic [1:0] ahead;

      assign ahead = armed_q ? ahead_q : ar_held_i;
      assign reads_clear[c] = ahead == '0;
      assign reads_clear_next[c] = ahead == '0 || (ahead == 2'd1 && ar_taken_i);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          armed_q <= 1'b0;
          ahead_q <= '0;
        end else if (!wr_req_valid_i[c] || wr_req_ready_o[c]) begin
          armed_q <= 1'b0;
        end else if (!armed_q) begin
          armed_q <= 1'b1;
          ahead_q <= ar_held_i - 2'(ar_taken_i);
        end else if (ar_taken_i && ahead_q != '0) begin
          ahead_q <= ahead_q - 2'd1;
        end
      end
    end else begin : g_free
      assign reads_clear[c] = 1'b1;
      assign reads_clear_next[c] = 1'b1;
    end
  end

  always_comb begin
    int unsigned index;
    grant_next = last_grant;
    for (int unsigned offset = N_WR; offset >= 1; offset--) begin
      index = int'(last_grant) + offset;
      if (index >= N_WR) index -= N_WR;
      if (waiting[index]) grant_next = client_t'(index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q      <= '0;
      last_grant_q <= '0;
    end else begin
      grant_q      <= grant_next;
      last_grant_q <= last_grant;
    end
  end

  // AW OUTPUT
  aw_t aw_in;
  aw_t aw_out;

  always_comb begin
    aw_in.id   = IdBits'(grant_q);
    aw_in.addr = wr_req_i[grant_q].addr;
    aw_in.len  = wr_req_i[grant_q].len;
  end

  flt_skid #(
      .T(aw_t)
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid),
      .in_ready_o (aw_in_ready),
      .in_data_i  (aw_in),
      .out_valid_o(m_axi_awvalid),
      .out_ready_i(m_axi_awready),
      .out_data_o (aw_out)
  );

  assign m_axi_awid = aw_out.id;
  assign m_axi_awaddr = aw_out.addr;
  assign m_axi_awlen = {4'b0, aw_out.len};
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot = 3'b010;

  // W ORDER
  // One entry per granted burst, in grant order, so W follows AW order.
  order_t       order_in;
  order_t       order_head;
  logic         order_valid;
  logic         order_pop;
  w_t           w_in;
  logic         w_in_valid;
  logic         w_in_ready;
  w_t           w_out;
  logic   [3:0] beat_q;

  assign order_in.client = grant_q;
  assign order_in.len = wr_req_i[grant_q].len;

  flt_fifo #(
      .T    (order_t),
      .DEPTH(WR_ORDER_DEPTH)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid),
      .in_ready_o (order_in_ready),
      .in_data_i  (order_in),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o (order_head),
      .count_o    ()
  );

  always_comb begin
    w_in.data = wr_beat_i[order_head.client].data;
    w_in.strb = wr_beat_i[order_head.client].strb;
    w_in.last = beat_q == order_head.len;
    w_in_valid = run_q && order_valid && wr_beat_valid_i[order_head.client];
    wr_beat_ready_o = '0;
    if (run_q && order_valid) wr_beat_ready_o[order_head.client] = w_in_ready;
  end

  assign order_pop = w_in_valid && w_in_ready && w_in.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_q <= '0;
    else if (w_in_valid && w_in_ready) beat_q <= w_in.last ? '0 : beat_q + 4'd1;
  end

  flt_skid #(
      .T(w_t)
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_in_valid),
      .in_ready_o (w_in_ready),
      .in_data_i  (w_in),
      .out_valid_o(m_axi_wvalid),
      .out_ready_i(m_axi_wready),
      .out_data_o (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // TAG QUEUES
  // Each client writes with its own ID, so its responses come back in
  // issue order and a plain FIFO of tags is enough.
  wr_rsp_t            tag_in    [N_WR];
  wr_rsp_t            tag_head  [N_WR];
  logic    [N_WR-1:0] tag_valid;
  logic    [N_WR-1:0] tag_pop;
  logic               b_fire;
  client_t            b_client;

  assign m_axi_bready = run_q;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign b_client = client_t'(m_axi_bid);

  for (genvar c = 0; c < N_WR; c++) begin : g_tag
    always_comb begin
      tag_in[c] = '0;
      tag_in[c].tag = wr_req_i[c].tag;
    end

    assign tag_pop[c] = b_fire && b_client == client_t'(c);

    flt_fifo #(
        .T    (wr_rsp_t),
        .DEPTH(WR_OUTSTANDING)
    ) u_tag_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (grant_valid && grant_q == client_t'(c)),
        .in_ready_o (tag_in_ready[c]),
        .in_data_i  (tag_in[c]),
        .out_valid_o(tag_valid[c]),
        .out_ready_i(tag_pop[c]),
        .out_data_o (tag_head[c]),
        .count_o    ()
    );
  end

  // RESPONSE OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_o <= '0;
    end else begin
      wr_rsp_valid_o <= '0;
      if (b_fire) wr_rsp_valid_o[b_client] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      wr_rsp_o <= tag_head[b_client];
      wr_rsp_o.resp <= flt_pkg::axi_resp_e'(m_axi_bresp);
    end
  end

  // ASSERTIONS

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  aw_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid |-> {2'b0, m_axi_awaddr[11:5]} + {5'b0, m_axi_awlen[3:0]} < 9'd128);

  b_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid |-> 32'(m_axi_bid) < N_WR && tag_valid[b_client]);

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      {m_axi_bid, m_axi_bresp}
  ));

  ar_count_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_held_i <= 2'd2);

  for (genvar c = 0; c < N_WR; c++) begin : g_read_order_check
    if (WR_AFTER_READS[c]) begin : g_ordered
      ahead_within_held :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        g_read_order[c].g_ordered.armed_q |-> g_read_order[c].g_ordered.ahead_q <= ar_held_i);
    end
  end

  b_resp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid |-> m_axi_bresp != 2'b01);

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_awvalid && !m_axi_wvalid && wr_req_ready_o == '0);

  one_ready :
  assert property (@(posedge clk_i) $onehot0(wr_req_ready_o));

  initial begin
    assert (N_WR <= (1 << IdBits))
    else $fatal(1, "flt_axi_wr: N_WR needs more ID bits");
  end

`ifndef SYNTHESIS
  // W may finish a burst before its AW is taken, so lengths are paired from both sides
  int unsigned aw_lens [$];
  int unsigned w_lens [$];
  int unsigned w_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens.delete();
      w_lens.delete();
      w_count <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lens.push_back(32'(m_axi_awlen));
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_count);
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        assert (w_lens[0] == aw_lens[0])
        else $error("flt_axi_wr: W beats %0d against AWLEN %0d", w_lens[0] + 1, aw_lens[0] + 1);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end
`endif

endmodule
