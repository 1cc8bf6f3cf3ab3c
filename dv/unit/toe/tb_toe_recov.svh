  // FAST RECOVERY TESTS
  // These tests drive the transmit bench's peer and sender model and add a
  // queue in front of its ACKs. The queue can hold the peer's ACKs, release
  // them at a steady pace and give each the SACK blocks of the islands the
  // peer held when it answered. A second egress monitor checks every resend
  // of a SACK connection against the blocks the peer had sent before it.
  localparam int unsigned RecovAckGap = 100;    // cycles between ACKs released from the queue
  localparam longint      RecovSackRace = 200;  // peer ACK to a retransmission decided on its blocks
  localparam int unsigned RecovTickCycles = 32;
  localparam int unsigned RecovRtoTicks = 400;
  localparam int unsigned RecovMaxBlocks = 4;

  typedef struct {
    longint          offset;
    int unsigned     count;
    longint          left[RecovMaxBlocks];
    longint          right[RecovMaxBlocks];
    longint unsigned cycle;
  } recov_ack_t;

  bit              recov_on = 1'b0;
  int unsigned     recov_number = 0;
  bit              recov_sack = 1'b0;     // ACKs carry SACK blocks
  bit              recov_release = 1'b0;  // the queue lets its ACKs go
  recov_ack_t      recov_acks[$];
  recov_ack_t      recov_sent[$];         // ACKs with SACK blocks, as released
  longint unsigned recov_last_release = 0;
  longint          recov_sent_end = 0;
  bytes_t          recov_wire[Ports];
  longint unsigned recov_wire_start[Ports];
  int unsigned     recov_checked = 0;     // resends that met a block of an earlier ACK
  int unsigned     recov_trimmed = 0;     // resends that end where such a block starts

  // GRANT EDGE AT RECOVERY
  // The highest stream byte read from the send ring is a lower bound of
  // snd_nxt. It is taken with the bytes sent when the model enters recovery.
  bit              recov_edge_watch = 1'b0;
  longint          recov_read_end = 0;
  longint          recov_read_at_entry = -1;
  longint          recov_sent_at_entry = -1;

  always @(posedge clk) begin
    if (recov_edge_watch && arvalid && arready && host_addr_t'(araddr) >= SendRingArea &&
        int'((host_addr_t'(araddr) - SendRingArea) >> 24) == recov_number) begin
      for (int unsigned k = 0; k <= arlen; k++) begin
        longint ring_offset;
        ring_offset = longint'(host_addr_t'(araddr) - tx_conns[recov_number].ring_base + 32 * k) %
                      tx_conns[recov_number].ring_bytes;
        if (tx_ring_beat.exists(tx_key(recov_number, ring_offset)) &&
            tx_ring_beat[tx_key(recov_number, ring_offset)] + 32 > recov_read_end)
          recov_read_end = tx_ring_beat[tx_key(recov_number, ring_offset)] + 32;
      end
    end
  end

  always @(negedge clk) begin
    if (recov_edge_watch && recov_read_at_entry < 0 && tx_conns.exists(recov_number) &&
        tx_conns[recov_number].recovery_cycle != 0) begin
      recov_read_at_entry = recov_read_end;
      recov_sent_at_entry = tx_conns[recov_number].sent_end;
    end
  end

  // PEER SACK BLOCKS
  // Islands above the in-order point, merged where they touch, highest first
  function automatic int unsigned recov_blocks(int unsigned number, output longint left[RecovMaxBlocks],
                                               output longint right[RecovMaxBlocks]);
    longint      starts[$];
    longint      stops[$];
    longint      delivered;
    int unsigned most;
    int unsigned count;
    delivered = tx_conns[number].delivered;
    most = tx_conns[number].fields.ts_on ? 3 : RecovMaxBlocks;
    foreach (left[b]) begin
      left[b] = 0;
      right[b] = 0;
    end

    foreach (tx_island_end[key]) begin
      longint start;
      longint stop;
      if ((key >> 40) != longint'(number)) continue;
      start = key - tx_key(number, 0);
      stop = tx_island_end[key];
      if (start < delivered) start = delivered;
      if (stop <= start) continue;
      if (stops.size() != 0 && start <= stops[$]) begin
        if (stop > stops[$]) stops[$] = stop;
      end else begin
        starts.push_back(start);
        stops.push_back(stop);
      end
    end

    count = 0;
    for (int i = starts.size() - 1; i >= 0 && count < most; i--) begin
      left[count] = starts[i];
      right[count] = stops[i];
      count++;
    end
    return count;
  endfunction

  // Rebuilds a pure ACK of the transmit bench with a SACK option behind two NOPs
  function automatic void recov_add_sack(ref bytes_t frame, input int unsigned number, input recov_ack_t ack);
    flt_ref_tx_pkg::tx_header_t h;
    bytes_t                     data;
    int unsigned                l3;
    int unsigned                l4;
    int unsigned                tcp_bytes;
    int unsigned                stop;
    int unsigned                options;
    h = tx_conns[number].fields;
    l3 = 14 + 4 * h.vlans;
    l4 = l3 + (h.ipv6 ? 40 : 20);
    tcp_bytes = 4 * int'(frame[l4+12] >> 4);
    stop = h.ipv6 ? l4 + int'({frame[l3+4], frame[l3+5]}) : l3 + int'({frame[l3+2], frame[l3+3]});
    for (int unsigned i = 0; i < stop; i++) data.push_back(frame[i]);

    options = 4 + 8 * ack.count;
    data.push_back(8'h01);
    data.push_back(8'h01);
    data.push_back(8'h05);
    data.push_back(8'(2 + 8 * ack.count));
    for (int unsigned b = 0; b < ack.count; b++) begin
      logic [31:0] left_seq;
      logic [31:0] right_seq;
      left_seq = tx_seq(number, ack.left[b]);
      right_seq = tx_seq(number, ack.right[b]);
      for (int k = 3; k >= 0; k--) data.push_back(left_seq[8*k+:8]);
      for (int k = 3; k >= 0; k--) data.push_back(right_seq[8*k+:8]);
    end

    // lengths and checksums
    if (h.ipv6) begin
      flt_ref_tx_pkg::set16(data, l3 + 4, 16'(data.size() - l4));
    end else begin
      flt_ref_tx_pkg::set16(data, l3 + 2, 16'(data.size() - l3));
      flt_ref_tx_pkg::set16(data, l3 + 10, 16'h0);
      flt_ref_tx_pkg::set16(data, l3 + 10, ~flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::ones_sum(data, l3, l3 + 20)));
    end
    data[l4+12] = 8'(((tcp_bytes + options) / 4) << 4);
    flt_ref_tx_pkg::set16(data, l4 + 16, 16'h0);
    flt_ref_tx_pkg::set16(data, l4 + 16,
                          ~flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::pseudo_sum(h, data.size() - l4) +
                                                     flt_ref_tx_pkg::ones_sum(data, l4, data.size())));
    flt_ref_tx_pkg::finish_frame(data);
    frame = data;
  endfunction

  function automatic void recov_send(recov_ack_t ack);
    int unsigned port;
    bytes_t      frame;
    port = tx_conns[recov_number].port;
    tx_release_ack(recov_number, ack.offset);
    if (ack.count == 0) return;
    frame = port_queue[port][$];
    recov_add_sack(frame, recov_number, ack);
    port_queue[port][$] = frame;
    ack.cycle = cycle;
    recov_sent.push_back(ack);
  endfunction

  // ACK QUEUE
  // The connection's hold flag parks each ACK of the peer in tx_held, and
  // the queue takes it from there in the same cycle with the islands of
  // that moment.
  always @(negedge clk) begin
    if (recov_on) begin
      while (tx_held.exists(recov_number) && tx_held[recov_number].size() != 0) begin
        recov_ack_t ack;
        ack.offset = tx_held[recov_number].pop_front();
        ack.count = recov_sack ? recov_blocks(recov_number, ack.left, ack.right) : 0;
        ack.cycle = 0;
        recov_acks.push_back(ack);
      end
      if (recov_release && recov_acks.size() != 0 && cycle - recov_last_release >= RecovAckGap) begin
        recov_send(recov_acks.pop_front());
        recov_last_release = cycle;
      end
    end
  end

  // RESENDS AGAINST SACK BLOCKS
  // The newest ACK released RecovSackRace cycles before a resend's first
  // beat is in the scoreboard by then. Blocks only grow, so a block of that
  // ACK may neither start inside the resend nor hold its first byte.
  function automatic void recov_check_resend(longint offset, longint stop, longint unsigned start);
    int latest;
    latest = -1;
    foreach (recov_sent[i]) if (recov_sent[i].cycle + RecovSackRace <= start) latest = i;
    if (latest < 0) return;
    recov_checked++;
    for (int unsigned b = 0; b < recov_sent[latest].count; b++) begin
      longint left;
      longint right;
      left = recov_sent[latest].left[b];
      right = recov_sent[latest].right[b];
      if (left == stop) recov_trimmed++;
      if (left > offset && left < stop)
        tx_fail($sformatf("conn %0d: resend [%0d, %0d) runs into SACK block [%0d, %0d) that the peer sent %0d cycles before it",
                          recov_number, offset, stop, left, right, start - recov_sent[latest].cycle));
      if (offset >= left && offset < right)
        tx_fail($sformatf("conn %0d: resend [%0d, %0d) starts inside SACK block [%0d, %0d) that the peer sent %0d cycles before it",
                          recov_number, offset, stop, left, right, start - recov_sent[latest].cycle));
    end
  endfunction

  function automatic void recov_frame_seen(bytes_t frame, longint unsigned start);
    flt_ref_tx_pkg::tx_parsed_t parsed;
    longint offset;
    longint stop;
    parsed = flt_ref_tx_pkg::parse_segment(frame);
    if (!parsed.ok || parsed.payload_length == 0) return;
    if (parsed.h.src_port != tx_conns[recov_number].fields.src_port ||
        parsed.h.dst_port != tx_conns[recov_number].fields.dst_port)
      return;
    offset = tx_offset(recov_number, parsed.h.seq, recov_sent_end);
    stop = offset + parsed.payload_length;
    if (offset < recov_sent_end && recov_sack) recov_check_resend(offset, stop, start);
    if (stop > recov_sent_end) recov_sent_end = stop;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !recov_on) recov_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        if (recov_wire[p].size() == 0) recov_wire_start[p] = cycle;
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) recov_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          if (p == int'(tx_conns[recov_number].port)) recov_frame_seen(recov_wire[p], recov_wire_start[p]);
          recov_wire[p].delete();
        end
      end
    end
  end

  task automatic recov_begin(int unsigned number, bit sack);
    recov_number = number;
    recov_sack = sack;
    recov_release = 1'b0;
    recov_acks.delete();
    recov_sent.delete();
    recov_last_release = 0;
    recov_sent_end = 0;
    recov_checked = 0;
    recov_trimmed = 0;
    recov_on = 1'b1;
  endtask

  // Waits until the connection has made this many resends or timeouts
  task automatic recov_wait(string label, int unsigned number, bit timeouts, int unsigned wanted,
                            longint unsigned timeout);
    longint unsigned begun;
    begun = cycle;
    while ((timeouts ? tx_conns[number].timeouts : tx_conns[number].retransmits) < wanted && cycle - begun < timeout)
      @(negedge clk);
    if ((timeouts ? tx_conns[number].timeouts : tx_conns[number].retransmits) < wanted)
      tx_fail($sformatf("%s: no %s within %0d cycles", label, timeouts ? "timeout" : "resend", timeout));
  endtask

  function automatic longint recov_mss(int unsigned segments);
    return longint'(segments) * 1460;
  endfunction

  // TEST: SEVERAL HOLES IN ONE WINDOW
  // Five of 30 segments are lost, two of them adjacent, and the peer's ACKs
  // are held until the whole window has left. Each partial ACK must bring
  // the next hole exactly once, in order, and nothing else (RFC 6582
  // section 3.2 step 3).
  task automatic test_recov_holes();
    tx_loss_test("recov_holes", {recov_mss(3), recov_mss(8), recov_mss(9), recov_mss(14), recov_mss(22)});
  endtask

  // TEST: GRANTS FAR AHEAD OF THE WIRE
  // Reads answered after 500 to 1,500 cycles with a cwnd of 80 segments put
  // the grants far above the highest byte sent when the third duplicate ACK
  // comes in. Only the send-ring reads show that lead at the ports, so the
  // test asks for at least RecovEdgeLead segments read and not yet sent. The peer ACKs every segment at once. Segments 3,
  // 5 and 6 are lost in one window and segment 40 in a later one. Recovery
  // ends at the first ACK of the bytes sent when it began, so each lost
  // segment goes out twice and no segment goes out after the peer has
  // acknowledged it.
  //
  // The model enters recovery as the third duplicate leaves the peer, so its
  // recover lies at or below the engine's. Holes 5 and 6 lie below both, and
  // hole 40 above both, so either may only be resent when the model says so.
  // RETRIEVE is not compared with the model's cwnd, because the model's
  // FlightSize counts bytes sent, not bytes granted.
  localparam int unsigned RecovEdgeLead = 4;  // segments read ahead of the wire at recovery, at least

  task automatic test_recov_edge();
    int unsigned number;
    longint      holes[$];
    number = 13;
    holes = {recov_mss(3), recov_mss(5), recov_mss(6), recov_mss(40)};
    tx_start("recov_edge");
    host.memory.min_latency = 500;
    host.memory.max_latency = 1500;
    tx_plan(number, 0, 18, 1460, 1'b0, 0, 1'b0);
    conns[number].block.cwnd = 32'd116_800;
    tx_set_peer_window(number, 524_288);
    tx_conns[number].window_field = 16'd2048;  // 512 KiB at scale 8
    tx_conns[number].cwnd_edge = 116_800;
    tx_install_all();
    recov_number = number;
    recov_read_end = 0;
    recov_read_at_entry = -1;
    recov_sent_at_entry = -1;
    recov_edge_watch = 1'b1;
    tx_stale_check = 1'b1;
    foreach (holes[i]) tx_drop_once[tx_key(number, holes[i])] = 1'b1;
    tx_post(number, recov_mss(84));
    tx_wait_delivered("recov_edge", 800_000);
    recov_edge_watch = 1'b0;
    $display("[%0d] FIGURE recov_edge %0d retransmissions, %0d of them of bytes the peer had acknowledged", cycle,
             tx_conns[number].retransmits, tx_stale_resends);
    $display("[%0d] FIGURE recov_edge at recovery: %0d bytes sent, send ring read up to %0d", cycle,
             recov_sent_at_entry, recov_read_at_entry);
    if (recov_read_at_entry < recov_sent_at_entry + recov_mss(RecovEdgeLead))
      tx_fail($sformatf("recov_edge: reads reached %0d with %0d bytes sent at recovery, %0d segments ahead wanted",
                        recov_read_at_entry, recov_sent_at_entry, RecovEdgeLead));
    tx_expect_retransmissions(number, holes);
    tx_finish("recov_edge", holes.size(), 1'b0);
  endtask

  // TEST: FAST RETRANSMISSION LOST
  // Segments 5 and 15 of 16 are lost, and so is the fast retransmission of
  // segment 5, so recovery ends with a timeout. The peer holds the ACK of the
  // timeout resend while three old duplicate ACKs of segment 5 come in. They
  // lie below recover, which the timeout set to the highest byte sent, so
  // they must not start another fast retransmission (RFC 6582 section 4).
  task automatic test_recov_rto();
    int unsigned number;
    int unsigned duplicates;
    string       label;
    number = 8;
    label = "recov_rto";
    tx_start(label, RecovTickCycles, RecovRtoTicks);
    tx_plan(number, 0, 17, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_conns[number].hold = 1'b1;
    tx_drop_once[tx_key(number, recov_mss(5))] = 1'b1;
    tx_drop_once[tx_key(number, recov_mss(15))] = 1'b1;
    tx_post(number, recov_mss(16));
    tx_wait_sent(label, 200_000);
    tx_wait_quiet(2000);

    // lose the fast retransmission
    // An offered edge of zero makes the peer drop the next segment, and the
    // ACK it answers with is discarded.
    tx_release_held(number);
    tx_conns[number].hold = 1'b1;
    tx_conns[number].offered_edge = 0;
    recov_wait(label, number, 1'b0, 1, 100_000);
    if (tx_held.exists(number)) tx_held[number].delete();
    tx_conns[number].offered_edge = tx_conns[number].acked + (longint'(tx_conns[number].window_field) << 8);
    if (tx_conns[number].fast_retransmits != 1)
      tx_fail($sformatf("%s: the first resend was not the fast retransmission the model expects", label));

    // timeout
    recov_wait(label, number, 1'b1, 1, 200_000);
    if (tx_conns[number].delivered != recov_mss(15))
      tx_fail($sformatf("%s: the peer holds %0d bytes in order after the timeout resend, expected %0d", label,
                        tx_conns[number].delivered, recov_mss(15)));

    // old duplicates below recover
    duplicates = tx_conns[number].duplicates_sent;
    repeat (3) begin
      tx_release_ack(number, recov_mss(5));
      repeat (RecovAckGap) @(negedge clk);
    end
    if (tx_conns[number].duplicates_sent != duplicates + 3)
      tx_fail($sformatf("%s: the model takes %0d of the three old ACKs as duplicates", label,
                        tx_conns[number].duplicates_sent - duplicates));
    if (tx_conns[number].retransmits_due != 0 || tx_models[number].in_recovery)
      tx_fail($sformatf("%s: the model enters recovery on duplicates below recover", label));
    repeat (3000) @(negedge clk);

    // one cumulative ACK for everything the peer holds
    if (tx_held.exists(number)) tx_held[number].delete();
    tx_conns[number].hold = 1'b0;
    tx_release_ack(number, tx_conns[number].delivered);
    tx_wait_delivered(label, 200_000);
    if (tx_retx_log[number].size() < 2 || tx_retx_log[number][0] != recov_mss(5) ||
        tx_retx_log[number][1] != recov_mss(5))
      tx_fail($sformatf("%s: the first two resends are not both of segment 5", label));
    $display("[%0d] FIGURE recov_rto %0d fast retransmissions, %0d timeouts, %0d resends, %0d duplicate ACKs",
             cycle, tx_conns[number].fast_retransmits, tx_conns[number].timeouts, tx_conns[number].retransmits,
             tx_conns[number].duplicates_sent);
    tx_finish(label, tx_conns[number].retransmits);
  endtask

  // TEST: SACK BLOCKS WITH THE LOSSES
  // Every post is 1,000 bytes and waits until the one before has left, so
  // each segment is 1,000 bytes while a resend may take an MSS of 1,460.
  // Segments at 5,000, 7,000 and 12,000 are lost. The peer holds its ACKs
  // until all 30 segments have left and then releases them, with the SACK
  // blocks of the moment each was made, one every RecovAckGap cycles. Each
  // resend must stop where a block starts inside it, so it carries exactly
  // the 1,000 lost bytes.
  task automatic test_recov_sack();
    int unsigned     number;
    longint          holes[$];
    longint unsigned begun;
    string           label;
    number = 17;
    label = "recov_sack";
    holes = {5000, 7000, 12000};
    tx_start(label);
    tx_plan(number, 0, 17, 1460, 1'b0, 0, 1'b0);
    conns[number].block.flags[2] = 1'b1;  // SACK permitted
    tx_install_all();
    recov_begin(number, 1'b1);
    tx_conns[number].hold = 1'b1;
    foreach (holes[i]) tx_drop_once[tx_key(number, holes[i])] = 1'b1;
    for (int segment = 0; segment < 30; segment++) begin
      tx_post(number, 1000);
      begun = cycle;
      while (tx_conns[number].sent_end < tx_conns[number].posted && cycle - begun < 20_000) @(negedge clk);
      if (tx_conns[number].sent_end < tx_conns[number].posted) begin
        tx_fail($sformatf("%s: post %0d not sent within 20,000 cycles", label, segment));
        break;
      end
    end
    tx_wait_quiet(2000);

    recov_release = 1'b1;
    tx_wait_delivered(label, 300_000);
    $display("[%0d] FIGURE recov_sack %0d retransmissions, %0d checked against SACK blocks, %0d cut at a block",
             cycle, tx_conns[number].retransmits, recov_checked, recov_trimmed);
    tx_expect_retransmissions(number, holes);
    if (recov_checked < holes.size())
      tx_fail($sformatf("%s: %0d resends had SACK blocks to be checked against, %0d expected", label, recov_checked,
                        holes.size()));
    recov_on = 1'b0;
    tx_finish(label, holes.size());
  endtask

  // DISPATCH
  localparam string RecovTests[4] = '{"recov_holes", "recov_edge", "recov_rto", "recov_sack"};

  function automatic bit is_recov_test(string test);
    foreach (RecovTests[i]) if (RecovTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned recov_code = 0;
  bit          recov_done = 1'b0;

  task automatic run_recov_test(string test);
    foreach (RecovTests[i]) if (RecovTests[i] == test) recov_code = i + 1;
    wait (recov_done);
  endtask

  initial begin
    wait (recov_code == 1);
    test_recov_holes();
    recov_done = 1'b1;
  end

  initial begin
    wait (recov_code == 2);
    test_recov_edge();
    recov_done = 1'b1;
  end

  initial begin
    wait (recov_code == 3);
    test_recov_rto();
    recov_done = 1'b1;
  end

  initial begin
    wait (recov_code == 4);
    test_recov_sack();
    recov_done = 1'b1;
  end
