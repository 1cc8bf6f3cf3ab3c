// Read half of the AXI4 manager.
module flt_axi_rd #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter int unsigned N_RD = 3,
    parameter logic [N_RD-1:0] RD_BEFORE_WRITES = '1,  // clients whose reads ordered writes wait for
    parameter type rd_req_t = flt_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = flt_pkg::axi_rd_rsp_t,
    localparam int unsigned IdBits = CFG.axi_id_bits,
    localparam int unsigned AddrBits = flt_pkg::AxiAddrBits,
    localparam int unsigned DataBits = flt_pkg::AxiDataBits
) (
    input logic clk_i,
    input logic rst_ni,

    // CLIENTS
    input  logic    [N_RD-1:0] rd_req_valid_i,
    output logic    [N_RD-1:0] rd_req_ready_o,
    input  rd_req_t            rd_req_i      [N_RD],
    output logic    [N_RD-1:0] rd_rsp_valid_o,
    output rd_rsp_t            rd_rsp_o,

    // WRITE ORDER
    output logic [1:0] ar_held_o,  // ordered requests taken, not yet on AR
    output logic       ar_taken_o,

    // AXI READ CHANNELS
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

  localparam int unsigned Slots = CFG.max_reads;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned ClientBits = N_RD > 1 ? $clog2(N_RD) : 1;

  // Only the width of the tag field is taken from this variable
  // verilator lint_off UNUSEDSIGNAL
  rd_req_t example_req;
  // verilator lint_on UNUSEDSIGNAL
  localparam int unsigned TagBits = $bits(example_req.tag);

  typedef logic [ClientBits-1:0] client_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [TagBits-1:0] tag_t;

  typedef struct packed {
    logic [IdBits-1:0]   id;
    logic [AddrBits-1:0] addr;
    logic [3:0]          len;
    logic                ordered;
  } ar_t;

  // RUN FLAG
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // FREE SLOTS
  // Every burst in flight holds one slot, and the slot number is its ARID,
  // so bursts can complete in any order.
  logic  [Slots-1:0] free_q;
  logic              free_any;
  slot_t             free_slot;

  always_comb begin
    free_any  = |free_q;
    free_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (free_q[s]) free_slot = slot_t'(s);
    end
  end

  // ADDRESS ARBITRATION
  // The client that may be taken in a cycle is picked in the cycle before,
  // from the requests left waiting, so no client ready depends on a request
  // valid. With nothing waiting the pick stays on the client taken last,
  // which lets one client be taken in every cycle.
  logic               ar_in_ready;
  logic               take_ready;
  logic               grant_valid;
  logic    [N_RD-1:0] waiting;
  client_t            grant_q;
  client_t            grant_next;
  client_t            last_grant;
  client_t            last_grant_q;

  assign take_ready = run_q && free_any && ar_in_ready;

  always_comb begin
    rd_req_ready_o = '0;
    rd_req_ready_o[grant_q] = take_ready;
  end

  assign grant_valid = take_ready && rd_req_valid_i[grant_q];
  assign waiting = rd_req_valid_i & ~rd_req_ready_o;
  assign last_grant = grant_valid ? grant_q : last_grant_q;

  always_comb begin
    int unsigned index;
    grant_next = last_grant;
    for (int unsigned offset = N_RD; offset >= 1; offset--) begin
      index = int'(last_grant) + offset;
      if (index >= N_RD) index -= N_RD;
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

  // AR OUTPUT
  ar_t ar_in;
  ar_t ar_out;

  always_comb begin
    ar_in.id = IdBits'(free_slot);
    ar_in.addr = rd_req_i[grant_q].addr;
    ar_in.len = rd_req_i[grant_q].len;
    ar_in.ordered = RD_BEFORE_WRITES[grant_q];
  end

  flt_skid #(
      .T(ar_t)
  ) u_ar_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid),
      .in_ready_o (ar_in_ready),
      .in_data_i  (ar_in),
      .out_valid_o(m_axi_arvalid),
      .out_ready_i(m_axi_arready),
      .out_data_o (ar_out)
  );

  // ORDERED READS IN THE AR STAGE
  assign ar_taken_o = m_axi_arvalid && m_axi_arready && ar_out.ordered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_held_o <= '0;
    else ar_held_o <= ar_held_o + 2'(grant_valid && ar_in.ordered) - 2'(ar_taken_o);
  end

  assign m_axi_arid = ar_out.id;
  assign m_axi_araddr = ar_out.addr;
  assign m_axi_arlen = {4'b0, ar_out.len};
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0010;
  assign m_axi_arprot = 3'b010;

  // SLOT TABLE
  tag_t          slot_tag_q   [Slots];
  client_t       slot_client_q[Slots];
  logic    [3:0] slot_beat_q  [Slots];
  logic          r_fire;
  slot_t         r_slot;

  assign m_axi_rready = run_q;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign r_slot = slot_t'(m_axi_rid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      if (grant_valid) free_q[free_slot] <= 1'b0;
      if (r_fire && m_axi_rlast) free_q[r_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      slot_tag_q[free_slot] <= rd_req_i[grant_q].tag;
      slot_client_q[free_slot] <= grant_q;
    end
  end

  // Beat counters restart on grant. A grant never meets an R beat of the
  // same slot because the slot is free only after its last beat.
  always_ff @(posedge clk_i) begin
    if (grant_valid) slot_beat_q[free_slot] <= '0;
    if (r_fire) slot_beat_q[r_slot] <= slot_beat_q[r_slot] + 4'd1;
  end

  // DATA OUTPUT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_valid_o <= '0;
    end else begin
      rd_rsp_valid_o <= '0;
      if (r_fire) rd_rsp_valid_o[slot_client_q[r_slot]] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      rd_rsp_o <= '0;
      rd_rsp_o.tag <= slot_tag_q[r_slot];
      rd_rsp_o.beat <= slot_beat_q[r_slot];
      rd_rsp_o.last <= m_axi_rlast;
      rd_rsp_o.resp <= flt_pkg::axi_resp_e'(m_axi_rresp);
      rd_rsp_o.data <= m_axi_rdata;
    end
  end

  // ASSERTIONS

  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  ar_no_4k_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid |-> {2'b0, m_axi_araddr[11:5]} + {5'b0, m_axi_arlen[3:0]} < 9'd128);

  r_known_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid |-> 32'(m_axi_rid) < Slots && !free_q[r_slot]);

  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid
                                      && $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));

  r_resp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> m_axi_rresp != 2'b01);

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_arvalid && rd_req_ready_o == '0);

  one_ready :
  assert property (@(posedge clk_i) $onehot0(rd_req_ready_o));

  ar_held_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_held_o <= 2'd2 && (ar_held_o == '0 || m_axi_arvalid));

  initial begin
    assert (Slots <= (1 << IdBits) && Slots == (1 << SlotBits))
    else $fatal(1, "flt_axi_rd: max_reads must be a power of two that fits the ID");
  end

`ifndef SYNTHESIS
  logic [3:0] slot_len_q[Slots];

  always_ff @(posedge clk_i) begin
    if (grant_valid) slot_len_q[free_slot] <= rd_req_i[grant_q].len;
  end

  r_last_matches_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_rvalid && !free_q[r_slot] |-> m_axi_rlast == (slot_beat_q[r_slot] == slot_len_q[r_slot]));
`endif

endmodule
