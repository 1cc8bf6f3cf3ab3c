  // PASS-THROUGH, INTERRUPT AND EXCEPTION TESTS
  localparam logic [15:0] PassRegPrProd = 16'h0CC;
  localparam logic [15:0] PassRegPtBase = 16'h0E0;
  localparam logic [15:0] PassRegPtSize = 16'h0E8;
  localparam logic [15:0] PassRegPtProd = 16'h0EC;
  localparam logic [15:0] PassRegPtCons = 16'h0F0;
  localparam string       PassCorpusPath = "dv/tests/cases/parse_corpus.txt";
  localparam int unsigned PassInFlight = 24;           // pass-through frames not yet recorded
  localparam int unsigned PassCheckIp = 0;
  localparam int unsigned PassCheckL4 = 1;
  localparam int unsigned PassCheckLength = 2;
  localparam logic [31:0] PassIrqRx = 32'h2;
  localparam logic [31:0] PassIrqPassTx = 32'h10;
  localparam host_addr_t  PassTxRing = 64'h0000_0005_0000_0000;
  localparam host_addr_t  PassTxFrames = 64'h0000_0005_1000_0000;
  localparam int unsigned PassTxRingLog2 = 4;

  typedef struct {
    string       name;
    int unsigned port;
    bytes_t      bytes;        // without the FCS
    logic [7:0]  frame_class;
    logic [2:0]  check;
    logic [2:0]  check_care;
    bit          seen;
    int          group;        // records of one group must arrive in order, -1 for none
    int          order;
  } pass_expect_t;

  pass_expect_t    pass_expected[$];
  int unsigned     pass_matched = 0;
  int unsigned     pass_open = 0;            // records expected and not yet seen
  int unsigned     pass_unmatched = 0;
  bit              pass_consumer_on = 1'b0;
  bit              pass_repost = 1'b1;       // the host posts a new entry for each one filled
  int unsigned     pass_class_count[5];
  int unsigned     pass_status_count[3][2];  // compared records, by check bit and value
  longint unsigned pass_last_cycle = 0;      // last record matched
  int unsigned     pass_irq_raises = 0;
  longint unsigned pass_irq_last = 0;
  bit              pass_irq_handler = 1'b0;
  int              pass_group_last[int];     // order of the last record taken, by group

  function automatic flt_ref_pkg::byte_q_t pass_to_model(input bytes_t frame);
    flt_ref_pkg::byte_q_t data;
    foreach (frame[i]) data.push_back(frame[i]);
    return data;
  endfunction

  // EXPECTED RECORDS
  // Each record the engine writes must match exactly one frame sent, by port
  // and by the bytes in its buffer.
  function automatic bit pass_buffer_matches(input host_pass_t record, input pass_expect_t want);
    if (record.mac_port != 8'(want.port) || record.length != 16'(want.bytes.size())) return 1'b0;
    foreach (want.bytes[i]) if (host.memory.peek_byte(record.buffer + i) != want.bytes[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void pass_take(input host_pass_t record);
    foreach (pass_expected[i]) begin
      if (pass_expected[i].seen || record.mac_port != 8'(pass_expected[i].port) ||
          record.length != 16'(pass_expected[i].bytes.size()) || !pass_buffer_matches(record, pass_expected[i]))
        continue;
      pass_expected[i].seen = 1'b1;
      pass_matched++;
      pass_last_cycle = cycle;
      pass_open--;
      if (pass_expected[i].group >= 0) begin
        int group;
        group = pass_expected[i].group;
        if (pass_group_last.exists(group) && pass_group_last[group] > pass_expected[i].order)
          fail($sformatf("pass-through %s: recorded after a frame that follows it", pass_expected[i].name));
        pass_group_last[group] = pass_expected[i].order;
      end
      if (record.frame_class < 5) pass_class_count[record.frame_class]++;
      for (int b = 0; b < 3; b++) if (pass_expected[i].check_care[b]) pass_status_count[b][record.check[b]]++;
      if (record.frame_class != pass_expected[i].frame_class)
        fail($sformatf("pass-through %s: class %0d, expected %0d", pass_expected[i].name,
                        record.frame_class, pass_expected[i].frame_class));
      if (((record.check[2:0] ^ pass_expected[i].check) & pass_expected[i].check_care) != 0 ||
          record.check[7:3] != 0)
        fail($sformatf("pass-through %s: check status %03b, expected %03b (compared %03b)",
                        pass_expected[i].name, record.check, pass_expected[i].check,
                        pass_expected[i].check_care));
      return;
    end
    pass_unmatched++;
    fail($sformatf("pass-through record of %0d bytes on port %0d matches no frame sent (class %0d)",
                    record.length, record.mac_port, record.frame_class));
  endfunction

  // Posted entries carry the phase of the pass before their own in byte 31,
  // so that the poller never takes an unfilled entry for a record once the
  // ring has wrapped.
  task automatic pass_post(int unsigned count);
    repeat (count) begin
      int unsigned index;
      int unsigned slot;
      host_addr_t entry;
      host_addr_t buffer;
      index = host.pr_posted;
      slot = index % (1 << host.pr_log2);
      entry = host.pr_base + host_addr_t'(slot * 32);
      buffer = host.pr_buffers + host_addr_t'(slot * 16384);
      for (int i = 0; i < 32; i++) host.memory.poke_byte(entry + i, 8'h00);
      for (int i = 0; i < 8; i++) host.memory.poke_byte(entry + i, buffer[8*i+:8]);
      host.memory.poke_byte(entry + 9, 8'h40);
      host.memory.poke_byte(entry + 31, {!host.phase_of(index, host.pr_log2), 7'h0});
      host.pr_posted++;
    end
    reg_write(PassRegPrProd, host.pr_posted);
  endtask

  // Takes each record as the poller finds it and posts a fresh entry in its place.
  initial begin
    forever begin
      int unsigned taken;
      @(negedge clk);
      if (!pass_consumer_on) continue;
      taken = 0;
      while (host.pass_frames.size() != 0) begin
        host_pass_t record;
        record = host.pass_frames.pop_front();
        pass_take(record);
        taken++;
      end
      if (taken != 0 && pass_repost) pass_post(taken);
    end
  end

  function automatic int unsigned pass_outstanding();
    return pass_open;
  endfunction

  task automatic pass_wait_records(string label, longint unsigned timeout);
    longint unsigned start;
    start = cycle;
    while (pass_outstanding() != 0 && cycle - start < timeout) @(negedge clk);
    repeat (500) @(negedge clk);
    if (pass_outstanding() != 0) begin
      int unsigned shown;
      shown = 0;
      error($sformatf("%s: %0d pass-through frames never recorded", label, pass_outstanding()));
      foreach (pass_expected[i])
        if (!pass_expected[i].seen && shown++ < 10)
          $display("  missing: %s port %0d, %0d bytes", pass_expected[i].name, pass_expected[i].port,
                   pass_expected[i].bytes.size());
    end
  endtask

  // Queues a frame with its counter effect, returning its frame number.
  function automatic int unsigned pass_queue(int unsigned port, input bytes_t frame, input bit mac_error,
                                             input effect_t effect);
    int unsigned id;
    id = next_id++;
    frame_effect[id] = effect;
    port_queue[port].push_back(frame);
    port_error_queue[port].push_back(mac_error);
    port_id_queue[port].push_back(id);
    return id;
  endfunction

  function automatic void pass_expect(string name, int unsigned port, input bytes_t frame,
                                      input logic [7:0] frame_class, input logic [2:0] check,
                                      input logic [2:0] care, input int group = -1,
                                      input int order = 0);
    pass_expect_t want;
    want.name = name;
    want.port = port;
    want.bytes = frame[0:frame.size()-5];
    want.frame_class = frame_class;
    want.check = check;
    want.check_care = care;
    want.seen = 1'b0;
    want.group = group;
    want.order = order;
    pass_expected.push_back(want);
    pass_open++;
  endfunction

  // Placement may roll back an in-order segment for lack of job room, and the
  // segments behind it may then be refused as out of order until the peer
  // resends, so OOO_DROP is not compared in these tests.
  task automatic pass_start(real gbps = PortGbps);
    rx_start(gbps);
    dont_care[CTR_OOO_DROP] = 1'b1;
    pass_expected.delete();
    pass_group_last.delete();
    pass_matched = 0;
    pass_open = 0;
    pass_unmatched = 0;
    foreach (pass_class_count[i]) pass_class_count[i] = 0;
    pass_status_count = '{default: 0};
    pass_post(1 << host.pr_log2);
    pass_consumer_on = 1'b1;
  endtask

  // CORPUS
  typedef struct {
    string       name;
    int unsigned port;
    bit          mac_error;
    bytes_t      bytes;
  } pass_corpus_t;

  task automatic pass_load_corpus(output pass_corpus_t frames[$]);
    int file;
    int fields;
    int number;
    int length;
    string line;
    string key;
    string name;
    logic [255:0] chunk;
    pass_corpus_t frame;
    file = $fopen(PassCorpusPath, "r");
    if (file == 0) begin
      error($sformatf("cannot open %s", PassCorpusPath));
      return;
    end
    length = 0;
    while ($fgets(line, file) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%s", key);
      case (key)
        "frame": begin
          fields = $sscanf(line, "%s %d %s", key, number, name);
          frame.name = name;
          frame.port = 0;
          frame.mac_error = 1'b0;
          frame.bytes.delete();
        end
        "error": begin
          fields = $sscanf(line, "%s %d", key, number);
          frame.mac_error = number[0];
        end
        "bytes": fields = $sscanf(line, "%s %d", key, length);
        "data": begin
          int take;
          fields = $sscanf(line, "%s %h", key, chunk);
          take = length - frame.bytes.size();
          if (take > 32) take = 32;
          for (int i = take - 1; i >= 0; i--) frame.bytes.push_back(chunk[8*i+:8]);
        end
        "port": begin
          fields = $sscanf(line, "%s %d", key, number);
          frame.port = number % Ports;
        end
        "end": begin
          if (frame.bytes.size() != length)
            error($sformatf("corpus frame %s: %0d bytes read, %0d listed", frame.name, frame.bytes.size(),
                            length));
          frames.push_back(frame);
        end
        default: ;
      endcase
    end
    $fclose(file);
    if (frames.size() == 0) error($sformatf("no frames in %s", PassCorpusPath));
  endtask

  // Buffer pool of a frame as the first 32 bytes choose it
  function automatic int unsigned pass_pool_bytes(input hdr_desc_t desc, input bit ip);
    int unsigned needed;
    if (!ip) return BufferBytes[1];
    needed = int'(desc.l3_offset) + int'(desc.ip_len) + 4;
    foreach (BufferBytes[i]) if (needed <= BufferBytes[i]) return BufferBytes[i];
    return BufferBytes[2];
  endfunction

  // TEST: EVERY CORPUS CLASS THROUGH THE PASS-THROUGH RING
  // IPv4 fragments that pass their checks go to reassembly and are covered by
  // the fragment tests. Frames with an IP EtherType but a wrong version or
  // header length are left out, because the specification does not say which
  // checks and which pool apply to them.
  task automatic test_pass_corpus();
    pass_corpus_t frames[$];
    counters_t base;
    int unsigned lookup_low;
    int unsigned lookup_high;
    int unsigned sent;
    int unsigned skipped;
    int unsigned dropped;
    pass_start(PortGbps / 2.0);
    pass_load_corpus(frames);
    read_counters(base);
    dont_care[CTR_LOOKUP_MISS] = 1'b1;
    lookup_low = 0;
    lookup_high = 0;
    sent = 0;
    skipped = 0;
    dropped = 0;

    foreach (frames[k]) begin
      flt_ref_pkg::byte_q_t data;
      hdr_desc_t desc;
      verdict_t verdict;
      flt_ref_pkg::parse_care_t care;
      effect_t effect;
      bit ip;
      bit fails;
      bit overrun;
      int unsigned port;
      port = frames[k].port;
      data = pass_to_model(frames[k].bytes);
      flt_ref_pkg::parse_frame(data, port_t'(port), frames[k].mac_error, desc, verdict, care);
      fails = verdict.mac_error || !verdict.fcs_ok || verdict.truncated || !verdict.len_ok;
      if (!fails && (!care.l3 || (desc.cls == CLS_IPV4_FRAG && verdict.ip_csum_ok))) begin
        skipped++;
        continue;
      end
      ip = desc.cls != CLS_NON_IP;
      overrun = frames[k].bytes.size() > pass_pool_bytes(desc, ip);

      effect = '0;
      effect[CTR_RX_FRAMES] = 1'b1;
      effect[CTR_RX_DROP_OVERRUN] = overrun;
      if (verdict.mac_error) effect[CTR_RX_MAC_ERROR] = 1'b1;
      else if (!verdict.fcs_ok) effect[CTR_RX_BAD_FCS] = 1'b1;
      else if (verdict.truncated || !verdict.len_ok) effect[CTR_RX_BAD_LENGTH] = 1'b1;
      else if (!desc.ipv6 && ip && !verdict.ip_csum_ok) effect[CTR_RX_BAD_IP_CSUM] = 1'b1;
      else if ((desc.cls == CLS_TCP || desc.cls == CLS_UDP) && !verdict.l4_csum_ok)
        effect[CTR_RX_BAD_L4_CSUM] = 1'b1;
      if (desc.cls == CLS_TCP && !verdict.truncated) lookup_low++;
      if (desc.cls == CLS_TCP || (verdict.truncated && desc.ip_proto == 8'd6)) lookup_high++;

      if (!fails && !overrun)
        pass_expect(frames[k].name, port, frames[k].bytes, 8'(desc.cls),
                    {verdict.len_ok, verdict.l4_csum_ok, verdict.ip_csum_ok}, care.csum ? 3'b111 : 3'b100);
      else dropped++;
      while (pass_outstanding() >= PassInFlight ||
             port_queue[port].size() + port_pending[port] >= 8) @(negedge clk);
      void'(pass_queue(port, frames[k].bytes, frames[k].mac_error, effect));
      sent++;
    end
    drain();
    pass_wait_records("corpus", 200_000);
    check_rx_counters("corpus", base);
    begin
      counters_t seen;
      read_counters(seen);
      if (seen[CTR_LOOKUP_MISS] - base[CTR_LOOKUP_MISS] < lookup_low ||
          seen[CTR_LOOKUP_MISS] - base[CTR_LOOKUP_MISS] > lookup_high)
        error($sformatf("corpus: LOOKUP_MISS %0d, expected %0d to %0d", seen[CTR_LOOKUP_MISS] -
                        base[CTR_LOOKUP_MISS], lookup_low, lookup_high));
    end
    $display("[%0d] corpus: %0d frames sent, %0d left out, %0d dropped, %0d recorded (TCP %0d, UDP %0d, fragment %0d, other IP %0d, non-IP %0d), %0d unmatched",
             cycle, sent, skipped, dropped, pass_matched, pass_class_count[0], pass_class_count[1],
             pass_class_count[2], pass_class_count[3], pass_class_count[4], pass_unmatched);
    for (int c = 0; c < 5; c++)
      if (c != CLS_IPV4_FRAG && pass_class_count[c] == 0) error($sformatf("corpus: no record of class %0d", c));

    // Both values of the IP and L4 bits must have been compared. A frame with
    // a bad length is dropped, so the length bit is only ever seen set.
    $display("[%0d] corpus check status compared: IP %0d bad %0d good, L4 %0d bad %0d good, length %0d bad %0d good",
             cycle, pass_status_count[PassCheckIp][0], pass_status_count[PassCheckIp][1],
             pass_status_count[PassCheckL4][0], pass_status_count[PassCheckL4][1],
             pass_status_count[PassCheckLength][0], pass_status_count[PassCheckLength][1]);
    for (int b = PassCheckIp; b <= PassCheckL4; b++)
      for (int v = 0; v < 2; v++)
        if (pass_status_count[b][v] == 0) error($sformatf("corpus: no record compared with check bit %0d at %0d", b, v));
    if (pass_status_count[PassCheckLength][1] == 0) error("corpus: no record compared with the length bit set");
  endtask

  // TEST: A FULL PASS-THROUGH RING AND ONE CONNECTION'S RING DATA
  // One connection's MSS segments alternate with 1,000-byte UDP frames on
  // port 0, first with entries posted and then with none. The connection's
  // rate from its first frame to its last completion must not fall.
  localparam int unsigned PassFullSegments = 160;

  task automatic pass_full_phase(int unsigned number, bit room, output real rate);
    longint unsigned start;
    longint first;
    longint stop;
    int unsigned udp;
    first = conns[number].next_send;
    stop = first + longint'(PassFullSegments) * 1460;
    start = cycle;
    udp = 0;
    for (int unsigned k = 0; k < PassFullSegments; k++) begin
      frame_plan_t plan;
      bytes_t frame;
      effect_t effect;
      int unsigned id;
      while (port_queue[0].size() + port_pending[0] >= 16) @(negedge clk);
      send_segment(number, conns[number].next_send, 1460, 8'h10);
      conns[number].next_send += 1460;
      plan = plan_frame(K_UDP4, 1000, 0, next_id);
      frame = build_frame(plan.spec);
      effect = frame_effect_of(plan, frame.size());
      effect[CTR_PASS_DROP] = !room;
      id = pass_queue(0, frame, 1'b0, effect);
      if (room) pass_expect($sformatf("udp %0d", id), 0, frame, 8'(CLS_UDP), 3'b111, 3'b111);
      udp++;
    end
    conns[number].total = stop;
    while (conns[number].completed < stop && cycle - start < 400_000) @(negedge clk);
    if (conns[number].completed < stop)
      error($sformatf("full ring: conn %0d confirmed to %0d of %0d", number, conns[number].completed, stop));
    rate = real'(stop - first) * 8.0 * ClockMhz / 1.0e3 / real'(cycle - start);
    $display("[%0d] FIGURE pass_ring_%s conn %0d: %0d bytes of ring data in %0d cycles, %.2f Gb/s, with %0d UDP frames",
             cycle, room ? "open" : "full", number, stop - first, cycle - start, rate, udp);
  endtask

  task automatic test_pass_full();
    int unsigned numbers[$];
    counters_t base;
    real open_rate;
    real full_rate;
    pass_start();
    read_counters(base);
    plan_connection(60, 0, 20, 0);
    install(60);
    numbers.push_back(60);
    pass_full_phase(60, 1'b1, open_rate);
    pass_wait_records("open ring", 100_000);

    // the entries still posted are filled, and none is posted from here on
    pass_repost = 1'b0;
    while (host.pr_posted - pass_matched - host.pass_frames.size() > pass_outstanding()) begin
      frame_plan_t plan;
      bytes_t frame;
      effect_t effect;
      int unsigned id;
      plan = plan_frame(K_UDP4, 300, 0, next_id);
      frame = build_frame(plan.spec);
      effect = frame_effect_of(plan, frame.size());
      effect[CTR_PASS_DROP] = 1'b0;
      id = pass_queue(0, frame, 1'b0, effect);
      pass_expect($sformatf("filler %0d", id), 0, frame, 8'(CLS_UDP), 3'b111, 3'b111);
    end
    pass_wait_records("filled ring", 100_000);
    pass_full_phase(60, 1'b0, full_rate);
    drain();
    wait_streams(numbers, 100_000);
    check_streams(numbers, "full ring");
    if (full_rate < 0.95 * open_rate)
      error($sformatf("full ring: ring data at %.2f Gb/s, %.2f Gb/s with room", full_rate, open_rate));
    if (pass_unmatched != 0 || host.pass_frames.size() != 0)
      error("full ring: records written while no entry was posted");
    check_rx_counters("full ring", base);
  endtask

  // INTERRUPTS
  // The handler counts each rise of irq_o and clears RX_COMPLETION at once.
  initial begin
    bit last;
    last = 1'b0;
    forever begin
      @(negedge clk);
      if (pass_irq_handler && irq && !last) begin
        pass_irq_raises++;
        pass_irq_last = cycle;
      end
      last = irq;
      if (pass_irq_handler && irq) begin
        reg_write(RegIrqStatus, PassIrqRx);
        last = irq;
      end
    end
  end

  task automatic pass_one_segment(int unsigned number, int unsigned length);
    longint target;
    longint unsigned start;
    target = conns[number].next_send + length;
    send_segment(number, conns[number].next_send, length, 8'h18);
    conns[number].next_send = target;
    conns[number].total = target;
    start = cycle;
    while (conns[number].completed < target && cycle - start < 20_000) @(negedge clk);
    if (conns[number].completed < target) error($sformatf("irq: segment to %0d not completed", target));
  endtask

  task automatic pass_expect_raises(string label, int unsigned raises);
    if (pass_irq_raises != raises)
      error($sformatf("irq %s: %0d interrupts after %0d completions, expected %0d", label, pass_irq_raises,
                      rc_written, raises));
  endtask

  localparam int unsigned PassTick = 533;

  task automatic test_pass_irq();
    int unsigned numbers[$];
    int unsigned completions;
    longint unsigned first_done;
    longint unsigned waited;
    int unsigned bound;
    longint unsigned stream_start;
    counters_t base;
    pass_start();
    read_counters(base);
    plan_connection(70, 0, 20, 0);
    install(70);
    numbers.push_back(70);
    reg_write(RegIrqMask, PassIrqRx);
    pass_irq_raises = 0;
    pass_irq_handler = 1'b1;

    // count threshold alone
    reg_write(RegIrqModTime, 0);
    reg_write(RegIrqModCount, 4);
    completions = rc_written;
    for (int k = 1; k <= 12; k++) begin
      pass_one_segment(70, 100 + k);
      repeat (300) @(negedge clk);
      pass_expect_raises($sformatf("count 4, segment %0d", k), (rc_written - completions) / 4);
    end
    $display("[%0d] irq count: %0d completions, %0d interrupts", cycle, rc_written - completions,
             pass_irq_raises);

    // timer alone, from the first unsignalled completion
    reg_write(RegIrqModCount, 1000);
    reg_write(RegIrqModTime, 20);
    pass_irq_raises = 0;
    pass_one_segment(70, 300);
    first_done = last_completion_cycle;
    repeat (2000) @(negedge clk);
    pass_one_segment(70, 300);
    repeat (2000) @(negedge clk);
    pass_one_segment(70, 300);
    while (pass_irq_raises == 0 && cycle - first_done < 40 * PassTick) @(negedge clk);
    waited = pass_irq_last - first_done;
    $display("[%0d] FIGURE irq_timer 20 ticks: raised %0d cycles after the first completion", cycle, waited);
    if (pass_irq_raises != 1 || waited < 19 * PassTick || waited > 21 * PassTick + 100)
      error($sformatf("irq timer: %0d interrupts, the first %0d cycles after the first completion, expected one after 20 ticks of %0d cycles",
                      pass_irq_raises, waited, PassTick));
    repeat (25 * PassTick) @(negedge clk);
    pass_expect_raises("timer, after the raise", 1);

    // a raise by the timer restarts the count
    reg_write(RegIrqModCount, 4);
    pass_irq_raises = 0;
    for (int k = 0; k < 3; k++) pass_one_segment(70, 200);
    first_done = cycle;
    while (pass_irq_raises == 0 && cycle - first_done < 40 * PassTick) @(negedge clk);
    pass_expect_raises("count 4 and timer, three completions", 1);
    for (int k = 0; k < 3; k++) pass_one_segment(70, 200);
    repeat (500) @(negedge clk);
    pass_expect_raises("count restarted by the timer", 1);
    repeat (25 * PassTick) @(negedge clk);
    pass_expect_raises("count 4 and timer, six completions", 2);

    // a moderated stream
    reg_write(RegIrqModCount, 8);
    reg_write(RegIrqModTime, 10);
    pass_irq_raises = 0;
    completions = rc_written;
    stream_start = cycle;
    conns[70].total = conns[70].next_send + 400_000;
    run_streams(numbers, P_MSS);
    wait_streams(numbers, 400_000);
    repeat (15 * PassTick) @(negedge clk);
    completions = rc_written - completions;
    bound = completions / 8 + int'((cycle - stream_start) / (10 * PassTick)) + 1;
    $display("[%0d] FIGURE irq_stream count 8, timer 10 ticks: %0d completions, %0d interrupts in %0d cycles, at most %0d allowed",
             cycle, completions, pass_irq_raises, cycle - stream_start, bound);
    if (pass_irq_raises > bound || 8 * pass_irq_raises + 7 < completions)
      error($sformatf("irq stream: %0d interrupts for %0d completions, allowed %0d to %0d", pass_irq_raises,
                      completions, (completions + 1) / 8, bound));
    if (pass_irq_last < last_completion_cycle)
      error("irq stream: the last completion was never signalled");
    check_streams(numbers, "irq");
    pass_irq_handler = 1'b0;
    reg_write(RegIrqMask, 0);
    check_rx_counters("irq", base);
  endtask

  // EXCEPTIONS
  // Expected state snapshot of an installed connection, by the layout of the
  // connection pipeline's note, from its block and the stream model. The
  // care mask leaves out the flags and fields that depend on timing.
  function automatic void pass_state_expected(int unsigned number, flt_ref_pkg::rx_model model,
                                              output logic [511:0] state, output logic [511:0] care);
    host_block_t b;
    b = conns[number].block;
    state = '0;
    care = '0;
    state[31:0] = model.rcv_nxt;
    state[47:32] = b.mss;
    state[51:48] = conns[number].gen[3:0];
    state[63] = 1'b1;
    state[62] = b.flags[1];
    state[61] = b.flags[2];
    state[59] = model.fin_seen;
    state[58] = model.rst_seen;
    state[57] = model.paused;
    care[51:0] = '1;
    care[63:61] = '1;
    care[59:57] = '1;
    state[95:64] = b.snd_una;
    state[127:96] = b.snd_nxt;
    state[159:128] = b.peer_window;
    state[175:160] = 16'(b.peer_window >> b.snd_wscale);
    state[223:192] = b.ts_offset;
    state[255:224] = b.ts_recent;
    state[279:256] = 24'h0;  // bytes_acked, as the connection sends nothing
    state[311:280] = b.snd_nxt;  // snd_max, nothing sent since install
    state[319:312] = 8'h0;
    state[343:320] = (b.ssthresh > 32'hFF_FFFF) ? 24'hFF_FFFF : b.ssthresh[23:0];
    state[367:344] = (b.cwnd > 32'hFF_FFFF) ? 24'hFF_FFFF : b.cwnd[23:0];
    state[399:368] = b.snd_una - 32'd1;
    state[401:400] = 2'd0;
    care[401:64] = '1;
    // Bits 15:0 of SND.WL1 belong to whichever segment last took the window, which the stream model
    // does not follow
    care[191:176] = '0;
    state[465:434] = seq_of(number, conns[number].credited) + 32'(conns[number].ring_bytes);
    state[497:466] = b.send_tail;
    state[501:498] = b.snd_wscale[3:0];
    state[505:502] = b.rcv_wscale[3:0];
    state[510:506] = b.rx_ring_log2[4:0];
    care[510:434] = '1;
  endfunction

  typedef struct {
    int unsigned number;
    logic [7:0]  reason;
    bytes_t      frame;
    logic [511:0] state;
    logic [511:0] care;
  } pass_exception_t;

  pass_exception_t pass_exceptions[$];
  int              pass_credits = 0;         // exception entries posted and not yet filled

  // Sends one segment of a connection through the stream model and notes the
  // exception record it owes.
  function automatic flt_ref_pkg::rx_result_e pass_segment(flt_ref_pkg::rx_model model, int unsigned number,
                                                           longint offset, int unsigned length,
                                                           logic [7:0] flags);
    flt_ref_pkg::rx_segment_t segment;
    flt_ref_pkg::rx_outcome_t outcome;
    pass_exception_t record;
    longint sent_end;
    record.number = number;
    record.frame = build_segment(number, offset, length, flags, F_NONE);
    pass_state_expected(number, model, record.state, record.care);
    segment = '{seq: seq_of(number, offset), payload_len: length, flags: flags, ts_valid: 1'b0,
                ts_val: 32'h0, check: flt_ref_pkg::RX_CHECK_OK, headers_lost: 1'b0};
    model.set_exception_credits(pass_credits);
    outcome = model.segment(segment);
    // A control segment is not stream data, so the peer forgets its end
    // rather than resend bytes up to it after its timeout.
    sent_end = conns[number].sent_end;
    send_segment(number, offset, length, flags);
    if ((flags & 8'h27) != 0) conns[number].sent_end = sent_end;
    if (outcome.result == flt_ref_pkg::RX_EXCEPTION) begin
      pass_credits--;
      record.reason = 8'(outcome.reason);
      pass_exceptions.push_back(record);
    end
    return outcome.result;
  endfunction

  function automatic void pass_check_exceptions(string label);
    if (host.exceptions.size() != pass_exceptions.size())
      fail($sformatf("%s: %0d exception records, the model expects %0d", label, host.exceptions.size(),
                      pass_exceptions.size()));
    foreach (host.exceptions[i]) begin
      host_exception_t entry;
      pass_exception_t want;
      int unsigned n;
      if (i >= pass_exceptions.size()) break;
      entry = host.exceptions[i];
      want = pass_exceptions[i];
      n = want.number;
      if (entry.reason != want.reason || entry.conn != 16'(n) || entry.gen != conns[n].gen ||
          entry.mac_port != 8'(conns[n].port) || entry.check != 8'h7 ||
          entry.length != 16'(want.frame.size() - 4))
        fail($sformatf("%s: exception %0d: reason %0d conn %0d gen %0d port %0d check %0h length %0d, expected %0d, %0d, %0d, %0d, 7, %0d",
                        label, i, entry.reason, entry.conn, entry.gen, entry.mac_port, entry.check,
                        entry.length, want.reason, n, conns[n].gen, conns[n].port, want.frame.size() - 4));
      for (int unsigned b = 0; b + 4 < want.frame.size(); b++) begin
        if (host.memory.peek_byte(entry.buffer + b) != want.frame[b]) begin
          fail($sformatf("%s: exception %0d: frame byte %0d differs", label, i, b));
          break;
        end
      end
      if (((entry.state ^ want.state) & want.care) != '0) begin
        logic [511:0] wrong;
        wrong = (entry.state ^ want.state) & want.care;
        fail($sformatf("%s: exception %0d: state differs in bits %h", label, i, wrong));
        for (int lane = 0; lane < 8; lane++)
          if (wrong[64*lane+:64] != 0)
            $display("  lane %0d: seen %016h, expected %016h", lane, entry.state[64*lane+:64],
                     want.state[64*lane+:64]);
      end
    end
  endfunction

  task automatic pass_settle(int unsigned number);
    wait_delivered(number, 50_000);
    repeat (1500) @(negedge clk);
  endtask

  // TEST: EXCEPTION RECORDS AND A FULL EXCEPTION RING (DR3)
  task automatic test_pass_exception();
    int unsigned slow_conn[$];
    int unsigned bulk[$];
    counters_t base;
    flt_ref_pkg::rx_model model;
    flt_ref_pkg::rx_result_e result;
    longint at;
    pass_start();
    pass_exceptions.delete();
    read_counters(base);
    plan_connection(40, 0, 16, 12_000);
    plan_connection(41, Ports - 1, 18, 600_000);
    install(40);
    install(41);
    slow_conn.push_back(40);
    bulk.push_back(41);
    run_streams(slow_conn, P_MSS);
    wait_streams(slow_conn, 200_000);
    check_streams(slow_conn, "exception setup");
    at = conns[40].total;
    model = new(conns[40].block.irs, seq_of(40, at), seq_of(40, conns[40].credited),
                conns[40].block.rx_ring_log2, 4'(conns[40].block.rcv_wscale), conns[40].block.mss, 1'b0,
                32'h0);
    model.set_slow_path(1'b1);

    // one record of each kind the slow path posts without stopping the connection: URG with and
    // without data, and a segment without ACK
    host.post_exception_entries(3);
    pass_credits = 3;
    result = pass_segment(model, 40, at, 200, 8'h30);
    pass_settle(40);
    result = pass_segment(model, 40, at, 0, 8'h28);
    pass_settle(40);
    result = pass_segment(model, 40, at, 0, 8'h30);
    pass_settle(40);
    pass_check_exceptions("each reason");

    // no credit left while another connection streams
    fork
      run_streams(bulk, P_MSS);
      begin
        for (int k = 0; k < 12; k++) begin
          result = pass_segment(model, 40, at, 100 + k, 8'h30);
          if (result != flt_ref_pkg::RX_EXC_DROP)
            error($sformatf("exception: the model gives %s without a credit", result.name()));
          repeat (2000) @(negedge clk);
        end
      end
    join
    wait_streams(bulk, 400_000);
    check_streams(bulk, "full exception ring");

    // the dropped frames left the state as it was
    result = pass_segment(model, 40, at, 300, 8'h18);
    conns[40].next_send = at + 300;
    conns[40].total = at + 300;
    wait_streams(slow_conn, 100_000);
    check_streams(slow_conn, "after the drops");

    // room again, and a FIN stops the connection
    host.post_exception_entries(1);
    pass_credits++;
    result = pass_segment(model, 40, at + 300, 0, 8'h11);
    pass_settle(40);
    pass_check_exceptions("all");
    expected[CTR_EXC_DROP] = model.counts.exc_drop;
    check_rx_counters("exception", base);
  endtask

  // TRANSMIT PASS-THROUGH
  // Checksum insertion as the pass-through transmit ring describes it,
  // written here from that description.
  function automatic bytes_t pass_insert(bytes_t frame);
    int unsigned at;
    logic [15:0] ether;
    int unsigned tags;
    int unsigned l4;
    int unsigned l4_length;
    int unsigned ip_length;
    logic [7:0] proto;
    logic [31:0] sum;
    bit fragment;
    at = 12;
    tags = 0;
    ether = {frame[at], frame[at+1]};
    while ((ether == 16'h8100 || ether == 16'h88A8) && tags < 2) begin
      at += 4;
      tags++;
      if (at + 2 > frame.size()) return frame;
      ether = {frame[at], frame[at+1]};
    end
    at += 2;
    sum = 0;
    if (ether == 16'h0800) begin
      int unsigned header;
      if (at + 20 > frame.size() || frame[at][7:4] != 4'd4 || frame[at][3:0] < 4'd5) return frame;
      header = 4 * frame[at][3:0];
      ip_length = {frame[at+2], frame[at+3]};
      if (ip_length < header || at + ip_length > frame.size()) return frame;
      frame[at+10] = 8'h00;
      frame[at+11] = 8'h00;
      set16(frame, at + 10, fold_invert(sum16(frame, at, at + header, 0)));
      fragment = frame[at+6][5] || {frame[at+6][4:0], frame[at+7]} != 0;
      if (fragment) return frame;
      proto = frame[at+9];
      l4 = at + header;
      l4_length = ip_length - header;
      for (int i = 12; i < 20; i += 2) sum = add_word(sum, {frame[at+i], frame[at+i+1]});
    end else if (ether == 16'h86DD) begin
      if (at + 40 > frame.size() || frame[at][7:4] != 4'd6) return frame;
      l4_length = {frame[at+4], frame[at+5]};
      if (at + 40 + l4_length > frame.size()) return frame;
      proto = frame[at+6];
      l4 = at + 40;
      for (int i = 8; i < 40; i += 2) sum = add_word(sum, {frame[at+i], frame[at+i+1]});
    end else begin
      return frame;
    end
    sum = add_word(sum, {8'h0, proto});
    sum = add_word(sum, 16'(l4_length));
    if (proto == 8'd6 && l4_length >= 20) begin
      frame[l4+16] = 8'h00;
      frame[l4+17] = 8'h00;
      set16(frame, l4 + 16, fold_invert(sum16(frame, l4, l4 + l4_length, sum)));
    end else if (proto == 8'd17 && l4_length >= 8) begin
      logic [15:0] value;
      frame[l4+6] = 8'h00;
      frame[l4+7] = 8'h00;
      value = fold_invert(sum16(frame, l4, l4 + l4_length, sum));
      set16(frame, l4 + 6, (value == 16'h0) ? 16'hFFFF : value);
    end
    return frame;
  endfunction

  typedef struct {
    bytes_t      frame;        // as posted, no FCS
    int unsigned port;
    bit          insert;
    bit          sent;         // expected on the wire
  } pass_tx_t;

  pass_tx_t pass_tx_posted[$];
  bytes_t   pass_tx_wire[Ports];
  bytes_t   pass_tx_seen[Ports][$];

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !pass_egress_on) pass_tx_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) pass_tx_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          pass_tx_seen[p].push_back(pass_tx_wire[p]);
          pass_tx_wire[p].delete();
        end
      end
    end
  end

  function automatic bytes_t pass_tx_frame(kind_e kind, int unsigned length, int unsigned id, bit spoil);
    frame_plan_t plan;
    bytes_t frame;
    plan = plan_frame(kind, length, 0, id);
    if (spoil) begin
      plan.spec.bad_ip_csum = 1'b1;
      plan.spec.bad_l4_csum = 1'b1;
    end
    frame = build_frame(plan.spec);
    return frame[0:frame.size()-5];
  endfunction

  task automatic pass_tx_post(bytes_t frame, int unsigned port, bit insert, int unsigned length = 0);
    host_addr_t entry;
    host_addr_t address;
    int unsigned index;
    pass_tx_t posted;
    index = pass_tx_posted.size();
    if (length == 0) length = frame.size();
    if (index >= (1 << PassTxRingLog2)) begin
      logic [31:0] consumed;
      forever begin
        reg_read(PassRegPtCons, consumed);
        if (index - consumed < (1 << PassTxRingLog2)) break;
        repeat (50) @(negedge clk);
      end
    end
    address = PassTxFrames + host_addr_t'(index) * 16384 + host_addr_t'($urandom_range(31));
    foreach (frame[i]) host.memory.poke_byte(address + i, frame[i]);
    entry = PassTxRing + host_addr_t'((index % (1 << PassTxRingLog2)) * 16);
    for (int i = 0; i < 8; i++) host.memory.poke_byte(entry + i, address[8*i+:8]);
    host.memory.poke_byte(entry + 8, length[7:0]);
    host.memory.poke_byte(entry + 9, length[15:8]);
    host.memory.poke_byte(entry + 10, 8'(port));
    host.memory.poke_byte(entry + 11, {7'h0, insert});
    for (int i = 12; i < 16; i++) host.memory.poke_byte(entry + i, 8'h00);
    posted.frame = frame;
    posted.port = port;
    posted.insert = insert;
    posted.sent = length >= 14 && length <= 9212;
    pass_tx_posted.push_back(posted);
    reg_write(PassRegPtProd, pass_tx_posted.size());
  endtask

  task automatic pass_tx_wait(int unsigned entries, longint unsigned timeout);
    logic [31:0] consumed;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(PassRegPtCons, consumed);
      if (consumed == entries || cycle - start > timeout) break;
      repeat (100) @(negedge clk);
    end
    if (consumed != entries) error($sformatf("pass_tx: PT_CONS %0d, %0d entries posted", consumed, entries));
  endtask

  // TEST: FRAMES FROM THE PASS-THROUGH TRANSMIT RING
  task automatic test_pass_tx();
    kind_e kinds[8] = '{K_TCP4, K_UDP4, K_TCP6, K_TCP4_VLAN, K_UDP4_QINQ, K_TCP4_OPTIONS, K_ICMP4, K_ARP};
    counters_t base;
    logic [31:0] status;
    int unsigned sent;
    int unsigned index;
    bytes_t frame;
    pass_start();
    pass_egress_on = 1'b1;
    pass_tx_posted.delete();
    for (int p = 0; p < Ports; p++) pass_tx_seen[p].delete();
    read_counters(base);
    reg_write(PassRegPtBase, PassTxRing[31:0]);
    reg_write(PassRegPtBase + 4, PassTxRing[63:32]);
    reg_write(PassRegPtSize, PassTxRingLog2);
    reg_write(RegIrqStatus, 32'hFFFF_FFFF);

    // every kind with and without insertion, spoiled checksums where inserted
    index = 0;
    foreach (kinds[k]) begin
      for (int insert = 0; insert < 2; insert++) begin
        pass_tx_post(pass_tx_frame(kinds[k], random_length(64, 1500), 9000 + index, insert == 1),
                     index % Ports, insert == 1);
        index++;
      end
    end

    // short, long and refused lengths
    pass_tx_post(pass_tx_frame(K_RUNT_UDP, 60, 9100, 1'b1), 0, 1'b1);
    pass_tx_post(pass_tx_frame(K_TCP4, 9018, 9101, 1'b1), Ports - 1, 1'b1);
    pass_tx_post(pass_tx_frame(K_UDP6_EXT, 300, 9102, 1'b0), 0, 1'b1);
    pass_tx_post(pass_tx_frame(K_FRAG_FIRST, 400, 9103, 1'b1), 0, 1'b1);
    pass_tx_post(pass_tx_frame(K_RAW, 100, 9104, 1'b0), 0, 1'b0, 13);
    pass_tx_post(pass_tx_frame(K_RAW, 100, 9105, 1'b0), 0, 1'b0, 9213);
    frame = pass_tx_frame(K_RAW, 100, 9106, 1'b0);
    pass_tx_post(frame[0:13], 0, 1'b0);
    pass_tx_wait(pass_tx_posted.size(), 200_000);
    repeat (2000) @(negedge clk);

    // wire frames in ring order per port
    sent = 0;
    foreach (pass_tx_posted[i]) begin
      bytes_t want;
      bytes_t seen;
      int unsigned port;
      if (!pass_tx_posted[i].sent) continue;
      sent++;
      port = pass_tx_posted[i].port;
      want = pass_tx_posted[i].insert ? pass_insert(pass_tx_posted[i].frame) : pass_tx_posted[i].frame;
      if (pass_tx_seen[port].size() == 0) begin
        error($sformatf("pass_tx: entry %0d never left port %0d", i, port));
        continue;
      end
      seen = pass_tx_seen[port].pop_front();
      if (seen.size() != ((want.size() < 60) ? 64 : want.size() + 4))
        error($sformatf("pass_tx: entry %0d left with %0d bytes, posted %0d", i, seen.size(), want.size()));
      else if (crc32(seen, seen.size() - 4) != {seen[seen.size()-1], seen[seen.size()-2],
                                                seen[seen.size()-3], seen[seen.size()-4]})
        error($sformatf("pass_tx: entry %0d left with a bad FCS", i));
      foreach (want[b]) begin
        if (b >= seen.size() || seen[b] != want[b]) begin
          error($sformatf("pass_tx: entry %0d byte %0d is %02h, expected %02h%s", i, b,
                          (b < seen.size()) ? seen[b] : 0, want[b],
                          pass_tx_posted[i].insert ? " (checksums inserted)" : ""));
          break;
        end
      end
    end
    for (int p = 0; p < Ports; p++)
      if (pass_tx_seen[p].size() != 0)
        error($sformatf("pass_tx: %0d frames more than posted left port %0d", pass_tx_seen[p].size(), p));
    reg_read(RegIrqStatus, status);
    if (!status[4]) error("pass_tx: IRQ_STATUS.PASS_TX not set");
    expected[CTR_TX_FRAMES] = sent;
    check_rx_counters("pass_tx", base);
    $display("[%0d] pass_tx: %0d entries, %0d frames sent", cycle, pass_tx_posted.size(), sent);
    pass_egress_on = 1'b0;
  endtask

  // DISPATCH
  localparam string PassTests[5] = '{"pass_corpus", "pass_full", "pass_irq", "pass_exception", "pass_tx"};

  function automatic bit is_pass_test(string test);
    foreach (PassTests[i]) if (PassTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned pass_code = 0;
  bit          pass_done = 1'b0;

  task automatic run_pass_test(string test);
    foreach (PassTests[i]) if (PassTests[i] == test) pass_code = i + 1;
    wait (pass_done);
  endtask

  initial begin
    wait (pass_code == 1);
    test_pass_corpus();
    pass_done = 1'b1;
  end

  initial begin
    wait (pass_code == 2);
    test_pass_full();
    pass_done = 1'b1;
  end

  initial begin
    wait (pass_code == 3);
    test_pass_irq();
    pass_done = 1'b1;
  end

  initial begin
    wait (pass_code == 4);
    test_pass_exception();
    pass_done = 1'b1;
  end

  initial begin
    wait (pass_code == 5);
    test_pass_tx();
    pass_done = 1'b1;
  end
