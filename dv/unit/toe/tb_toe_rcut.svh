  // TEST: ACKS THAT STEP INTO A RETRANSMISSION BEING READ
  // One connection with a large MSS and slow host reads that return in any
  // order across IDs. The peer loses clusters of one to three segments,
  // answers with duplicate ACKs (with SACK blocks on a SACK run) and then
  // acknowledges in odd byte steps. A segment marked late reaches the peer
  // once the read of its fast or partial-ACK retransmission has been
  // issued, so the steps land inside a resend whose reads are under way.
  // The host refills the send ring as soon as a completion reports the new
  // snd_una. A segment that starts at the MAC after a completion write is
  // held to the count of doc/interface.rst, Byte rings, with the report
  // capture and count of tx_cut.
  localparam int unsigned TxRcutTickCycles = 10;
  localparam int unsigned TxRcutRtoTicks = (Ports == 1) ? 2500 : 5000;
  localparam int unsigned TxRcutRingLog2 = 16;
  localparam int unsigned TxRcutRings = 3;
  localparam int unsigned TxRcutMinLatency = 400;
  localparam int unsigned TxRcutMaxLatency = 1500;
  localparam int unsigned TxRcutArReady = 20;
  localparam longint      TxRcutAckLatency = 300;   // peer ACK to segmentation, ingress and pipeline
  localparam longint      TxRcutLanded = (Ports == 1) ? 600 : 2000;  // last resend beat to its frame
  localparam longint      TxRcutCycles = 400_000;
  localparam int unsigned TxRcutGapLow = 20;
  localparam int unsigned TxRcutGapHigh = 150;
  localparam longint      TxRcutEgressWait = (Ports == 1) ? 100 : 2800;  // first beat to the egress until the MAC port

  bit              rcut_on = 1'b0;
  int unsigned     rcut_number;
  longint          rcut_ar_resend[int unsigned][$];  // reads in flight by ID, the end of a resend read or -1
  bit              rcut_burst_resend[host_addr_t];   // kind of the last ring burst at each address
  longint          rcut_burst_first[host_addr_t];    // and its first stream byte
  longint unsigned rcut_read_cycle[longint];         // last AR of each stream beat, by tx_key
  longint unsigned rcut_landed = 0;                  // last beat of a resend read returned
  longint          rcut_landed_end = 0;              // highest stream byte of the resend reads returned
  longint          rcut_resent_end = 0;              // highest end of a resend frame
  longint unsigned rcut_resend_start = 0;            // first beat of the last resend frame
  longint          rcut_sent_end = 0;
  bytes_t          rcut_wire[Ports];
  longint unsigned rcut_wire_start[Ports];
  longint unsigned rcut_wire_ready[Ports];
  bit              rcut_wire_resend[Ports];          // the frame on the port resends bytes
  typedef struct {
    int unsigned     port;
    longint          offset;
    longint          stop;
    longint unsigned start;
    longint unsigned ready;
  } rcut_segment_t;
  rcut_segment_t   rcut_pending[$];                 // segments to judge once their path is known
  int unsigned     rcut_late = 0;
  int unsigned     rcut_behind = 0;                   // segments below a snd_una reported within the bound
  longint          rcut_behind_worst = 0;
  int unsigned     rcut_resends = 0;
  int unsigned     rcut_trimmed = 0;

  // Recovery bounds
  // The engine sets recover from the segments handed to the egress when it
  // takes the third duplicate ACK, which the port shows only later. The
  // model takes the highest end that can have been counted, and an ACK
  // between the end already on the port at the release and that bound may
  // end recovery in the engine instead, so its resend is not required.
  longint unsigned rcut_entry_cycle = 0;            // third duplicate released, 0 outside recovery
  longint          rcut_recover_low = 0;            // end of the segments on the port by then
  longint          rcut_wire_stop[Ports];           // end of the frame on the port, -1 until its header is in
  int unsigned     rcut_band_acks = 0;              // ACKs between the two
  int unsigned     rcut_dues_dropped = 0;           // resends due by the model and never sent

  // A resend of snd_una long after the last ACK of new data is the timer's,
  // and the resends still due by the model were dropped by its go-back.
  function automatic int unsigned rcut_due_left(int unsigned number, longint offset, longint una,
                                                longint unsigned start, int unsigned due);
    if (!rcut_on || number != rcut_number || offset != una || !tx_new_ack_cycle.exists(number)) return due;
    if (start < tx_new_ack_cycle[number] + tx_rto_cycles_set / 2) return due;
    rcut_dues_dropped += due;
    return 0;
  endfunction

  // READS
  always @(posedge clk) begin
    if (!rcut_on) begin
      rcut_ar_resend.delete();
    end else begin
      if (rvalid && rready && rlast && rcut_ar_resend.exists(32'(rid)) && rcut_ar_resend[32'(rid)].size() != 0) begin
        longint stop;
        stop = rcut_ar_resend[32'(rid)].pop_front();
        if (stop >= 0) begin
          rcut_landed = cycle;
          if (stop > rcut_landed_end) rcut_landed_end = stop;
        end
      end
      if (arvalid && arready) begin
        host_addr_t address;
        longint     first;
        bit         resend;
        address = host_addr_t'(araddr);
        first = -1;
        if (address >= tx_conns[rcut_number].ring_base &&
            address < tx_conns[rcut_number].ring_base + host_addr_t'(tx_conns[rcut_number].ring_bytes)) begin
          for (int unsigned k = 0; k <= arlen; k++) begin
            longint ring_offset;
            ring_offset = longint'(address - tx_conns[rcut_number].ring_base + 32 * k) %
                          tx_conns[rcut_number].ring_bytes;
            if (tx_ring_beat.exists(tx_key(rcut_number, ring_offset))) begin
              if (k == 0) first = tx_ring_beat[tx_key(rcut_number, ring_offset)];
              rcut_read_cycle[tx_key(rcut_number, tx_ring_beat[tx_key(rcut_number, ring_offset)])] = cycle;
            end
          end
        end
        resend = first >= 0 && first < rcut_sent_end;
        rcut_ar_resend[32'(arid)].push_back(resend ? first + 32 * (longint'(arlen) + 1) : -1);
        if (first >= 0) begin
          rcut_burst_resend[address] = resend;
          rcut_burst_first[address] = first;
        end
      end
    end
  end

  int unsigned     rcut_refilled = 0;
  int unsigned     rcut_bad_sums = 0;
  bit              rcut_trace = 1'b0;

  function automatic bit rcut_sum_bad(const ref bytes_t frame, input flt_ref_tx_pkg::tx_parsed_t parsed);
    flt_ref_tx_pkg::tx_header_t fields;
    int unsigned                tcp_length;
    fields = tx_conns[rcut_number].fields;
    tcp_length = parsed.tcp_header + parsed.payload_length;
    return flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::pseudo_sum(fields, tcp_length) +
                                     flt_ref_tx_pkg::ones_sum(frame, parsed.payload_start - parsed.tcp_header,
                                                              parsed.payload_start + parsed.payload_length)) != 16'hFFFF;
  endfunction

  // SEGMENTS AGAINST THE REPORTS
  // A retransmission below the model's snd_una is judged here by the
  // counted bound, as the ACK that passed it may still be on its way in.
  function automatic bit rcut_below_una(int unsigned number, longint offset, longint una);
    return rcut_on && number == rcut_number && offset < una;
  endfunction

  function automatic void rcut_segment_seen(int unsigned port, bytes_t frame, longint unsigned start,
                                            longint unsigned ready);
    flt_ref_tx_pkg::tx_parsed_t parsed;
    longint offset;
    longint stop;
    parsed = flt_ref_tx_pkg::parse_segment(frame);
    if (!parsed.ok || parsed.payload_length == 0) return;
    if (parsed.h.src_port != tx_conns[rcut_number].fields.src_port) return;
    offset = tx_offset(rcut_number, parsed.h.seq, rcut_sent_end);
    stop = offset + parsed.payload_length;
    if (offset < rcut_sent_end) begin
      rcut_resends++;
      rcut_resend_start = start;
      if (stop > rcut_resent_end) rcut_resent_end = stop;
      if (offset % tx_conns[rcut_number].mss != 0) rcut_trimmed++;
      if (rcut_trace)
        $display("[%0d] trace: resend [%0d, %0d) from cycle %0d, acknowledged %0d, reported %0d", cycle, offset, stop,
                 start, tx_conns[rcut_number].acked, tx_reported.exists(rcut_number) ? tx_reported[rcut_number] : 0);
    end

    // Name the bytes that are not the stream's, and a TCP sum that does not fit the bytes sent
    for (int unsigned i = 0; i < parsed.payload_length; i++) begin
      if (frame[parsed.payload_start + i] != tx_byte(rcut_number, offset + i)) begin
        int unsigned last;
        last = i;
        for (int unsigned k = i; k < parsed.payload_length; k++)
          if (frame[parsed.payload_start + k] != tx_byte(rcut_number, offset + k)) last = k;
        rcut_refilled++;
        $display("[%0d] conn %0d: segment [%0d, %0d) carries other bytes in [%0d, %0d]", cycle, rcut_number, offset,
                 stop, offset + i, offset + last);
        break;
      end
    end
    if (rcut_sum_bad(frame, parsed)) begin
      rcut_bad_sums++;
      $display("[%0d] conn %0d: segment [%0d, %0d) has a TCP checksum that does not match its own bytes", cycle,
               rcut_number, offset, stop);
    end
    rcut_pending.push_back('{port, offset, stop, start, ready});
    if (stop > rcut_sent_end) rcut_sent_end = stop;
  endfunction

  // The transmit checks find a segment's path in the cycle of its last beat
  always @(negedge clk) begin
    while (rcut_on && rcut_pending.size() != 0) begin
      rcut_segment_t segment;
      longint        reported;
      longint        since;
      longint        bound;
      segment = rcut_pending.pop_front();
      if (tx_path_start[segment.port] != segment.start) begin
        tx_fail($sformatf("conn %0d: segment [%0d, %0d) from cycle %0d was not checked as a segment of the connection",
                          rcut_number, segment.offset, segment.stop, segment.start));
        continue;
      end
      reported = cut_report_passed(rcut_number, segment.port, segment.offset, segment.start, segment.ready,
                                   tx_path_retx[segment.port], since, bound);
      if (reported != 0 && since <= bound) begin
        rcut_behind++;
        if (since > rcut_behind_worst) rcut_behind_worst = since;
      end
      if (reported != 0 && since > bound) begin
        rcut_late++;
        tx_fail($sformatf("conn %0d: %s segment [%0d, %0d) starts at the MAC %0d ready cycles after a completion write reported snd_una %0d, bound %0d",
                          rcut_number, tx_path_retx[segment.port] ? "retransmission-path" : "new-data", segment.offset,
                          segment.stop, since, reported, bound));
      end
    end
  end

  function automatic int unsigned rcut_tcp_offset();
    return 14 + 4 * tx_conns[rcut_number].fields.vlans + (tx_conns[rcut_number].fields.ipv6 ? 40 : 20);
  endfunction

  // RECOVER
  function automatic void rcut_raise_recover(longint stop, bit on_port);
    flt_ref_tx_pkg::tx_sender model;
    model = tx_models[rcut_number];
    if (rcut_entry_cycle == 0 || !model.in_recovery) return;
    if (on_port && stop > rcut_recover_low) rcut_recover_low = stop;
    if (stop > tx_offset(rcut_number, model.recover, stop)) begin
      if (rcut_trace)
        $display("[%0d] trace: recover %0d, counted from cycle %0d", cycle, stop, rcut_entry_cycle);
      model.recover = tx_seq(rcut_number, stop);
    end
  endfunction

  function automatic void rcut_header_seen(int unsigned port);
    int unsigned l3;
    int unsigned tcp;
    int unsigned length;
    longint      offset;
    l3 = 14 + 4 * tx_conns[rcut_number].fields.vlans;
    tcp = rcut_tcp_offset();
    rcut_wire_stop[port] = 0;
    if ({rcut_wire[port][tcp], rcut_wire[port][tcp+1]} != tx_conns[rcut_number].fields.src_port) return;
    if (tx_conns[rcut_number].fields.ipv6) length = {rcut_wire[port][l3+4], rcut_wire[port][l3+5]};
    else length = {rcut_wire[port][l3+2], rcut_wire[port][l3+3]} - 20;
    length -= 4 * (rcut_wire[port][tcp+12] >> 4);
    if (length == 0) return;
    offset = tx_offset(rcut_number, {rcut_wire[port][tcp+4], rcut_wire[port][tcp+5], rcut_wire[port][tcp+6],
                                     rcut_wire[port][tcp+7]}, rcut_sent_end);
    rcut_wire_stop[port] = offset + length;
    if (rcut_entry_cycle != 0 && rcut_wire_start[port] <= rcut_entry_cycle + TxRcutAckLatency + TxRcutEgressWait)
      rcut_raise_recover(rcut_wire_stop[port], rcut_wire_start[port] <= rcut_entry_cycle);
  endfunction

  // Called by the peer for every ACK of the connection, before and after the model takes it
  function automatic bit rcut_in_band(int unsigned number, longint offset);
    if (!rcut_on || number != rcut_number || rcut_entry_cycle == 0 || !tx_models[number].in_recovery) return 1'b0;
    return offset >= rcut_recover_low && offset > tx_conns[number].acked &&
           offset < tx_offset(number, tx_models[number].recover, offset);
  endfunction

  function automatic int unsigned rcut_ack_taken(int unsigned number, flt_ref_tx_pkg::tx_ack_result_t result,
                                                 bit band, int unsigned due);
    if (!rcut_on || number != rcut_number) return due;
    if (band) rcut_band_acks++;
    if (result.full) rcut_entry_cycle = 0;
    if (!result.entered) return due;

    // Resends of the last recovery still due were dropped behind its full ACK or coalesced
    rcut_dues_dropped += due - 1;
    rcut_entry_cycle = cycle;
    rcut_recover_low = tx_offset(number, tx_models[number].recover, tx_conns[number].sent_end);
    for (int p = 0; p < Ports; p++)
      if (rcut_wire[p].size() != 0 && rcut_wire_stop[p] > 0) rcut_raise_recover(rcut_wire_stop[p], 1'b1);
    return due;
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !rcut_on) begin
        rcut_wire[p].delete();
        rcut_wire_resend[p] = 1'b0;
        rcut_wire_stop[p] = -1;
      end else if (tx_tvalid[p] && tx_tready[p]) begin
        int unsigned tcp;
        if (rcut_wire[p].size() == 0) begin
          rcut_wire_start[p] = cycle;
          rcut_wire_ready[p] = cut_ready[p];
        end
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) rcut_wire[p].push_back(tx_tdata[p][8*i+:8]);

        // Resend frames are known from their sequence number, long before the last beat
        tcp = rcut_tcp_offset();
        if (rcut_wire_stop[p] < 0 && rcut_wire[p].size() >= tcp + 16) rcut_header_seen(p);
        if (!rcut_wire_resend[p] && rcut_wire[p].size() >= tcp + 8 &&
            {rcut_wire[p][tcp], rcut_wire[p][tcp+1]} == tx_conns[rcut_number].fields.src_port &&
            tx_offset(rcut_number, {rcut_wire[p][tcp+4], rcut_wire[p][tcp+5], rcut_wire[p][tcp+6], rcut_wire[p][tcp+7]},
                      rcut_sent_end) < rcut_sent_end)
          rcut_wire_resend[p] = 1'b1;
        if (tx_tlast[p]) begin
          rcut_segment_seen(p, rcut_wire[p], rcut_wire_start[p], rcut_wire_ready[p]);
          rcut_wire[p].delete();
          rcut_wire_resend[p] = 1'b0;
          rcut_wire_stop[p] = -1;
        end
      end
    end
  end

  // PEER ACKS
  // A step that moves snd_una is held while a resend streams or a frame
  // not yet known has started, while resend beats have landed that have
  // not all left, or while the last reads of a resend are due within the
  // ACK latency. The steps then land in reads that segmentation can still
  // trim. A resend that starts behind a step all the same is judged by the
  // counted bound, not by the model's snd_una.
  //
  // Until every segment that can count towards recover has reached the
  // port, no step reaches the model's recover, so that the model does not
  // leave recovery on a bound that is still to rise.
  function automatic bit rcut_step_safe(longint from, longint to, output bit into_read);
    into_read = 1'b0;
    if (rcut_entry_cycle != 0 && cycle <= rcut_entry_cycle + TxRcutAckLatency + TxRcutEgressWait + 16 &&
        to >= tx_offset(rcut_number, tx_models[rcut_number].recover, to))
      return 1'b0;
    for (int p = 0; p < Ports; p++)
      if (rcut_wire_resend[p] || (rcut_wire[p].size() != 0 && rcut_wire[p].size() < rcut_tcp_offset() + 8)) return 1'b0;

    // Resend reads that landed and have not all left are queued resends, which start too soon to see the step
    if ((rcut_landed > rcut_resend_start || rcut_landed_end > rcut_resent_end + 32) &&
        cycle - rcut_landed < TxRcutLanded)
      return 1'b0;
    for (int i = 0; i < host.memory.ar_pending.size(); i++) begin
      host_addr_t address;
      longint     first;
      longint     stop;
      address = host_addr_t'(host.memory.ar_pending[i].addr);
      if (!rcut_burst_resend.exists(address) || !rcut_burst_resend[address]) continue;
      if (host.memory.ar_pending[i].due < host.memory.cycle + TxRcutAckLatency) return 1'b0;
      first = rcut_burst_first[address];
      stop = first + 32 * longint'(host.memory.ar_pending[i].beats);
      if (first < to && stop > from) into_read = 1'b1;
    end
    return 1'b1;
  endfunction

  // Islands the peer holds above its in-order point, highest first
  function automatic void rcut_blocks(int unsigned number, ref longint left[$], ref longint right[$],
                                      input int unsigned limit);
    longint start;
    longint stop;
    bit     open;
    open = 1'b0;
    foreach (tx_island_end[key]) begin
      longint first;
      longint last;
      if ((key >> 40) != longint'(number)) continue;
      first = key - tx_key(number, 0);
      last = tx_island_end[key];
      if (last <= tx_conns[number].delivered) continue;
      if (first < tx_conns[number].delivered) first = tx_conns[number].delivered;
      if (open && first <= stop) begin
        if (last > stop) stop = last;
      end else begin
        if (open) begin
          left.push_front(start);
          right.push_front(stop);
        end
        start = first;
        stop = last;
        open = 1'b1;
      end
    end
    if (open) begin
      left.push_front(start);
      right.push_front(stop);
    end
    while (left.size() > limit) begin
      void'(left.pop_back());
      void'(right.pop_back());
    end
  endfunction

  // The ACK of tx_release_ack with a SACK option after its other options
  function automatic bytes_t rcut_sack_frame(int unsigned number, bytes_t plain, const ref longint left[$],
                                             const ref longint right[$]);
    flt_ref_tx_pkg::tx_header_t fields;
    bytes_t                     data;
    int unsigned                l3;
    int unsigned                l4;
    int unsigned                tcp_length;
    fields = tx_conns[number].fields;
    l3 = flt_ref_tx_pkg::l2_bytes(fields);
    l4 = l3 + (fields.ipv6 ? 40 : 20);
    tcp_length = flt_ref_tx_pkg::tcp_header_bytes(fields);
    for (int unsigned i = 0; i < l4 + tcp_length; i++) data.push_back(plain[i]);
    data.push_back(8'h01);
    data.push_back(8'h01);
    data.push_back(8'h05);
    data.push_back(8'(2 + 8 * left.size()));
    foreach (left[b]) begin
      flt_ref_tx_pkg::put(data, 128'(tx_seq(number, left[b])), 4);
      flt_ref_tx_pkg::put(data, 128'(tx_seq(number, right[b])), 4);
    end
    tcp_length += 4 + 8 * left.size();

    // lengths and checksums over the longer header
    data[l4+12] = 8'((tcp_length / 4) << 4);
    if (fields.ipv6) begin
      flt_ref_tx_pkg::set16(data, l3 + 4, 16'(tcp_length));
    end else begin
      flt_ref_tx_pkg::set16(data, l3 + 2, 16'(20 + tcp_length));
      flt_ref_tx_pkg::set16(data, l3 + 10, 16'h0);
      flt_ref_tx_pkg::set16(data, l3 + 10, ~flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::ones_sum(data, l3, l3 + 20)));
    end
    flt_ref_tx_pkg::set16(data, l4 + 16, 16'h0);
    flt_ref_tx_pkg::set16(data, l4 + 16,
                          ~flt_ref_tx_pkg::ones_fold(flt_ref_tx_pkg::pseudo_sum(fields, tcp_length) +
                                                     flt_ref_tx_pkg::ones_sum(data, l4, data.size())));
    flt_ref_tx_pkg::finish_frame(data);
    return data;
  endfunction

  int unsigned rcut_sack_acks = 0;
  longint      rcut_sacked_left[$];   // blocks sent to the engine and still above the ACK
  longint      rcut_sacked_right[$];

  // A step never ends inside a block the peer has advertised. The engine
  // keeps such a block and resends from its right edge, which a model
  // without a scoreboard would take for a resend away from snd_una.
  function automatic longint rcut_past_sacked(longint offset);
    bit moved;
    do begin
      moved = 1'b0;
      foreach (rcut_sacked_left[b]) begin
        if (rcut_sacked_left[b] < offset && offset < rcut_sacked_right[b]) begin
          offset = rcut_sacked_right[b];
          moved = 1'b1;
        end
      end
    end while (moved);
    return offset;
  endfunction

  // The frame tx_release_ack queued is swapped in the same time step, before the MAC model can take it
  function automatic void rcut_send_ack(int unsigned number, longint offset, bit with_sack);
    longint      left[$];
    longint      right[$];
    int unsigned port;
    tx_release_ack(number, offset);
    if (rcut_trace) $display("[%0d] trace: ACK %0d", cycle, offset);
    if (!with_sack) return;
    rcut_blocks(number, left, right, tx_conns[number].fields.ts_on ? 3 : 4);
    if (left.size() == 0) return;
    port = tx_conns[number].port;
    port_queue[port][port_queue[port].size()-1] = rcut_sack_frame(number, port_queue[port][port_queue[port].size()-1],
                                                                   left, right);
    rcut_sack_acks++;
    foreach (left[b]) begin
      rcut_sacked_left.push_back(left[b]);
      rcut_sacked_right.push_back(right[b]);
    end
    if (rcut_trace) foreach (left[b]) $display("[%0d] trace:   SACK %0d to %0d", cycle, left[b], right[b]);
  endfunction

  function automatic int unsigned rcut_islands_above(int unsigned number, longint offset);
    int unsigned count;
    count = 0;
    foreach (tx_island_end[key]) if ((key >> 40) == longint'(number) && key - tx_key(number, 0) > offset) count++;
    return count;
  endfunction

  // Odd steps, half of them short
  function automatic longint rcut_step(int unsigned mss);
    if ($urandom_range(1)) return 2 * longint'($urandom_range(mss / 8)) + 1;
    return 2 * longint'($urandom_range(mss / 2, mss / 8)) + 1;
  endfunction

  task automatic test_tx_rcut();
    int unsigned     number;
    int unsigned     mss;
    int unsigned     rings;
    int unsigned     ar_ready;
    int unsigned     latency_low;
    int unsigned     latency_high;
    bit              sack;
    longint          ring;
    longint          total;
    longint          losses[$];        // first transmissions the peer loses, in stream order
    bit              late[$];          // the loss reaches the peer once its resend is being read
    longint          hole;
    longint unsigned hole_cycle;
    bit              hole_filled;
    int unsigned     hole_dups;
    longint unsigned next_release;
    longint unsigned begun;
    bit              recovering;
    int unsigned     clusters;
    int unsigned     recoveries;
    int unsigned     duplicates;
    int unsigned     steps;
    int unsigned     into_read;
    int unsigned     late_arrivals;
    number = 29;
    if (!$value$plusargs("rcut_mss=%d", mss)) mss = $urandom_range(8920, 4000);
    if (!$value$plusargs("rcut_rings=%d", rings)) rings = TxRcutRings;
    if (!$value$plusargs("rcut_latency_low=%d", latency_low)) latency_low = TxRcutMinLatency;
    if (!$value$plusargs("rcut_latency_high=%d", latency_high)) latency_high = TxRcutMaxLatency;
    if (!$value$plusargs("rcut_ar_ready=%d", ar_ready)) ar_ready = TxRcutArReady;
    sack = $test$plusargs("rcut_sack");
    rcut_trace = $test$plusargs("rcut_trace");
    ring = longint'(1) << TxRcutRingLog2;
    total = (rings * ring / mss) * mss;

    tx_start("tx_rcut", TxRcutTickCycles, TxRcutRtoTicks, TxRcutRtoTicks);
    host.memory.min_latency = latency_low;
    host.memory.max_latency = latency_high;
    host.memory.ready_percent = ar_ready;
    tx_plan(number, Ports - 1, TxRcutRingLog2, mss, BUILD == 0, BUILD, 1'b1);
    if (sack) conns[number].block.flags[2] = 1'b1;  // SACK permitted
    tx_install_all();
    rcut_number = number;
    rcut_read_cycle.delete();
    rcut_burst_resend.delete();
    rcut_burst_first.delete();
    rcut_pending.delete();
    cut_conn.delete();
    cut_report_value.delete();
    cut_report_cycle.delete();
    cut_report_ready.delete();
    for (int p = 0; p < Ports; p++) begin
      cut_ack_cycle[p].delete();
      cut_ack_words[p].delete();
    end
    cut_conn[number] = 1'b1;
    cut_report_value[number] = {};
    cut_report_cycle[number] = {};
    cut_report_ready[number] = {};
    cut_count = 1'b1;
    rcut_landed = 0;
    rcut_landed_end = 0;
    rcut_resent_end = 0;
    rcut_resend_start = 0;
    rcut_sent_end = 0;
    rcut_late = 0;
    rcut_behind = 0;
    rcut_behind_worst = 0;
    rcut_resends = 0;
    rcut_trimmed = 0;
    rcut_entry_cycle = 0;
    rcut_recover_low = 0;
    rcut_band_acks = 0;
    rcut_dues_dropped = 0;
    for (int p = 0; p < Ports; p++) rcut_wire_stop[p] = -1;
    rcut_sack_acks = 0;
    rcut_sacked_left.delete();
    rcut_sacked_right.delete();
    rcut_refilled = 0;
    rcut_bad_sums = 0;
    rcut_on = 1'b1;
    tx_ring_check = 1'b1;
    tx_conns[number].hold = 1'b1;
    tx_post(number, (ring / mss) * mss);
    $display("[%0d] tx_rcut: MSS %0d, %0d bytes through a ring of %0d, reads after %0d to %0d cycles, arready %0d %%, %s, report bound %0d cycles",
             cycle, mss, total, ring, latency_low, latency_high, ar_ready, sack ? "SACK" : "no SACK", TxCutReportBound);

    hole = -1;
    hole_cycle = 0;
    hole_filled = 1'b0;
    hole_dups = 0;
    next_release = 0;
    recovering = 1'b0;
    clusters = 0;
    recoveries = 0;
    duplicates = 0;
    steps = 0;
    into_read = 0;
    late_arrivals = 0;
    begun = cycle;
    while ((tx_conns[number].posted < total || !tx_conn_delivered(number)) && cycle - begun < TxRcutCycles) begin
      longint acked;
      longint delivered;
      @(negedge clk);

      // The test releases every ACK itself
      if (tx_held.exists(number)) tx_held[number].delete();
      acked = tx_conns[number].acked;
      delivered = tx_conns[number].delivered;
      if (tx_models[number].in_recovery && !recovering) recoveries++;
      recovering = tx_models[number].in_recovery;

      // losses behind the peer's in-order point are over
      while (losses.size() != 0 && delivered > losses[0]) begin
        tx_drop_once.delete(tx_key(number, losses[0]));
        void'(losses.pop_front());
        void'(late.pop_front());
      end

      // A new cluster ahead of the wire, each loss with three segments behind it
      if (losses.size() == 0 && !recovering) begin
        longint at;
        at = ((rcut_sent_end + 3 * longint'(mss) - 1) / mss) * mss;
        if (at + 4 * longint'(mss) <= tx_conns[number].posted) begin
          int unsigned count;
          count = 1 + $urandom_range(2);
          for (int unsigned k = 0; k < count && at + 4 * longint'(mss) <= tx_conns[number].posted; k++) begin
            losses.push_back(at);
            late.push_back(k == 0 || $urandom_range(1));
            tx_drop_once[tx_key(number, at)] = 1'b1;
            at += longint'(mss) * (1 + $urandom_range(1));
          end
          clusters++;
        end
      end

      // hole at the peer
      if (losses.size() != 0 && acked == delivered && delivered == losses[0]) begin
        if (hole != losses[0]) begin
          hole = losses[0];
          hole_cycle = cycle;
          hole_filled = 1'b0;
          hole_dups = 0;
        end
      end else hole = -1;

      if (cycle >= next_release) begin
        if (acked < delivered) begin
          longint offset;
          bit     landed_in;
          for (int b = rcut_sacked_left.size() - 1; b >= 0; b--) begin
            if (rcut_sacked_right[b] <= acked) begin
              rcut_sacked_left.delete(b);
              rcut_sacked_right.delete(b);
            end
          end
          offset = rcut_past_sacked(acked + rcut_step(mss));
          if (offset > delivered) offset = delivered;
          if (rcut_step_safe(acked, offset, landed_in)) begin
            rcut_send_ack(number, offset, sack && $urandom_range(1));
            steps++;
            if (landed_in) into_read++;
            next_release = cycle + $urandom_range(TxRcutGapHigh, TxRcutGapLow);
          end
        end else if (hole >= 0 && !recovering) begin
          // duplicates, one for each segment held above the hole
          if (hole_dups < rcut_islands_above(number, hole)) begin
            rcut_send_ack(number, acked, sack && $urandom_range(3) != 0);
            hole_dups++;
            duplicates++;
            next_release = cycle + $urandom_range(60, 10);
          end
        end else if (hole >= 0 && late[0] && !hole_filled && rcut_read_cycle.exists(tx_key(number, hole & ~longint'(31))) &&
                     rcut_read_cycle[tx_key(number, hole & ~longint'(31))] > hole_cycle) begin
          // the late segment arrives while its resend is being read
          hole_filled = 1'b1;
          late_arrivals++;
          if (rcut_trace) $display("[%0d] trace: late segment at %0d reaches the peer", cycle, hole);
          tx_arrive(number, hole, hole + mss, 1'b0);
        end
      end

      // refill up to one ring above the reported snd_una, in whole segments
      if (tx_reported.exists(number) && tx_conns[number].posted < total) begin
        longint bytes;
        bytes = ((tx_reported[number] + ring - tx_conns[number].posted) / mss) * mss;
        if (bytes > total - tx_conns[number].posted) bytes = total - tx_conns[number].posted;
        if (bytes > 0) tx_post(number, bytes, 1'b1);
      end
    end
    if (tx_conns[number].posted < total || !tx_conn_delivered(number))
      tx_fail($sformatf("tx_rcut: %0d of %0d bytes acknowledged after %0d cycles", tx_conns[number].acked, total,
                        cycle - begun));
    $display("[%0d] FIGURE tx_rcut MSS %0d: %0d loss clusters, %0d recoveries, %0d duplicate ACKs, %0d with SACK blocks in all, %0d late segments",
             cycle, mss, clusters, recoveries, duplicates, rcut_sack_acks, late_arrivals);
    $display("[%0d] FIGURE tx_rcut %0d stepped ACKs, %0d into a resend being read; %0d resends, %0d trimmed, %0d retransmissions, %0d due by the model and not sent",
             cycle, steps, into_read, rcut_resends, rcut_trimmed, tx_conns[number].retransmits,
             tx_conns[number].retransmits_due);
    $display("[%0d] FIGURE tx_rcut %0d ACKs between the two bounds of recover, %0d resends due by the model dropped by a later recovery or timeout",
             cycle, rcut_band_acks, rcut_dues_dropped);
    $display("[%0d] FIGURE tx_rcut %0d timeouts, %0d stale ring reads, %0d completion writes, %0d segments below a reported snd_una within the bound (%0d ready cycles at most), %0d over the bound of %0d, %0d with other bytes, %0d with a TCP checksum that does not fit them",
             cycle, tx_conns[number].timeouts, tx_stale_reads, cut_report_value[number].size(), rcut_behind,
             rcut_behind_worst, rcut_late, TxCutReportBound, rcut_refilled, rcut_bad_sums);
    if (recoveries == 0) tx_fail("tx_rcut: no fast recovery");
    if (cut_report_value[number].size() == 0) tx_fail("tx_rcut: no completion write reported a new snd_una");
    if (into_read == 0) tx_fail("tx_rcut: no ACK landed in a resend being read");

    tx_wait_quiet(2000);
    rcut_on = 1'b0;
    cut_count = 1'b0;
    tx_finish("tx_rcut", tx_conns[number].retransmits, 1'b0);
  endtask

  // DISPATCH
  function automatic bit is_rcut_test(string test);
    return test == "tx_rcut";
  endfunction

  int unsigned rcut_code = 0;
  bit          rcut_done = 1'b0;

  task automatic run_rcut_test(string test);
    rcut_code = 1;
    wait (rcut_done);
  endtask

  initial begin
    wait (rcut_code == 1);
    test_tx_rcut();
    rcut_done = 1'b1;
  end
