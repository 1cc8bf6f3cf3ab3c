  // TEST: RETRANSMISSION TIMER AT THE PORTS
  // The testbench keeps its own copy of the timer of one connection. The
  // timer starts when a segment with data leaves while every byte sent
  // before it is acknowledged, restarts with each ACK of new data, stops when
  // every byte sent is acknowledged, and its interval doubles at each timeout
  // up to RTO_MAX. A timeout stops it until the segment that resends snd_una
  // leaves or an ACK of new data comes (doc/interface.rst, transmit section).
  // A segment leaves when segmentation hands its first beat to the egress,
  // up to one frame time of the port before its first beat at the MAC, so
  // the copy keeps the deadline and how much sooner the engine may fire.
  // The model takes a timeout when this copy expires, and the peer releases
  // an ACK only where it reaches the engine before the earliest firing, so
  // the engine and the model see the same timeouts. TX_RETRANSMITS and
  // counter 4 are compared with the model's.
  //
  // The held-ACK tests do not compare cwnd and ssthresh at RETRIEVE. Segments
  // of the first flight still leave after a timeout and raise the model's
  // snd_nxt, where the engine's FlightSize counts only what it granted since.
  localparam int unsigned TimerTickCycles = 10;
  localparam longint      TimerAckLatency = 300;  // released ACK to the connection pipeline
  localparam longint      TimerFiring = 128;      // tick rounding, arm and firing latency of the timer
  localparam longint      TimerEarly = 100;       // a resend may come this much sooner, beyond tick rounding
  localparam longint      TimerLate = 600;        // firing, read and egress of a resend, its last beat
  localparam longint      TimerGoBackRace = 1200; // ACK latency, the longest read and egress of a go-back read before it
  localparam longint      TimerFrameCycles = longint'((1460 + 78) * 8 * ClockMhz / (PortGbps * 1000.0)) + 1;

  longint unsigned timer_deadline = 0;    // 0 while stopped
  longint unsigned timer_spread = 0;      // the engine may fire this much before the deadline
  longint unsigned timer_una_resend = 0;  // first beat of the last resend of snd_una
  longint unsigned timer_interval = 0;    // present RTO in cycles
  longint unsigned timer_interval_max = 0;
  longint unsigned timer_flight_seen = 0;
  longint unsigned timer_released = 0;    // last ACK of new data released
  bit              timer_wait_resend = 0; // stopped by a timeout until the resend of snd_una leaves
  longint unsigned timer_fired[$];        // cycles of the model's timeouts
  longint          timer_fired_sent[$];   // highest offset on the wire at each of them
  longint unsigned timer_resend_cycles[$];   // first beat of each resend
  longint          timer_behind = -1;     // highest offset sent when the first resend left
  longint          timer_resend_offsets[$];
  int unsigned     timer_resends_seen = 0;
  bit              timer_trace = 1'b0;    // log each timeout, ACK and TX_RETRANSMITS step
  logic [31:0]     timer_counter_seen = 0;
  localparam logic [15:0] TimerRegRetransmits = 16'h164;

  function automatic void timer_reset(int unsigned rto_ticks, int unsigned rto_max_ticks);
    timer_deadline = 0;
    timer_spread = 0;
    timer_una_resend = 0;
    timer_interval = longint'(rto_ticks) * TimerTickCycles;
    timer_interval_max = longint'(rto_max_ticks) * TimerTickCycles;
    timer_flight_seen = 0;
    timer_released = 0;
    timer_wait_resend = 0;
    timer_fired.delete();
    timer_fired_sent.delete();
    timer_resend_cycles.delete();
    timer_resend_offsets.delete();
    timer_resends_seen = 0;
  endfunction

  // Starts the timer copy from a segment that left, seen at the MAC port
  function automatic void timer_start_at(longint unsigned start);
    timer_deadline = start + timer_interval + TimerFiring;
    timer_spread = 2 * TimerFiring + TimerFrameCycles;
  endfunction

  // One cycle of the timer copy, after the segments of the cycle were seen
  function automatic void timer_step(int unsigned number);
    // start by a flight
    if (tx_flight_cycle.exists(number) && tx_flight_cycle[number] != timer_flight_seen) begin
      timer_flight_seen = tx_flight_cycle[number];
      timer_start_at(timer_flight_seen);
      if (timer_released != 0 && timer_released + TimerAckLatency > timer_flight_seen) begin
        timer_deadline = timer_released + TimerAckLatency + timer_interval + TimerFiring;
        timer_spread = TimerAckLatency + 2 * TimerFiring + TimerFrameCycles;
      end
    end

    // expiry
    if (timer_deadline != 0 && cycle >= timer_deadline) begin
      longint unsigned earliest;
      earliest = timer_deadline - timer_spread;
      timer_deadline = 0;
      if (tx_models[number].timeout()) begin
        tx_conns[number].timeouts++;
        tx_rto_log[number] = cycle;
        timer_fired.push_back(cycle);
        timer_fired_sent.push_back(tx_conns[number].sent_end);
        if (timer_trace)
          $display("[%0d] timer: model timeout %0d, snd_una %0d, sent to %0d, delivered %0d, next interval %0d",
                   cycle, timer_fired.size(), tx_conns[number].acked, tx_conns[number].sent_end,
                   tx_conns[number].delivered, timer_interval);
        timer_interval = (2 * timer_interval > timer_interval_max) ? timer_interval_max : 2 * timer_interval;
        timer_wait_resend = 1'b1;

        // The engine fired sooner and its resend of snd_una is already out
        if (timer_una_resend >= earliest) begin
          timer_start_at(timer_una_resend);
          timer_wait_resend = 1'b0;
        end
      end
    end

    // resends on the wire
    while (tx_retx_log.exists(number) && timer_resends_seen < tx_retx_log[number].size()) begin
      longint unsigned start;
      start = tx_retx_start[number][timer_resends_seen];
      if (timer_trace)
        $display("[%0d] timer: resend at %0d from cycle %0d, model snd_una %0d", cycle,
                 tx_retx_log[number][timer_resends_seen], start, tx_conns[number].acked);
      if (tx_retx_log[number][timer_resends_seen] <= tx_conns[number].acked) begin
        timer_una_resend = start;
        if (timer_wait_resend && timer_deadline == 0) begin
          timer_start_at(start);
          timer_wait_resend = 1'b0;
        end
      end
      timer_resend_offsets.push_back(tx_retx_log[number][timer_resends_seen]);
      timer_resend_cycles.push_back(start);
      timer_resends_seen++;
    end
  endfunction

  // An ACK released now reaches the engine before the running timer can fire
  function automatic bit timer_ack_clear();
    return timer_deadline == 0 || cycle + TimerAckLatency + TimerFiring < timer_deadline - timer_spread;
  endfunction

  // Releases one ACK of new data, which restarts or stops the timer copy.
  function automatic void timer_release(int unsigned number, longint offset);
    if (offset <= tx_conns[number].acked) return;
    if (tx_held.exists(number)) tx_held[number].delete();
    tx_release_ack(number, offset);
    timer_released = cycle;
    if (timer_trace)
      $display("[%0d] timer: ACK %0d released, sent to %0d", cycle, offset, tx_conns[number].sent_end);
    timer_wait_resend = 1'b0;
    if (tx_conns[number].sent_end > tx_conns[number].acked) begin
      timer_deadline = cycle + TimerAckLatency + timer_interval + TimerFiring;
      timer_spread = TimerAckLatency + 2 * TimerFiring;
    end else timer_deadline = 0;
  endfunction

  // Refills the send ring up to one ring above the reported snd_una.
  task automatic timer_refill(int unsigned number, longint ring, longint total);
    longint bytes;
    if (!tx_reported.exists(number) || tx_conns[number].posted >= total ||
        tx_reported[number] + ring <= tx_conns[number].posted)
      return;
    bytes = tx_reported[number] + ring - tx_conns[number].posted;
    if (bytes > total - tx_conns[number].posted) bytes = total - tx_conns[number].posted;
    tx_post(number, bytes, 1'b1);
  endtask

  // HELD ACKS
  // The peer takes every segment and holds its ACKs. After the first
  // hold_timeouts timeouts, and after each later one, it releases one
  // cumulative ACK of what it holds, delay_low to delay_high cycles after
  // the model's timeout. The host refills the ring behind the completions.
  task automatic timer_hold_test(string label, int unsigned number, int unsigned ring_log2, int unsigned rings,
                                 int unsigned rto_ticks, int unsigned rto_max_ticks, int unsigned hold_timeouts,
                                 int unsigned delay_low, int unsigned delay_high, longint unsigned limit);
    longint          ring;
    longint          total;
    longint unsigned release_at;
    longint unsigned begun;
    int unsigned     fired_seen;
    int unsigned     skipped;
    ring = longint'(1) << ring_log2;
    total = rings * ring;
    tx_start(label, TimerTickCycles, rto_ticks, rto_max_ticks);
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    tx_plan(number, Ports - 1, ring_log2, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    timer_reset(rto_ticks, rto_max_ticks);
    timer_trace = $test$plusargs("timer_trace");
    tx_ring_check = 1'b1;
    tx_race_cycles = TimerGoBackRace;
    tx_timer_timeouts = 1'b1;
    tx_conns[number].hold = 1'b1;
    tx_post(number, ring);
    $display("[%0d] %s: RTO %0d to %0d ticks of %0d cycles, %0d bytes through a ring of %0d, first ACK after %0d timeouts",
             cycle, label, rto_ticks, rto_max_ticks, TimerTickCycles, total, ring, hold_timeouts);

    release_at = 0;
    fired_seen = 0;
    skipped = 0;
    timer_behind = -1;
    begun = cycle;
    while ((tx_conns[number].posted < total || !tx_conn_delivered(number)) && cycle - begun < limit) begin
      @(negedge clk);
      timer_step(number);

      // one cumulative ACK after the timeouts
      if (timer_fired.size() != fired_seen) begin
        fired_seen = timer_fired.size();
        if (fired_seen >= hold_timeouts) release_at = cycle + $urandom_range(delay_high, delay_low);
      end
      // A go-back that left meanwhile may have restarted the timer. An ACK
      // that could meet its expiry is dropped, and the next timeout brings
      // the next one.
      if (release_at != 0 && cycle >= release_at) begin
        release_at = 0;
        if (timer_ack_clear()) timer_release(number, tx_conns[number].delivered);
        else skipped++;
      end

      // go-back queued behind the flight
      if (timer_fired.size() != 0 && timer_behind < 0 && timer_resends_seen != 0) timer_behind = tx_conns[number].sent_end;

      timer_refill(number, ring, total);

      // TX_RETRANSMITS steps, read between cycles of the loop
      if (timer_trace && cycle % 64 == 0) begin
        logic [31:0] value;
        reg_read(TimerRegRetransmits, value);
        if (value != timer_counter_seen) $display("[%0d] timer: TX_RETRANSMITS %0d", cycle, value);
        timer_counter_seen = value;
      end
    end
    $display("[%0d] FIGURE %s: first go-back after the flight had left to %0d, %0d sent at the first timeout, %0d ACKs dropped near a deadline",
             cycle, label, timer_behind, (timer_fired_sent.size() != 0) ? timer_fired_sent[0] : 0, skipped);
    if (tx_conns[number].posted < total || !tx_conn_delivered(number))
      tx_fail($sformatf("%s: %0d of %0d bytes acknowledged after %0d cycles", label, tx_conns[number].acked,
                        total, cycle - begun));
  endtask

  function automatic int unsigned timer_count(longint offsets[$], longint offset);
    int unsigned count;
    count = 0;
    foreach (offsets[i]) if (offsets[i] == offset) count++;
    return count;
  endfunction

  task automatic timer_report(string label, int unsigned number);
    $display("[%0d] FIGURE %s: %0d timeouts of the model, %0d retransmissions (%0d at offset 0), %0d go-backs behind their ACK, %0d stale ring reads",
             cycle, label, tx_conns[number].timeouts, tx_conns[number].retransmits,
             timer_count(timer_resend_offsets, 0), tx_raced, tx_stale_reads);
  endtask

  // TEST: A SEND RING LONGER THAN THE RTO
  // A whole ring takes longer on the wire than the RTO, so the first
  // timeout comes while the flight is still leaving and its go-back waits
  // behind it. The RTO is fixed (RTO_MAX equal to RTO_MIN). The peer
  // acknowledges what it holds after each timeout, the host refills the
  // ring behind the completions, and two rings go through.
  task automatic test_timer_ring();
    int unsigned number;
    int unsigned rto_ticks;
    number = 41;
    if (!$value$plusargs("timer_rto=%d", rto_ticks))
      rto_ticks = (Ports == 1) ? $urandom_range(250, 150) : $urandom_range(450, 250);
    timer_hold_test("tx_timer_ring", number, (Ports == 1) ? 16 : 15, 2, rto_ticks, rto_ticks, 1, 0, 1500,
                    600_000);
    timer_report("tx_timer_ring", number);
    if (tx_conns[number].timeouts == 0) tx_fail("tx_timer_ring: no timeout");
    else if (timer_behind <= timer_fired_sent[0])
      tx_fail($sformatf("tx_timer_ring: the flight had left (to %0d) before the first timeout", timer_fired_sent[0]));
    tx_wait_quiet(2000);
    tx_finish("tx_timer_ring", tx_conns[number].retransmits, 1'b0);
  endtask

  // TEST: TIMEOUTS WHILE THE GO-BACK WAITS BEHIND THE FLIGHT
  // The RTO is about a quarter of the ring's wire time, so the first
  // timeout comes while most of the ring is still granted in segmentation,
  // and its go-back leaves behind those grants. The timer then runs the
  // doubled interval from the go-back, and the peer holds its ACKs across
  // that second timeout too. It acknowledges what it holds 100 to 400
  // cycles after the second, while the second go-back may be read. A
  // go-back read before that ACK arrived may still leave, within
  // TimerGoBackRace of it.
  task automatic test_timer_queued();
    int unsigned number;
    int unsigned rto_ticks;
    number = 42;
    rto_ticks = $urandom_range(170, 130);
    timer_hold_test("tx_timer_queued", number, (Ports == 1) ? 17 : 16, 1, rto_ticks, 2 * rto_ticks, 2, 100, 400,
                    400_000);
    timer_report("tx_timer_queued", number);
    if (timer_fired.size() < 2) tx_fail("tx_timer_queued: fewer than two timeouts");
    else if (timer_behind <= timer_fired_sent[0] + longint'(tx_conns[number].mss))
      tx_fail($sformatf("tx_timer_queued: the first go-back left with the flight sent to %0d, %0d at the timeout",
                        timer_behind, timer_fired_sent[0]));
    tx_wait_quiet(2000);
    tx_finish("tx_timer_queued", tx_conns[number].retransmits, 1'b0);
  endtask

  // TEST: BACKOFF
  // Four segments, and the peer holds its ACKs over five timeouts. The
  // resends of the segment at snd_una must come RTO, 2 RTO, 4 RTO and then
  // RTO_MAX apart, with RTO_MAX at four times RTO_MIN.
  localparam int unsigned TimerDoubleTicks = 100;
  localparam int unsigned TimerDoubleTimeouts = 5;

  task automatic test_timer_double();
    int unsigned     number;
    longint unsigned interval;
    longint unsigned flight;
    longint unsigned begun;
    longint          zeros[$];
    number = 43;
    tx_start("tx_timer_double", TimerTickCycles, TimerDoubleTicks, 4 * TimerDoubleTicks);
    tx_plan(number, Ports - 1, 16, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    timer_reset(TimerDoubleTicks, 4 * TimerDoubleTicks);
    tx_stale_check = 1'b1;
    tx_timer_timeouts = 1'b1;
    tx_conns[number].hold = 1'b1;
    tx_post(number, 4 * 1460);

    begun = cycle;
    while (timer_fired.size() < TimerDoubleTimeouts && cycle - begun < 200_000) begin
      @(negedge clk);
      timer_step(number);
    end
    repeat (TimerLate) begin
      @(negedge clk);
      timer_step(number);
    end
    timer_release(number, tx_conns[number].delivered);
    tx_wait_delivered("tx_timer_double", 100_000);
    repeat (2000) @(negedge clk);
    timer_step(number);
    timer_report("tx_timer_double", number);

    // intervals
    flight = tx_flight_cycle.exists(number) ? tx_flight_cycle[number] : 0;
    interval = longint'(TimerDoubleTicks) * TimerTickCycles;
    for (int i = 0; i < TimerDoubleTimeouts; i++) zeros.push_back(0);
    tx_expect_retransmissions(number, zeros);
    for (int i = 0; i < timer_resend_cycles.size() && i < TimerDoubleTimeouts; i++) begin
      longint unsigned from;
      longint          seen;
      from = (i == 0) ? flight : timer_resend_cycles[i-1];
      seen = longint'(timer_resend_cycles[i] - from);
      $display("[%0d] FIGURE tx_timer_double timeout %0d: %0d cycles, RTO %0d cycles", cycle, i + 1, seen, interval);
      if (seen + 2 * TimerTickCycles + TimerEarly < longint'(interval) ||
          seen > longint'(interval) + 2 * TimerTickCycles + TimerLate)
        tx_fail($sformatf("tx_timer_double: resend %0d comes %0d cycles after the %s, RTO is %0d cycles", i + 1,
                          seen, (i == 0) ? "flight left" : "resend before it", interval));
      interval = (2 * interval > 4 * TimerDoubleTicks * TimerTickCycles) ? 4 * TimerDoubleTicks * TimerTickCycles :
                 2 * interval;
    end
    tx_finish("tx_timer_double", tx_conns[number].retransmits);
  endtask

  // TEST: SLOW READS
  // Reads return after 500 to 1,500 cycles behind arready at 10 %, so each
  // flight leaves long after its grant, and the RTO of 2,000 cycles is only
  // a little longer than one segment's read. The peer acknowledges every
  // segment at once, so no timeout may come at all.
  localparam int unsigned TimerSlowTicks = 100;
  localparam int unsigned TimerSlowTickCycles = 20;

  task automatic test_timer_slow();
    int unsigned number;
    number = 44;
    tx_start("tx_timer_slow", TimerSlowTickCycles, TimerSlowTicks, TimerSlowTicks);
    host.memory.min_latency = 500;
    host.memory.max_latency = 1500;
    host.memory.ready_percent = 10;
    tx_plan(number, Ports - 1, 18, 4000, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_stale_check = 1'b1;
    tx_timer_check = 1'b1;
    tx_timer_floor = longint'(TimerSlowTicks * TimerSlowTickCycles) - TimerFiring;
    tx_post(number, 30 * 4000);
    tx_wait_delivered("tx_timer_slow", 300_000);
    $display("[%0d] FIGURE tx_timer_slow %0d timeouts, %0d early, %0d retransmissions", cycle,
             tx_conns[number].timeouts, tx_early_timeouts, tx_conns[number].retransmits);
    tx_expect_retransmissions(number, tx_none);
    tx_finish("tx_timer_slow", 0);
  endtask

  // TEST: AN ACK JUST BEFORE THE DEADLINE
  // The peer holds its ACKs and releases one more segment's worth each time
  // the timer is about to expire: the first TimerNearLead cycles before the
  // flight's deadline, and each later one TimerNearStep cycles before the
  // deadline that the ACK before it set. Each ACK of new data restarts the
  // timer, so no timeout may come.
  localparam int unsigned TimerNearTicks = 200;
  localparam longint      TimerNearLead = TimerAckLatency + 100;
  localparam longint      TimerNearStep = 100;
  localparam int unsigned TimerNearSegments = 8;

  task automatic test_timer_near();
    int unsigned     number;
    longint unsigned interval;
    longint unsigned release_at;
    longint unsigned begun;
    longint          mss;
    number = 45;
    mss = 1460;
    interval = longint'(TimerNearTicks) * TimerTickCycles;
    tx_start("tx_timer_near", TimerTickCycles, TimerNearTicks, TimerNearTicks);
    tx_plan(number, Ports - 1, 16, 1460, 1'b0, 0, 1'b0);
    tx_install_all();
    tx_stale_check = 1'b1;
    tx_conns[number].hold = 1'b1;
    tx_post(number, TimerNearSegments * mss);

    begun = cycle;
    while (!tx_flight_cycle.exists(number) && cycle - begun < 50_000) @(negedge clk);
    release_at = tx_flight_cycle.exists(number) ? tx_flight_cycle[number] + interval - TimerNearLead : cycle;
    while (tx_conns[number].acked < tx_conns[number].posted && cycle - begun < 100_000) begin
      @(negedge clk);
      if (cycle >= release_at) begin
        longint offset;
        offset = tx_conns[number].acked + mss;
        if (offset > tx_conns[number].delivered) offset = tx_conns[number].delivered;
        if (tx_held.exists(number)) tx_held[number].delete();
        if (offset > tx_conns[number].acked) tx_release_ack(number, offset);
        release_at = cycle + interval - TimerNearStep;
      end
    end
    $display("[%0d] FIGURE tx_timer_near %0d ACKs %0d and %0d cycles before the deadline, %0d retransmissions",
             cycle, TimerNearSegments, TimerNearLead, TimerNearStep, tx_conns[number].retransmits);
    if (tx_conns[number].acked < tx_conns[number].posted)
      tx_fail($sformatf("tx_timer_near: %0d of %0d bytes acknowledged", tx_conns[number].acked,
                        tx_conns[number].posted));
    tx_expect_retransmissions(number, tx_none);
    tx_finish("tx_timer_near", 0);
  endtask

  // DISPATCH
  localparam string TimerTests[5] = '{"tx_timer_ring", "tx_timer_queued", "tx_timer_double", "tx_timer_slow",
                                      "tx_timer_near"};

  function automatic bit is_timer_test(string test);
    foreach (TimerTests[i]) if (TimerTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned timer_code = 0;
  bit          timer_done = 1'b0;

  task automatic run_timer_test(string test);
    foreach (TimerTests[i]) if (TimerTests[i] == test) timer_code = i + 1;
    wait (timer_done);
  endtask

  initial begin
    wait (timer_code == 1);
    test_timer_ring();
    timer_done = 1'b1;
  end

  initial begin
    wait (timer_code == 2);
    test_timer_queued();
    timer_done = 1'b1;
  end

  initial begin
    wait (timer_code == 3);
    test_timer_double();
    timer_done = 1'b1;
  end

  initial begin
    wait (timer_code == 4);
    test_timer_slow();
    timer_done = 1'b1;
  end

  initial begin
    wait (timer_code == 5);
    test_timer_near();
    timer_done = 1'b1;
  end
