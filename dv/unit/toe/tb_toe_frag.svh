  // FRAGMENT TESTS
  // Datagrams are built here as L4 bytes and cut into IPv4 fragments. A
  // finished datagram reaches the pass-through ring as its fragment frames,
  // in offset order, each with class IPv4 fragment, the IP status good and
  // the L4 status of the whole datagram.
  localparam logic [31:0] FragLocalIp = 32'h0AFE_0001;
  localparam logic [47:0] FragLocalMac = 48'h02_00_00_BB_00_01;
  localparam int unsigned FragWait = 60_000;

  typedef struct {
    int unsigned number;     // group of its records
    int unsigned port;
    logic [31:0] src;
    logic [31:0] dst;
    logic [15:0] ip_id;
    logic [7:0]  proto;
    bit          l4_good;
    bytes_t      l4;
  } frag_dgram_t;

  int unsigned frag_next = 0;
  int unsigned frag_sent = 0;      // fragment frames sent in the current test

  function automatic logic [15:0] frag_l4_sum(input frag_dgram_t d);
    logic [31:0] sum;
    sum = 0;
    sum = add_word(sum, d.src[31:16]);
    sum = add_word(sum, d.src[15:0]);
    sum = add_word(sum, d.dst[31:16]);
    sum = add_word(sum, d.dst[15:0]);
    sum = add_word(sum, {8'h0, d.proto});
    sum = add_word(sum, 16'(d.l4.size()));
    return fold_invert(sum16(d.l4, 0, d.l4.size(), sum));
  endfunction

  // A UDP datagram of the given L4 length with its checksum, spoiled when asked.
  function automatic frag_dgram_t frag_udp(int unsigned bytes, int unsigned port, bit good = 1'b1);
    frag_dgram_t d;
    int unsigned number;
    logic [15:0] csum;
    number = frag_next++;
    d.number = number;
    d.port = port % Ports;
    d.src = 32'h0A40_0000 | 32'(number % 200 + 2);
    d.dst = FragLocalIp;
    d.ip_id = 16'h3000 + 16'(number);
    d.proto = 8'd17;
    d.l4_good = good;
    d.l4.delete();
    put16(d.l4, 16'(5000 + number));
    put16(d.l4, 16'd4791);
    put16(d.l4, 16'(bytes));
    put16(d.l4, 16'h0);
    for (int unsigned i = 8; i < bytes; i++) d.l4.push_back(payload_byte(number * 7 + 1, i));
    csum = frag_l4_sum(d);
    set16(d.l4, 6, (csum == 16'h0) ? 16'hFFFF : csum);
    if (!good) d.l4[bytes/2] ^= 8'h24;
    return d;
  endfunction

  // One fragment frame of bytes [start, stop) of the datagram, FCS included
  function automatic bytes_t frag_piece(input frag_dgram_t d, input int unsigned start,
                                        input int unsigned stop, input bit more);
    bytes_t data;
    logic [31:0] fcs;
    put_bytes(data, 128'(FragLocalMac), 6);
    put_bytes(data, 128'(48'h02_00_00_CC_00_00 | 48'(d.number)), 6);
    put16(data, 16'h0800);
    data.push_back(8'h45);
    data.push_back(8'h00);
    put16(data, 16'(20 + stop - start));
    put16(data, d.ip_id);
    put16(data, {2'b00, more, 13'(start / 8)});
    data.push_back(8'd64);
    data.push_back(d.proto);
    put16(data, 16'h0);
    put32(data, d.src);
    put32(data, d.dst);
    set16(data, 24, fold_invert(sum16(data, 14, 34, 0)));
    for (int unsigned i = start; i < stop; i++) data.push_back(d.l4[i]);
    while (data.size() < MinFrameNoFcs) data.push_back(8'h00);
    fcs = crc32(data, data.size());
    for (int k = 0; k < 4; k++) data.push_back(fcs[8*k+:8]);
    return data;
  endfunction

  // Sends one fragment; when it is part of a datagram that will finish, its
  // record is expected at position order of the datagram.
  task automatic frag_send(input frag_dgram_t d, input int unsigned start, input int unsigned stop,
                           input bit more, input int order = -1);
    bytes_t frame;
    effect_t effect;
    frame = frag_piece(d, start, stop, more);
    effect = '0;
    effect[CTR_RX_FRAMES] = 1'b1;
    while (port_queue[d.port].size() + port_pending[d.port] >= 8) @(negedge clk);
    void'(pass_queue(d.port, frame, 1'b0, effect));
    frag_sent++;
    // The record of a reassembled fragment ends with its IP datagram, so a
    // padded frame is compared without its padding.
    if (order >= 0) begin
      bytes_t recorded;
      recorded = frame[0:34+stop-start-1];
      repeat (4) recorded.push_back(8'h00);
      pass_expect($sformatf("datagram %0d bytes %0d-%0d", d.number, start, stop), d.port, recorded,
                  8'(CLS_IPV4_FRAG), {1'b1, d.l4_good, 1'b1}, 3'b111, int'(d.number), order);
    end
  endtask

  // Sends a datagram cut at the given offsets, in the given order of pieces.
  // Pieces sent twice are duplicates, and each piece is expected once.
  task automatic frag_datagram(input frag_dgram_t d, input int unsigned cuts[$], input int unsigned order[$],
                               input string label);
    bit expected_once[int unsigned];
    foreach (order[k]) begin
      int unsigned piece;
      int unsigned start;
      int unsigned stop;
      piece = order[k];
      start = (piece == 0) ? 0 : cuts[piece-1];
      stop = (piece == cuts.size()) ? d.l4.size() : cuts[piece];
      frag_send(d, start, stop, piece != cuts.size(), expected_once.exists(piece) ? -1 : int'(piece));
      expected_once[piece] = 1'b1;
    end
    pass_wait_records(label, FragWait);
  endtask

  // The specification does not say whether a reassembled datagram counts in
  // LOOKUP_MISS or RX_BAD_L4_CSUM, so neither is compared.
  task automatic frag_start();
    pass_start();
    frag_sent = 0;
    dont_care[CTR_LOOKUP_MISS] = 1'b1;
    dont_care[CTR_RX_BAD_L4_CSUM] = 1'b1;
    ownership_start();
  endtask

  task automatic frag_quiet(string label, int unsigned cycles);
    int unsigned earlier;
    earlier = pass_matched + pass_unmatched;
    repeat (cycles) @(negedge clk);
    if (pass_matched + pass_unmatched != earlier)
      error($sformatf("%s: %0d pass-through records where none were due", label,
                      pass_matched + pass_unmatched - earlier));
  endtask

  task automatic frag_counter(string label, counter_e counter, input counters_t base, input int unsigned value);
    counters_t seen;
    read_counters(seen);
    if (seen[counter] - base[counter] != value)
      error($sformatf("%s: %s %0d, expected %0d", label, counter_name(counter), seen[counter] - base[counter],
                      value));
  endtask

  // TEST: IN ORDER, LAST FIRST, RANDOM ORDER AND DUPLICATES
  task automatic test_frag_order();
    counters_t base;
    frag_dgram_t d;
    frag_start();
    read_counters(base);

    d = frag_udp(4000, 0);
    frag_datagram(d, '{1000, 2000, 3000}, '{0, 1, 2, 3}, "in order");
    d = frag_udp(4000, 1);
    frag_datagram(d, '{800, 1600, 2400, 3200}, '{4, 3, 2, 1, 0}, "last first");
    d = frag_udp(3072, 2);
    frag_datagram(d, '{512, 1024, 1536, 2048, 2560}, '{2, 0, 5, 3, 1, 4}, "random order");
    d = frag_udp(2000, 3);
    frag_datagram(d, '{496, 1000, 1504}, '{0, 1, 1, 2, 0, 3}, "duplicates in order");
    d = frag_udp(2000, 0);
    frag_datagram(d, '{496, 1000, 1504}, '{3, 3, 2, 1, 2, 0}, "duplicates last first");
    d = frag_udp(2400, 1);
    frag_datagram(d, '{800, 1600}, '{1, 1, 0, 2}, "duplicate on the hole list");
    d = frag_udp(1800, 2, 1'b0);
    frag_datagram(d, '{600, 1200}, '{0, 1, 2}, "bad UDP checksum");
    d = frag_udp(1800, 3);
    d.proto = 8'd6;
    d.l4_good = 1'b0;
    frag_datagram(d, '{600, 1200}, '{2, 1, 0}, "TCP of no connection");
    d = frag_udp(200, 0);
    d.proto = 8'd1;
    frag_datagram(d, '{104}, '{0, 1}, "ICMP");

    frag_counter("order", CTR_FRAG_DROP, base, 0);
    frag_counter("order", CTR_FRAG_TIMEOUT, base, 0);
    check_rx_counters("order", base);
    ownership_check("order");
  endtask

  // TEST: OVERLAP AFTER LAST FIRST, A NINTH HOLE, EIGHT HOLES, MALFORMED
  task automatic test_frag_drop();
    counters_t base;
    frag_dgram_t d;
    int unsigned drops;
    frag_start();
    read_counters(base);
    drops = 0;

    // last fragment first, then a middle fragment that overlaps it
    d = frag_udp(3000, 0);
    frag_send(d, 2000, 3000, 1'b0);
    frag_send(d, 1200, 2400, 1'b1);
    drops++;
    frag_quiet("overlap", 3000);
    frag_counter("overlap", CTR_FRAG_DROP, base, drops);

    // seven pieces leave eight holes, an eighth piece would make nine
    d = frag_udp(1024, 1);
    for (int j = 0; j < 8; j++) frag_send(d, 32 + 64 * j, 64 + 64 * j, 1'b1);
    drops++;
    frag_quiet("ninth hole", 3000);
    frag_counter("ninth hole", CTR_FRAG_DROP, base, drops);

    // eight holes with the total known, then every hole filled
    d = frag_udp(512, 2);
    for (int j = 0; j < 8; j++) frag_send(d, 32 + 64 * j, 64 + 64 * j, j != 7, 2 * j + 1);
    frag_quiet("eight holes", 2000);
    for (int j = 7; j >= 0; j--) frag_send(d, 64 * j, 64 * j + 32, 1'b1, 2 * j);
    pass_wait_records("eight holes filled", FragWait);

    // MF set with a length that is not a multiple of eight
    d = frag_udp(1000, 3);
    frag_send(d, 0, 300, 1'b1);
    drops++;
    frag_quiet("malformed", 2000);

    frag_counter("drop", CTR_FRAG_DROP, base, drops);
    frag_counter("drop", CTR_FRAG_TIMEOUT, base, 0);
    expected[CTR_FRAG_DROP] = drops;
    check_rx_counters("drop", base);
    ownership_check("drop");
  endtask

  // TEST: REASSEMBLY TIMEOUT
  localparam int unsigned FragTimeoutTicks = 40;

  task automatic test_frag_timeout();
    counters_t base;
    frag_dgram_t first;
    frag_dgram_t second;
    longint unsigned start;
    frag_start();
    read_counters(base);
    reg_write(RegFragTimeout, FragTimeoutTicks);

    first = frag_udp(1500, 0);
    second = frag_udp(1500, Ports - 1);
    frag_send(first, 0, 504, 1'b1);
    frag_send(second, 1000, 1500, 1'b0);
    start = cycle;
    frag_send(first, 504, 1000, 1'b1);
    while (cycle - start < (FragTimeoutTicks - 2) * 533) @(negedge clk);
    frag_counter("before the timeout", CTR_FRAG_TIMEOUT, base, 0);
    while (cycle - start < (FragTimeoutTicks + 1) * 533 + 76) @(negedge clk);
    frag_counter("after the timeout", CTR_FRAG_TIMEOUT, base, 2);

    // a late fragment starts a new datagram, and a timeout of zero frees it
    frag_send(first, 1000, 1500, 1'b0);
    frag_quiet("late fragment", 4000);
    frag_counter("late fragment", CTR_FRAG_TIMEOUT, base, 2);
    reg_write(RegFragTimeout, 0);
    repeat (500) @(negedge clk);
    frag_counter("timeout zero", CTR_FRAG_TIMEOUT, base, 3);
    expected[CTR_FRAG_TIMEOUT] = 3;
    frag_counter("timeout", CTR_FRAG_DROP, base, 0);
    check_rx_counters("timeout", base);
    ownership_check("timeout");
  endtask

  // TEST: EVERY CONTEXT BUSY
  task automatic test_frag_busy();
    localparam int unsigned Contexts = 64;
    counters_t base;
    frag_dgram_t late;
    frag_dgram_t first;
    frag_start();
    read_counters(base);
    for (int k = 0; k < Contexts; k++) begin
      frag_dgram_t d;
      d = frag_udp(200, k);
      if (k == 0) first = d;
      frag_send(d, 0, 104, 1'b1, (k == 0) ? 0 : -1);
    end
    repeat (2000) @(negedge clk);

    late = frag_udp(200, 0);
    frag_send(late, 0, 104, 1'b1);
    frag_send(late, 104, 200, 1'b0);
    frag_quiet("no context", 2000);
    frag_counter("no context", CTR_FRAG_DROP, base, 2);

    // one datagram finishes, and the late one fits once it is sent again
    frag_send(first, 104, 200, 1'b0, 1);
    pass_wait_records("first finished", FragWait);
    frag_send(late, 0, 104, 1'b1, 0);
    frag_send(late, 104, 200, 1'b0, 1);
    pass_wait_records("late datagram", FragWait);

    // the rest expire at once with a timeout of zero
    reg_write(RegFragTimeout, 0);
    repeat (1000) @(negedge clk);
    frag_counter("flush", CTR_FRAG_TIMEOUT, base, Contexts - 1);
    expected[CTR_FRAG_DROP] = 2;
    expected[CTR_FRAG_TIMEOUT] = Contexts - 1;
    check_rx_counters("busy", base);
    ownership_check("busy");
  endtask

  // TEST: A FRAGMENTED SEGMENT OF AN OFFLOADED CONNECTION
  // The segment is built by the peer as one frame and then cut, so its bytes
  // are the stream's. A copy with one payload byte changed must not be placed.
  task automatic frag_segment(int unsigned number, longint offset, int unsigned length, bit spoil,
                              logic [15:0] ip_id, int unsigned piece = 1000);
    bytes_t whole;
    frag_dgram_t d;
    int unsigned l4;
    whole = build_segment(number, offset, length, 8'h18, F_NONE);
    l4 = 34;
    d.number = frag_next++;
    d.port = conns[number].port;
    d.src = conns[number].block.remote_ip[127:96];
    d.dst = conns[number].block.local_ip[127:96];
    d.ip_id = ip_id;
    d.proto = 8'd6;
    d.l4_good = !spoil;
    d.l4.delete();
    for (int unsigned i = l4; i < l4 + 20 + length; i++) d.l4.push_back(whole[i]);
    if (spoil) d.l4[20+length/2] ^= 8'h5A;
    for (int unsigned start = 0; start < d.l4.size(); start += piece) begin
      int unsigned stop;
      stop = (start + piece < d.l4.size()) ? start + piece : d.l4.size();
      frag_send(d, start, stop, stop != d.l4.size());
    end
  endtask

  task automatic test_frag_tcp();
    int unsigned numbers[$];
    counters_t base;
    frag_start();
    read_counters(base);
    plan_connection(80, 0, 16, 10_000);
    install(80);
    numbers.push_back(80);
    run_streams(numbers, P_MSS);
    wait_streams(numbers, 200_000);

    frag_segment(80, 10_000, 2000, 1'b1, 16'h7001);
    repeat (3000) @(negedge clk);
    if (conns[80].completed != 10_000)
      error($sformatf("frag_tcp: a datagram with a bad TCP checksum was confirmed to %0d", conns[80].completed));
    frag_segment(80, 10_000, 3000, 1'b0, 16'h7002);
    conns[80].good = 13_000;
    conns[80].next_send = 13_000;
    conns[80].total = 13_000;
    wait_streams(numbers, 100_000);
    check_streams(numbers, "fragmented segment");
    check_rx_counters("frag_tcp", base);
    ownership_check("frag_tcp");
  endtask

  // TEST: COUNTERS OF A REASSEMBLED IN-ORDER SEGMENT
  // A 2,000-byte segment with PSH sent as two IPv4 fragments is taken by the
  // connection as one segment, so counter 0 grows by one and counter 1 by
  // its 2,000 payload bytes.
  task automatic test_frag_tcp_count();
    int unsigned numbers[$];
    counters_t base;
    logic [31:0] received;
    logic [31:0] payload;
    logic [31:0] dropped;
    frag_start();
    read_counters(base);
    plan_connection(81, Ports - 1, 16, 2000);
    install(81);
    numbers.push_back(81);
    frag_segment(81, 0, 2000, 1'b0, 16'h7101, 1016);
    conns[81].good = 2000;
    conns[81].next_send = 2000;
    wait_streams(numbers, 100_000);
    check_streams(numbers, "frag_tcp_count");
    conn_counter(81, 0, received);
    conn_counter(81, 1, payload);
    conn_counter(81, 2, dropped);
    $display("[%0d] frag_tcp_count: per-connection counters 0, 1 and 2 read %0d, %0d and %0d", cycle, received,
             payload, dropped);
    if (received != 1 || payload != 2000 || dropped != 0)
      error($sformatf("frag_tcp_count: counters 0, 1 and 2 read %0d, %0d and %0d, expected 1, 2000 and 0",
                      received, payload, dropped));
    check_rx_counters("frag_tcp_count", base);
    ownership_check("frag_tcp_count");
  endtask

  // FRAMES THAT FAIL A CHECK
  // The fragment frame with its FCS made good again after a change
  function automatic bytes_t frag_refcs(input bytes_t frame);
    bytes_t data;
    logic [31:0] fcs;
    data = frame[0:frame.size()-5];
    fcs = crc32(data, data.size());
    for (int k = 0; k < 4; k++) data.push_back(fcs[8*k+:8]);
    return data;
  endfunction

  function automatic bytes_t frag_bad_header(input bytes_t frame);
    frame[24] ^= 8'h5A;
    return frag_refcs(frame);
  endfunction

  // IP total length past the end of the frame, header checksum made good
  function automatic bytes_t frag_long_ip(input bytes_t frame);
    logic [15:0] total;
    total = {frame[16], frame[17]} + 16'd16;
    frame[16] = total[15:8];
    frame[17] = total[7:0];
    frame[24] = 8'h00;
    frame[25] = 8'h00;
    set16(frame, 24, fold_invert(sum16(frame, 14, 34, 0)));
    return frag_refcs(frame);
  endfunction

  // Sends a frame that the parser model sees fail a check. Counters and the
  // pass-through record, if any, follow the model's verdict. The L4 bit of a
  // lone fragment is not compared, because no document says whether a sum
  // that cannot be checked reads as good.
  task automatic frag_send_failing(string name, int unsigned port, input bytes_t frame);
    flt_ref_pkg::byte_q_t data;
    hdr_desc_t desc;
    verdict_t verdict;
    flt_ref_pkg::parse_care_t care;
    effect_t effect;
    bit dropped;
    data = pass_to_model(frame);
    flt_ref_pkg::parse_frame(data, port_t'(port), 1'b0, desc, verdict, care);
    effect = '0;
    effect[CTR_RX_FRAMES] = 1'b1;
    dropped = 1'b1;
    if (!verdict.fcs_ok) effect[CTR_RX_BAD_FCS] = 1'b1;
    else if (verdict.truncated || !verdict.len_ok) effect[CTR_RX_BAD_LENGTH] = 1'b1;
    else if (!verdict.ip_csum_ok) begin
      effect[CTR_RX_BAD_IP_CSUM] = 1'b1;
      dropped = 1'b0;
    end else error($sformatf("%s: the testbench built a frame that passes every check", name));
    while (port_queue[port].size() + port_pending[port] >= 8) @(negedge clk);
    void'(pass_queue(port, frame, 1'b0, effect));
    frag_sent++;
    if (!dropped)
      pass_expect(name, port, frame, 8'(desc.cls), {verdict.len_ok, verdict.l4_csum_ok, verdict.ip_csum_ok},
                  care.csum ? 3'b101 : 3'b100);
  endtask

  // TEST: FRAGMENTS THAT FAIL THE IP HEADER CHECK
  // A fragment with a bad IP header checksum is passed through on its own
  // and never joins a datagram. Fragments with a bad FCS or an IP length past
  // the frame are dropped. None of them may hold a context, which the final
  // timeout of zero shows: only the datagram that lost a piece expires.
  task automatic test_frag_header();
    counters_t base;
    frag_dgram_t d;
    frag_start();
    read_counters(base);

    // a spoiled copy of a middle fragment between good ones
    d = frag_udp(3000, 0);
    frag_send(d, 0, 1000, 1'b1, 0);
    frag_send_failing("middle, bad header", d.port, frag_bad_header(frag_piece(d, 1000, 2000, 1'b1)));
    frag_send(d, 1000, 2000, 1'b1, 1);
    frag_send(d, 2000, 3000, 1'b0, 2);
    pass_wait_records("in order around a bad header", FragWait);

    // every fragment of a datagram spoiled, then cut short or with a bad FCS
    d = frag_udp(2400, 1);
    frag_send_failing("first, bad header", d.port, frag_bad_header(frag_piece(d, 0, 800, 1'b1)));
    frag_send_failing("middle, bad header", d.port, frag_bad_header(frag_piece(d, 800, 1600, 1'b1)));
    frag_send_failing("last, bad header", d.port, frag_bad_header(frag_piece(d, 1600, 2400, 1'b0)));
    begin
      bytes_t frame;
      frame = frag_piece(d, 0, 800, 1'b1);
      frame[frame.size()-1] ^= 8'h01;
      frag_send_failing("first, bad FCS", d.port, frame);
    end
    frag_send_failing("last, IP length past the frame", d.port, frag_long_ip(frag_piece(d, 1600, 2400, 1'b0)));
    pass_wait_records("spoiled datagram", FragWait);

    // last fragment first, a spoiled first fragment, then the good ones
    d = frag_udp(2400, 2);
    frag_send(d, 1600, 2400, 1'b0, 2);
    frag_send_failing("first after the last, bad header", d.port,
                      frag_bad_header(frag_piece(d, 0, 800, 1'b1)));
    frag_send(d, 800, 1600, 1'b1, 1);
    frag_send(d, 0, 800, 1'b1, 0);
    pass_wait_records("last first around a bad header", FragWait);

    // random order with spoiled duplicates of two pieces
    d = frag_udp(3072, 3);
    frag_send(d, 1536, 2048, 1'b1, 3);
    frag_send_failing("random, bad header", d.port, frag_bad_header(frag_piece(d, 512, 1024, 1'b1)));
    frag_send(d, 0, 512, 1'b1, 0);
    frag_send(d, 2560, 3072, 1'b0, 5);
    frag_send_failing("random, IP length past the frame", d.port,
                      frag_long_ip(frag_piece(d, 1024, 1536, 1'b1)));
    frag_send(d, 512, 1024, 1'b1, 1);
    frag_send(d, 2048, 2560, 1'b1, 4);
    frag_send(d, 1024, 1536, 1'b1, 2);
    pass_wait_records("random order around spoiled fragments", FragWait);

    // a datagram whose middle fragment came only with a bad header stays open
    d = frag_udp(2400, Ports - 1);
    frag_send(d, 0, 800, 1'b1);
    frag_send_failing("lost middle, bad header", d.port, frag_bad_header(frag_piece(d, 800, 1600, 1'b1)));
    frag_send(d, 1600, 2400, 1'b0);
    pass_wait_records("datagram without its middle", FragWait);
    frag_quiet("datagram without its middle", 3000);

    // only that one is left open
    reg_write(RegFragTimeout, 0);
    repeat (500) @(negedge clk);
    frag_counter("header", CTR_FRAG_TIMEOUT, base, 1);
    frag_counter("header", CTR_FRAG_DROP, base, 0);
    expected[CTR_FRAG_TIMEOUT] = 1;
    check_rx_counters("header", base);
    ownership_check("header");
  endtask

  // TEST: REASSEMBLY RATE
  // Datagrams of 2 to 8 fragments of 8 to 24 payload bytes, so every frame
  // is 64 bytes on the wire, sent in order, last first and in random order
  // and spread over the ports. The first phase offers them at line rate,
  // where every record must follow within FragRateLag cycles of the last
  // frame. The second offers a burst at full port speed that the input FIFOs
  // hold whole, and the spacing of its records is the rate the reassembly
  // and the pass-through ring reach at the top level.
  localparam int unsigned FragRateLag = 2000;
  localparam real         FragRateTarget = 3.58;  // cycles per 64-byte frame at 100 Gb/s

  task automatic frag_rate_phase(string label, real gbps, int unsigned datagrams, output real spacing);
    longint unsigned first_record;
    longint unsigned last_record;
    longint unsigned start;
    longint unsigned first_beat;
    longint unsigned last_sent;
    int unsigned matched;
    int unsigned fragments;
    set_rate(gbps);
    for (int p = 0; p < Ports; p++) port_clear[p] = 1'b1;
    @(negedge clk);
    pass_expected.delete();
    pass_group_last.delete();
    matched = pass_matched;
    first_record = 0;
    fragments = 0;
    start = cycle;
    fork
      begin
        for (int unsigned k = 0; k < datagrams; k++) begin
          frag_dgram_t d;
          int unsigned cuts[$];
          int unsigned order[$];
          int unsigned pieces;
          int unsigned bytes;
          pieces = 2 + k % 7;
          bytes = 0;
          for (int unsigned j = 0; j + 1 < pieces; j++) begin
            bytes += 8 * $urandom_range(1, 3);
            cuts.push_back(bytes);
          end
          bytes += $urandom_range(8, 24);
          d = frag_udp(bytes, k);
          for (int unsigned j = 0; j < pieces; j++) order.push_back(j);
          if (k % 3 == 1) order.reverse();
          if (k % 3 == 2) order.shuffle();
          foreach (order[j]) begin
            int unsigned piece;
            piece = order[j];
            frag_send(d, (piece == 0) ? 0 : cuts[piece-1], (piece == pieces - 1) ? bytes : cuts[piece],
                      piece != pieces - 1, int'(piece));
          end
          fragments += pieces;
        end
      end
      begin
        while (pass_matched == matched && cycle - start < 200_000) @(negedge clk);
        first_record = cycle;
      end
    join
    while (pass_outstanding() != 0 && cycle - start < 400_000) @(negedge clk);
    last_record = pass_last_cycle;
    first_beat = 0;
    last_sent = 0;
    for (int p = 0; p < Ports; p++) begin
      if (port_frames[p] == 0) continue;
      if (first_beat == 0 || port_first[p] < first_beat) first_beat = port_first[p];
      if (port_last[p] > last_sent) last_sent = port_last[p];
    end
    pass_wait_records(label, 1000);
    spacing = real'(last_record - first_record) / real'(fragments - 1);
    $display("[%0d] FIGURE frag_rate %s: %0d fragments, %0d recorded, %.2f cycles per fragment from the first beat to the last record, records every %.2f cycles, the last %0d cycles after the last frame",
             cycle, label, fragments, pass_matched - matched, real'(last_record - first_beat) / real'(fragments),
             spacing, longint'(last_record) - longint'(last_sent));
    if (gbps > 0.0 && last_record > last_sent + FragRateLag)
      error($sformatf("%s: the last record came %0d cycles after the last frame, allowed %0d", label,
                      last_record - last_sent, FragRateLag));
  endtask

  task automatic test_frag_rate();
    counters_t base;
    real line_spacing;
    real burst_spacing;
    frag_start();
    read_counters(base);
    frag_rate_phase("line rate", PortGbps, 210, line_spacing);
    frag_rate_phase("burst", 0.0, 40, burst_spacing);
    set_rate(PortGbps);

    // datagrams that lost a piece hold their buffers until they expire
    reg_write(RegFragTimeout, 0);
    repeat (500) @(negedge clk);
    $display("[%0d] FIGURE frag_rate at full port speed: a record every %.2f cycles, %.2f cycles for 64-byte frames at 100 Gb/s",
             cycle, burst_spacing, FragRateTarget);
    frag_counter("rate", CTR_FRAG_DROP, base, 0);
    frag_counter("rate", CTR_FRAG_TIMEOUT, base, 0);
    check_rx_counters("rate", base);
    ownership_check("rate");
  endtask

  // DISPATCH
  localparam string FragTests[8] = '{"frag_order", "frag_drop", "frag_timeout", "frag_busy", "frag_tcp", "frag_header",
                                     "frag_rate", "frag_tcp_count"};

  function automatic bit is_frag_test(string test);
    foreach (FragTests[i]) if (FragTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned frag_code = 0;
  bit          frag_done = 1'b0;

  task automatic run_frag_test(string test);
    foreach (FragTests[i]) if (FragTests[i] == test) frag_code = i + 1;
    wait (frag_done);
  endtask

  initial begin
    wait (frag_code == 1);
    test_frag_order();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 2);
    test_frag_drop();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 3);
    test_frag_timeout();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 4);
    test_frag_busy();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 5);
    test_frag_tcp();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 6);
    test_frag_header();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 7);
    test_frag_rate();
    frag_done = 1'b1;
  end

  initial begin
    wait (frag_code == 8);
    test_frag_tcp_count();
    frag_done = 1'b1;
  end
