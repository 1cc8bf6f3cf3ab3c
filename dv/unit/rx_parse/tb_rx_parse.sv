module tb_rx_parse #(
    parameter int unsigned BUILD = 0  // 0 100G, 1 4x25G
);

  import flt_pkg::*;

  // CONFIGURATION
  localparam cfg_t CFG = (BUILD == 0) ? CFG_100G : CFG_4X25G;
  localparam int unsigned Ports = CFG.num_ports;
  localparam int unsigned LatencyBound = 4;
  localparam int unsigned MaxFrames = 8192;

  // CLOCK AND RESET
  logic        clk;
  logic        rst_n;
  int unsigned cycle = 0;
  int unsigned watchdog_limit = 200000;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("[%0d] ERROR: watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // DUT
  logic      in_valid;
  logic      in_ready;
  beat_t     in_beat;
  logic      out_valid;
  logic      out_ready;
  wr_beat_t  out_beat;
  logic      hdr_valid;
  logic      hdr_ready;
  hdr_desc_t hdr;
  logic      verdict_valid;
  logic      verdict_ready;
  verdict_t  verdict;

  flt_rx_parse #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_beat_i      (in_beat),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_beat_o     (out_beat),
      .hdr_valid_o    (hdr_valid),
      .hdr_ready_i    (hdr_ready),
      .hdr_o          (hdr),
      .verdict_valid_o(verdict_valid),
      .verdict_ready_i(verdict_ready),
      .verdict_o      (verdict)
  );

  // CHECKSUM AND CRC REFERENCES
  typedef byte unsigned bytes_t[$];

  function automatic logic [31:0] crc32(bytes_t data, int unsigned count);
    /*verilator no_inline_task*/
    logic [31:0] crc;
    crc = '1;
    for (int unsigned i = 0; i < count; i++) begin
      crc ^= 32'(data[i]);
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB88320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] ones_add(logic [31:0] acc, logic [15:0] word);
    return acc + 32'(word);
  endfunction

  function automatic logic [15:0] ones_fold(logic [31:0] acc);
    while (acc > 32'hFFFF) acc = (acc & 32'hFFFF) + (acc >> 16);
    return acc[15:0];
  endfunction

  // Sum of the bytes [low, high) as big-endian words from low; bytes past the frame are zero
  function automatic logic [31:0] sum_range(bytes_t data, int low, int high);
    /*verilator no_inline_task*/
    logic [31:0] acc;
    acc = 0;
    for (int i = low; i < high; i += 2) begin
      acc += {
        (i < data.size()) ? data[i] : 8'h00,
        (i + 1 < high && i + 1 < data.size()) ? data[i+1] : 8'h00
      };
      acc = (acc & 32'hFFFF) + (acc >> 16);
    end
    return acc;
  endfunction

  // FRAME BUILDER
  typedef struct {
    int unsigned  tags;
    bit           qinq;
    int unsigned  vid;
    int unsigned  net;              // 4, 6 or 0 for another ethertype
    int unsigned  ether;
    int unsigned  version;
    int unsigned  ihl;
    bit           mf;
    int unsigned  frag_offset;
    int unsigned  ip_id;
    int unsigned  proto;            // transport after any extension headers
    int unsigned  ext_count;
    int unsigned  ext_type[8];
    int unsigned  ext_len[8];       // hdr ext len field
    int unsigned  ext_segments[8];
    int unsigned  data_offset;      // 0 takes the option length
    byte unsigned opts[40];
    int unsigned  opt_count;
    int unsigned  flags;
    int unsigned  payload;
    bit           bad_ip_csum;
    bit           bad_l4_csum;
    bit           zero_udp_csum;
    bit           bad_fcs;
    int           ip_len_delta;
    int unsigned  tail;             // bytes after the IP datagram
    int unsigned  cut;              // keep only this many bytes before the FCS, 0 keeps all
  } spec_t;

  function automatic spec_t tcp_spec(int unsigned payload);
    /*verilator no_inline_task*/
    spec_t s;
    s = '{default: 0};
    s.net = 4;
    s.version = 4;
    s.ihl = 5;
    s.proto = 6;
    s.payload = payload;
    s.flags = 9'h018;
    s.ip_id = $urandom & 16'hFFFF;
    return s;
  endfunction

  function automatic void put16(ref bytes_t q, input int unsigned value);
    q.push_back(byte'(value >> 8));
    q.push_back(byte'(value));
  endfunction

  function automatic void put32(ref bytes_t q, input int unsigned value);
    put16(q, value >> 16);
    put16(q, value);
  endfunction

  function automatic void set16(ref bytes_t q, input int unsigned at, input int unsigned value);
    q[at]   = byte'(value >> 8);
    q[at+1] = byte'(value);
  endfunction

  function automatic bytes_t build(spec_t s);
    /*verilator no_inline_task*/
    bytes_t q;
    int unsigned l3;
    int unsigned l4;
    int unsigned end_ip;
    int unsigned opt_bytes;
    int unsigned data_offset;
    int unsigned addr_bytes;
    logic [31:0] acc;
    logic [31:0] fcs;
    q = {};

    // ETHERNET
    for (int i = 0; i < 12; i++) q.push_back(byte'($urandom));
    for (int unsigned t = 0; t < s.tags; t++) begin
      put16(q, (t == 0 && s.qinq) ? 16'h88A8 : 16'h8100);
      put16(q, ((($urandom & 7) << 13)) | ((t == 0) ? s.vid : ($urandom & 12'hFFF)));
    end
    put16(q, (s.net == 4) ? 16'h0800 : (s.net == 6) ? 16'h86DD : s.ether);
    l3 = q.size();

    // NETWORK
    if (s.net == 4) begin
      q.push_back(byte'((s.version << 4) | s.ihl));
      q.push_back(8'h00);
      put16(q, 0);
      put16(q, s.ip_id);
      put16(q, (s.mf << 13) | s.frag_offset);
      q.push_back(8'd64);
      q.push_back(byte'(s.proto));
      put16(q, 0);
      put32(q, $urandom);
      put32(q, $urandom);
      for (int unsigned i = 20; i < 4 * s.ihl; i++) q.push_back(byte'($urandom));
      if (s.ihl < 5) begin
        for (int unsigned i = 4 * s.ihl; i < 20; i++) void'(q.pop_back());
      end
    end else if (s.net == 6) begin
      q.push_back(byte'(s.version << 4));
      q.push_back(8'h00);
      put16(q, 0);
      put16(q, 0);
      q.push_back(byte'((s.ext_count != 0) ? s.ext_type[0] : s.proto));
      q.push_back(8'd64);
      for (int i = 0; i < 32; i++) q.push_back(byte'($urandom));
      for (int unsigned e = 0; e < s.ext_count; e++) begin
        q.push_back(byte'((e + 1 < s.ext_count) ? s.ext_type[e+1] : s.proto));
        q.push_back(byte'(s.ext_len[e]));
        for (int unsigned i = 2; i < 8 * (s.ext_len[e] + 1); i++) begin
          q.push_back((i == 3) ? byte'(s.ext_segments[e]) : byte'($urandom));
        end
      end
    end
    l4 = q.size();

    // TRANSPORT
    if (s.net != 0 && !s.mf && s.frag_offset == 0 && s.proto == 6) begin
      opt_bytes   = (s.opt_count + 3) / 4 * 4;
      data_offset = (s.data_offset != 0) ? s.data_offset : 5 + opt_bytes / 4;
      put16(q, $urandom & 16'hFFFF);
      put16(q, $urandom & 16'hFFFF);
      put32(q, $urandom);
      put32(q, $urandom);
      put16(q, (data_offset << 12) | s.flags);
      put16(q, $urandom & 16'hFFFF);
      put16(q, 0);
      put16(q, $urandom & 16'hFFFF);
      for (int unsigned i = 0; i < opt_bytes; i++) begin
        q.push_back((i < s.opt_count) ? s.opts[i] : 8'h00);
      end
    end else if (s.net != 0 && !s.mf && s.frag_offset == 0 && s.proto == 17) begin
      put16(q, $urandom & 16'hFFFF);
      put16(q, $urandom & 16'hFFFF);
      put16(q, 8 + s.payload);
      put16(q, 0);
    end
    for (int unsigned i = 0; i < s.payload; i++) q.push_back(byte'($urandom));
    end_ip = q.size();

    // LENGTHS AND CHECKSUMS
    if (s.net == 4) begin
      set16(q, l3 + 2, end_ip - l3 + s.ip_len_delta);
      if (s.ihl >= 5) begin
        acc = sum_range(q, l3, l3 + 4 * s.ihl);
        set16(q, l3 + 10, ~ones_fold(acc) ^ (s.bad_ip_csum ? 16'h0100 : 16'h0000));
      end
    end else if (s.net == 6) begin
      set16(q, l3 + 4, end_ip - l3 - 40 + s.ip_len_delta);
    end
    if (s.net != 0 && !s.mf && s.frag_offset == 0 && (s.proto == 6 || s.proto == 17)) begin
      addr_bytes = (s.net == 4) ? 8 : 32;
      acc = sum_range(q, l3 + ((s.net == 4) ? 12 : 8), l3 + ((s.net == 4) ? 12 : 8) + addr_bytes);
      acc += s.proto + (end_ip - l4);
      acc += sum_range(q, l4, end_ip);
      if (s.proto == 6) begin
        set16(q, l4 + 16, ~ones_fold(acc) ^ (s.bad_l4_csum ? 16'h0001 : 16'h0000));
      end else if (s.zero_udp_csum) begin
        set16(q, l4 + 6, 0);
      end else begin
        set16(q, l4 + 6, ((~ones_fold(acc) == 0) ? 16'hFFFF : ~ones_fold(acc
              )) ^ (s.bad_l4_csum ? 16'h0001 : 16'h0000));
      end
    end

    // TAIL, PADDING, CUT AND FCS
    for (int unsigned i = 0; i < s.tail; i++) q.push_back(byte'($urandom));
    while (q.size() < 60) q.push_back(8'h00);
    if (s.cut != 0 && s.cut < q.size()) begin
      while (q.size() > s.cut) void'(q.pop_back());
    end
    fcs = crc32(q, q.size()) ^ (s.bad_fcs ? 32'h0000_0400 : 32'h0);
    for (int k = 0; k < 4; k++) q.push_back(byte'(fcs >> (8 * k)));
    return q;
  endfunction

  // REFERENCE MODEL
  // Written from the parser's unit specification. Bytes past the end of the frame read as zero.
  function automatic byte unsigned at(bytes_t q, int i);
    return (i >= 0 && i < q.size()) ? q[i] : 8'h00;
  endfunction

  function automatic int unsigned w16(bytes_t q, int i);
    return {at(q, i), at(q, i + 1)};
  endfunction

  function automatic int unsigned w32(bytes_t q, int i);
    return {at(q, i), at(q, i + 1), at(q, i + 2), at(q, i + 3)};
  endfunction

  function automatic void model(bytes_t q, port_t port, bit mac_error, output hdr_desc_t h,
                                output verdict_t v, output pool_t pool);
    /*verilator no_inline_task*/
    int unsigned        ether;
    int unsigned        tags;
    int unsigned        l3;
    int unsigned        l4;
    int unsigned        hdr_end;
    int unsigned        ip_len;
    int unsigned        proto;
    int unsigned        data_offset;
    int unsigned        pos;
    int unsigned        total;
    int unsigned        len;
    int unsigned        option_len;
    int unsigned        kind;
    int unsigned        opt_length;
    int                 payload;
    bit                 third;
    bit                 ip_ok;
    bit                 ipv4_ok;
    bit                 first;
    bit                 skip;
    bit                 wrong;
    int unsigned        n;
    logic        [31:0] acc;
    logic        [31:0] pseudo;

    h = '0;
    v = '0;
    n = q.size();
    h.port = port;

    // L2
    tags = 0;
    third = 0;
    ether = w16(q, 12);
    while (ether == 16'h8100 || ether == 16'h88A8) begin
      if (tags == 2) begin
        third = 1;
        break;
      end
      if (tags == 0) h.outer_vid = 12'(w16(q, 14));
      tags++;
      ether = w16(q, 12 + 4 * tags);
    end
    l3 = 14 + 4 * tags;
    h.vlan_count = 2'(tags);
    h.l3_offset = 5'(l3);
    h.cls = CLS_NON_IP;
    hdr_end = l3;
    ip_ok = 0;
    ipv4_ok = 0;
    ip_len = 0;
    l4 = 0;
    proto = 0;

    // L3
    if (!third && ether == 16'h0800) begin
      if (at(q, l3) >> 4 != 4 || (at(q, l3) & 15) < 5) begin
        h.cls   = CLS_IP_OTHER;
        hdr_end = l3 + 1;
      end else begin
        ip_ok = 1;
        ipv4_ok = 1;
        ip_len = w16(q, l3 + 2);
        l4 = l3 + 4 * (at(q, l3) & 15);
        proto = at(q, l3 + 9);
        h.ip_id = 16'(w16(q, l3 + 4));
        h.more_frags = at(q, l3 + 6) >> 5 & 1;
        h.frag_offset = 13'(w16(q, l3 + 6));
        if (h.more_frags || h.frag_offset != 0) h.cls = CLS_IPV4_FRAG;
      end
    end else if (!third && ether == 16'h86DD) begin
      h.ipv6 = 1;
      if (at(q, l3) >> 4 != 6) begin
        h.cls   = CLS_IP_OTHER;
        hdr_end = l3 + 1;
      end else begin
        ip_ok = 1;
        ip_len = 40 + w16(q, l3 + 4);
        proto = at(q, l3 + 6);
        pos = l3 + 40;
        total = 0;
        first = 1;
        forever begin
          skip = (proto == 0 && first) || proto == 60 || (proto == 43 && at(q, pos + 3) == 0);
          len  = 8 * (at(q, pos + 1) + 1);
          if (!skip || total + len > 128) break;
          total += len;
          proto = at(q, pos);
          pos += len;
          first = 0;
        end
        l4 = pos;
      end
    end

    if (ip_ok) begin
      h.ip_len = (ip_len > 16'hFFFF) ? 16'hFFFF : 16'(ip_len);
      h.ip_proto = 8'(proto);
      h.l4_offset = 8'(l4);
      if (h.cls != CLS_IPV4_FRAG) begin
        h.cls   = CLS_IP_OTHER;
        hdr_end = l4;
        if (proto == 6) begin
          data_offset = at(q, l4 + 12) >> 4;
          if (data_offset < 5) begin
            hdr_end = l4 + 20;
          end else begin
            h.cls   = CLS_TCP;
            hdr_end = l4 + 4 * data_offset;
          end
        end else if (proto == 17) begin
          h.cls   = CLS_UDP;
          hdr_end = l4 + 8;
        end
      end else begin
        hdr_end = l4;
      end
    end

    // L4
    if (h.cls == CLS_TCP || h.cls == CLS_UDP) begin
      len = (h.cls == CLS_TCP) ? 4 * data_offset : 8;
      h.payload_offset = 8'(l4 + len);
      payload = int'(ip_len) - int'(l4 - l3) - int'(len);
      h.payload_len = (payload < 0) ? '0 : (payload > 16383) ? 14'h3FFF : 14'(payload);
      h.tuple.port = port;
      h.tuple.vlan_id = h.outer_vid;
      h.tuple.ipv6 = h.ipv6;
      if (h.ipv6) begin
        for (int i = 0; i < 16; i++) begin
          h.tuple.remote_addr[8*(15-i)+:8] = at(q, l3 + 8 + i);
          h.tuple.local_addr[8*(15-i)+:8]  = at(q, l3 + 24 + i);
        end
      end else begin
        h.tuple.remote_addr = 128'(w32(q, l3 + 12));
        h.tuple.local_addr  = 128'(w32(q, l3 + 16));
      end
      h.tuple.remote_port = 16'(w16(q, l4));
      h.tuple.local_port  = 16'(w16(q, l4 + 2));
    end
    if (h.cls == CLS_TCP) begin
      h.tcp.seq = w32(q, l4 + 4);
      h.tcp.ack = w32(q, l4 + 8);
      h.tcp.word4 = w32(q, l4 + 12);
      h.tcp.data_offset = 4'(data_offset);
      h.tcp.flags = 9'(w16(q, l4 + 12));
      h.tcp.window = 16'(w16(q, l4 + 14));
      h.tcp.urgent = 16'(w16(q, l4 + 18));
      option_len = 4 * data_offset - 20;
      pos = 0;
      while (pos < option_len) begin
        kind = at(q, l4 + 20 + pos);
        if (kind == 0) break;
        if (kind == 1) begin
          pos++;
          continue;
        end
        opt_length = (pos + 1 < option_len) ? at(q, l4 + 21 + pos) : 0;
        case (kind)
          2: wrong = opt_length != 4;
          3: wrong = opt_length != 3;
          4: wrong = opt_length != 2;
          8: wrong = opt_length != 10;
          5: wrong = !(opt_length inside {10, 18, 26, 34});
          default: wrong = 0;
        endcase
        if (opt_length < 2 || pos + opt_length > option_len || wrong) begin
          h.tcp.option_error = 1;
          break;
        end
        case (kind)
          2: begin
            h.tcp.mss_valid = 1;
            h.tcp.mss = 16'(w16(q, l4 + 22 + pos));
          end
          3: begin
            h.tcp.wscale_valid = 1;
            h.tcp.wscale = (at(q, l4 + 22 + pos) > 14) ? 4'd14 : 4'(at(q, l4 + 22 + pos));
          end
          4: h.tcp.sack_ok = 1;
          8: begin
            h.tcp.ts_valid = 1;
            h.tcp.ts_val   = w32(q, l4 + 22 + pos);
            h.tcp.ts_ecr   = w32(q, l4 + 26 + pos);
          end
          5: begin
            h.tcp.sack_count = 3'((opt_length - 2) / 8);
            h.tcp.sack = '0;
            for (int b = 0; b < (opt_length - 2) / 8; b++) begin
              h.tcp.sack[b].left  = w32(q, l4 + 22 + pos + 8 * b);
              h.tcp.sack[b].right = w32(q, l4 + 26 + pos + 8 * b);
            end
          end
          default: ;
        endcase
        pos += opt_length;
      end
    end

    // VERDICT
    v.frame_len = (n > 16383) ? 14'h3FFF : 14'(n);
    v.mac_error = mac_error;
    v.fcs_ok = n >= 4 &&
        crc32(q, n - 4) == {at(q, n - 1), at(q, n - 2), at(q, n - 3), at(q, n - 4)};
    v.truncated = int'(n) - 4 < int'(hdr_end);
    v.len_ok = n >= 64 && (!ip_ok || n - 4 >= l3 + ip_len);
    v.ip_csum_ok = !ipv4_ok || ones_fold(sum_range(q, l3, l3 + 4 * (at(q, l3) & 15))) == 16'hFFFF;
    v.l4_csum_ok = 1;
    if (h.cls == CLS_TCP || h.cls == CLS_UDP || h.cls == CLS_IPV4_FRAG) begin
      acc = sum_range(q, l4, l3 + ip_len);
      v.l4_sum = ones_fold(acc);
    end
    if (h.cls == CLS_TCP || h.cls == CLS_UDP) begin
      if (h.ipv6) pseudo = sum_range(q, l3 + 8, l3 + 40);
      else pseudo = sum_range(q, l3 + 12, l3 + 20);
      pseudo += proto + (l3 + ip_len - l4);
      v.l4_csum_ok = ones_fold(pseudo + acc) == 16'hFFFF;
      if (h.cls == CLS_UDP && !h.ipv6 && w16(q, l4 + 6) == 0) v.l4_csum_ok = 1;
    end

    // POOL
    if (ip_ok) begin
      pool = (l3 + ip_len + 4 <= PoolBytes[0]) ? pool_t'(0) :
             (l3 + ip_len + 4 <= PoolBytes[1]) ? pool_t'(1) : pool_t'(2);
    end else begin
      pool = pool_t'(1);
    end
  endfunction

  // SCOREBOARD
  bytes_t      frame_data                          [MaxFrames];
  port_t       frame_port                          [MaxFrames];
  bit          frame_error                         [MaxFrames];
  bit          frame_chain                         [MaxFrames];
  hdr_desc_t   exp_hdr                             [MaxFrames];
  verdict_t    exp_verdict                         [MaxFrames];
  pool_t       exp_pool                            [MaxFrames];
  int unsigned last_cycle                          [MaxFrames];
  bit          last_seen                           [MaxFrames];

  int unsigned next_id = 0;  // frames queued
  int unsigned drive_id = 0;  // frame on the input
  int unsigned drive_offset = 0;
  int unsigned out_id = 0;
  int unsigned out_offset = 0;
  int unsigned hdr_id = 0;
  int unsigned verdict_id = 0;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned class_count                         [        8];
  int unsigned option_errors = 0;
  int unsigned truncated_frames = 0;
  int unsigned failed_checks = 0;
  int unsigned chain_frames = 0;
  int unsigned max_hdr_latency = 0;
  int unsigned max_verdict_latency = 0;
  int unsigned bubble_pct = 0;
  int unsigned stall_pct = 0;
  bit          latency_check = 1;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic bit is_chain(bytes_t q);
    /*verilator no_inline_task*/
    int unsigned tags;
    int unsigned ether;
    tags  = 0;
    ether = w16(q, 12);
    while ((ether == 16'h8100 || ether == 16'h88A8) && tags < 3) begin
      tags++;
      ether = w16(q, 12 + 4 * tags);
    end
    return tags <= 2 && ether == 16'h86DD && at(
        q, 14 + 4 * tags
    ) >> 4 == 6 && at(
        q, 20 + 4 * tags
    ) inside {0, 43, 60};
  endfunction

  task automatic queue_frame(bytes_t q, port_t port, bit mac_error);
    hdr_desc_t h;
    verdict_t  v;
    pool_t     p;
    if (next_id >= MaxFrames) $fatal(1, "tb_rx_parse: frame table full");
    model(q, port, mac_error, h, v, p);
    frame_data[next_id] = q;
    frame_port[next_id] = port;
    frame_error[next_id] = mac_error;
    frame_chain[next_id] = is_chain(q);
    exp_hdr[next_id] = h;
    exp_verdict[next_id] = v;
    exp_pool[next_id] = p;
    last_seen[next_id] = 0;
    next_id++;
  endtask

  task automatic queue_spec(spec_t s, port_t port = '0, bit mac_error = 0);
    queue_frame(build(s), port, mac_error);
  endtask

  // INPUT DRIVER
  // Beats change at the falling edge, and a beat once offered stays until taken.
  function automatic beat_t make_beat(int unsigned id, int unsigned offset);
    beat_t b;
    int unsigned size;
    size = frame_data[id].size();
    b = '0;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      b.data[8*i+:8] = (offset + i < size) ? frame_data[id][offset+i] : 8'($urandom);
    end
    b.bytes = 6'((size - offset >= BeatBytes) ? BeatBytes : size - offset);
    b.first = offset == 0;
    b.last  = offset + BeatBytes >= size;
    b.error = b.last && frame_error[id];
    b.port  = frame_port[id];
    return b;
  endfunction

  bit taken = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
    end else begin
      if (in_valid && taken) in_valid = 1'b0;
      if (!in_valid && drive_id < next_id && ($urandom % 100) >= bubble_pct) begin
        in_valid = 1'b1;
        in_beat  = make_beat(drive_id, drive_offset);
      end
    end
    taken = 0;
    out_ready = ($urandom % 100) >= stall_pct;
    hdr_ready = ($urandom % 100) >= stall_pct;
    verdict_ready = ($urandom % 100) >= stall_pct;
  end

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      taken = 1;
      if (in_beat.last) begin
        last_cycle[drive_id] = cycle;
        last_seen[drive_id]  = 1;
        drive_id++;
        drive_offset = 0;
      end else begin
        drive_offset += BeatBytes;
      end
    end
  end

  // OUTPUT CHECKERS
  function automatic string hdr_text(hdr_desc_t h);
    /*verilator no_inline_task*/
    return $sformatf(
        "cls %0d vlan %0d/%0h l3 %0d l4 %0d pay %0d/%0d iplen %0d proto %0d id %0h mf %0d fo %0d v6 %0d tuple %h tcp %h",
        h.cls,
        h.vlan_count,
        h.outer_vid,
        h.l3_offset,
        h.l4_offset,
        h.payload_offset,
        h.payload_len,
        h.ip_len,
        h.ip_proto,
        h.ip_id,
        h.more_frags,
        h.frag_offset,
        h.ipv6,
        h.tuple,
        h.tcp
    );
  endfunction

  function automatic string verdict_text(verdict_t v);
    /*verilator no_inline_task*/
    return $sformatf(
        "len %0d fcs %0d ip %0d l4 %0d len_ok %0d trunc %0d mac %0d sum %h",
        v.frame_len,
        v.fcs_ok,
        v.ip_csum_ok,
        v.l4_csum_ok,
        v.len_ok,
        v.truncated,
        v.mac_error,
        v.l4_sum
    );
  endfunction

  always @(posedge clk) begin
    beat_t expected;
    if (rst_n && out_valid && out_ready) begin
      if (out_id >= next_id) begin
        fail("beat out with no frame queued");
      end else begin
        expected = make_beat(out_id, out_offset);
        if (out_beat.beat.first != expected.first || out_beat.beat.last != expected.last ||
            out_beat.beat.bytes != expected.bytes || out_beat.beat.port != expected.port ||
            out_beat.beat.error != expected.error) begin
          fail($sformatf("frame %0d offset %0d: beat control differs", out_id, out_offset));
        end
        for (int unsigned i = 0; i < expected.bytes; i++) begin
          if (out_beat.beat.data[8*i+:8] != expected.data[8*i+:8]) begin
            fail($sformatf("frame %0d byte %0d differs", out_id, out_offset + i));
            break;
          end
        end
        if (expected.first && out_beat.pool != exp_pool[out_id]) begin
          fail($sformatf(
               "frame %0d: pool %0d, expected %0d", out_id, out_beat.pool, exp_pool[out_id]));
        end
        if (expected.last) begin
          out_id++;
          out_offset = 0;
        end else begin
          out_offset += BeatBytes;
        end
      end
    end
  end

  always @(posedge clk) begin
    int unsigned latency;
    if (rst_n && hdr_valid && hdr_ready) begin
      if (hdr_id >= next_id) begin
        fail("descriptor with no frame queued");
      end else begin
        if (hdr !== exp_hdr[hdr_id]) begin
          fail($sformatf(
               "frame %0d descriptor\n  seen     %s\n  expected %s",
               hdr_id,
               hdr_text(
                   hdr
               ),
               hdr_text(
                   exp_hdr[hdr_id]
               )
               ));
        end
        if (last_seen[hdr_id]) begin
          latency = cycle - last_cycle[hdr_id];
          if (latency_check && latency > max_hdr_latency) max_hdr_latency = latency;
          if (latency_check && latency > LatencyBound) begin
            fail($sformatf("frame %0d: descriptor %0d cycles after the last beat", hdr_id, latency
                 ));
          end
        end
        hdr_id++;
      end
    end
  end

  always @(posedge clk) begin
    int unsigned latency;
    verdict_t    e;
    bit          sums;
    if (rst_n && verdict_valid && verdict_ready) begin
      if (verdict_id >= next_id || !last_seen[verdict_id]) begin
        fail("verdict before the frame's last beat");
      end else begin
        e = exp_verdict[verdict_id];
        sums = !e.truncated && e.len_ok;
        // A chain frame's sum is found by subtraction, so its zero reads as 0xFFFF.
        if (frame_chain[verdict_id] && e.l4_sum == 16'h0000 && verdict.l4_sum == 16'hFFFF) begin
          e.l4_sum = 16'hFFFF;
        end
        if ($isunknown(
                verdict
            ) || verdict.frame_len != e.frame_len || verdict.fcs_ok != e.fcs_ok || verdict.mac_error
                != e.mac_error || verdict.truncated != e.truncated || verdict.len_ok != e.len_ok ||
                (sums && (verdict.ip_csum_ok != e.ip_csum_ok ||
                          verdict.l4_csum_ok != e.l4_csum_ok || verdict.l4_sum != e.l4_sum))) begin
          fail($sformatf(
               "frame %0d verdict\n  seen     %s\n  expected %s",
               verdict_id,
               verdict_text(
                   verdict
               ),
               verdict_text(
                   e
               )
               ));
        end
        latency = cycle - last_cycle[verdict_id];
        if (latency_check && latency > max_verdict_latency) begin
          max_verdict_latency = latency;
        end
        if (latency_check && latency > LatencyBound) begin
          fail($sformatf("frame %0d: verdict %0d cycles after the last beat", verdict_id, latency));
        end
        class_count[exp_hdr[verdict_id].cls]++;
        option_errors += exp_hdr[verdict_id].tcp.option_error;
        truncated_frames += e.truncated;
        failed_checks += !(e.fcs_ok && e.ip_csum_ok && e.l4_csum_ok && e.len_ok && !e.truncated && !e.mac_error);
        chain_frames += frame_chain[verdict_id];
        verdict_id++;
        checked++;
      end
    end
  end

  // SEQUENCING
  task automatic wait_drained(int unsigned limit = 20000);
    int unsigned start;
    start = cycle;
    while (!(out_id == next_id && hdr_id == next_id && verdict_id == next_id)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "not drained: queued %0d, beats %0d, descriptors %0d, verdicts %0d",
             next_id,
             out_id,
             hdr_id,
             verdict_id
             ));
        return;
      end
    end
    repeat (10) @(posedge clk);
    if (hdr_valid || verdict_valid || out_valid) fail("output after the last frame");
  endtask

  // Frames queued here are offered in the first cycle after the reset.
  task automatic reset_dut(int unsigned cycles, int unsigned refill);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    // Everything not fully checked is lost with the reset.
    next_id = drive_id + ((drive_offset != 0) ? 1 : 0);
    drive_id = next_id;
    drive_offset = 0;
    out_id = next_id;
    out_offset = 0;
    hdr_id = next_id;
    verdict_id = next_id;
    for (int unsigned i = 0; i < refill; i++)
      queue_spec(random_spec(), random_port(), $urandom % 30 == 0);
    rst_n = 1'b1;
    if (drive_id < next_id) begin
      in_valid = 1'b1;
      in_beat  = make_beat(drive_id, 0);
    end
  endtask

  // RANDOM FRAMES
  function automatic port_t random_port();
    return port_t'($urandom % Ports);
  endfunction

  function automatic void add_option(ref spec_t s, input byte unsigned kind,
                                     input int unsigned length);
    /*verilator no_inline_task*/
    if (s.opt_count + ((kind <= 1) ? 1 : length) > 40) return;
    s.opts[s.opt_count++] = kind;
    if (kind <= 1) return;
    s.opts[s.opt_count++] = byte'(length);
    for (int unsigned i = 2; i < length; i++) s.opts[s.opt_count++] = byte'($urandom);
  endfunction

  function automatic void random_options(ref spec_t s);
    /*verilator no_inline_task*/
    int unsigned count;
    count = $urandom % 7;
    for (int unsigned i = 0; i < count; i++) begin
      case ($urandom % 12)
        0, 1: add_option(s, 1, 1);
        2: add_option(s, 2, 4);
        3: add_option(s, 3, 3);
        4: add_option(s, 4, 2);
        5: add_option(s, 8, 10);
        6: add_option(s, 5, 2 + 8 * (1 + $urandom % 4));
        7: add_option(s, byte'(30 + $urandom % 200), 2 + $urandom % 6);
        8: add_option(s, 0, 1);
        9: begin
          // A malformed option
          case ($urandom % 3)
            0: add_option(s, 2, 5);
            1: add_option(s, byte'(20 + $urandom % 100), $urandom % 2);
            default: add_option(s, 8, 30 + $urandom % 20);
          endcase
        end
        default: add_option(s, 1, 1);
      endcase
    end
  endfunction

  function automatic spec_t random_spec();
    /*verilator no_inline_task*/
    spec_t       s;
    int unsigned pick;
    int unsigned used;
    s = tcp_spec(0);
    s.tags = ($urandom % 10 < 6) ? 0 : ($urandom % 10 < 7) ? 1 : ($urandom % 10 < 9) ? 2 : 3;
    s.qinq = $urandom % 2;
    s.vid = $urandom & 12'hFFF;
    pick = $urandom % 100;
    s.net = (pick < 55) ? 4 : (pick < 92) ? 6 : 0;
    s.ether = ($urandom % 2) ? 16'h0806 : ($urandom & 16'hFFFF);
    s.version = s.net;
    if ($urandom % 50 == 0) s.version = $urandom % 16;
    s.ihl = ($urandom % 4 == 0) ? 5 + $urandom % 11 : 5;
    if ($urandom % 60 == 0) s.ihl = $urandom % 5;
    pick = $urandom % 100;
    s.proto = (pick < 65) ? 6 : (pick < 90) ? 17 : ($urandom % 2) ? 1 : 58;
    if (s.net == 4 && $urandom % 10 == 0) begin
      s.mf = $urandom % 2;
      s.frag_offset = s.mf ? $urandom % 3 * ($urandom % 1000) : 1 + $urandom % 1000;
    end
    if (s.net == 6 && $urandom % 4 == 0) begin
      s.ext_count = 1 + $urandom % 4;
      used = 0;
      for (int unsigned e = 0; e < s.ext_count; e++) begin
        pick = $urandom % 10;
        s.ext_type[e] = (e == 0 && pick < 4) ? 0 : (pick < 6) ? 60 : (pick < 9) ? 43 : 44;
        if ($urandom % 20 == 0) s.ext_type[e] = 0;
        s.ext_len[e] = ($urandom % 5 == 0) ? $urandom % 16 : $urandom % 3;
        s.ext_segments[e] = ($urandom % 4 == 0) ? 1 + $urandom % 3 : 0;
        if (s.ext_type[e] == 44) s.ext_len[e] = 0;
      end
    end
    random_options(s);
    if ($urandom % 40 == 0) s.data_offset = $urandom % 5;
    pick = $urandom % 100;
    s.payload = (pick < 40) ? $urandom % 32 : (pick < 80) ? $urandom % 600 :
                (pick < 95) ? $urandom % 1500 : $urandom % 8900;
    s.bad_ip_csum = $urandom % 25 == 0;
    s.bad_l4_csum = $urandom % 25 == 0;
    s.zero_udp_csum = $urandom % 8 == 0;
    s.bad_fcs = $urandom % 25 == 0;
    if ($urandom % 25 == 0) s.ip_len_delta = int'($urandom % 40) - 20;
    if ($urandom % 10 == 0) s.tail = $urandom % 40;
    if ($urandom % 20 == 0) s.cut = 20 + $urandom % 120;
    return s;
  endfunction

  // Short IPv6 frames whose headers often end in their last beat
  function automatic spec_t chain_spec();
    /*verilator no_inline_task*/
    spec_t       s;
    int unsigned pick;
    s = tcp_spec(($urandom % 3 == 0) ? $urandom % 40 : 0);
    s.net = 6;
    s.version = 6;
    s.tags = $urandom % 3;
    s.qinq = $urandom % 2;
    s.vid = $urandom & 12'hFFF;
    pick = $urandom % 100;
    s.proto = (pick < 40) ? 6 : (pick < 75) ? 17 : (pick < 90) ? 59 : 58;
    s.ext_count = 1 + $urandom % 8;
    for (int unsigned e = 0; e < s.ext_count; e++) begin
      pick = $urandom % 10;
      s.ext_type[e] = (e == 0 && pick < 3) ? 0 : (pick < 5) ? 60 : (pick < 9) ? 43 : 44;
      if ($urandom % 25 == 0) s.ext_type[e] = 0;
      s.ext_len[e] = ($urandom % 8 == 0) ? $urandom % 16 : $urandom % 2;
      s.ext_segments[e] = ($urandom % 5 == 0) ? 1 + $urandom % 3 : 0;
      if (s.ext_type[e] == 44) s.ext_len[e] = 0;
    end
    if ($urandom % 4 == 0) random_options(s);
    if ($urandom % 8 == 0) s.cut = 30 + $urandom % 120;
    if ($urandom % 15 == 0) s.ip_len_delta = int'($urandom % 40) - 20;
    if ($urandom % 10 == 0) s.tail = $urandom % 20;
    s.bad_l4_csum = $urandom % 10 == 0;
    return s;
  endfunction

  // DIRECTED FRAMES
  task automatic directed_frames();
    spec_t s;

    // Plain TCP and UDP over IPv4, minimum and larger sizes
    queue_spec(tcp_spec(0));
    queue_spec(tcp_spec(6));
    queue_spec(tcp_spec(1000));
    s = tcp_spec(100);
    s.proto = 17;
    queue_spec(s);
    s.zero_udp_csum = 1;
    queue_spec(s);
    s.zero_udp_csum = 0;
    s.bad_l4_csum   = 1;
    queue_spec(s);

    // Every known option, then the walker's error cases
    s = tcp_spec(20);
    add_option(s, 2, 4);
    add_option(s, 1, 1);
    add_option(s, 3, 3);
    add_option(s, 4, 2);
    add_option(s, 8, 10);
    queue_spec(s);
    for (int unsigned n = 1; n <= 4; n++) begin
      s = tcp_spec(10);
      add_option(s, 1, 1);
      add_option(s, 1, 1);
      add_option(s, 5, 2 + 8 * n);
      queue_spec(s);
    end
    s = tcp_spec(0);
    for (int i = 0; i < 40; i++) add_option(s, 1, 1);
    queue_spec(s);
    s = tcp_spec(0);
    for (int i = 0; i < 20; i++) add_option(s, 4, 2);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 2, 4);
    add_option(s, 0, 1);
    add_option(s, 3, 3);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 2, 4);
    add_option(s, 77, 6);
    add_option(s, 3, 3);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 2, 4);
    add_option(s, 3, 4);
    add_option(s, 8, 10);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 3, 3);
    add_option(s, 2, 5);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 2, 4);
    add_option(s, 99, 1);
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 3, 3);
    s.opts[s.opt_count++] = 8;
    s.opts[s.opt_count++] = 10;
    s.opts[s.opt_count++] = 1;
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 3, 3);
    s.opts[s.opt_count++] = 1;
    s.opts[s.opt_count++] = 1;
    s.opts[s.opt_count++] = 1;
    s.opts[s.opt_count++] = 1;
    s.opts[s.opt_count++] = 1;
    s.opts[s.opt_count++] = 2;
    queue_spec(s);
    s = tcp_spec(0);
    add_option(s, 3, 3);
    s.opts[2] = 8'd20;
    queue_spec(s);
    s = tcp_spec(0);
    s.data_offset = 4;
    queue_spec(s);

    // VLAN tags, QinQ, a third tag and other ethertypes
    for (int unsigned t = 0; t <= 3; t++) begin
      s = tcp_spec(30);
      s.tags = t;
      s.qinq = t == 2;
      s.vid = 12'h123 + t;
      add_option(s, 8, 10);
      queue_spec(s);
    end
    s = tcp_spec(30);
    s.net = 0;
    s.ether = 16'h0806;
    queue_spec(s);

    // IPv4 options, bad versions and lengths, fragments, other protocols
    for (int unsigned ihl = 6; ihl <= 15; ihl += 3) begin
      s = tcp_spec(40);
      s.ihl = ihl;
      add_option(s, 2, 4);
      queue_spec(s);
    end
    s = tcp_spec(40);
    s.ihl = 15;
    s.tags = 2;
    for (int i = 0; i < 10; i++) add_option(s, 8, 10);
    queue_spec(s);
    s = tcp_spec(40);
    s.version = 5;
    queue_spec(s);
    s = tcp_spec(40);
    s.ihl = 4;
    queue_spec(s);
    s = tcp_spec(40);
    s.bad_ip_csum = 1;
    queue_spec(s);
    s = tcp_spec(40);
    s.ip_len_delta = 8;
    queue_spec(s);
    s = tcp_spec(40);
    s.ip_len_delta = -8;
    queue_spec(s);
    s = tcp_spec(400);
    s.mf = 1;
    queue_spec(s);
    s = tcp_spec(400);
    s.frag_offset = 185;
    queue_spec(s);
    s = tcp_spec(60);
    s.proto = 1;
    queue_spec(s);

    // IPv6 without and with extension headers
    s = tcp_spec(50);
    s.net = 6;
    s.version = 6;
    add_option(s, 2, 4);
    queue_spec(s);
    s.proto = 17;
    queue_spec(s);
    s.proto = 58;
    queue_spec(s);
    s = tcp_spec(50);
    s.net = 6;
    s.version = 6;
    s.ext_count = 3;
    s.ext_type = '{0, 43, 60, 0, 0, 0, 0, 0};
    s.ext_len = '{0, 2, 1, 0, 0, 0, 0, 0};
    queue_spec(s);
    s.proto = 17;
    queue_spec(s);
    s.ext_segments[1] = 2;
    queue_spec(s);
    s.ext_segments[1] = 0;
    s.ext_type[2] = 44;
    s.ext_len[2] = 0;
    queue_spec(s);
    s.ext_type[2] = 0;
    queue_spec(s);
    // Exactly 128 bytes of extension headers, then one block more
    s = tcp_spec(50);
    s.net = 6;
    s.version = 6;
    s.tags = 2;
    s.ext_count = 2;
    s.ext_type = '{60, 60, 0, 0, 0, 0, 0, 0};
    s.ext_len = '{7, 7, 0, 0, 0, 0, 0, 0};
    for (int i = 0; i < 10; i++) add_option(s, 8, 10);
    queue_spec(s);
    s.ext_len[1] = 8;
    queue_spec(s);
    s.ext_count = 16;
    for (int e = 0; e < 8; e++) begin
      s.ext_type[e] = 60;
      s.ext_len[e]  = 0;
    end
    s.ext_count = 8;
    queue_spec(s);

    // A routing header on lane 30, whose segments-left byte opens the next beat, with and
    // without tags, ending in that beat or cut short
    for (int unsigned tags = 0; tags <= 2; tags += 2) begin
      for (int unsigned segments = 0; segments < 2; segments++) begin
        for (int unsigned cut = 0; cut <= 63; cut += 63) begin
          s = tcp_spec(0);
          s.net = 6;
          s.version = 6;
          s.tags = tags;
          s.ext_count = (tags == 0) ? 2 : 1;
          s.ext_type = (tags == 0) ? '{0, 43, 0, 0, 0, 0, 0, 0} : '{43, 0, 0, 0, 0, 0, 0, 0};
          s.ext_len = '{0, 0, 0, 0, 0, 0, 0, 0};
          s.ext_segments = '{0, 0, 0, 0, 0, 0, 0, 0};
          s.ext_segments[s.ext_count-1] = segments;
          s.cut = cut;
          queue_spec(s);
          s.proto = 17;
          queue_spec(s);
        end
      end
    end

    // Errors at the end of the frame: FCS, MAC error, cut inside the headers, runts
    s = tcp_spec(100);
    s.bad_fcs = 1;
    queue_spec(s);
    queue_spec(tcp_spec(100), '0, 1);
    for (int unsigned cut = 10; cut <= 70; cut += 15) begin
      s = tcp_spec(100);
      add_option(s, 8, 10);
      s.cut = cut;
      queue_spec(s);
    end
    s = tcp_spec(0);
    s.net = 0;
    s.ether = 16'h88CC;
    s.cut = 1;
    queue_spec(s);
    s = tcp_spec(0);
    s.tail = 30;
    queue_spec(s);

    // Pool boundaries
    queue_spec(tcp_spec(256 - 14 - 40 - 4));
    queue_spec(tcp_spec(256 - 14 - 40 - 4 + 1));
    queue_spec(tcp_spec(2048 - 14 - 40 - 4));
    queue_spec(tcp_spec(2048 - 14 - 40 - 4 + 1));
    queue_spec(tcp_spec(9018 - 14 - 40 - 4));
    s = tcp_spec(100);
    s.ip_len_delta = 9000;
    queue_spec(s);
  endtask

  // Back-to-back 64 and 65-byte frames with every ready high: in_ready must never drop.
  task automatic line_rate(int unsigned frames);
    int unsigned start;
    int unsigned beats;
    int unsigned drops;
    int unsigned first_id;
    first_id = next_id;
    beats = 0;
    for (int unsigned i = 0; i < frames; i++) begin
      queue_spec(tcp_spec((i % 3 == 1) ? 7 : 6), random_port());
      beats += (frame_data[next_id-1].size() + BeatBytes - 1) / BeatBytes;
    end
    drops = 0;
    @(posedge clk);
    while (drive_id == first_id && drive_offset == 0) @(posedge clk);
    start = cycle;
    while (drive_id < next_id) begin
      @(posedge clk);
      if (drive_id < next_id && !in_ready) drops++;
    end
    if (drops != 0) fail($sformatf("in_ready low for %0d cycles at line rate", drops));
    if (cycle - start + 1 > beats) begin
      fail($sformatf("%0d beats took %0d cycles", beats, cycle - start + 1));
    end
    $display("line rate: %0d frames, %0d beats in %0d cycles", frames, beats, cycle - start + 1);
  endtask

  // Back-to-back extension header frames with every ready high: in_ready must never drop.
  task automatic chain_burst(int unsigned frames);
    int unsigned drops;
    int unsigned first_id;
    first_id = next_id;
    for (int unsigned i = 0; i < frames; i++) queue_spec(chain_spec(), random_port());
    drops = 0;
    @(posedge clk);
    while (drive_id == first_id && drive_offset == 0) @(posedge clk);
    while (drive_id < next_id) begin
      @(posedge clk);
      if (drive_id < next_id && !in_ready) drops++;
    end
    if (drops != 0) fail($sformatf("in_ready low for %0d cycles in the chain burst", drops));
    $display("chain burst: %0d frames, in_ready low %0d cycles", frames, drops);
  endtask

  // MAIN
  initial begin
    string       test;
    int unsigned seed;
    int unsigned frames;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b1;
    hdr_ready = 1'b1;
    verdict_ready = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (Ports > 1) bubble_pct = 50;

    case (test)
      "basic": begin
        directed_frames();
        wait_drained();
      end
      "random": begin
        bubble_pct = (Ports > 1) ? 60 : 20;
        if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
        latency_check = 0;
        for (int unsigned i = 0; i < 1500; i++)
        queue_spec(random_spec(), random_port(), $urandom % 30 == 0);
        wait_drained(400000);
        stall_pct = 0;
        bubble_pct = 0;
        latency_check = 1;
        for (int unsigned i = 0; i < 500; i++)
        queue_spec(random_spec(), random_port(), $urandom % 30 == 0);
        wait_drained(200000);
      end
      "linerate": begin
        bubble_pct = 0;
        line_rate(600);
        wait_drained();
      end
      "reset": begin
        bubble_pct = (Ports > 1) ? 50 : 10;
        stall_pct = 10;
        latency_check = 0;
        for (int unsigned round = 0; round < 12; round++) begin
          for (int unsigned i = 0; i < 20; i++)
          queue_spec(random_spec(), random_port(), $urandom % 30 == 0);
          repeat (20 + $urandom % 200) @(posedge clk);
          reset_dut(1 + $urandom % 4, 1 + $urandom % 3);
        end
        wait_drained(200000);
        // A frame in the first cycle after reset, with every ready high
        stall_pct = 0;
        latency_check = 1;
        reset_dut(3, 1);
        wait_drained();
      end
      "ext_latency": begin
        // Short IPv6 frames with extension headers, then a burst of varied ones
        for (int unsigned i = 0; i < 20; i++) begin
          spec_t s;
          s = tcp_spec($urandom % 40);
          s.net = 6;
          s.version = 6;
          s.ext_count = 1 + $urandom % 2;
          s.ext_type = '{0, 60, 0, 0, 0, 0, 0, 0};
          s.ext_len = '{0, 1, 0, 0, 0, 0, 0, 0};
          queue_spec(s, random_port());
        end
        wait_drained();
        chain_burst(1500);
        wait_drained();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("frames checked %0d: TCP %0d, UDP %0d, IPv4 fragment %0d, IP other %0d, non-IP %0d",
             checked, class_count[CLS_TCP], class_count[CLS_UDP], class_count[CLS_IPV4_FRAG],
             class_count[CLS_IP_OTHER], class_count[CLS_NON_IP]);
    $display("option errors %0d, truncated %0d, failing a check %0d, extension header walks %0d",
             option_errors, truncated_frames, failed_checks, chain_frames);
    $display("worst unloaded latency after the last beat: descriptor %0d, verdict %0d cycles",
             max_hdr_latency, max_verdict_latency);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
