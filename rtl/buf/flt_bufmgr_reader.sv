// Host-bound row reader with in-order responses.
module flt_bufmgr_reader #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type read_req_t = flt_pkg::buf_read_req_t,
    parameter type read_rsp_t = flt_pkg::buf_read_rsp_t,
    localparam int unsigned BankRowBits = $clog2(CFG.seg_rows / flt_pkg::Banks)
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                                                              enable_i,
    input  flt_pkg::buf_num_t [     flt_pkg::Pools-1:1]                       pool_base_i,
    input  logic              [     flt_pkg::Pools-1:0][     BankRowBits-1:0] pool_offset_i,
    // requests and responses
    input  logic                                                              req_valid_i,
    output logic                                                              req_ready_o,
    input  read_req_t                                                         req_i,
    output logic                                                              rsp_valid_o,
    input  logic                                                              rsp_ready_i,
    output read_rsp_t                                                         rsp_o,
    // ingress writer check
    output flt_pkg::buf_num_t                                                 check_num_o,
    output logic              [flt_pkg::BufRowBits-1:0]                       check_row_o,
    input  logic                                                              check_blocked_i,
    // banks
    output logic              [     flt_pkg::Banks-1:0]                       bank_valid_o,
    output logic              [        BankRowBits-1:0]                       bank_row_o,
    input  logic              [     flt_pkg::Banks-1:0]                       bank_grant_i,
    input  logic              [     flt_pkg::Banks-1:0][flt_pkg::RowBits-1:0] bank_rdata_i,
    input  logic              [     flt_pkg::Banks-1:0]                       bank_corrected_i,
    input  logic              [     flt_pkg::Banks-1:0]                       bank_uncorrectable_i,
    // counters
    output logic                                                              ecc_corrected_o,
    output logic                                                              ecc_uncorrectable_o
);

  import flt_pkg::*;

  localparam int unsigned RspDepth = 4;
  localparam int unsigned CreditBits = $clog2(RspDepth + 1);
  localparam int unsigned TagBits = $bits(req_i.tag);

  typedef logic [TagBits-1:0] tag_t;

  typedef struct packed {
    logic [1:0] bank;
    tag_t       tag;
  } track_t;

  logic                       skid_valid;
  logic                       skid_ready;
  logic                       addr_ready;
  read_req_t                  skid_req;
  logic                       issue_valid;
  logic      [           1:0] issue_bank;
  tag_t                       issue_tag;
  logic                       issue;
  logic      [CreditBits-1:0] occupancy_q;
  logic                       ram_valid_q;
  track_t                     ram_q;
  logic                       data_valid_q;
  track_t                     data_q;
  read_rsp_t                  arrived;
  logic                       push_ready;
  logic                       pop;

  // INPUT
  flt_skid #(
      .T(read_req_t)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i && enable_i),
      .in_ready_o (skid_ready),
      .in_data_i  (req_i),
      .out_valid_o(skid_valid),
      .out_ready_i(addr_ready),
      .out_data_o (skid_req)
  );

  assign req_ready_o = skid_ready && enable_i;

  flt_bufmgr_addr #(
      .CFG      (CFG),
      .payload_t(tag_t)
  ) u_addr (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pool_base_i   (pool_base_i),
      .pool_offset_i (pool_offset_i),
      .in_valid_i    (skid_valid),
      .in_ready_o    (addr_ready),
      .in_num_i      (skid_req.num),
      .in_row_i      (skid_req.row),
      .in_payload_i  (skid_req.tag),
      .out_valid_o   (issue_valid),
      .out_ready_i   (issue),
      .out_pool_o    (),
      .out_num_o     (check_num_o),
      .out_row_o     (check_row_o),
      .out_bank_o    (issue_bank),
      .out_bank_row_o(bank_row_o),
      .out_payload_o (issue_tag)
  );

  // ISSUE
  // A row still on its way from the ingress writer holds the read back, and
  // a read goes out only when its response has a place to wait.
  always_comb begin
    bank_valid_o = '0;
    if (issue_valid && !check_blocked_i && 32'(occupancy_q) < RspDepth) begin
      bank_valid_o[issue_bank] = 1'b1;
    end
  end

  assign issue = |(bank_valid_o & bank_grant_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q  <= '0;
      ram_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      occupancy_q  <= occupancy_q + CreditBits'(issue) - CreditBits'(pop);
      ram_valid_q  <= issue;
      data_valid_q <= ram_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ram_q.bank <= issue_bank;
      ram_q.tag  <= issue_tag;
    end
    if (ram_valid_q) begin
      data_q.bank <= ram_q.bank;
      data_q.tag  <= ram_q.tag;
    end
  end

  // RESPONSES
  always_comb begin
    arrived               = '0;
    arrived.data          = bank_rdata_i[data_q.bank];
    arrived.corrected     = bank_corrected_i[data_q.bank];
    arrived.uncorrectable = bank_uncorrectable_i[data_q.bank];
    arrived.tag           = data_q.tag;
  end

  flt_fifo #(
      .T    (read_rsp_t),
      .DEPTH(RspDepth)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_valid_q),
      .in_ready_o (push_ready),
      .in_data_i  (arrived),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .count_o    ()
  );

  assign pop = rsp_valid_o && rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o     <= 1'b0;
      ecc_uncorrectable_o <= 1'b0;
    end else begin
      ecc_corrected_o     <= data_valid_q && arrived.corrected;
      ecc_uncorrectable_o <= data_valid_q && arrived.uncorrectable;
    end
  end

  // ASSERTIONS
  a_response_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_q |-> push_ready)
  else $error("flt_bufmgr_reader: response queue full at a read return");

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(occupancy_q) <= RspDepth)
  else $error("flt_bufmgr_reader: more reads out than response places");

  a_row_in_buffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && req_ready_o |-> 32'(req_i.row) < PoolRows[Pools-1])
  else $error("flt_bufmgr_reader: row %0d beyond the largest buffer", req_i.row);

endmodule
