// Types and first-beat decoding shared by the ingress parser stages.
package flt_rx_parse_pkg;

  import flt_pkg::*;

  // SIZES
  localparam int unsigned HeaderBeats = 8;  // every header byte the parser reads
  localparam int unsigned HeadBytes = 64;  // Ethernet and IP addresses
  localparam int unsigned L4HdrBytes = 60;
  localparam int unsigned TcpFixedBytes = 20;
  localparam int unsigned UdpHdrBytes = 8;
  localparam int unsigned OptBytes = L4HdrBytes - TcpFixedBytes;
  localparam int unsigned Ipv4HdrBytes = 20;
  localparam int unsigned Ipv6HdrBytes = 40;
  localparam int unsigned ExtBlocks = 16;  // 128 bytes of extension headers
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned MaxFrameLen = (1 << FrameLenBits) - 1;
  localparam logic [31:0] CrcResidue = 32'hDEBB20E3;

  // ETHERTYPES AND PROTOCOLS
  localparam logic [15:0] EtherVlan = 16'h8100;
  localparam logic [15:0] EtherQinQ = 16'h88A8;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherIpv6 = 16'h86DD;
  localparam logic [7:0] ProtoHopByHop = 8'd0;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [7:0] ProtoRouting = 8'd43;
  localparam logic [7:0] ProtoDestOpts = 8'd60;

  typedef logic [BeatBytes-1:0][7:0] beat_bytes_t;
  typedef logic [HeadBytes-1:0][7:0] head_t;
  typedef logic [L4HdrBytes-1:0][7:0] l4_hdr_t;

  typedef enum logic [1:0] {
    NET_OTHER = 2'd0,
    NET_IPV4  = 2'd1,
    NET_IPV6  = 2'd2
  } net_e;

  // FIRST BEAT
  typedef struct packed {
    logic [1:0]  vlan_count;
    logic [11:0] outer_vid;
    logic [4:0]  l3_offset;
    net_e        net;
    logic        ip_valid;     // version, and IHL for IPv4
    logic [3:0]  ihl;
    logic [16:0] ip_len;       // IPv6 needs the 17th bit
    logic [7:0]  proto;        // IPv4 protocol or the first IPv6 next header
    logic [15:0] ip_id;
    logic        more_frags;
    logic [12:0] frag_offset;
    logic        fragment;
    logic        chain;        // IPv6 with extension headers to skip
    logic [7:0]  l4_offset;    // meaningless for chain frames
    logic [8:0]  hdr_need;     // header extent, unused for chain frames
  } front_t;

  // Byte ranges [low, high) of the frame fed to the three accumulators
  typedef struct packed {
    logic [8:0]  ip_low;
    logic [8:0]  ip_high;
    logic [8:0]  addr_low;
    logic [8:0]  addr_high;
    logic [8:0]  l4_low;
    logic [17:0] l4_high;
  } ranges_t;

  // IPv6 extension header walk
  typedef struct packed {
    logic [4:0] blocks;       // 8-byte blocks skipped, 0 to 16
    logic [7:0] next_header;
  } chain_t;

  // Per-frame inputs of the verdict, in frame order
  typedef struct packed {
    logic        ipv4_check;
    logic        ip_frame;
    logic        l4_sum_used;
    logic        l4_check;
    logic        chain;
    logic [17:0] need_len;     // l3_offset + ip_len + FCS
    logic [8:0]  hdr_end;
    logic [15:0] pseudo_sum;   // protocol and transport length
  } ctx_t;

  // Option fields of tcp_info_t filled by the option walker
  typedef struct packed {
    logic              mss_valid;
    logic [15:0]       mss;
    logic              wscale_valid;
    logic [3:0]        wscale;
    logic              sack_ok;
    logic              ts_valid;
    logic [31:0]       ts_val;
    logic [31:0]       ts_ecr;
    logic [2:0]        sack_count;
    sack_block_t [3:0] sack;
    logic              option_error;
  } opts_t;

  // HELPERS
  function automatic logic [15:0] word_at(beat_bytes_t data, int unsigned index);
    return {data[index], data[index+1]};
  endfunction

  function automatic logic is_tag(logic [15:0] ether_type);
    return ether_type == EtherVlan || ether_type == EtherQinQ;
  endfunction

  function automatic logic [15:0] fold17(logic [16:0] value);
    return value[15:0] + 16'(value[16]);
  endfunction

  function automatic front_t decode_front(beat_bytes_t data);
    front_t             front;
    logic        [15:0] ether_type;
    logic               third_tag;
    int unsigned        l3;

    front = '0;
    third_tag = 1'b0;

    // VLAN TAGS
    if (is_tag(word_at(data, 12))) begin
      front.outer_vid = 12'(word_at(data, 14));
      if (is_tag(word_at(data, 16))) begin
        front.vlan_count = 2'd2;
        third_tag = is_tag(word_at(data, 20));
      end else begin
        front.vlan_count = 2'd1;
      end
    end
    l3 = 14 + 4 * int'(front.vlan_count);
    front.l3_offset = 5'(l3);
    ether_type = word_at(data, l3 - 2);

    // NETWORK HEADER
    if (!third_tag && ether_type == EtherIpv4) begin
      front.net = NET_IPV4;
      front.ihl = data[l3][3:0];
      front.ip_valid = data[l3][7:4] == 4'd4 && front.ihl >= 4'd5;
      front.ip_len = {1'b0, word_at(data, l3 + 2)};
      front.ip_id = word_at(data, l3 + 4);
      front.more_frags = data[l3+6][5];
      front.frag_offset = {data[l3+6][4:0], data[l3+7]};
      front.fragment = front.more_frags || front.frag_offset != '0;
      front.proto = data[l3+9];
      front.l4_offset = 8'(l3 + 4 * int'(front.ihl));
    end else if (!third_tag && ether_type == EtherIpv6) begin
      front.net = NET_IPV6;
      front.ip_valid = data[l3][7:4] == 4'd6;
      front.ip_len = 17'(Ipv6HdrBytes) + 17'(word_at(data, l3 + 4));
      front.proto = data[l3+6];
      front.chain = front.ip_valid && (front.proto == ProtoHopByHop ||
          front.proto == ProtoRouting || front.proto == ProtoDestOpts);
      front.l4_offset = 8'(l3 + Ipv6HdrBytes);
    end

    // HEADER EXTENT
    if (front.net == NET_OTHER) begin
      front.hdr_need = 9'(l3);
    end else if (!front.ip_valid) begin
      front.hdr_need = 9'(l3 + 1);
    end else if (front.fragment) begin
      front.hdr_need = 9'(l3 + Ipv4HdrBytes);
    end else if (front.proto == ProtoTcp) begin
      front.hdr_need = 9'(front.l4_offset) + 9'(L4HdrBytes);
    end else if (front.proto == ProtoUdp) begin
      front.hdr_need = 9'(front.l4_offset) + 9'(UdpHdrBytes);
    end else begin
      front.hdr_need = (front.net == NET_IPV4) ? 9'(l3 + Ipv4HdrBytes) : 9'(l3 + Ipv6HdrBytes);
    end
    return front;
  endfunction

  // Only the fields that place the ranges are read.
  // verilator lint_off UNUSEDSIGNAL
  function automatic ranges_t front_ranges(front_t front);
    ranges_t ranges;
    ranges = '0;
    if (front.net == NET_IPV4) begin
      ranges.ip_low = 9'(front.l3_offset);
      ranges.ip_high = 9'(front.l3_offset) + 9'({front.ihl, 2'b00});
      ranges.addr_low = 9'(front.l3_offset) + 9'd12;
      ranges.addr_high = 9'(front.l3_offset) + 9'd20;
      ranges.l4_low = 9'(front.l4_offset);
      ranges.l4_high = 18'(front.l3_offset) + 18'(front.ip_len);
    end else if (front.net == NET_IPV6) begin
      ranges.addr_low = 9'(front.l3_offset) + 9'd8;
      ranges.addr_high = 9'(front.l3_offset) + 9'd40;
      ranges.l4_low = 9'(front.l3_offset) + 9'(Ipv6HdrBytes);
      ranges.l4_high = 18'(front.l3_offset) + 18'(front.ip_len);
    end
    return ranges;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
