// Header descriptor and verdict context from the parsed header bytes.
module flt_rx_parse_hdr
  import flt_pkg::*;
  import flt_rx_parse_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      valid_i,
    input  port_t     port_i,
    input  front_t    front_i,
    input  head_t     head_i,
    input  l4_hdr_t   l4_hdr_i,
    input  logic      chain_i,
    input  chain_t    chain_res_i,
    output logic      ctx_valid_o,  // one cycle ahead of the descriptor
    output ctx_t      ctx_o,
    output logic      hdr_valid_o,
    output hdr_desc_t hdr_o
);

  function automatic logic [31:0] be32(l4_hdr_t hdr, int unsigned at);
    return {hdr[at], hdr[at+1], hdr[at+2], hdr[at+3]};
  endfunction

  function automatic logic [127:0] address(head_t head, logic [4:0] l3, int unsigned at,
                                           int unsigned bytes);
    logic [127:0] value;
    int unsigned base;
    value = '0;
    base  = (l3 == 5'd22) ? 22 : (l3 == 5'd18) ? 18 : 14;
    for (int unsigned i = 0; i < bytes; i++) begin
      value[8*(bytes-1-i)+:8] = head[base+at+i];
    end
    return value;
  endfunction

  // STAGE 1: CLASS, OFFSETS, FIXED FIELDS
  frame_class_e        cls;
  logic                ipv4;
  logic                ipv6;
  logic         [ 7:0] l4_offset;
  logic         [ 7:0] proto;
  logic         [ 3:0] data_offset;
  logic         [ 8:0] hdr_end;
  logic         [ 5:0] opt_len;
  logic         [15:0] l4_len;
  tuple_t              tuple;

  always_comb begin
    ipv4 = front_i.net == NET_IPV4 && front_i.ip_valid;
    ipv6 = front_i.net == NET_IPV6 && front_i.ip_valid;
    l4_offset = chain_i ? 8'(front_i.l3_offset) + 8'(Ipv6HdrBytes) + {chain_res_i.blocks, 3'b000} :
        front_i.l4_offset;
    proto = chain_i ? chain_res_i.next_header : front_i.proto;
    data_offset = l4_hdr_i[12][7:4];

    if (front_i.net == NET_OTHER) begin
      cls = CLS_NON_IP;
    end else if (!front_i.ip_valid) begin
      cls = CLS_IP_OTHER;
    end else if (ipv4 && front_i.fragment) begin
      cls = CLS_IPV4_FRAG;
    end else if (proto == ProtoTcp && data_offset >= 4'd5) begin
      cls = CLS_TCP;
    end else if (proto == ProtoUdp) begin
      cls = CLS_UDP;
    end else begin
      cls = CLS_IP_OTHER;
    end

    // Bytes the parser needed, for the truncation check
    if (front_i.net == NET_OTHER) begin
      hdr_end = 9'(front_i.l3_offset);
    end else if (!front_i.ip_valid) begin
      hdr_end = 9'(front_i.l3_offset) + 9'd1;
    end else if (cls == CLS_TCP) begin
      hdr_end = 9'(l4_offset) + 9'({data_offset, 2'b00});
    end else if (cls == CLS_UDP) begin
      hdr_end = 9'(l4_offset) + 9'(UdpHdrBytes);
    end else if (cls == CLS_IP_OTHER && !(ipv4 && front_i.fragment) && proto == ProtoTcp) begin
      hdr_end = 9'(l4_offset) + 9'(TcpFixedBytes);
    end else begin
      hdr_end = 9'(l4_offset);
    end

    opt_len = (cls == CLS_TCP) ? 6'({data_offset, 2'b00}) - 6'(TcpFixedBytes) : '0;
    l4_len = 16'(front_i.l3_offset) + front_i.ip_len[15:0] - 16'(l4_offset);

    tuple = '0;
    tuple.port = port_i;
    tuple.vlan_id = front_i.outer_vid;
    tuple.ipv6 = ipv6;
    tuple.remote_addr = ipv6 ? address(head_i, front_i.l3_offset, 8, 16) :
        address(head_i, front_i.l3_offset, 12, 4);
    tuple.local_addr = ipv6 ? address(head_i, front_i.l3_offset, 24, 16) :
        address(head_i, front_i.l3_offset, 16, 4);
    tuple.remote_port = {l4_hdr_i[0], l4_hdr_i[1]};
    tuple.local_port = {l4_hdr_i[2], l4_hdr_i[3]};
  end

  logic                s1_valid;
  frame_class_e        s1_cls;
  logic                s1_ipv4;
  logic                s1_ipv6;
  port_t               s1_port;
  // The first-beat fields stay one register, and the later stages read part of it.
  // verilator lint_off UNUSEDSIGNAL
  front_t              s1_front;
  // verilator lint_on UNUSEDSIGNAL
  logic                s1_chain;
  logic         [ 7:0] s1_l4_offset;
  logic         [ 7:0] s1_proto;
  logic         [ 3:0] s1_data_offset;
  logic         [ 8:0] s1_hdr_end;
  logic         [15:0] s1_l4_len;
  logic                s1_udp_zero;
  tuple_t              s1_tuple;
  logic         [31:0] s1_seq;
  logic         [31:0] s1_ack;
  logic         [31:0] s1_word4;
  logic         [15:0] s1_urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_cls         <= cls;
      s1_ipv4        <= ipv4;
      s1_ipv6        <= ipv6;
      s1_port        <= port_i;
      s1_front       <= front_i;
      s1_chain       <= chain_i;
      s1_l4_offset   <= l4_offset;
      s1_proto       <= proto;
      s1_data_offset <= data_offset;
      s1_hdr_end     <= hdr_end;
      s1_l4_len      <= l4_len;
      s1_udp_zero    <= {l4_hdr_i[6], l4_hdr_i[7]} == 16'h0000;
      s1_tuple       <= tuple;
      s1_seq         <= be32(l4_hdr_i, 4);
      s1_ack         <= be32(l4_hdr_i, 8);
      s1_word4       <= be32(l4_hdr_i, 12);
      s1_urgent      <= {l4_hdr_i[18], l4_hdr_i[19]};
    end
  end

  logic  opts_valid;
  opts_t opts;

  flt_rx_parse_opts u_opts (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (valid_i),
      .hdr_i    (l4_hdr_i),
      .opt_len_i(opt_len),
      .valid_o  (opts_valid),
      .opts_o   (opts)
  );

  // STAGE 2: VERDICT CONTEXT AND PAYLOAD
  logic              l4_class;
  logic       [ 7:0] header_bytes;
  logic       [ 7:0] payload_offset;
  logic       [17:0] payload_raw;
  frame_len_t        payload_len;

  always_comb begin
    logic [17:0] pseudo;
    logic [16:0] pseudo_once;
    l4_class = s1_cls == CLS_TCP || s1_cls == CLS_UDP;
    header_bytes = (s1_cls == CLS_TCP) ? 8'({s1_data_offset, 2'b00}) : 8'(UdpHdrBytes);
    payload_offset = l4_class ? s1_l4_offset + header_bytes : '0;
    payload_raw = 18'(s1_front.ip_len) - 18'(s1_l4_offset - 8'(s1_front.l3_offset))
        - 18'(header_bytes);

    // Negative lengths from a short IP length read as zero
    if (!l4_class || payload_raw[17]) begin
      payload_len = '0;
    end else if (payload_raw > 18'(MaxFrameLen)) begin
      payload_len = frame_len_t'(MaxFrameLen);
    end else begin
      payload_len = frame_len_t'(payload_raw);
    end

    pseudo = 18'(s1_proto) + 18'(s1_l4_len);
    pseudo_once = 17'(pseudo[15:0]) + 17'(pseudo[17:16]);

    ctx_o = '0;
    ctx_o.ipv4_check = s1_ipv4;
    ctx_o.ip_frame = s1_ipv4 || s1_ipv6;
    ctx_o.l4_sum_used = l4_class || s1_cls == CLS_IPV4_FRAG;
    ctx_o.l4_check = l4_class && !(s1_cls == CLS_UDP && s1_ipv4 && s1_udp_zero);
    ctx_o.chain = s1_chain;
    ctx_o.need_len = 18'(s1_front.l3_offset) + 18'(s1_front.ip_len) + 18'(FcsBytes);
    ctx_o.hdr_end = s1_hdr_end;
    ctx_o.pseudo_sum = fold17(pseudo_once);
  end

  assign ctx_valid_o = s1_valid;

  logic                s2_valid;
  frame_class_e        s2_cls;
  logic                s2_ipv4;
  logic                s2_ipv6;
  port_t               s2_port;
  logic         [ 1:0] s2_vlan_count;
  logic         [11:0] s2_outer_vid;
  logic         [ 4:0] s2_l3_offset;
  logic                s2_ether_ipv6;
  logic         [16:0] s2_ip_len;
  logic         [15:0] s2_ip_id;
  logic                s2_more_frags;
  logic         [12:0] s2_frag_offset;
  logic         [ 7:0] s2_l4_offset;
  logic         [ 7:0] s2_proto;
  logic         [ 7:0] s2_payload_offset;
  frame_len_t          s2_payload_len;
  tuple_t              s2_tuple;
  logic         [31:0] s2_seq;
  logic         [31:0] s2_ack;
  logic         [31:0] s2_word4;
  logic         [15:0] s2_urgent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_cls            <= s1_cls;
      s2_ipv4           <= s1_ipv4;
      s2_ipv6           <= s1_ipv6;
      s2_port           <= s1_port;
      s2_vlan_count     <= s1_front.vlan_count;
      s2_outer_vid      <= s1_front.outer_vid;
      s2_l3_offset      <= s1_front.l3_offset;
      s2_ether_ipv6     <= s1_front.net == NET_IPV6;
      s2_ip_len         <= s1_front.ip_len;
      s2_ip_id          <= s1_front.ip_id;
      s2_more_frags     <= s1_front.more_frags;
      s2_frag_offset    <= s1_front.frag_offset;
      s2_l4_offset      <= s1_l4_offset;
      s2_proto          <= s1_proto;
      s2_payload_offset <= payload_offset;
      s2_payload_len    <= payload_len;
      s2_tuple          <= s1_tuple;
      s2_seq            <= s1_seq;
      s2_ack            <= s1_ack;
      s2_word4          <= s1_word4;
      s2_urgent         <= s1_urgent;
    end
  end

  // STAGE 3: DESCRIPTOR
  always_comb begin
    logic ip_fields;
    ip_fields = s2_ipv4 || s2_ipv6;
    hdr_o = '0;
    hdr_o.port = s2_port;
    hdr_o.cls = s2_cls;
    hdr_o.vlan_count = s2_vlan_count;
    hdr_o.outer_vid = s2_outer_vid;
    hdr_o.ipv6 = s2_ether_ipv6;
    hdr_o.l3_offset = s2_l3_offset;
    if (ip_fields) begin
      hdr_o.l4_offset = s2_l4_offset;
      hdr_o.ip_len = s2_ip_len[16] ? 16'hFFFF : s2_ip_len[15:0];
      hdr_o.ip_proto = s2_proto;
    end
    if (s2_ipv4) begin
      hdr_o.ip_id = s2_ip_id;
      hdr_o.more_frags = s2_more_frags;
      hdr_o.frag_offset = s2_frag_offset;
    end
    if (s2_cls == CLS_TCP || s2_cls == CLS_UDP) begin
      hdr_o.payload_offset = s2_payload_offset;
      hdr_o.payload_len = s2_payload_len;
      hdr_o.tuple = s2_tuple;
    end
    if (s2_cls == CLS_TCP) begin
      hdr_o.tcp.seq = s2_seq;
      hdr_o.tcp.ack = s2_ack;
      hdr_o.tcp.word4 = s2_word4;
      hdr_o.tcp.data_offset = s2_word4[31:28];
      hdr_o.tcp.flags = s2_word4[24:16];
      hdr_o.tcp.window = s2_word4[15:0];
      hdr_o.tcp.urgent = s2_urgent;
      hdr_o.tcp.mss_valid = opts.mss_valid;
      hdr_o.tcp.mss = opts.mss;
      hdr_o.tcp.wscale_valid = opts.wscale_valid;
      hdr_o.tcp.wscale = opts.wscale;
      hdr_o.tcp.sack_ok = opts.sack_ok;
      hdr_o.tcp.ts_valid = opts.ts_valid;
      hdr_o.tcp.ts_val = opts.ts_val;
      hdr_o.tcp.ts_ecr = opts.ts_ecr;
      hdr_o.tcp.sack_count = opts.sack_count;
      hdr_o.tcp.sack = opts.sack;
      hdr_o.tcp.option_error = opts.option_error;
    end
  end

  assign hdr_valid_o = s2_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({ctx_valid_o, hdr_valid_o}))
  else $error("flt_rx_parse_hdr: valid unknown");

  a_opts_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) opts_valid == hdr_valid_o)
  else $error("flt_rx_parse_hdr: option walker out of step");

  a_known_descriptor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_valid_o |-> !$isunknown(hdr_o))
  else $error("flt_rx_parse_hdr: descriptor has unknown bits");
`endif

endmodule
