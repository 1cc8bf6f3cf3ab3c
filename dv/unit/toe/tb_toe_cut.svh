  // TEST: ACKS THAT LAND INSIDE A SEGMENT BEING READ
  // One IPv6 connection with a large MSS, so every segment takes several
  // 512-byte reads, and host reads that return late, out of order across IDs
  // and behind AR backpressure. The peer takes every segment but holds its
  // ACKs until the retransmission timeout. Once the timeout resend is on the
  // wire it acknowledges the flight in steps of odd byte counts, as a peer
  // does that already holds the bytes of a go-back. Many of those ACKs land
  // inside a go-back segment whose reads are issued or under way. The host
  // refills the send ring as soon as a completion reports the new snd_una.
  //
  // Checks, besides those of every transmit test:
  // - no send-ring beat below a reported snd_una is read after the report
  //   (the ring-read check of the transmit tests);
  // - every segment holds the stream bytes of its sequence numbers, so a
  //   read that lands after the refill shows on the wire;
  // - no byte that the peer had acknowledged is read again for a resend
  //   more than TxCutAckLatency cycles after that ACK left the peer.
  localparam int unsigned TxCutTickCycles = 10;
  localparam int unsigned TxCutMinLatency = 200;     // read latency, by default
  localparam int unsigned TxCutMaxLatency = 800;
  localparam int unsigned TxCutArReady = 35;        // percent of cycles with arready, by default
  localparam longint      TxCutAckLatency = 300;    // peer ACK to segmentation, ingress and pipeline
  localparam longint      TxCutRace = 2200;         // beyond the longest read, a resend read before its ACK may leave this late
  localparam int unsigned TxCutGapLow = 30;
  localparam int unsigned TxCutGapHigh = 500;
  localparam int unsigned TxCutFastGapLow = 20;
  localparam int unsigned TxCutFastGapHigh = 150;

  // A whole ring leaves within the RTO on either build, so no timeout comes before the flight has left
  localparam int unsigned TxCutRingLog2 = (Ports == 1) ? 16 : 15;
  localparam int unsigned TxCutRtoLow = (Ports == 1) ? 600 : 1100;
  localparam int unsigned TxCutRtoHigh = (Ports == 1) ? 800 : 1400;

  bit              cut_on = 1'b0;
  int unsigned     cut_number;
  longint unsigned cut_read_cycle[longint];  // last AR of each stream beat, by tx_key
  bytes_t          cut_wire[Ports];
  int unsigned     cut_late_resends = 0;
  int unsigned     cut_resent_beats = 0;
  int unsigned     cut_refilled = 0;          // segments carrying bytes the host wrote after a report
  longint          cut_released[$];           // stepped ACKs not yet seen in a completion
  longint unsigned cut_released_cycle[$];
  longint unsigned cut_report_sum = 0;
  longint unsigned cut_report_worst = 0;
  int unsigned     cut_report_count = 0;

  // SEND-RING READ LOG
  always @(posedge clk) begin
    if (cut_on && arvalid && arready && host_addr_t'(araddr) >= SendRingArea &&
        int'((host_addr_t'(araddr) - SendRingArea) >> 24) == cut_number) begin
      for (int unsigned k = 0; k <= arlen; k++) begin
        longint ring_offset;
        ring_offset = longint'(host_addr_t'(araddr) - tx_conns[cut_number].ring_base + 32 * k) %
                      tx_conns[cut_number].ring_bytes;
        if (tx_ring_beat.exists(tx_key(cut_number, ring_offset)))
          cut_read_cycle[tx_key(cut_number, tx_ring_beat[tx_key(cut_number, ring_offset)])] = cycle;
      end
    end
  end

  // RESENDS AGAINST THE PEER'S ACKS
  // A beat that the peer had acknowledged whole may go out again only if it
  // was read before segmentation could know of that ACK.
  function automatic void cut_segment_seen(bytes_t frame);
    flt_ref_tx_pkg::tx_parsed_t parsed;
    longint offset;
    longint stop;
    parsed = flt_ref_tx_pkg::parse_segment(frame);
    if (!parsed.ok || parsed.payload_length == 0) return;
    if (parsed.h.src_port != tx_conns[cut_number].fields.src_port) return;
    offset = tx_offset(cut_number, parsed.h.seq, tx_conns[cut_number].sent_end);
    stop = offset + parsed.payload_length;

    // Name the bytes that a late read took from the refill; the transmit checks fail the segment
    for (int unsigned i = 0; i < parsed.payload_length; i++) begin
      if (frame[parsed.payload_start + i] != tx_byte(cut_number, offset + i)) begin
        int unsigned last;
        last = i;
        for (int unsigned k = i; k < parsed.payload_length; k++)
          if (frame[parsed.payload_start + k] != tx_byte(cut_number, offset + k)) last = k;
        cut_refilled++;
        $display("[%0d] conn %0d: segment [%0d, %0d) carries other bytes in [%0d, %0d], snd_una reported %0d",
                 cycle, cut_number, offset, stop, offset + i, offset + last,
                 tx_reported.exists(cut_number) ? tx_reported[cut_number] : 0);
        break;
      end
    end

    if (stop > tx_conns[cut_number].acked) stop = tx_conns[cut_number].acked;
    for (longint beat = offset & ~longint'(31); beat + 32 <= stop; beat += 32) begin
      longint unsigned acked_at;
      longint unsigned read_at;
      if (beat < offset) continue;
      acked_at = tx_ack_cycle_above(cut_number, beat + 31);
      if (acked_at == 0 || !cut_read_cycle.exists(tx_key(cut_number, beat))) continue;
      read_at = cut_read_cycle[tx_key(cut_number, beat)];
      cut_resent_beats++;
      if (read_at > acked_at + TxCutAckLatency) begin
        cut_late_resends++;
        tx_fail($sformatf("conn %0d: segment at %0d resends stream bytes [%0d, %0d), read at cycle %0d, %0d cycles after the peer acknowledged them",
                          cut_number, offset, beat, beat + 32, read_at, read_at - acked_at));
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !cut_on) cut_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) cut_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          cut_segment_seen(cut_wire[p]);
          cut_wire[p].delete();
        end
      end
    end
  end

  // Odd step sizes, half of them short. Fast rounds step up to two segments
  // at a time, about as fast as the reads of a go-back advance.
  function automatic longint cut_step(int unsigned mss, bit fast);
    if ($urandom_range(1)) return 2 * longint'($urandom_range(mss / 8)) + 1;
    if (fast) return 2 * longint'($urandom_range(mss, mss / 4)) + 1;
    return 2 * longint'($urandom_range(mss / 2, mss / 8)) + 1;
  endfunction

  task automatic test_tx_cut();
    int unsigned     number;
    int unsigned     mss;
    int unsigned     rings;
    int unsigned     rto_ticks;
    int unsigned     ar_ready;
    int unsigned     latency_low;
    int unsigned     latency_high;
    longint          ring;
    longint          total;
    longint          target;
    longint unsigned rto_seen;
    longint unsigned hold_begun;
    longint unsigned next_step;
    longint unsigned begun;
    bit              stepping;
    bit              fast;
    int unsigned     rounds;
    int unsigned     steps;
    int unsigned     ahead;
    int unsigned     into_read;
    number = 27;
    if (!$value$plusargs("cut_mss=%d", mss)) mss = $urandom_range(8000, 4000);
    if (!$value$plusargs("cut_rings=%d", rings)) rings = 3;
    ring = longint'(1) << TxCutRingLog2;
    total = rings * ring;
    rto_ticks = $urandom_range(TxCutRtoHigh, TxCutRtoLow);
    tx_start("tx_cut", TxCutTickCycles, rto_ticks, rto_ticks);
    if (!$value$plusargs("cut_latency_low=%d", latency_low)) latency_low = TxCutMinLatency;
    if (!$value$plusargs("cut_latency_high=%d", latency_high)) latency_high = TxCutMaxLatency;
    host.memory.min_latency = latency_low;
    host.memory.max_latency = latency_high;
    if (!$value$plusargs("cut_ar_ready=%d", ar_ready)) ar_ready = TxCutArReady;
    host.memory.ready_percent = ar_ready;
    tx_plan(number, Ports - 1, TxCutRingLog2, mss, 1'b1, BUILD, BUILD == 0);
    tx_install_all();
    cut_number = number;
    cut_read_cycle.delete();
    cut_late_resends = 0;
    cut_resent_beats = 0;
    cut_refilled = 0;
    cut_released.delete();
    cut_released_cycle.delete();
    cut_report_sum = 0;
    cut_report_worst = 0;
    cut_report_count = 0;
    cut_on = 1'b1;
    tx_ring_check = 1'b1;
    tx_race_cycles = longint'(latency_high) + TxCutRace;
    tx_conns[number].hold = 1'b1;
    tx_post(number, ring);
    $display("[%0d] tx_cut: MSS %0d, RTO %0d ticks of %0d cycles, %0d bytes through a ring of %0d, reads after %0d to %0d cycles, arready %0d %%",
             cycle, mss, rto_ticks, TxCutTickCycles, total, ring, latency_low, latency_high, ar_ready);

    rto_seen = 0;
    stepping = 1'b0;
    fast = 1'b0;
    target = 0;
    next_step = 0;
    rounds = 0;
    steps = 0;
    ahead = 0;
    into_read = 0;
    begun = cycle;
    hold_begun = cycle;
    while ((tx_conns[number].posted < total || !tx_conn_delivered(number)) && cycle - begun < 400_000) begin
      @(negedge clk);

      // a timeout resend on the wire opens a round of stepped ACKs
      if (!stepping && tx_rto_log.exists(number) && tx_rto_log[number] != rto_seen) begin
        rto_seen = tx_rto_log[number];
        stepping = 1'b1;
        rounds++;
        target = tx_conns[number].delivered;
        fast = $urandom_range(1);
        next_step = cycle + $urandom_range(TxCutGapHigh);
      end

      // A peer that never sees a timeout acknowledges in steps anyway, so the run ends
      if (!stepping && tx_conns[number].delivered > tx_conns[number].acked &&
          cycle - hold_begun > 4 * longint'(rto_ticks) * TxCutTickCycles + 20_000) begin
        stepping = 1'b1;
        target = tx_conns[number].delivered;
        fast = 1'b0;
        next_step = cycle;
      end

      if (stepping && cycle >= next_step) begin
        longint offset;
        longint on_wire;
        longint unsigned read_at;
        offset = tx_conns[number].acked + cut_step(mss, fast);
        if (offset > tx_conns[number].delivered) offset = tx_conns[number].delivered;
        if (offset > tx_conns[number].acked) begin
          on_wire = tx_offset(number, tx_models[number].snd_nxt, tx_conns[number].acked);
          if (offset > on_wire) begin
            ahead++;
            read_at = cut_read_cycle.exists(tx_key(number, (offset - 1) & ~longint'(31))) ?
                      cut_read_cycle[tx_key(number, (offset - 1) & ~longint'(31))] : 0;
            if (read_at + latency_high + 1000 > rto_seen) into_read++;
          end
          if (tx_held.exists(number)) tx_held[number].delete();
          tx_release_ack(number, offset);
          cut_released.push_back(offset);
          cut_released_cycle.push_back(cycle);
          steps++;
        end
        next_step = cycle + (fast ? $urandom_range(TxCutFastGapHigh, TxCutFastGapLow) :
                                    $urandom_range(TxCutGapHigh, TxCutGapLow));
        if (tx_conns[number].acked >= target) begin
          stepping = 1'b0;
          hold_begun = cycle;
        end
      end

      // cycles from a stepped ACK to the completion that reports it
      while (cut_released.size() != 0 && tx_reported.exists(number) && tx_reported[number] >= cut_released[0]) begin
        longint unsigned delay;
        delay = cycle - cut_released_cycle[0];
        cut_report_sum += delay;
        cut_report_count++;
        if (delay > cut_report_worst) cut_report_worst = delay;
        void'(cut_released.pop_front());
        void'(cut_released_cycle.pop_front());
      end

      // refill up to one ring above the reported snd_una
      if (tx_reported.exists(number) && tx_conns[number].posted < total &&
          tx_reported[number] + ring > tx_conns[number].posted) begin
        longint bytes;
        bytes = tx_reported[number] + ring - tx_conns[number].posted;
        if (bytes > total - tx_conns[number].posted) bytes = total - tx_conns[number].posted;
        tx_post(number, bytes, 1'b1);
      end
    end
    if (tx_conns[number].posted < total || !tx_conn_delivered(number))
      tx_fail($sformatf("tx_cut: %0d of %0d bytes acknowledged after %0d cycles", tx_conns[number].acked, total,
                        cycle - begun));
    $display("[%0d] FIGURE tx_cut MSS %0d: %0d timeouts, %0d stepped ACKs, %0d ahead of the resend on the wire, %0d of them into bytes read again since the timeout",
             cycle, mss, rounds, steps, ahead, into_read);
    $display("[%0d] FIGURE tx_cut %0d retransmissions, %0d resends behind their ACK, %0d acknowledged beats resent, %0d read late, %0d stale ring reads, %0d segments with refilled bytes",
             cycle, tx_conns[number].retransmits, tx_raced, cut_resent_beats, cut_late_resends, tx_stale_reads,
             cut_refilled);
    $display("[%0d] FIGURE tx_cut stepped ACK to its completion: %0d cycles on average, %0d at most, over %0d",
             cycle, (cut_report_count == 0) ? 0 : cut_report_sum / cut_report_count, cut_report_worst,
             cut_report_count);
    if (rounds == 0) tx_fail("tx_cut: no timeout, so no go-back met the stepped ACKs");
    if (into_read == 0) tx_fail("tx_cut: no ACK landed in bytes read for a go-back");

    // Resends that left behind their ACK are go-back segments, which no counter takes as a timeout
    tx_wait_quiet(2000);
    tx_conns[number].timeouts -= tx_raced;
    cut_on = 1'b0;
    tx_finish("tx_cut", tx_conns[number].retransmits, 1'b0);
  endtask

  // DISPATCH
  function automatic bit is_cut_test(string test);
    return test == "tx_cut";
  endfunction

  int unsigned cut_code = 0;
  bit          cut_done = 1'b0;

  task automatic run_cut_test(string test);
    cut_code = 1;
    wait (cut_done);
  endtask

  initial begin
    wait (cut_code == 1);
    test_tx_cut();
    cut_done = 1'b1;
  end
