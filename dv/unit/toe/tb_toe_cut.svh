  // TEST: ACKS THAT LAND INSIDE A SEGMENT BEING READ
  // Connections with a large or a small MSS, and host reads that return
  // late, out of order across IDs and behind AR backpressure. The peer takes
  // every segment but holds its ACKs until a retransmission timeout. Once a
  // timeout resend is on the wire it acknowledges every connection's bytes
  // in steps of odd byte counts, all connections in the same cycles, as a
  // peer does that already holds the bytes of a go-back. Many of those ACKs
  // land inside go-back segments whose reads are issued or under way. The
  // host refills each send ring as soon as a completion reports the new
  // snd_una.
  //
  // A report is the cycle that a receive completion's beat is written to
  // host memory. Checks, besides those of every transmit test:
  // - no send-ring beat wholly below a reported snd_una is read after the
  //   report;
  // - every segment holds the stream bytes of its sequence numbers, with
  //   both checksums right, so a read that lands after a refill shows;
  // - no segment that starts at the MAC more than TxCutReportBound cycles
  //   after a report carries a byte below that snd_una. Only cycles with
  //   tready high count, and every pure ACK, and for new data every
  //   retransmission, that starts on the port in between adds its length in
  //   words. The test fails a connection that sends on the retransmission
  //   path, so every segment is judged as new data.
  // A go-back segment below the model's snd_una is a resend that the rule
  // allows (one that starts within the bound) or one that it fails, so the
  // transmit checks leave it to this file. A segment trimmed to start at an
  // acknowledged snd_una may be shorter than MSS without PSH, and it starts
  // at the highest byte sent when the go-back had passed the first flight.
  localparam int unsigned TxCutTickCycles = 10;
  localparam int unsigned TxCutMinLatency = 200;     // read latency, by default
  localparam int unsigned TxCutMaxLatency = 800;
  localparam int unsigned TxCutArReady = 35;        // percent of cycles with arready, by default
  localparam int unsigned TxCutGapLow = 30;
  localparam int unsigned TxCutGapHigh = 500;
  localparam int unsigned TxCutFastGapLow = 20;
  localparam int unsigned TxCutFastGapHigh = 150;
  localparam int unsigned TxCutFirst = 40;          // number of the first connection of several
  localparam longint      TxCutReportBound = (Ports == 1) ? 640 : 4200;

  // A whole ring leaves within the RTO on either build, so no timeout comes before the flight has left
  localparam int unsigned TxCutRingLog2 = (Ports == 1) ? 16 : 15;
  localparam int unsigned TxCutRtoLow = (Ports == 1) ? 600 : 1100;
  localparam int unsigned TxCutRtoHigh = (Ports == 1) ? 800 : 1400;

  bit              cut_on = 1'b0;
  bit              cut_count = 1'b0;            // another test counts the reports of the connections in cut_conn
  bit              cut_conn[int unsigned];
  longint unsigned cut_read_cycle[longint];     // last AR of each stream beat, by tx_key
  bit              cut_acked[longint];          // offsets of the stepped ACKs, by tx_key
  longint          cut_report_value[int unsigned][$];  // snd_una of each completion write, rising
  longint unsigned cut_report_cycle[int unsigned][$];
  longint unsigned cut_report_ready[int unsigned][$];  // ready cycles of the connection's port by then
  longint unsigned cut_ready[Ports];            // cycles with tready high
  longint unsigned cut_ack_cycle[Ports][$];     // pure ACKs started on each port
  longint          cut_ack_words[Ports][$];
  bytes_t          cut_wire[Ports];
  longint unsigned cut_wire_start[Ports];
  longint unsigned cut_wire_ready[Ports];
  int unsigned     cut_refilled = 0;            // segments carrying bytes the host wrote after a report
  int unsigned     cut_stale_reads = 0;
  int unsigned     cut_late = 0;                // segments below a snd_una reported over the bound before
  int unsigned     cut_behind = 0;              // segments below a snd_una reported within the bound
  longint unsigned cut_behind_worst = 0;
  int unsigned     cut_trims = 0;               // resends that start at a stepped ACK inside a segment

  // Hooks of the transmit checks
  function automatic bit cut_below_una(int unsigned number, longint offset, longint una);
    return cut_on && cut_conn.exists(number) && offset < una;
  endfunction

  function automatic bit cut_trimmed(int unsigned number, longint offset, longint sent_end);
    return cut_on && cut_conn.exists(number) && offset <= sent_end && cut_acked.exists(tx_key(number, offset));
  endfunction

  // snd_una reported before a cycle, 0 for none
  function automatic longint cut_reported_before(int unsigned number, longint unsigned at);
    longint value;
    value = 0;
    if (!cut_report_value.exists(number)) return 0;
    foreach (cut_report_value[number][i]) begin
      if (cut_report_cycle[number][i] >= at) break;
      value = cut_report_value[number][i];
    end
    return value;
  endfunction

  // SEND-RING READS AND COMPLETION WRITES
  // A read taken in the cycle of a completion write is checked against the
  // reports before it, so reads are checked before the write beats are.
  // Write bursts are paired with their data outside the test too, because
  // a burst can be open when the test starts.
  host_addr_t      cut_aw_addr[$];
  int unsigned     cut_aw_beats[$];
  logic [255:0]    cut_w_data[$];
  longint unsigned cut_w_cycle[$];
  logic [Ports-1:0][63:0] cut_w_ready[$];
  int unsigned     cut_w_beat = 0;

  function automatic void cut_ring_read(host_addr_t address, int unsigned beats);
    int unsigned number;
    longint      reported;
    number = int'((address - SendRingArea) >> 24);
    if (!cut_conn.exists(number)) return;
    reported = cut_reported_before(number, cycle);
    for (int unsigned k = 0; k < beats; k++) begin
      longint ring_offset;
      longint beat;
      ring_offset = longint'(address - tx_conns[number].ring_base + 32 * k) % tx_conns[number].ring_bytes;
      if (!tx_ring_beat.exists(tx_key(number, ring_offset))) continue;
      beat = tx_ring_beat[tx_key(number, ring_offset)];
      cut_read_cycle[tx_key(number, beat)] = cycle;
      if (beat + 32 <= reported) begin
        cut_stale_reads++;
        tx_fail($sformatf("conn %0d: send-ring read of stream bytes [%0d, %0d) after a completion write reported snd_una %0d",
                          number, beat, beat + 32, reported));
        break;
      end
    end
  endfunction

  function automatic void cut_completion(logic [255:0] data, longint unsigned at,
                                       logic [Ports-1:0][63:0] ready);
    host_rx_done_t entry;
    int unsigned   number;
    longint        offset;
    longint        last;
    entry = host_decode_rx(data);
    number = entry.conn;
    if (!cut_conn.exists(number) || entry.flags[HostRcTxError]) return;
    last = (cut_report_value[number].size() == 0) ? 0 : cut_report_value[number][$];
    offset = tx_offset(number, entry.snd_una, last);
    if (offset <= last) return;
    cut_report_value[number].push_back(offset);
    cut_report_cycle[number].push_back(at);
    cut_report_ready[number].push_back(ready[tx_conns[number].port]);
  endfunction

  always @(posedge clk) begin
    if (!bench_rst_n) begin
      cut_aw_addr.delete();
      cut_aw_beats.delete();
      cut_w_data.delete();
      cut_w_cycle.delete();
      cut_w_ready.delete();
      cut_w_beat = 0;
    end else begin
      if (cut_on && arvalid && arready && host_addr_t'(araddr) >= SendRingArea)
        cut_ring_read(host_addr_t'(araddr), arlen + 1);

      if (awvalid && awready) begin
        cut_aw_addr.push_back(host_addr_t'(awaddr));
        cut_aw_beats.push_back(awlen + 1);
      end
      if (wvalid && wready) begin
        cut_w_data.push_back(wdata);
        cut_w_cycle.push_back(cycle);
        begin
          logic [Ports-1:0][63:0] ready;
          for (int p = 0; p < Ports; p++) ready[p] = cut_ready[p];
          cut_w_ready.push_back(ready);
        end
      end
      while (cut_aw_addr.size() != 0 && cut_w_data.size() != 0) begin
        host_addr_t address;
        address = cut_aw_addr[0] + host_addr_t'(32 * cut_w_beat);
        if ((cut_on || cut_count) && address >= host.rc_base &&
            address < host.rc_base + (host_addr_t'(32) << host.rc_log2))
          cut_completion(cut_w_data[0], cut_w_cycle[0], cut_w_ready[0]);
        void'(cut_w_data.pop_front());
        void'(cut_w_cycle.pop_front());
        void'(cut_w_ready.pop_front());
        cut_w_beat++;
        if (cut_w_beat == cut_aw_beats[0]) begin
          void'(cut_aw_addr.pop_front());
          void'(cut_aw_beats.pop_front());
          cut_w_beat = 0;
        end
      end
    end
  end

  // SEGMENTS AGAINST THE REPORTS
  // Finds the first report that passed a segment's first byte before the
  // segment started at the MAC. Returns its snd_una, or 0 for none, with the
  // port's ready cycles since the report and the bound that the words of
  // pure ACKs and, for new data, of retransmissions started in between
  // raise.
  function automatic longint cut_report_passed(int unsigned number, int unsigned port, longint offset,
                                               longint unsigned start, longint unsigned ready, bit retx_path,
                                               output longint since, output longint bound);
    since = 0;
    bound = TxCutReportBound;
    if (!cut_report_value.exists(number)) return 0;
    foreach (cut_report_value[number][i]) begin
      longint unsigned from;
      from = cut_report_cycle[number][i];
      if (from >= start) break;
      if (cut_report_value[number][i] > offset) begin
        since = longint'(ready - cut_report_ready[number][i]);
        foreach (cut_ack_cycle[port][k])
          if (cut_ack_cycle[port][k] > from && cut_ack_cycle[port][k] < start) bound += cut_ack_words[port][k];
        if (!retx_path)
          foreach (tx_retx_path_cycle[port][k])
            if (tx_retx_path_cycle[port][k] > from && tx_retx_path_cycle[port][k] < start)
              bound += tx_retx_path_words[port][k];
        return cut_report_value[number][i];
      end
    end
    return 0;
  endfunction

  function automatic void cut_segment_seen(int unsigned port, bytes_t frame, longint unsigned start,
                                           longint unsigned ready);
    flt_ref_tx_pkg::tx_parsed_t parsed;
    int unsigned number;
    string       key;
    longint      offset;
    longint      stop;
    longint      reported;
    longint      since;
    longint      bound;
    parsed = flt_ref_tx_pkg::parse_segment(frame);
    if (!parsed.ok) return;
    if (parsed.payload_length == 0) begin
      cut_ack_cycle[port].push_back(start);
      cut_ack_words[port].push_back((frame.size() + PortBytes - 1) / PortBytes);
      return;
    end
    if (!cut_on) return;
    key = tuple_key(port, parsed.h.dst_ip, parsed.h.src_ip, parsed.h.dst_port, parsed.h.src_port);
    if (!tx_by_tuple.exists(key) || !cut_conn.exists(tx_by_tuple[key])) return;
    number = tx_by_tuple[key];
    offset = tx_offset(number, parsed.h.seq, tx_conns[number].sent_end);
    stop = offset + parsed.payload_length;
    if (cut_acked.exists(tx_key(number, offset)) && offset < tx_conns[number].sent_end) cut_trims++;

    // Name the bytes that a late read took from the refill; the transmit checks fail the segment
    for (int unsigned i = 0; i < parsed.payload_length; i++) begin
      if (frame[parsed.payload_start + i] != tx_byte(number, offset + i)) begin
        int unsigned last;
        last = i;
        for (int unsigned k = i; k < parsed.payload_length; k++)
          if (frame[parsed.payload_start + k] != tx_byte(number, offset + k)) last = k;
        cut_refilled++;
        $display("[%0d] conn %0d: segment [%0d, %0d) carries other bytes in [%0d, %0d], snd_una reported %0d",
                 cycle, number, offset, stop, offset + i, offset + last, cut_reported_before(number, start));
        break;
      end
    end

    reported = cut_report_passed(number, port, offset, start, ready, 1'b0, since, bound);
    if (reported == 0) return;
    if (since > bound) begin
      cut_late++;
      tx_fail($sformatf("conn %0d: segment [%0d, %0d) starts at the MAC %0d ready cycles after a completion write reported snd_una %0d, bound %0d",
                        number, offset, stop, since, reported, bound));
    end else begin
      cut_behind++;
      if (since > cut_behind_worst) cut_behind_worst = since;
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n) cut_ready[p] <= 0;
      else if (tx_tready[p]) cut_ready[p] <= cut_ready[p] + 1;
      if (!bench_rst_n || !(cut_on || cut_count)) cut_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        if (cut_wire[p].size() == 0) begin
          cut_wire_start[p] = cycle;
          cut_wire_ready[p] = cut_ready[p];
        end
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) cut_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          cut_segment_seen(p, cut_wire[p], cut_wire_start[p], cut_wire_ready[p]);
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
    int unsigned     count;
    int unsigned     mss;
    int unsigned     mss_other;
    int unsigned     ip;
    int unsigned     rings;
    int unsigned     ring_log2;
    int unsigned     rto_ticks;
    int unsigned     rto_floor;
    int unsigned     ar_ready;
    int unsigned     latency_low;
    int unsigned     latency_high;
    int unsigned     numbers[];
    longint          targets[];
    longint unsigned rto_seen[];
    bit              active[];
    longint unsigned released_cycle[int unsigned][$];
    longint          released[int unsigned][$];
    longint          ring;
    longint          total;
    longint          port_bytes;
    longint unsigned hold_begun;
    longint unsigned next_step;
    longint unsigned begun;
    longint unsigned report_sum;
    longint unsigned report_worst;
    int unsigned     report_count;
    int unsigned     retransmissions;
    bit              stepping;
    bit              fast;
    bit              done;
    int unsigned     rounds;
    int unsigned     steps;
    int unsigned     ahead;
    int unsigned     into_read;

    // sizes
    if (!$value$plusargs("cut_conns=%d", count)) count = 1;
    if (!$value$plusargs("cut_mss=%d", mss)) mss = $urandom_range(8000, 4000);
    if (!$value$plusargs("cut_mss_other=%d", mss_other)) mss_other = mss;
    if (!$value$plusargs("cut_ip=%d", ip)) ip = 6;
    if (!$value$plusargs("cut_rings=%d", rings)) rings = 3;
    if (!$value$plusargs("cut_ring_log2=%d", ring_log2)) ring_log2 = TxCutRingLog2;
    ring = longint'(1) << ring_log2;
    total = rings * ring;

    // The RTO leaves room for every ring of a port to leave once and a half
    port_bytes = ring * ((count + Ports - 1) / Ports);
    rto_floor = int'((longint'(real'(port_bytes) * 8.0 * ClockMhz / (PortGbps * 1.0e3)) * 3 / 2 +
                      TxCutMaxLatency * 2) / TxCutTickCycles);
    rto_ticks = $urandom_range(TxCutRtoHigh, TxCutRtoLow);
    if (rto_ticks < rto_floor) rto_ticks = rto_floor + $urandom_range(TxCutRtoHigh - TxCutRtoLow);
    tx_start("tx_cut", TxCutTickCycles, rto_ticks, rto_ticks);
    if (!$value$plusargs("cut_latency_low=%d", latency_low)) latency_low = TxCutMinLatency;
    if (!$value$plusargs("cut_latency_high=%d", latency_high)) latency_high = TxCutMaxLatency;
    host.memory.min_latency = latency_low;
    host.memory.max_latency = latency_high;
    if (!$value$plusargs("cut_ar_ready=%d", ar_ready)) ar_ready = TxCutArReady;
    host.memory.ready_percent = ar_ready;

    // connections, IPv4 or IPv6 or both in turn, one MSS or two in turn
    numbers = new[count];
    targets = new[count];
    rto_seen = new[count];
    active = new[count];
    for (int unsigned i = 0; i < count; i++) begin
      bit ipv6;
      numbers[i] = (count == 1) ? 27 : TxCutFirst + i;
      ipv6 = (ip == 6) || (ip == 46 && i % 2 == 1);
      if (count == 1)
        tx_plan(numbers[i], Ports - 1, ring_log2, mss, ipv6, BUILD, BUILD == 0);
      else
        tx_plan(numbers[i], i % Ports, ring_log2, (i % 2 == 0) ? mss : mss_other, ipv6, (i / 2) % 3, i % 4 < 2);
    end
    tx_install_all();
    cut_conn.delete();
    cut_read_cycle.delete();
    cut_acked.delete();
    cut_report_value.delete();
    cut_report_cycle.delete();
    cut_report_ready.delete();
    for (int p = 0; p < Ports; p++) begin
      cut_ack_cycle[p].delete();
      cut_ack_words[p].delete();
    end
    foreach (numbers[i]) begin
      cut_conn[numbers[i]] = 1'b1;
      cut_report_value[numbers[i]] = {};
      cut_report_cycle[numbers[i]] = {};
      cut_report_ready[numbers[i]] = {};
      released[numbers[i]] = {};
      released_cycle[numbers[i]] = {};
    end
    cut_refilled = 0;
    cut_stale_reads = 0;
    cut_late = 0;
    cut_behind = 0;
    cut_behind_worst = 0;
    cut_trims = 0;
    cut_on = 1'b1;
    foreach (numbers[i]) begin
      tx_conns[numbers[i]].hold = 1'b1;
      tx_post(numbers[i], ring);
    end
    $display("[%0d] tx_cut: %0d connections, IPv%0d, MSS %0d and %0d, RTO %0d ticks of %0d cycles, %0d bytes each through a ring of %0d, reads after %0d to %0d cycles, arready %0d %%",
             cycle, count, ip, mss, mss_other, rto_ticks, TxCutTickCycles, total, ring, latency_low, latency_high,
             ar_ready);

    stepping = 1'b0;
    fast = 1'b0;
    next_step = 0;
    rounds = 0;
    steps = 0;
    ahead = 0;
    into_read = 0;
    report_sum = 0;
    report_worst = 0;
    report_count = 0;
    foreach (numbers[i]) begin
      rto_seen[i] = 0;
      active[i] = 1'b0;
    end
    begun = cycle;
    hold_begun = cycle;
    done = 1'b0;
    while (!done && cycle - begun < 400_000) begin
      @(negedge clk);

      // A timeout resend on the wire puts its connection into the stepped
      // ACKs. A connection steps only after its own timeout, so that no
      // timeout races an ACK of its own on the way in.
      foreach (numbers[i]) begin
        if (active[i] || !tx_rto_log.exists(numbers[i]) || tx_rto_log[numbers[i]] == rto_seen[i]) continue;
        if (!stepping) begin
          stepping = 1'b1;
          fast = $urandom_range(1);
          next_step = cycle + $urandom_range(TxCutGapHigh);
        end
        rto_seen[i] = tx_rto_log[numbers[i]];
        targets[i] = tx_conns[numbers[i]].delivered;
        active[i] = 1'b1;
        rounds++;
      end

      // A peer that never sees a timeout acknowledges in steps anyway, so the run ends
      if (!stepping && cycle - hold_begun > 4 * longint'(rto_ticks) * TxCutTickCycles + 20_000) begin
        foreach (numbers[i]) begin
          if (tx_conns[numbers[i]].delivered <= tx_conns[numbers[i]].acked) continue;
          targets[i] = tx_conns[numbers[i]].delivered;
          active[i] = 1'b1;
          stepping = 1'b1;
          fast = 1'b0;
          next_step = cycle;
        end
      end

      if (stepping && cycle >= next_step) begin
        stepping = 1'b0;
        foreach (numbers[i]) begin
          int unsigned number;
          longint offset;
          longint on_wire;
          longint unsigned read_at;
          if (!active[i]) continue;
          number = numbers[i];
          offset = tx_conns[number].acked + cut_step(tx_conns[number].mss, fast);
          if (offset > tx_conns[number].delivered) offset = tx_conns[number].delivered;
          if (offset > tx_conns[number].acked) begin
            on_wire = tx_offset(number, tx_models[number].snd_nxt, tx_conns[number].acked);
            if (offset > on_wire) begin
              ahead++;
              read_at = cut_read_cycle.exists(tx_key(number, (offset - 1) & ~longint'(31))) ?
                        cut_read_cycle[tx_key(number, (offset - 1) & ~longint'(31))] : 0;
              if (read_at + latency_high + 1000 > rto_seen[i]) into_read++;
            end
            if (tx_held.exists(number)) tx_held[number].delete();
            cut_acked[tx_key(number, offset)] = 1'b1;
            tx_release_ack(number, offset);
            released[number].push_back(offset);
            released_cycle[number].push_back(cycle);
            steps++;
          end
          if (tx_conns[number].acked >= targets[i]) active[i] = 1'b0;
          else stepping = 1'b1;
        end
        next_step = cycle + (fast ? $urandom_range(TxCutFastGapHigh, TxCutFastGapLow) :
                                    $urandom_range(TxCutGapHigh, TxCutGapLow));
        if (!stepping) hold_begun = cycle;
      end

      done = 1'b1;
      foreach (numbers[i]) begin
        int unsigned number;
        number = numbers[i];

        // cycles from a stepped ACK to the completion that reports it
        while (released[number].size() != 0 && cut_report_value[number].size() != 0 &&
               cut_report_value[number][$] >= released[number][0]) begin
          longint unsigned delay;
          delay = cycle - released_cycle[number][0];
          report_sum += delay;
          report_count++;
          if (delay > report_worst) report_worst = delay;
          void'(released[number].pop_front());
          void'(released_cycle[number].pop_front());
        end

        // refill up to one ring above the reported snd_una
        if (tx_reported.exists(number) && tx_conns[number].posted < total &&
            tx_reported[number] + ring > tx_conns[number].posted) begin
          longint bytes;
          bytes = tx_reported[number] + ring - tx_conns[number].posted;
          if (bytes > total - tx_conns[number].posted) bytes = total - tx_conns[number].posted;
          tx_post(number, bytes, 1'b1);
        end
        if (tx_conns[number].posted < total || !tx_conn_delivered(number)) done = 1'b0;
      end
    end

    retransmissions = 0;
    foreach (numbers[i]) begin
      int unsigned number;
      number = numbers[i];
      retransmissions += tx_conns[number].retransmits;
      if (tx_conns[number].fast_retransmits + tx_conns[number].probes != 0)
        tx_fail($sformatf("tx_cut: conn %0d sent %0d segments on the retransmission path, which the bound does not count",
                          number, tx_conns[number].fast_retransmits + tx_conns[number].probes));
      if (tx_conns[number].posted < total || !tx_conn_delivered(number))
        tx_fail($sformatf("tx_cut: conn %0d has %0d of %0d bytes acknowledged after %0d cycles", number,
                          tx_conns[number].acked, total, cycle - begun));
    end
    $display("[%0d] FIGURE tx_cut: %0d timeouts, %0d stepped ACKs, %0d ahead of the resend on the wire, %0d of them into bytes read again since the timeout",
             cycle, rounds, steps, ahead, into_read);
    $display("[%0d] FIGURE tx_cut %0d retransmissions, %0d trimmed, %0d behind a report (%0d cycles at most), %0d over the bound of %0d, %0d stale ring reads, %0d segments with refilled bytes",
             cycle, retransmissions, cut_trims, cut_behind, cut_behind_worst, cut_late, TxCutReportBound,
             cut_stale_reads, cut_refilled);
    $display("[%0d] FIGURE tx_cut stepped ACK to the completion write that reports it: %0d cycles on average, %0d at most, over %0d",
             cycle, (report_count == 0) ? 0 : report_sum / report_count, report_worst, report_count);
    if (rounds == 0) tx_fail("tx_cut: no timeout, so no go-back met the stepped ACKs");
    if (into_read == 0) tx_fail("tx_cut: no ACK landed in bytes read for a go-back");

    tx_wait_quiet(2000);
    cut_on = 1'b0;
    tx_finish("tx_cut", retransmissions, 1'b0);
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
