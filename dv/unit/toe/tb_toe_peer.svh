  // PEER ENDPOINT
  // Each connection carries one stream from the peer. Byte k of the stream
  // (sequence IRS + 1 + k) has a fixed value, so a resend carries the same
  // bytes and the ring can be checked at any time.
  import flt_host_pkg::*;

  localparam int unsigned MaxConns = 4096;
  localparam int unsigned PendingSlots = 8;
  localparam int unsigned CreditDelay = 256;       // cycles before the peer trusts a credit

  typedef enum int unsigned {
    F_NONE,
    F_FCS,
    F_IP,
    F_L4,
    F_TRUNC,
    F_MAC
  } fault_e;

  typedef struct {
    bit          used;           // connection of the current test
    bit          active;         // installed in the current generation
    bit          paused;         // error completion seen, resume not yet done
    int unsigned number;
    logic [7:0]  gen;
    int unsigned port;
    host_block_t block;
    host_addr_t       block_addr;
    longint      ring_bytes;
    int unsigned seed;
    longint      total;          // stream length
    longint      next_send;      // next offset the peer sends
    longint      good;           // delivered in frames that pass every check
    longint      written;        // placed with the peer's bytes and answered OKAY
    longint      pend_start[PendingSlots];
    longint      pend_end[PendingSlots];
    longint      credited;       // offset written to RX_CREDIT
    longint      credit_cycle;   // when it was written
    longint      peer_limit;     // credit the peer has seen
    longint      consumed;       // taken from the ring by the host
    longint      completed;      // confirmed offset of the last completion
    longint      acked;          // ACK number of the last ACK
    longint      verified;       // ring bytes compared up to
    longint      fail_offset;    // first byte of a failed placement burst, -1 for none
    longint      error_confirmed;
    int unsigned completions;
    int unsigned error_completions;
    int unsigned acks;
    int unsigned frames;
    int unsigned bad_frames;
    bit [1:0]    digest_done;
  } conn_t;

  typedef struct {
    int unsigned number;
    logic [7:0]  gen;
    longint      start;
    longint      stop;
    bit          good;
  } segment_t;

  conn_t    conns[int unsigned];     // by connection number
  int unsigned inflight[int unsigned];   // frames queued and not yet delivered
  int       conn_by_tuple[string];
  segment_t segments[int unsigned];    // frames in flight, by frame number
  int unsigned used_list[$];

  function automatic byte unsigned stream_byte(int unsigned number, longint offset);
    return payload_byte(conns[number].seed, 32'(offset));
  endfunction

  function automatic logic [31:0] seq_of(int unsigned number, longint offset);
    return conns[number].block.irs + 32'd1 + 32'(offset);
  endfunction

  // Offset of a sequence number, taken as the one nearest to a reference
  function automatic longint offset_of(int unsigned number, logic [31:0] value, longint near);
    logic [31:0] delta;
    delta = value - seq_of(number, near);
    return near + longint'($signed(delta));
  endfunction

  function automatic string tuple_key(int unsigned port, logic [127:0] remote_ip,
                                      logic [127:0] local_ip, logic [15:0] remote_port,
                                      logic [15:0] local_port);
    return $sformatf("%0d/%032h/%032h/%04h/%04h", port, remote_ip, local_ip, remote_port,
                     local_port);
  endfunction

  // SEGMENT BUILDER
  // Builds one TCP segment of the stream from the peer to the engine, with
  // the fault applied. A payload fault changes a payload byte, so a frame
  // that is wrongly accepted leaves a wrong byte in the ring.
  function automatic bytes_t build_segment(int unsigned number, input longint offset,
                                           input int unsigned length, input logic [7:0] flags,
                                           input fault_e fault);
    bytes_t      data;
    bit          ipv6;
    int unsigned l3_start;
    int unsigned l4_start;
    logic [31:0] sum;
    logic [31:0] fcs;
    int unsigned vlans;
    host_block_t block;
    block = conns[number].block;
    ipv6 = block.flags[0];
    vlans = block.flags[4:3];

    // L2
    put_bytes(data, 128'(block.local_mac), 6);
    put_bytes(data, 128'(block.peer_mac), 6);
    if (vlans >= 1) begin
      put16(data, block.outer_tpid);
      put16(data, block.outer_tci);
    end
    if (vlans == 2) begin
      put16(data, block.inner_tpid);
      put16(data, block.inner_tci);
    end
    put16(data, ipv6 ? 16'h86DD : 16'h0800);
    l3_start = data.size();

    // L3
    if (ipv6) begin
      put32(data, {4'h6, block.tos, block.flow_label[19:0]});
      put16(data, 16'(20 + length));
      data.push_back(8'd6);
      data.push_back(block.ttl);
      put_bytes(data, block.remote_ip, 16);
      put_bytes(data, block.local_ip, 16);
    end else begin
      data.push_back(8'h45);
      data.push_back(block.tos);
      put16(data, 16'(40 + length));
      put16(data, 16'(offset));
      put16(data, 16'h4000);
      data.push_back(block.ttl);
      data.push_back(8'd6);
      put16(data, 16'h0);
      put_bytes(data, block.remote_ip[127:96], 4);
      put_bytes(data, block.local_ip[127:96], 4);
      set16(data, l3_start + 10, fold_invert(sum16(data, l3_start, l3_start + 20, 0)));
      if (fault == F_IP) data[l3_start+10] ^= 8'h21;
    end
    l4_start = data.size();

    // TCP
    put16(data, block.remote_port);
    put16(data, block.local_port);
    put32(data, seq_of(number, offset));
    put32(data, block.snd_una);
    data.push_back(8'h50);
    data.push_back(flags);
    put16(data, 16'(block.peer_window >> block.snd_wscale));
    put16(data, 16'h0);
    put16(data, 16'h0);
    for (int unsigned i = 0; i < length; i++) data.push_back(stream_byte(number, offset + i));

    sum = 0;
    if (ipv6) begin
      for (int i = 7; i >= 0; i--) sum = add_word(sum, block.remote_ip[16*i+:16]);
      for (int i = 7; i >= 0; i--) sum = add_word(sum, block.local_ip[16*i+:16]);
    end else begin
      sum = add_word(sum, block.remote_ip[127:112]);
      sum = add_word(sum, block.remote_ip[111:96]);
      sum = add_word(sum, block.local_ip[127:112]);
      sum = add_word(sum, block.local_ip[111:96]);
    end
    sum = add_word(sum, 16'd6);
    sum = add_word(sum, 16'(20 + length));
    set16(data, l4_start + 16, fold_invert(sum16(data, l4_start, data.size(), sum)));

    // faults before the FCS
    if (fault == F_L4) begin
      if (length != 0) data[l4_start+20+length/2] ^= 8'h5A;
      else data[l4_start+16] ^= 8'h5A;
    end
    if (fault == F_TRUNC) data = data[0:l4_start+20+length/2-1];
    while (data.size() < MinFrameNoFcs) data.push_back(8'h00);

    fcs = crc32(data, data.size());
    for (int k = 0; k < 4; k++) data.push_back(fcs[8*k+:8]);
    if (fault == F_FCS) data[(length != 0) ? l4_start + 20 + length / 3 : l4_start + 4] ^= 8'h81;
    return data;
  endfunction

  function automatic int unsigned segment_overhead(int unsigned number);
    return 14 + 4 * conns[number].block.flags[4:3] + (conns[number].block.flags[0] ? 40 : 20) + 20 + 4;
  endfunction

  // Counter increments of one segment
  function automatic effect_t segment_effect(fault_e fault);
    effect_t effect;
    effect = '0;
    effect[CTR_RX_FRAMES] = 1'b1;
    case (fault)
      F_FCS:   effect[CTR_RX_BAD_FCS] = 1'b1;
      F_IP:    effect[CTR_RX_BAD_IP_CSUM] = 1'b1;
      F_L4:    effect[CTR_RX_BAD_L4_CSUM] = 1'b1;
      F_TRUNC: effect[CTR_RX_BAD_LENGTH] = 1'b1;
      F_MAC:   effect[CTR_RX_MAC_ERROR] = 1'b1;
      default: ;
    endcase
    return effect;
  endfunction

  // Queues one segment of a connection on its port.
  function automatic void send_segment(int unsigned number, longint offset, int unsigned length,
                              logic [7:0] flags, fault_e fault = F_NONE);
    bytes_t frame;
    int unsigned id;
    id = next_id++;
    frame = build_segment(number, offset, length, flags, fault);
    segments[id] = '{number, conns[number].gen, offset, offset + length, fault == F_NONE};
    frame_effect[id] = segment_effect(fault);
    conns[number].frames++;
    if (fault != F_NONE) conns[number].bad_frames++;
    inflight[number]++;
    port_queue[conns[number].port].push_back(frame);
    port_error_queue[conns[number].port].push_back(fault == F_MAC);
    port_id_queue[conns[number].port].push_back(id);
  endfunction

  // Called when the last word of a frame has been taken by the engine.
  function automatic void segment_delivered(int unsigned id);
    segment_t s;
    if (!segments.exists(id)) return;
    s = segments[id];
    segments.delete(id);
    if (inflight[s.number] != 0) inflight[s.number]--;
    if (!s.good || s.gen != conns[s.number].gen) return;
    if (s.start <= conns[s.number].good && s.stop > conns[s.number].good)
      conns[s.number].good = s.stop;
  endfunction

  // CONNECTION SETUP
  // Fills the block of a connection with a fresh tuple and stream. The ring
  // base is the connection's own slot of the ring area.
  function automatic void plan_connection(int unsigned number, int unsigned port, int unsigned ring_log2,
                                 longint total, bit ipv6 = 1'b0, int unsigned vlans = 0);
    conn_t c;
    bit listed;
    c = conns[number];
    listed = c.used;
    c.used = 1'b1;
    c.active = 1'b0;
    c.paused = 1'b0;
    c.number = number;
    c.port = port;
    c.seed = $urandom;
    c.ring_bytes = longint'(1) << ring_log2;
    c.total = total;
    c.block_addr = 64'h0000_0004_0000_0000 + host_addr_t'(number) * HostBlockBytes;
    c.block.remote_ip = ipv6 ? {32'h2001_0DB8, 32'h0, 32'h1, 32'(number + 1)} :
                               {8'd10, 8'(number >> 8), 8'(number), 8'd2, 96'h0};
    c.block.local_ip = ipv6 ? {32'h2001_0DB8, 32'h0, 32'h2, 32'h1} : {8'd10, 8'd255, 8'd0, 8'd1, 96'h0};
    c.block.remote_port = 16'(20000 + number);
    c.block.local_port = 16'(4420 + ($urandom_range(1) ? 0 : 1));
    c.block.mac_port = 8'(port);
    c.block.flags = {3'b0, 2'(vlans), 1'b0, 1'b0, ipv6};
    c.block.outer_tci = 16'(100 + number % 3000);
    c.block.peer_mac = 48'h02_00_00_AA_00_00 | 48'(number);
    c.block.local_mac = 48'h02_00_00_BB_00_01;
    c.block.outer_tpid = (vlans == 2) ? 16'h88A8 : 16'h8100;
    c.block.inner_tpid = 16'h8100;
    c.block.inner_tci = 16'(200 + number % 1000);
    c.block.ttl = 8'd64;
    c.block.tos = 8'h00;
    c.block.flow_label = 32'h0;
    c.block.irs = $urandom;
    if (number % 7 == 3) c.block.irs = 32'hFFFF_FFFF - 32'($urandom_range(20000));  // wraps
    c.block.iss = $urandom;
    c.block.rcv_nxt = c.block.irs + 1;
    c.block.snd_una = c.block.iss + 1;
    c.block.snd_nxt = c.block.iss + 1;
    c.block.peer_window = 32'd65535;
    c.block.snd_wscale = 8'd0;
    c.block.rcv_wscale = 8'd7;
    c.block.mss = 16'd1460;
    c.block.ts_recent = 32'h0;
    c.block.ts_offset = 32'h0;
    c.block.cwnd = 32'd14600;
    c.block.ssthresh = 32'hFFFF_FFFF;
    c.block.rx_ring_base = 64'h0000_0010_0000_0000 + (host_addr_t'(number) << 20);
    c.block.rx_ring_log2 = 8'(ring_log2);
    c.block.tx_ring_base = 64'h0000_0020_0000_0000 + (host_addr_t'(number) << 12);
    c.block.tx_ring_log2 = 8'd12;
    c.block.send_tail = c.block.iss + 1;
    c.block.rx_credit = c.block.irs + 1;
    c.block.digest_start[0] = 32'h0;
    c.block.digest_end[0] = 32'h0;
    c.block.digest_start[1] = 32'h0;
    c.block.digest_end[1] = 32'h0;
    c.block.digest_flags = 8'h0;
    c.block.state_flags = 32'h0;
    c.block.confirmed_seq = 32'h0;
    c.next_send = 0;
    conns[number] = c;
    restart_stream(number);
    if (!listed) used_list.push_back(number);
  endfunction

  // Pointers of a stream that starts from its block
  function automatic void restart_stream(int unsigned number);
    conns[number].next_send = 0;
    conns[number].good = 0;
    conns[number].written = 0;
    for (int i = 0; i < PendingSlots; i++) begin
      conns[number].pend_start[i] = -1;
      conns[number].pend_end[i] = -1;
    end
    conns[number].credited = 0;
    conns[number].credit_cycle = 0;
    conns[number].peer_limit = 0;
    conns[number].consumed = 0;
    conns[number].completed = 0;
    conns[number].acked = 0;
    conns[number].verified = 0;
    conns[number].fail_offset = -1;
    conns[number].error_confirmed = -1;
    conns[number].completions = 0;
    conns[number].error_completions = 0;
    conns[number].acks = 0;
    conns[number].frames = 0;
    conns[number].bad_frames = 0;
    conns[number].digest_done = 2'b00;
  endfunction

  // Digest ranges are stream offsets, start included and end excluded.
  function automatic void set_digest(int unsigned number, int unsigned index, longint start, longint stop);
    conns[number].block.digest_start[index] = seq_of(number, start);
    conns[number].block.digest_end[index] = seq_of(number, stop);
    conns[number].block.digest_flags[index] = 1'b1;
  endfunction

  function automatic logic [31:0] stream_crc32c(int unsigned number, longint start, longint stop);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (longint i = start; i < stop; i++) begin
      crc ^= {24'h0, stream_byte(number, i)};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'h82F6_3B78 : crc >> 1;
    end
    return ~crc;
  endfunction
