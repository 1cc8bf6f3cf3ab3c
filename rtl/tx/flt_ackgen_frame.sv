// ACK frame datapath: header fields, IPv4 and TCP checksums, frame assembly.
module flt_ackgen_frame #(
    localparam int unsigned FrameBeats = 4,
    localparam int unsigned FrameBits  = FrameBeats * flt_pkg::BeatBits
) (
    input logic clk_i,
    input logic rst_ni,

    // REQUEST AND TEMPLATE
    input logic                   in_valid_i,
    // The immediate and ts_valid fields serve the placement side only
    // verilator lint_off UNUSEDSIGNAL
    input flt_pkg::ack_req_t      in_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input flt_pkg::ack_template_t in_tpl_i,

    // RESULT
    output logic stale_o,  // request dropped, one cycle
    output logic out_valid_o,
    output logic [FrameBits-1:0] out_data_o,  // byte 0 in bits [7:0]
    output logic [2:0] out_beats_o,
    output logic [5:0] out_last_bytes_o,
    output flt_pkg::port_t out_port_o,
    output logic [15:0] out_base_o,  // TCP sum without ACK number, window and TSval
    output logic [5:0] out_tcp_o  // TCP header offset
);

  import flt_pkg::*;

  localparam int unsigned FrameBytes = FrameBits / 8;
  localparam int unsigned L2MaxBytes = 22;
  localparam int unsigned L3MaxBytes = 40;
  localparam int unsigned TcpMaxBytes = 60;
  localparam int unsigned OptMaxBytes = 40;
  localparam int unsigned SumWords = TcpMaxBytes / 2 + 2 * 8 + 2;  // header, addresses, protocol, length
  localparam int unsigned SumBits = 24;  // 48 words of 16 bits stay below 2^22
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherIpv6 = 16'h86DD;

  typedef logic [SumWords-1:0][15:0] sum_words_t;
  typedef logic [SumBits-1:0] sum_t;
  typedef logic [L2MaxBytes*8-1:0] l2_t;
  typedef logic [L3MaxBytes*8-1:0] l3_t;
  typedef logic [TcpMaxBytes*8-1:0] tcp_t;
  typedef logic [FrameBits-1:0] frame_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } sum_pair_t;

  // Number of 3:2 levels that reduce SumWords words to two
  function automatic int unsigned csa_levels(int unsigned words);
    int unsigned count = words;
    int unsigned levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned CsaLevels = csa_levels(SumWords);

  // Carry-save tree. Each level compresses groups of three rows into two and
  // packs the survivors at the bottom, so unused rows stay constant zero.
  function automatic sum_pair_t carry_save(sum_words_t words);
    sum_t      row    [SumWords];
    sum_t      next   [SumWords];
    sum_pair_t result;
    for (int i = 0; i < SumWords; i++) row[i] = sum_t'(words[i]);
    for (int level = 0; level < CsaLevels; level++) begin
      for (int i = 0; i < SumWords; i++) next[i] = '0;
      for (int g = 0; g < SumWords / 3; g++) begin
        next[2*g] = row[3*g] ^ row[3*g+1] ^ row[3*g+2];
        next[2*g+1] = ((row[3*g] & row[3*g+1]) | (row[3*g] & row[3*g+2])
                       | (row[3*g+1] & row[3*g+2])) << 1;
      end
      for (int r = 0; r < int'(SumWords % 3); r++) begin
        next[2*(SumWords/3)+r] = row[3*(SumWords/3)+r];
      end
      row = next;
    end
    result.sum   = row[0];
    result.carry = row[1];
    return result;
  endfunction

  // One's-complement fold with the end-around carry chosen, not added
  function automatic logic [15:0] fold_invert(sum_t sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, sum[15:0]} + 17'(sum[SumBits-1:16]);
    plus_one = sum[15:0] + 16'(sum[SumBits-1:16]) + 16'd1;
    return ~(plain[16] ? plus_one[15:0] : plain[15:0]);
  endfunction

  function automatic logic [15:0] fold(sum_t sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, sum[15:0]} + 17'(sum[SumBits-1:16]);
    plus_one = sum[15:0] + 16'(sum[SumBits-1:16]) + 16'd1;
    return plain[16] ? plus_one[15:0] : plain[15:0];
  endfunction

  // Headers are built with byte 0 at the top, then reversed into beat order
  function automatic frame_t wire_order(frame_t network);
    frame_t bytes_out;
    for (int i = 0; i < FrameBytes; i++) bytes_out[8*i+:8] = network[FrameBits-8-8*i+:8];
    return bytes_out;
  endfunction

  // STAGE A: FIELDS AND CARRY-SAVE SUMS
  logic                           use_ts;
  logic       [              1:0] sack_blocks;
  logic       [              5:0] option_bytes;
  logic       [              6:0] tcp_bytes;
  logic       [              6:0] total_bytes;
  logic       [              4:0] l2_bytes;
  logic       [              5:0] l3_bytes;
  logic       [             95:0] ts_option;
  logic       [            223:0] sack_option;
  logic       [OptMaxBytes*8-1:0] options;
  logic       [            127:0] remote_addr;
  logic       [            127:0] local_addr;
  logic       [            159:0] ipv4_hdr;
  logic       [            319:0] ipv6_hdr;
  l2_t                            l2_hdr;
  l3_t                            l3_hdr;
  tcp_t                           tcp_hdr;
  sum_words_t                     tcp_words;
  sum_words_t                     ip_words;
  logic                           stale;

  assign stale       = in_tpl_i.gen != in_req_i.conn.gen;
  assign use_ts      = in_tpl_i.ts_on;
  assign sack_blocks = in_tpl_i.sack_ok ? in_req_i.sack_count : 2'd0;
  assign l2_bytes    = 5'd14 + 5'(in_tpl_i.vlan_count) * 5'd4;
  assign l3_bytes    = in_tpl_i.ipv6 ? 6'd40 : 6'd20;

  // IPv4 addresses ignore the upper 96 bits of the template fields
  assign remote_addr = in_tpl_i.ipv6 ? in_tpl_i.remote_addr : {96'b0, in_tpl_i.remote_addr[31:0]};
  assign local_addr  = in_tpl_i.ipv6 ? in_tpl_i.local_addr : {96'b0, in_tpl_i.local_addr[31:0]};

  // Options
  always_comb begin
    option_bytes = use_ts ? 6'd12 : 6'd0;
    if (sack_blocks != 2'd0) option_bytes = option_bytes + 6'd4 + 6'(sack_blocks) * 6'd8;

    ts_option = {8'd1, 8'd1, 8'd8, 8'd10, in_req_i.ts_val, in_req_i.ts_ecr};

    sack_option = {
      8'd1,
      8'd1,
      8'd5,
      8'd2 + 8'(sack_blocks) * 8'd8,
      in_req_i.sack[0].left,
      in_req_i.sack[0].right,
      in_req_i.sack[1].left,
      in_req_i.sack[1].right,
      in_req_i.sack[2].left,
      in_req_i.sack[2].right
    };
    if (sack_blocks < 2'd3) sack_option[63:0] = '0;
    if (sack_blocks < 2'd2) sack_option[127:64] = '0;
    if (sack_blocks == 2'd0) sack_option = '0;

    if (use_ts) options = {ts_option, sack_option};
    else options = {sack_option, 96'b0};
  end

  assign tcp_bytes = 7'd20 + 7'(option_bytes);
  assign total_bytes = 7'(l2_bytes) + 7'(l3_bytes) + tcp_bytes;

  // TCP header, checksum zero, flags ACK only
  assign tcp_hdr = {
    in_tpl_i.local_port,
    in_tpl_i.remote_port,
    in_req_i.seq,
    in_req_i.ack,
    4'(tcp_bytes[6:2]),
    4'b0,
    8'h10,
    in_req_i.window,
    16'h0,
    16'h0,
    options
  };

  // IP headers, checksum zero, DF set and ID 0 for IPv4
  assign ipv4_hdr = {
    8'h45,
    in_tpl_i.traffic_class,
    16'(l3_bytes) + 16'(tcp_bytes),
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
    16'(tcp_bytes),
    ProtoTcp,
    in_tpl_i.hop_limit,
    local_addr,
    remote_addr
  };

  assign l3_hdr = in_tpl_i.ipv6 ? ipv6_hdr : {ipv4_hdr, 160'b0};

  // Ethernet header and tags
  always_comb begin
    logic [15:0] ether_type;
    ether_type = in_tpl_i.ipv6 ? EtherIpv6 : EtherIpv4;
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

  // Checksum words: TCP header, pseudo-header, and the IPv4 header alone
  always_comb begin
    tcp_words = '0;
    for (int w = 0; w < TcpMaxBytes / 2; w++) tcp_words[w] = tcp_hdr[TcpMaxBytes*8-16-16*w+:16];
    for (int w = 0; w < 8; w++) begin
      tcp_words[TcpMaxBytes/2+w]   = remote_addr[16*w+:16];
      tcp_words[TcpMaxBytes/2+8+w] = local_addr[16*w+:16];
    end
    tcp_words[SumWords-2] = 16'(ProtoTcp);
    tcp_words[SumWords-1] = 16'(tcp_bytes);

    ip_words = '0;
    for (int w = 0; w < 10; w++) ip_words[w] = ipv4_hdr[144-16*w+:16];
  end

  logic            a_valid_q;
  sum_pair_t       a_tcp_sum_q;
  sum_pair_t       a_ip_sum_q;
  l2_t             a_l2_q;
  l3_t             a_l3_q;
  tcp_t            a_tcp_q;
  logic      [1:0] a_vlan_count_q;
  logic            a_ipv6_q;
  logic      [6:0] a_total_q;
  port_t           a_port_q;
  sum_t            a_ack_out_q;  // complements of the ACK fields and TSval, to take them out
  logic     [31:0] ts_out;
  logic      [5:0] a_tcp_offset_q;

  assign ts_out = use_ts ? ~in_req_i.ts_val : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      stale_o   <= 1'b0;
    end else begin
      a_valid_q <= in_valid_i && !stale;
      stale_o   <= in_valid_i && stale;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      a_tcp_sum_q <= carry_save(tcp_words);
      a_ip_sum_q <= carry_save(ip_words);
      a_l2_q <= l2_hdr;
      a_l3_q <= l3_hdr;
      a_tcp_q <= tcp_hdr;
      a_vlan_count_q <= in_tpl_i.vlan_count;
      a_ipv6_q <= in_tpl_i.ipv6;
      a_total_q <= total_bytes;
      a_port_q <= in_tpl_i.port;
      a_ack_out_q    <= sum_t'(16'(~in_req_i.ack[31:16])) + sum_t'(16'(~in_req_i.ack[15:0]))
                        + sum_t'(16'(~in_req_i.window)) + sum_t'(ts_out[31:16]) + sum_t'(ts_out[15:0]);
      a_tcp_offset_q <= 6'(l2_bytes) + l3_bytes;
    end
  end

  // STAGE B: CARRY-PROPAGATE ADDS
  logic        b_valid_q;
  sum_t        b_tcp_sum_q;
  sum_t        b_ip_sum_q;
  l2_t         b_l2_q;
  l3_t         b_l3_q;
  tcp_t        b_tcp_q;
  logic  [1:0] b_vlan_count_q;
  logic        b_ipv6_q;
  logic  [6:0] b_total_q;
  port_t       b_port_q;
  sum_t        b_base_q;
  logic  [5:0] b_tcp_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_valid_q <= 1'b0;
    else b_valid_q <= a_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) begin
      b_tcp_sum_q    <= a_tcp_sum_q.sum + a_tcp_sum_q.carry;
      b_ip_sum_q     <= a_ip_sum_q.sum + a_ip_sum_q.carry;
      b_l2_q         <= a_l2_q;
      b_l3_q         <= a_l3_q;
      b_tcp_q        <= a_tcp_q;
      b_vlan_count_q <= a_vlan_count_q;
      b_ipv6_q       <= a_ipv6_q;
      b_total_q      <= a_total_q;
      b_port_q       <= a_port_q;
      b_base_q       <= a_tcp_sum_q.sum + a_tcp_sum_q.carry + a_ack_out_q;
      b_tcp_offset_q <= a_tcp_offset_q;
    end
  end

  // STAGE C: FOLD AND INSERT
  localparam int unsigned Ipv4Bits = 160;
  localparam int unsigned L3TcpBits = L3MaxBytes * 8 + TcpMaxBytes * 8;

  l3_t                  l3_final;
  tcp_t                 tcp_final;
  logic [L3TcpBits-1:0] l3_tcp;

  always_comb begin
    l3_final = b_l3_q;
    if (!b_ipv6_q) l3_final[L3MaxBytes*8-96+:16] = fold_invert(b_ip_sum_q);
    tcp_final = b_tcp_q;
    tcp_final[TcpMaxBytes*8-144+:16] = fold_invert(b_tcp_sum_q);
    if (b_ipv6_q) l3_tcp = {l3_final, tcp_final};
    else
      l3_tcp = {
        l3_final[L3MaxBytes*8-1-:Ipv4Bits],
        tcp_final,
        {(L3TcpBits - Ipv4Bits - TcpMaxBytes * 8) {1'b0}}
      };
  end

  logic                  c_valid_q;
  l2_t                   c_l2_q;
  logic  [L3TcpBits-1:0] c_l3_tcp_q;
  logic  [          1:0] c_vlan_count_q;
  logic  [          6:0] c_total_q;
  port_t                 c_port_q;
  logic  [         15:0] c_base_q;
  logic  [          5:0] c_tcp_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) c_valid_q <= 1'b0;
    else c_valid_q <= b_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q) begin
      c_l2_q         <= b_l2_q;
      c_l3_tcp_q     <= l3_tcp;
      c_vlan_count_q <= b_vlan_count_q;
      c_total_q      <= b_total_q;
      c_port_q       <= b_port_q;
      c_base_q       <= fold(b_base_q);
      c_tcp_offset_q <= b_tcp_offset_q;
    end
  end

  // PLACEMENT
  // The IP header starts at one of three offsets, and the frame goes
  // straight into the frame queue.
  frame_t network;

  always_comb begin
    network = {c_l2_q, {(FrameBits - L2MaxBytes * 8) {1'b0}}};
    unique case (c_vlan_count_q)
      2'd0: network |= {112'b0, c_l3_tcp_q, {(FrameBits - 112 - L3TcpBits) {1'b0}}};
      2'd1: network |= {144'b0, c_l3_tcp_q, {(FrameBits - 144 - L3TcpBits) {1'b0}}};
      default: network |= {176'b0, c_l3_tcp_q, {(FrameBits - 176 - L3TcpBits) {1'b0}}};
    endcase
  end

  assign out_valid_o      = c_valid_q;
  assign out_data_o       = wire_order(network);
  assign out_beats_o      = 3'((8'(c_total_q) + 8'd31) >> 5);
  // Every header length is 2 modulo 4, so a frame never fills its last beat
  assign out_last_bytes_o = 6'(c_total_q[4:0]);
  assign out_port_o       = c_port_q;
  assign out_base_o       = c_base_q;
  assign out_tcp_o        = c_tcp_offset_q;

endmodule
