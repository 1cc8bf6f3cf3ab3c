// Header template of one grant, with its IPv4 and TCP base sums.
module flt_tso_hdr (
    input logic clk_i,
    input logic rst_ni,

    // TEMPLATE AND GRANT
    input logic                    in_valid_i,
    // The generation, the SACK flag and the sequence fields of the grant are not part of the header
    // verilator lint_off UNUSEDSIGNAL
    input flt_pkg::ack_template_t  in_tpl_i,
    input flt_tso_pkg::tso_grant_t in_grant_i,
    // verilator lint_on UNUSEDSIGNAL

    // RESULT, FOUR CYCLES LATER
    output logic                  out_valid_o,
    output flt_tso_pkg::tso_hdr_t out_hdr_o
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned HdrBits = HdrBytes * 8;
  localparam int unsigned TreeWords = 24;
  localparam int unsigned SumBits = 24;  // 24 words of 16 bits stay below 2^21
  localparam int unsigned L2MaxBytes = 22;
  localparam int unsigned L3MaxBytes = 40;
  localparam int unsigned TcpMaxBytes = 32;
  localparam int unsigned L3TcpBits = (L3MaxBytes + TcpMaxBytes) * 8;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] FlagsAck = 8'h10;

  typedef logic [TreeWords-1:0][15:0] tree_words_t;
  typedef logic [SumBits-1:0] sum_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } sum_pair_t;

  localparam int unsigned Levels = flt_pkg::csa_levels(TreeWords);

  // Carry-save reduction of the word list to two vectors
  function automatic sum_pair_t carry_save(tree_words_t words);
    sum_t      rows     [TreeWords];
    sum_t      next_rows[TreeWords];
    sum_pair_t result;
    for (int unsigned w = 0; w < TreeWords; w++) rows[w] = sum_t'(words[w]);
    for (int unsigned level = 0; level < Levels; level++) begin
      next_rows = rows;
      for (int unsigned g = 0; g < flt_pkg::csa_rows_at(TreeWords, level) / 3; g++) begin
        next_rows[2*g] = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
        next_rows[2*g+1] = ((rows[3*g] & rows[3*g+1]) | (rows[3*g] & rows[3*g+2])
                           | (rows[3*g+1] & rows[3*g+2])) << 1;
      end
      for (int unsigned r = 0; r < flt_pkg::csa_rows_at(TreeWords, level) % 3; r++) begin
        next_rows[2*(flt_pkg::csa_rows_at(TreeWords, level)/3)+r] =
            rows[3*(flt_pkg::csa_rows_at(TreeWords, level)/3)+r];
      end
      rows = next_rows;
    end
    result.sum   = rows[0];
    result.carry = rows[1];
    return result;
  endfunction

  // Fold to 16 bits with the end-around carry selected, not added
  function automatic logic [15:0] fold(sum_t sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, sum[15:0]} + 17'(sum[SumBits-1:16]);
    plus_one = sum[15:0] + 16'(sum[SumBits-1:16]) + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  // STAGE A: HEADER BYTES AND CARRY-SAVE SUMS
  logic        [              4:0] l2_bytes;
  logic        [              5:0] l3_bytes;
  logic        [              5:0] tcp_bytes;
  logic        [            127:0] remote_addr;
  logic        [            127:0] local_addr;
  logic        [ L2MaxBytes*8-1:0] l2_hdr;
  logic        [            159:0] ipv4_hdr;
  logic        [            319:0] ipv6_hdr;
  logic        [TcpMaxBytes*8-1:0] tcp_hdr;
  logic        [    L3TcpBits-1:0] l3_tcp;
  logic        [      HdrBits-1:0] network;
  tree_words_t                     template_words;
  tree_words_t                     grant_words;
  tree_words_t                     ip_words;

  assign l2_bytes = 5'd14 + 5'(in_tpl_i.vlan_count) * 5'd4;
  assign l3_bytes = in_tpl_i.ipv6 ? 6'd40 : 6'd20;
  assign tcp_bytes = in_tpl_i.ts_on ? 6'd32 : 6'd20;

  // IPv4 addresses ignore the upper 96 bits of the template fields
  assign remote_addr = in_tpl_i.ipv6 ? in_tpl_i.remote_addr : {96'b0, in_tpl_i.remote_addr[31:0]};
  assign local_addr = in_tpl_i.ipv6 ? in_tpl_i.local_addr : {96'b0, in_tpl_i.local_addr[31:0]};

  // Ethernet header and tags
  always_comb begin
    logic [15:0] ether_type;
    ether_type = in_tpl_i.ipv6 ? 16'h86DD : 16'h0800;
    unique case (in_tpl_i.vlan_count)
      2'd0: l2_hdr = {in_tpl_i.peer_mac, in_tpl_i.local_mac, ether_type, 64'b0};
      2'd1:
      l2_hdr = {
        in_tpl_i.peer_mac,
        in_tpl_i.local_mac,
        in_tpl_i.outer_tpid,
        in_tpl_i.outer_tci,
        ether_type,
        32'b0
      };
      default:
      l2_hdr = {
        in_tpl_i.peer_mac,
        in_tpl_i.local_mac,
        in_tpl_i.outer_tpid,
        in_tpl_i.outer_tci,
        in_tpl_i.inner_tpid,
        in_tpl_i.inner_tci,
        ether_type
      };
    endcase
  end

  // IP headers with length, ID and checksum zero
  assign ipv4_hdr = {
    8'h45,
    in_tpl_i.traffic_class,
    16'h0,
    16'h0,
    16'h4000,
    in_tpl_i.hop_limit,
    ProtoTcp,
    16'h0,
    local_addr[31:0],
    remote_addr[31:0]
  };

  assign ipv6_hdr = {
    4'h6,
    in_tpl_i.traffic_class,
    in_tpl_i.flow_label,
    16'h0,
    ProtoTcp,
    in_tpl_i.hop_limit,
    local_addr,
    remote_addr
  };

  // TCP header with sequence number, ACK number, window and checksum zero
  always_comb begin
    tcp_hdr = {
      in_tpl_i.local_port,
      in_tpl_i.remote_port,
      32'h0,
      32'h0,
      4'(tcp_bytes[5:2]),
      4'b0,
      FlagsAck,
      16'h0,
      16'h0,
      16'h0,
      96'h0
    };
    if (in_tpl_i.ts_on)
      tcp_hdr[95:0] = {8'd1, 8'd1, 8'd8, 8'd10, in_grant_i.ts_val, in_grant_i.ts_ecr};
  end

  // Placement of the IP header at byte 14, 18 or 22
  always_comb begin
    if (in_tpl_i.ipv6) l3_tcp = {ipv6_hdr, tcp_hdr};
    else l3_tcp = {ipv4_hdr, tcp_hdr, 160'b0};
    network = {l2_hdr, {(HdrBits - L2MaxBytes * 8) {1'b0}}};
    unique case (in_tpl_i.vlan_count)
      2'd0: network |= {112'b0, l3_tcp, {(HdrBits - 112 - L3TcpBits) {1'b0}}};
      2'd1: network |= {144'b0, l3_tcp, {(HdrBits - 144 - L3TcpBits) {1'b0}}};
      default: network |= {176'b0, l3_tcp, {(HdrBits - 176 - L3TcpBits) {1'b0}}};
    endcase
  end

  // Template words of the TCP sum, then the grant's fields as updates to it
  always_comb begin
    template_words = '0;
    for (int unsigned w = 0; w < 8; w++) begin
      template_words[w]   = remote_addr[16*w+:16];
      template_words[8+w] = local_addr[16*w+:16];
    end
    template_words[16] = 16'(ProtoTcp);
    template_words[17] = in_tpl_i.local_port;
    template_words[18] = in_tpl_i.remote_port;
    template_words[19] = {4'(tcp_bytes[5:2]), 4'b0, FlagsAck};
    if (in_tpl_i.ts_on) begin
      template_words[20] = 16'h0101;
      template_words[21] = 16'h080A;
    end

    grant_words = '0;
    if (in_tpl_i.ts_on) begin
      grant_words[0] = in_grant_i.ts_val[31:16];
      grant_words[1] = in_grant_i.ts_val[15:0];
      grant_words[2] = in_grant_i.ts_ecr[31:16];
      grant_words[3] = in_grant_i.ts_ecr[15:0];
    end

    ip_words = '0;
    for (int unsigned w = 0; w < 10; w++) ip_words[w] = ipv4_hdr[144-16*w+:16];
  end

  typedef struct packed {
    logic [HdrBits-1:0] bytes;
    logic [6:0]         length;
    logic [4:0]         l3_offset;
    logic               ipv6;
    logic [5:0]         tcp_bytes;
    logic [15:0]        ip_id;
    port_t              port;
    seq_t               ack;
    logic [15:0]        window;
    logic [31:0]        ts_val;
  } shape_t;

  shape_t    shape;
  logic      a_valid_q;
  shape_t    a_shape_q;
  sum_pair_t a_template_q;
  sum_pair_t a_grant_q;
  sum_pair_t a_ip_q;

  always_comb begin
    shape.bytes = '0;
    for (int unsigned i = 0; i < HdrBytes; i++) shape.bytes[8*i+:8] = network[HdrBits-8-8*i+:8];
    shape.length    = 7'(l2_bytes) + 7'(l3_bytes) + 7'(tcp_bytes);
    shape.l3_offset = l2_bytes;
    shape.ipv6      = in_tpl_i.ipv6;
    shape.tcp_bytes = tcp_bytes;
    shape.ip_id     = in_grant_i.ip_id;
    shape.port      = in_tpl_i.port;
    shape.ack       = in_grant_i.ack;
    shape.window    = in_grant_i.window;
    shape.ts_val    = in_grant_i.ts_val;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) a_valid_q <= 1'b0;
    else a_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      a_shape_q    <= shape;
      a_template_q <= carry_save(template_words);
      a_grant_q    <= carry_save(grant_words);
      a_ip_q       <= carry_save(ip_words);
    end
  end

  // STAGE B: CARRY-PROPAGATE ADDS
  logic   b_valid_q;
  shape_t b_shape_q;
  sum_t   b_template_q;
  sum_t   b_grant_q;
  sum_t   b_ip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_valid_q <= 1'b0;
    else b_valid_q <= a_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_shape_q    <= a_shape_q;
      b_template_q <= a_template_q.sum + a_template_q.carry;
      b_grant_q    <= a_grant_q.sum + a_grant_q.carry;
      b_ip_q       <= a_ip_q.sum + a_ip_q.carry;
    end
  end

  // STAGE C: GRANT UPDATE
  logic   c_valid_q;
  shape_t c_shape_q;
  sum_t   c_tcp_q;
  sum_t   c_ip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c_valid_q <= 1'b0;
    else c_valid_q <= b_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_shape_q <= b_shape_q;
      c_tcp_q   <= b_template_q + b_grant_q;
      c_ip_q    <= b_ip_q;
    end
  end

  // STAGE D: FOLD
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_o <= 1'b0;
    else out_valid_o <= c_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      out_hdr_o.bytes     <= c_shape_q.bytes;
      out_hdr_o.length    <= c_shape_q.length;
      out_hdr_o.l3_offset <= c_shape_q.l3_offset;
      out_hdr_o.ipv6      <= c_shape_q.ipv6;
      out_hdr_o.tcp_bytes <= c_shape_q.tcp_bytes;
      out_hdr_o.ip_id     <= c_shape_q.ip_id;
      out_hdr_o.port      <= c_shape_q.port;
      out_hdr_o.ack       <= c_shape_q.ack;
      out_hdr_o.window    <= c_shape_q.window;
      out_hdr_o.ts_val    <= c_shape_q.ts_val;
      out_hdr_o.tcp_sum   <= fold(c_tcp_q);
      out_hdr_o.ip_sum    <= fold(c_ip_q);
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  template_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i |-> in_tpl_i.vlan_count <= 2'd2);

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid_o);
`endif

endmodule
