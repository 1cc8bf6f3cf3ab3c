package flt_frame_pkg;

  typedef byte unsigned bytes_t[$];

  typedef enum int unsigned {
    L3_IPV4,
    L3_IPV6,
    L3_ARP,
    L3_RAW   // unknown EtherType, payload only
  } l3_kind_e;

  typedef enum int unsigned {
    L4_TCP,
    L4_UDP,
    L4_ICMP
  } l4_kind_e;

  localparam int unsigned EtherIpv4 = 16'h0800;
  localparam int unsigned EtherIpv6 = 16'h86DD;
  localparam int unsigned EtherArp = 16'h0806;
  localparam int unsigned EtherVlan = 16'h8100;
  localparam int unsigned EtherQinQ = 16'h88A8;
  localparam int unsigned MinFrameNoFcs = 60;

  typedef struct {
    logic [47:0]  dst_mac;
    logic [47:0]  src_mac;
    int unsigned  vlans;           // 0 to 2
    logic [15:0]  vlan_tci[2];     // outer first
    l3_kind_e     l3;
    l4_kind_e     l4;
    logic [15:0]  raw_type;        // EtherType of an L3_RAW frame
    logic [127:0] src_ip;          // IPv4 in [31:0]
    logic [127:0] dst_ip;
    int unsigned  ip_opt_bytes;    // IPv4 options, multiple of 4, up to 40
    int unsigned  ext_bytes;       // IPv6 extension headers, multiple of 8, up to 128
    logic [7:0]   ttl;
    logic [15:0]  ip_id;
    bit           more_frags;
    int unsigned  frag_offset;     // 8-byte units
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [31:0]  seq;
    logic [31:0]  ack;
    logic [7:0]   tcp_flags;
    logic [15:0]  window;
    int unsigned  tcp_opt_bytes;   // multiple of 4, up to 40
    int unsigned  payload_len;     // L4 payload, or the whole payload of L3_RAW
    int unsigned  payload_seed;
    bit           udp_no_csum;
    // faults
    bit           bad_fcs;
    bit           bad_ip_csum;
    bit           bad_l4_csum;
    int unsigned  ip_len_extra;    // IP length field claims this many bytes past the datagram
    int unsigned  pad_extra;       // trailing bytes after the datagram, beyond the 60-byte minimum
    int unsigned  truncate_to;     // cut the frame before the FCS (0 keeps it whole)
    bit           no_pad;          // leave a short frame short (runt)
  } frame_spec_t;

  // CRC AND CHECKSUMS
  function automatic logic [31:0] crc32(const ref bytes_t data, input int unsigned stop);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int unsigned i = 0; i < stop; i++) begin
      crc ^= {24'h0, data[i]};
      for (int unsigned k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] sum16(const ref bytes_t data, input int unsigned start,
                                        input int unsigned stop, input logic [31:0] initial_sum);
    logic [31:0] sum;
    sum = initial_sum;
    for (int unsigned i = start; i < stop; i += 2) begin
      sum += {data[i], (i + 1 < stop) ? data[i+1] : 8'h00};
      sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold_invert(logic [31:0] sum);
    while (sum[31:16] != 0) sum = {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
    return ~sum[15:0];
  endfunction

  function automatic logic [31:0] add_word(logic [31:0] sum, logic [15:0] word);
    sum += {16'h0, word};
    return {16'h0, sum[15:0]} + {16'h0, sum[31:16]};
  endfunction

  // BYTE HELPERS
  function automatic void put16(ref bytes_t data, input logic [15:0] value);
    data.push_back(value[15:8]);
    data.push_back(value[7:0]);
  endfunction

  function automatic void put32(ref bytes_t data, input logic [31:0] value);
    put16(data, value[31:16]);
    put16(data, value[15:0]);
  endfunction

  function automatic void put_bytes(ref bytes_t data, input logic [127:0] value,
                                    input int unsigned count);
    for (int i = int'(count) - 1; i >= 0; i--) data.push_back(value[8*i+:8]);
  endfunction

  function automatic void set16(ref bytes_t data, input int unsigned offset,
                                input logic [15:0] value);
    data[offset]   = value[15:8];
    data[offset+1] = value[7:0];
  endfunction

  function automatic byte unsigned payload_byte(int unsigned seed, int unsigned index);
    logic [31:0] mix;
    mix = seed * 32'h9E37_79B1 ^ index * 32'h85EB_CA6B;
    mix ^= mix >> 15;
    return mix[7:0] ^ mix[23:16];
  endfunction

  // DEFAULT SPEC
  function automatic frame_spec_t default_spec();
    frame_spec_t spec;
    spec.dst_mac = 48'h02_00_00_00_00_01;
    spec.src_mac = 48'h02_00_00_00_00_02;
    spec.vlans = 0;
    spec.vlan_tci[0] = 16'h0064;
    spec.vlan_tci[1] = 16'h00C8;
    spec.l3 = L3_IPV4;
    spec.l4 = L4_TCP;
    spec.raw_type = 16'h88B5;
    spec.src_ip = 128'hC0A8_0002;
    spec.dst_ip = 128'hC0A8_0001;
    spec.ip_opt_bytes = 0;
    spec.ext_bytes = 0;
    spec.ttl = 8'd64;
    spec.ip_id = 16'h1234;
    spec.more_frags = 1'b0;
    spec.frag_offset = 0;
    spec.src_port = 16'd40000;
    spec.dst_port = 16'd4420;
    spec.seq = 32'h1000_0000;
    spec.ack = 32'h2000_0000;
    spec.tcp_flags = 8'h10;
    spec.window = 16'hFFFF;
    spec.tcp_opt_bytes = 0;
    spec.payload_len = 100;
    spec.payload_seed = 1;
    spec.udp_no_csum = 1'b0;
    spec.bad_fcs = 1'b0;
    spec.bad_ip_csum = 1'b0;
    spec.bad_l4_csum = 1'b0;
    spec.ip_len_extra = 0;
    spec.pad_extra = 0;
    spec.truncate_to = 0;
    spec.no_pad = 1'b0;
    return spec;
  endfunction

  // HEADER SIZES
  function automatic int unsigned l2_bytes(const ref frame_spec_t spec);
    return 14 + 4 * spec.vlans;
  endfunction

  function automatic int unsigned l3_header_bytes(const ref frame_spec_t spec);
    case (spec.l3)
      L3_IPV4: return 20 + spec.ip_opt_bytes;
      L3_IPV6: return 40 + spec.ext_bytes;
      L3_ARP:  return 28;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned l4_header_bytes(const ref frame_spec_t spec);
    if (spec.l3 != L3_IPV4 && spec.l3 != L3_IPV6) return 0;
    if (spec.l3 == L3_IPV4 && spec.frag_offset != 0) return 0;
    case (spec.l4)
      L4_TCP:  return 20 + spec.tcp_opt_bytes;
      default: return 8;
    endcase
  endfunction

  // Frame length with FCS before padding, truncation and extra bytes
  function automatic int unsigned natural_length(const ref frame_spec_t spec);
    return l2_bytes(spec) + l3_header_bytes(spec) + l4_header_bytes(spec) + spec.payload_len + 4;
  endfunction

  // Payload that gives a frame of the requested length with FCS
  function automatic int unsigned payload_for(frame_spec_t spec, int unsigned frame_bytes);
    int unsigned headers;
    spec.payload_len = 0;
    headers = natural_length(spec);
    return (frame_bytes > headers) ? frame_bytes - headers : 0;
  endfunction

  // L4 HEADERS
  function automatic void put_tcp_options(ref bytes_t data, input frame_spec_t spec);
    int unsigned left;
    left = spec.tcp_opt_bytes;
    if (left >= 12) begin
      data.push_back(8'd1);
      data.push_back(8'd1);
      data.push_back(8'd8);
      data.push_back(8'd10);
      put32(data, spec.seq ^ 32'h5A5A_0001);
      put32(data, spec.ack ^ 32'hA5A5_0002);
      left -= 12;
    end
    repeat (left) data.push_back(8'd1);
  endfunction

  function automatic void put_l4(ref bytes_t data, input frame_spec_t spec);
    int unsigned start;
    start = data.size();
    case (spec.l4)
      L4_TCP: begin
        put16(data, spec.src_port);
        put16(data, spec.dst_port);
        put32(data, spec.seq);
        put32(data, spec.ack);
        data.push_back(8'((5 + spec.tcp_opt_bytes / 4) << 4));
        data.push_back(spec.tcp_flags);
        put16(data, spec.window);
        put16(data, 16'h0);
        put16(data, 16'h0);
        put_tcp_options(data, spec);
      end
      L4_UDP: begin
        put16(data, spec.src_port);
        put16(data, spec.dst_port);
        put16(data, 16'(8 + spec.payload_len));
        put16(data, 16'h0);
      end
      default: begin
        data.push_back((spec.l3 == L3_IPV6) ? 8'd128 : 8'd8);  // echo request
        data.push_back(8'd0);
        put16(data, 16'h0);
        put16(data, spec.ip_id);
        put16(data, 16'd1);
      end
    endcase
    for (int unsigned i = 0; i < spec.payload_len; i++) begin
      data.push_back(payload_byte(spec.payload_seed, i));
    end
  endfunction

  function automatic logic [7:0] ip_protocol(const ref frame_spec_t spec);
    case (spec.l4)
      L4_TCP:  return 8'd6;
      L4_UDP:  return 8'd17;
      default: return (spec.l3 == L3_IPV6) ? 8'd58 : 8'd1;
    endcase
  endfunction

  // Checksum field of the L4 header that starts at l4_start
  function automatic void fill_l4_csum(ref bytes_t data, input frame_spec_t spec,
                                       input int unsigned l4_start);
    logic [31:0] sum;
    logic [15:0] csum;
    int unsigned l4_length;
    int unsigned field;
    l4_length = data.size() - l4_start;
    field = l4_start + ((spec.l4 == L4_TCP) ? 16 : (spec.l4 == L4_UDP) ? 6 : 2);
    sum = 0;

    // pseudo-header (none for ICMPv4)
    if (spec.l3 == L3_IPV4 && spec.l4 != L4_ICMP) begin
      sum = add_word(sum, spec.src_ip[31:16]);
      sum = add_word(sum, spec.src_ip[15:0]);
      sum = add_word(sum, spec.dst_ip[31:16]);
      sum = add_word(sum, spec.dst_ip[15:0]);
      sum = add_word(sum, {8'h0, ip_protocol(spec)});
      sum = add_word(sum, 16'(l4_length));
    end else if (spec.l3 == L3_IPV6) begin
      for (int i = 7; i >= 0; i--) sum = add_word(sum, spec.src_ip[16*i+:16]);
      for (int i = 7; i >= 0; i--) sum = add_word(sum, spec.dst_ip[16*i+:16]);
      sum = add_word(sum, 16'(l4_length >> 16));
      sum = add_word(sum, 16'(l4_length));
      sum = add_word(sum, {8'h0, ip_protocol(spec)});
    end

    sum = sum16(data, l4_start, data.size(), sum);
    csum = fold_invert(sum);
    if (spec.l4 == L4_UDP && csum == 16'h0) csum = 16'hFFFF;
    if (spec.l4 == L4_UDP && spec.udp_no_csum) csum = 16'h0;
    if (spec.bad_l4_csum) csum = (csum ^ 16'h00FF) != 0 ? csum ^ 16'h00FF : csum ^ 16'h0F00;
    set16(data, field, csum);
  endfunction

  // FRAME BUILDER
  // Returns the frame with its FCS, as it appears on s_rx_tdata.
  function automatic bytes_t build_frame(frame_spec_t spec);
    bytes_t      data;
    int unsigned l3_start;
    int unsigned l4_start;
    int unsigned l4_end;
    logic [31:0] fcs;
    logic [15:0] ether_type;

    // L2
    put_bytes(data, 128'(spec.dst_mac), 6);
    put_bytes(data, 128'(spec.src_mac), 6);
    if (spec.vlans == 2) begin
      put16(data, 16'(EtherQinQ));
      put16(data, spec.vlan_tci[0]);
      put16(data, 16'(EtherVlan));
      put16(data, spec.vlan_tci[1]);
    end else if (spec.vlans == 1) begin
      put16(data, 16'(EtherVlan));
      put16(data, spec.vlan_tci[0]);
    end
    case (spec.l3)
      L3_IPV4: ether_type = 16'(EtherIpv4);
      L3_IPV6: ether_type = 16'(EtherIpv6);
      L3_ARP:  ether_type = 16'(EtherArp);
      default: ether_type = spec.raw_type;
    endcase
    put16(data, ether_type);
    l3_start = data.size();

    // L3 AND L4
    case (spec.l3)
      L3_IPV4: begin
        int unsigned header;
        logic [15:0] frag_word;
        header = 20 + spec.ip_opt_bytes;
        data.push_back(8'(8'h40 | header / 4));
        data.push_back(8'h00);
        put16(data, 16'h0);
        put16(data, spec.ip_id);
        frag_word = {2'b00, spec.more_frags, 13'(spec.frag_offset)};
        put16(data, frag_word);
        data.push_back(spec.ttl);
        data.push_back(ip_protocol(spec));
        put16(data, 16'h0);
        put_bytes(data, spec.src_ip, 4);
        put_bytes(data, spec.dst_ip, 4);
        if (spec.ip_opt_bytes != 0) begin
          repeat (spec.ip_opt_bytes - 1) data.push_back(8'd1);
          data.push_back(8'd0);
        end
        l4_start = data.size();
        if (spec.frag_offset == 0) put_l4(data, spec);
        else for (int unsigned i = 0; i < spec.payload_len; i++)
          data.push_back(payload_byte(spec.payload_seed, i));
        l4_end = data.size();
        set16(data, l3_start + 2, 16'(l4_end - l3_start + spec.ip_len_extra));
        if (spec.frag_offset == 0 && !spec.more_frags) fill_l4_csum(data, spec, l4_start);
        else if (spec.frag_offset == 0) begin
          // a first fragment carries the checksum of the whole datagram, unknown here
          set16(data, l4_start + ((spec.l4 == L4_TCP) ? 16 : (spec.l4 == L4_UDP) ? 6 : 2),
                16'h1234);
        end
        begin
          logic [15:0] csum;
          csum = fold_invert(sum16(data, l3_start, l3_start + header, 0));
          if (spec.bad_ip_csum) csum ^= 16'h0101;
          set16(data, l3_start + 10, csum);
        end
      end
      L3_IPV6: begin
        logic [7:0] next_header;
        next_header = (spec.ext_bytes != 0) ? 8'd60 : ip_protocol(spec);
        put32(data, 32'h6000_0000);
        put16(data, 16'h0);
        data.push_back(next_header);
        data.push_back(spec.ttl);
        put_bytes(data, spec.src_ip, 16);
        put_bytes(data, spec.dst_ip, 16);

        // destination options headers of at most 64 bytes each, PadN filled
        begin
          int unsigned left;
          left = spec.ext_bytes;
          while (left != 0) begin
            int unsigned length;
            length = (left > 64) ? 64 : left;
            left -= length;
            data.push_back((left != 0) ? 8'd60 : ip_protocol(spec));
            data.push_back(8'(length / 8 - 1));
            data.push_back(8'd1);
            data.push_back(8'(length - 4));
            repeat (length - 4) data.push_back(8'd0);
          end
        end
        l4_start = data.size();
        put_l4(data, spec);
        l4_end = data.size();
        set16(data, l3_start + 4, 16'(l4_end - l3_start - 40 + spec.ip_len_extra));
        fill_l4_csum(data, spec, l4_start);
      end
      L3_ARP: begin
        put16(data, 16'd1);
        put16(data, 16'(EtherIpv4));
        data.push_back(8'd6);
        data.push_back(8'd4);
        put16(data, 16'd1);
        put_bytes(data, 128'(spec.src_mac), 6);
        put_bytes(data, spec.src_ip, 4);
        put_bytes(data, 128'h0, 6);
        put_bytes(data, spec.dst_ip, 4);
      end
      default: begin
        for (int unsigned i = 0; i < spec.payload_len; i++)
          data.push_back(payload_byte(spec.payload_seed, i));
      end
    endcase

    // PAD, CUT AND FCS
    if (!spec.no_pad) while (data.size() < MinFrameNoFcs) data.push_back(8'h00);
    repeat (spec.pad_extra) data.push_back(8'h00);
    if (spec.truncate_to != 0 && spec.truncate_to < data.size()) begin
      data = data[0:spec.truncate_to-1];
    end
    fcs = crc32(data, data.size());
    if (spec.bad_fcs) fcs ^= 32'h0000_0100;
    for (int k = 0; k < 4; k++) data.push_back(fcs[8*k+:8]);
    return data;
  endfunction

  // Offset of the first byte after the L2, L3 and L4 headers
  function automatic int unsigned header_bytes(const ref frame_spec_t spec);
    return l2_bytes(spec) + l3_header_bytes(spec) + l4_header_bytes(spec);
  endfunction

endpackage
