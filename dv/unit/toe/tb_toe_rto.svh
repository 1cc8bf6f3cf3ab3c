  // TEST: RECOVER AFTER A TIMEOUT
  // Reads answered after 300 to 533 cycles and a short RTO make the timer
  // fire while much of the first flight is still granted in segmentation.
  // Those grants leave after the timeout, ahead of the go-back, because new
  // data and the go-back leave on one path in the order they were cut. The
  // highest byte sent or granted at the timeout, G, is therefore the highest
  // byte sent when the first go-back segment leaves. RFC 6582 sections 3.2
  // and 4 set recover there at the timeout, so the model's recover is
  // raised to G when that segment is seen.
  //
  // The peer holds its ACKs until the model's timeout and then acknowledges
  // RtoRecoverSteps segments one at a time, so the go-back grows in slow
  // start and several of its segments wait behind the first flight. The
  // host posts the rest of the stream at the timeout. The first go-back
  // segment to arrive is answered with the ACK of G and every later one
  // with a duplicate ACK of G. The ACK of G reaches the engine
  // RtoRecoverDelay cycles after that first arrival, as over a longer return
  // path, because the engine hands a go-back segment to the egress only
  // about two segments ahead and would otherwise drop the rest at the ACK. The duplicates are released once new data
  // above G has reached the peer, so that they count as duplicates at both
  // ends (RFC 5681 section 2), and then the peer acknowledges everything.
  // With recover at G the duplicates start no fast retransmission, no
  // segment at or above G is sent twice before a second timeout, and the
  // retransmission counters equal the model's.
  localparam int unsigned RtoRecoverNumber = 33;
  localparam int unsigned RtoRecoverMss = 1460;
  localparam int unsigned RtoRecoverTicks = (Ports == 1) ? 200 : 300;
  localparam int unsigned RtoRecoverFirst = (Ports == 1) ? 64 : 32;  // segments posted before the timeout
  localparam int unsigned RtoRecoverRest = 32;
  localparam int unsigned RtoRecoverSteps = 6;
  localparam int unsigned RtoRecoverStepGap = 20;
  localparam int unsigned RtoRecoverDuplicates = 3;
  localparam int unsigned RtoRecoverDelay = 400;

  task automatic test_tx_rto_recover();
    int unsigned     number;
    longint          mss;
    longint          grant_edge;    // G, -1 until the first go-back segment
    longint          sent_at_timeout;
    int unsigned     steps;
    int unsigned     pending;       // go-back arrivals waiting for their duplicate
    int unsigned     duplicates;
    int unsigned     resends_seen;
    int unsigned     beyond;
    bit              answered;      // the ACK of G is out
    bit              released;      // the duplicates are out
    longint unsigned answer_at;     // release of the ACK of G, 0 before the first go-back arrives
    longint unsigned next_step;
    longint unsigned begun;
    number = RtoRecoverNumber;
    mss = RtoRecoverMss;
    tx_start("tx_rto_recover", TimerTickCycles, RtoRecoverTicks, 4 * RtoRecoverTicks);
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    tx_plan(number, Ports - 1, 18, RtoRecoverMss, 1'b0, 0, 1'b0);
    tx_install_all();
    timer_reset(RtoRecoverTicks, 4 * RtoRecoverTicks);
    timer_trace = $test$plusargs("timer_trace");
    tx_timer_timeouts = 1'b1;
    tx_race_cycles = TxCutReportBound + TimerGoBackRace;
    tx_conns[number].hold = 1'b1;
    tx_post(number, RtoRecoverFirst * mss);
    $display("[%0d] tx_rto_recover: RTO %0d ticks of %0d cycles, %0d segments before the timeout and %0d after, MSS %0d",
             cycle, RtoRecoverTicks, TimerTickCycles, RtoRecoverFirst, RtoRecoverRest, mss);

    grant_edge = -1;
    sent_at_timeout = -1;
    steps = 0;
    pending = 0;
    duplicates = 0;
    resends_seen = 0;
    beyond = 0;
    answered = 1'b0;
    released = 1'b0;
    next_step = 0;
    answer_at = 0;
    begun = cycle;
    while (!tx_conn_delivered(number) && cycle - begun < 300_000) begin
      longint held[$];
      @(negedge clk);
      timer_step(number);
      if (tx_held.exists(number)) begin
        held = tx_held[number];
        tx_held[number].delete();
      end

      // timeout: the rest of the stream, then one ACK a segment
      if (sent_at_timeout < 0 && timer_fired.size() != 0) begin
        sent_at_timeout = timer_fired_sent[0];
        tx_post(number, RtoRecoverRest * mss);
        next_step = cycle;
      end
      if (sent_at_timeout >= 0 && steps < RtoRecoverSteps && cycle >= next_step) begin
        if ((steps + 1) * mss > tx_conns[number].delivered) begin
          tx_fail($sformatf("tx_rto_recover: %0d bytes delivered at the timeout, too few for %0d ACK steps",
                            tx_conns[number].delivered, RtoRecoverSteps));
          steps = RtoRecoverSteps;
        end else begin
          steps++;
          if (!timer_ack_clear()) tx_fail("tx_rto_recover: an ACK step would meet the timer's expiry");
          timer_release(number, steps * mss);
          next_step = cycle + RtoRecoverStepGap;
        end
      end

      // resends against G
      while (tx_retx_log.exists(number) && resends_seen < tx_retx_log[number].size()) begin
        longint offset;
        offset = tx_retx_log[number][resends_seen];
        resends_seen++;
        if (grant_edge < 0) begin
          grant_edge = tx_conns[number].sent_end;
          if (flt_ref_tx_pkg::seq_lt(tx_models[number].recover, tx_seq(number, grant_edge)))
            tx_models[number].recover = tx_seq(number, grant_edge);
          $display("[%0d] tx_rto_recover: first go-back segment at %0d, G %0d, %0d sent at the timeout", cycle,
                   offset, grant_edge, sent_at_timeout);
        end else if (offset >= grant_edge && timer_fired.size() < 2) begin
          beyond++;
          tx_fail($sformatf("tx_rto_recover: segment at %0d sent again, at or above G %0d, without a second timeout",
                            offset, grant_edge));
        end
      end

      // the ACK of G at the first go-back arrival, then a duplicate for each later one
      if (grant_edge >= 0 && answer_at == 0 && steps == RtoRecoverSteps) begin
        if (tx_conns[number].delivered != grant_edge)
          tx_fail($sformatf("tx_rto_recover: the peer holds %0d bytes in order when the go-back arrives, G is %0d",
                            tx_conns[number].delivered, grant_edge));
        answer_at = cycle + RtoRecoverDelay;
        held.delete();
      end
      if (answer_at != 0 && !answered && cycle >= answer_at) begin
        if (!timer_ack_clear()) tx_fail("tx_rto_recover: the ACK of G would meet the timer's expiry");
        timer_release(number, grant_edge);
        answered = 1'b1;
      end
      if (answer_at != 0 && !released) begin
        bit above;
        above = 1'b0;
        foreach (held[i]) begin
          if (held[i] == grant_edge) pending++;
          else if (held[i] > grant_edge) above = 1'b1;
        end
        if (above && answered) begin
          if (pending < RtoRecoverDuplicates)
            tx_fail($sformatf("tx_rto_recover: %0d go-back segments arrived after the first, fewer than %0d, so the duplicates cannot reach a fast retransmission",
                              pending, RtoRecoverDuplicates));
          repeat (pending) begin
            tx_release_ack(number, grant_edge);
            duplicates++;
          end
          if (!timer_ack_clear()) tx_fail("tx_rto_recover: the ACK after the duplicates would meet the timer's expiry");
          timer_release(number, tx_conns[number].delivered);
          released = 1'b1;
        end
      end else if (released && held.size() != 0) begin
        longint highest;
        highest = 0;
        foreach (held[i]) if (held[i] > highest) highest = held[i];
        timer_release(number, highest);
      end
    end

    $display("[%0d] FIGURE tx_rto_recover G %0d (%0d sent at the timeout), %0d duplicate ACKs of G, %0d model timeouts, %0d retransmissions, %0d fast by the model, %0d at or above G",
             cycle, grant_edge, sent_at_timeout, duplicates, tx_conns[number].timeouts, tx_conns[number].retransmits,
             tx_conns[number].fast_retransmits, beyond);
    if (!tx_conn_delivered(number))
      tx_fail($sformatf("tx_rto_recover: %0d of %0d bytes acknowledged after %0d cycles", tx_conns[number].acked,
                        tx_conns[number].posted, cycle - begun));
    if (sent_at_timeout < 0) tx_fail("tx_rto_recover: no timeout");
    else if (grant_edge <= sent_at_timeout)
      tx_fail($sformatf("tx_rto_recover: no grant made before the timeout left after it (G %0d, %0d sent at the timeout)",
                        grant_edge, sent_at_timeout));
    if (tx_models[number].in_recovery || tx_conns[number].fast_retransmits != 0)
      tx_fail("tx_rto_recover: the model entered fast recovery");
    tx_wait_quiet(2000);
    tx_finish("tx_rto_recover", tx_conns[number].retransmits, 1'b0);
  endtask

  // DISPATCH
  function automatic bit is_rto_test(string test);
    return test == "tx_rto_recover";
  endfunction

  int unsigned rto_code = 0;
  bit          rto_done = 1'b0;

  task automatic run_rto_test(string test);
    rto_code = 1;
    wait (rto_done);
  endtask

  initial begin
    wait (rto_code == 1);
    test_tx_rto_recover();
    rto_done = 1'b1;
  end
