  // TRANSMIT STIMULUS
  localparam int TxMss = 1000;

  task automatic install_tx(int id, seq_t una, seq_t nxt, seq_t tail, int window, int cwnd,
                            int ssthresh, bit ts_on = 0, bit sack_ok = 0);
    conn_block_t b;
    b = make_block(id, ts_on);
    b.sack_ok = sack_ok;
    b.iss = una - 1;
    b.snd_una = una;
    b.snd_nxt = nxt;
    b.send_tail = tail;
    b.snd_wscale = '0;
    b.snd_wnd = 32'(window);
    b.mss = 16'(TxMss);
    b.cwnd = 32'(cwnd);
    b.ssthresh = 32'(ssthresh);
    send_cmd(CMD_INSTALL, id, b);
    peers[id] = '{
        gen: read_state(id).gen + 1'b1,
        ts_on: ts_on,
        window: 16'(window),
        next_seq: b.rcv_nxt,
        ack: una,
        ts: b.ts_recent + 1
    };
  endtask

  task automatic send_grant(int id, bit retx, int budget = 65536);
    grant_queue.push_back('{
        conn: conn_id_t'(id),
        kind: retx ? flt_sched_pkg::GRANT_RETX : flt_sched_pkg::GRANT_NEW,
        budget: 17'(budget)
    });
    outstanding[id]++;
  endtask

  task automatic send_timer(int id, flt_rtx_pkg::timer_mask_t mask, int gen_delta = 0);
    timer_queue.push_back('{
        conn: '{gen: gen_t'(read_state(id).gen + gen_delta), id: conn_id_t'(id)},
        expired: mask
    });
    outstanding[id]++;
  endtask

  task automatic send_tx_error(int id, seq_t seq);
    error_queue.push_back('{conn: '{gen: read_state(id).gen, id: conn_id_t'(id)}, seq: seq});
    outstanding[id]++;
  endtask

  // Segmentation hands a segment ending at seq_end to the egress
  task automatic send_sent(int id, seq_t seq_end, int gen_delta = 0);
    sent_queue.push_back('{
        conn: '{gen: gen_t'(read_state(id).gen + gen_delta), id: conn_id_t'(id)},
        seq: seq_end - 32'(TxMss),
        seq_end: seq_end,
        retransmit: 1'b0
    });
    outstanding[id]++;
  endtask

  // Pure ACK with its own window, and SACK blocks when asked
  task automatic send_window_ack(int id, seq_t ack, int window, int sack_count = 0);
    commit_event_t c;
    peers[id].ack = ack;
    peers[id].window = 16'(window);
    c = make_commit(id, peers[id].next_seq, ack, 0, 8'h10, peers[id].ts);
    c.buffer.provisional = 0;
    if (sack_count != 0) begin
      c.hdr.tcp.word4[31:28] = c.hdr.tcp.word4[31:28] + 4'(2 * sack_count + 1);
      c.hdr.tcp.sack_count = 3'(sack_count);
      for (int i = 0; i < sack_count; i++) begin
        c.hdr.tcp.sack[i] = '{left: ack + 32'(3000 * (i + 1)), right: ack + 32'(3000 * (i + 1) + 1000)};
      end
    end
    if (peers[id].ts_on) c.hdr.tcp.ts_ecr = $urandom;
    send_raw(c);
  endtask

  task automatic expect_grant(string label, int bytes, seq_t seq);
    if (seen_grants.size() == 0) begin
      fail($sformatf("%s: no grant answer", label));
    end else if (int'(seen_grants[$].bytes) != bytes || (bytes != 0 && seen_grants[$].seq != seq)) begin
      fail($sformatf("%s: %0d bytes at %0d, worked by hand %0d at %0d", label, seen_grants[$].bytes,
                     seen_grants[$].seq, bytes, seq));
    end
  endtask

  function automatic int requests_of(int id);
    int count = 0;
    foreach (seen_rtx[i]) if (int'(seen_rtx[i].conn.id) == id) count++;
    return count;
  endfunction

  // TRANSMIT, DIRECTED
  // Each step is checked against the models, and the values below are worked by hand from
  // RFC 5681, RFC 6582, RFC 3042 and the send-side note.
  task automatic test_transmit();
    localparam int T = 12;  // congestion control and limited transmit
    localparam int R = 13;  // repeated timeout
    localparam int P = 14;  // zero-window probe
    localparam int E = 16;  // send-ring read error
    localparam int F = 18;  // placement paused
    localparam int D = 20;  // delayed ACK
    localparam int W = 22;  // window update
    localparam int S = 24;  // timestamp sample and SACK blocks
    localparam int X = 26;  // timer from the segments sent, and a retrieve with grants not sent
    int fast_before;
    int requests;
    int others[6];
    conn_state_t retrieved;

    gap_percent = 0;
    credit_percent = 0;
    wait_bound[1] = AllLowerWaitBound;
    wait_bound[2] = AllLowerWaitBound;

    // Install arms the RTO over bytes in flight and wakes for posted data
    install_tx(T, 1000, 5000, 9000, 20000, 10000, 64000);
    wait_idle();
    if (seen_rtx.size() == 0 || seen_rtx[$].timer_op[flt_rtx_pkg::TimerRto] != flt_rtx_pkg::TOP_ARM)
      fail("install with data in flight did not arm the RTO");
    if (seen_wakes.size() == 0 || !seen_wakes[$].new_data) fail("install with posted data did not wake");

    send_grant(T, 0);
    wait_idle();
    expect_grant("tail-limited grant", 4000, 5000);
    send_sent(T, 9000);
    send_other(EV_SEND_TAIL, T, 30000);
    wait_idle();
    if (seen_wakes.size() != 2) fail("doorbell did not wake");
    send_grant(T, 0);
    wait_idle();
    expect_grant("cwnd-limited grant", 2000, 9000);
    send_sent(T, 11000);

    // Two duplicates wake and lend two segments, the third enters recovery
    send_pure_ack(T, 0);
    send_pure_ack(T, 0);
    wait_idle();
    expect_outcomes("duplicate ACKs", '{DEC_ACK, DEC_ACK});
    if (seen_wakes.size() != 4) fail("duplicate ACKs did not wake");
    send_grant(T, 0);
    wait_idle();
    expect_grant("limited transmit", 2000, 11000);
    send_sent(T, 13000);
    fast_before = tx_fast_retx;
    send_pure_ack(T, 0);
    wait_idle();
    if (tx_fast_retx != fast_before + 1) fail("third duplicate ACK did not enter recovery");
    send_grant(T, 1);
    wait_idle();
    expect_grant("fast retransmit", TxMss, 1000);
    send_pure_ack(T, 0);
    send_grant(T, 0);
    wait_idle();
    expect_grant("cwnd 10,000 in recovery leaves no room", 0, 0);
    send_pure_ack(T, 12000);
    wait_idle();
    expect_outcomes("recovery ACKs", '{DEC_ACK, DEC_ACK, DEC_ACK});

    // A second timeout on the go-back segment keeps ssthresh
    install_tx(R, 100000, 150000, 200000, 60000, 50000, 64000);
    wait_idle();
    send_timer(R, 3'b001);
    wait_idle();
    send_grant(R, 0);
    wait_idle();
    expect_grant("go-back grant in slow start", TxMss, 100000);
    send_timer(R, 3'b001);
    wait_idle();

    // A new-byte probe that the peer dropped is sent again
    install_tx(P, 50000, 50000, 60000, 0, 10000, 64000);
    wait_idle();
    if (seen_rtx[$].timer_op[flt_rtx_pkg::TimerPersist] != flt_rtx_pkg::TOP_ARM)
      fail("install with a zero window did not arm persist");
    send_timer(P, 3'b100);
    send_grant(P, 1);
    wait_idle();
    expect_grant("new-byte probe", 1, 50000);
    send_window_ack(P, 50000, 8000);
    send_grant(P, 0);
    wait_idle();
    expect_grant("grant after the window opens", 8000, 50000);

    // A read error pauses sending until a modify resumes it
    install_tx(E, 7000, 7000, 40000, 30000, 20000, 64000);
    send_grant(E, 0);
    wait_idle();
    // 20,000 of cwnd room gives 16 whole segments, the largest power of two
    expect_grant("grant before the error", 16000, 7000);
    send_tx_error(E, 12000);
    send_grant(E, 0);
    wait_idle();
    expect_grant("grant while paused", 0, 0);
    requests = requests_of(E);
    send_timer(E, 3'b001);
    wait_idle();
    if (requests_of(E) != requests) fail("RTO acted on while paused");
    send_cmd(CMD_MODIFY, E, '0, 0, 1);
    wait_idle();
    if (seen_rtx[$].timer_op[flt_rtx_pkg::TimerRto] != flt_rtx_pkg::TOP_ARM || !seen_wakes[$].new_data)
      fail("transmit resume did not rearm the RTO and wake");
    send_grant(E, 0);
    wait_idle();
    expect_grant("grant after the resume", 8000, 12000);

    // Placement paused: timers and grants go on, commits are stopped
    install_tx(F, 3000, 9000, 20000, 30000, 20000, 64000);
    wait_idle();
    seen_outcomes.delete();
    send_other(EV_PLACE_FAIL, F, peers[F].next_seq);
    wait_idle();
    send_timer(F, 3'b001);
    wait_idle();
    send_grant(F, 0);
    wait_idle();
    send_data(F, 100);
    wait_idle();
    expect_outcomes("paused", '{DEC_ROLLBACK, DEC_STOPPED});
    expect_grant("grant while placement is paused", TxMss, 3000);

    // The delayed-ACK timer is armed once until it fires, and an immediate ACK leaves it running
    install_tx(D, 4000, 4000, 4000, 30000, 20000, 64000);
    wait_idle();
    requests = requests_of(D);
    repeat (6) send_data(D, 100);
    send_data(D, 100, 1);
    wait_idle();
    if (requests_of(D) != requests + 1) fail($sformatf("delayed ACKs made %0d timer requests, expected 1", requests_of(D) - requests));
    send_data(D, 100);
    wait_idle();
    if (requests_of(D) != requests + 1) fail("delayed ACK after an immediate one armed the timer again");
    requests = dack_fires;
    send_timer(D, 3'b010);
    wait_idle();
    if (dack_fires != requests + 1) fail("delayed-ACK firing with an ACK owed released nothing");
    send_data(D, 100, 1);
    send_timer(D, 3'b010);
    wait_idle();
    if (dack_fires != requests + 1) fail("delayed-ACK firing after an immediate ACK asked for a release");
    requests = requests_of(D);
    send_data(D, 100);
    wait_idle();
    if (requests_of(D) != requests + 1) fail("delayed-ACK firing did not clear the armed bit");

    // A window update is taken, and later data with that window is predicted
    install_tx(W, 1000, 1000, 1000, 20000, 10000, 64000);
    wait_idle();
    seen_outcomes.delete();
    send_window_ack(W, 1000, 30000);
    send_data(W, 500);
    wait_idle();
    expect_outcomes("window update", '{DEC_ACK, DEC_COMPLETE});
    send_timer(W, 3'b001, 1);
    send_other(EV_SEND_TAIL, 30, 5000);
    wait_idle();

    // An ACK of new data carries the timestamp sample and the SACK blocks
    install_tx(S, 1000, 9000, 9000, 20000, 10000, 64000, 1, 1);
    wait_idle();
    send_window_ack(S, 3000, 20000, 2);
    wait_idle();
    if (!seen_rtx[$].ts_valid || !seen_rtx[$].ack_valid || seen_rtx[$].sack_count != 2)
      fail("ACK of new data without its sample or SACK blocks");

    // D and W at distance two and four, each with a timer request or an ACK
    send_data(D, 10);
    send_data(W, 10);
    send_data(D, 10);
    wait_idle();

    // The RTO starts with the first segment sent, an ACK of every byte sent stops it, and a retrieve
    // writes back the end of the last segment sent, not of the grants
    install_tx(X, 1000, 1000, 100000, 60000, 8000, 64000);
    wait_idle();
    requests = requests_of(X);
    send_grant(X, 0);
    wait_idle();
    expect_grant("grant of eight segments", 8000, 1000);
    if (seen_rtx[$].timer_op[flt_rtx_pkg::TimerRto] != flt_rtx_pkg::TOP_KEEP)
      fail("a grant touched the RTO");
    send_sent(X, 2000);
    wait_idle();
    if (requests_of(X) != requests + 2 ||
        seen_rtx[$].timer_op[flt_rtx_pkg::TimerRto] != flt_rtx_pkg::TOP_ARM)
      fail("first segment sent did not arm the RTO");
    send_sent(X, 3000);
    send_sent(X, 4000);
    wait_idle();
    if (requests_of(X) != requests + 2) fail("segments sent behind the first one touched the RTO");
    send_window_ack(X, 4000, 60000);
    wait_idle();
    if (seen_rtx[$].timer_op[flt_rtx_pkg::TimerRto] != flt_rtx_pkg::TOP_CANCEL)
      fail("ACK of every byte sent did not stop the RTO");
    send_sent(X, 5000);
    send_sent(X, 6000, 1);
    wait_idle();
    send_cmd(CMD_RETRIEVE, X);
    wait_idle();
    retrieved = last_retrieved();
    if (retrieved.snd_nxt != 32'd5000 || retrieved.snd_una != 32'd4000)
      fail($sformatf("retrieve: snd_una %0d snd_nxt %0d, worked by hand 4000 and 5000",
                     retrieved.snd_una, retrieved.snd_nxt));

    // Every connection is read back through the model
    send_cmd(CMD_RETRIEVE, R);
    wait_idle();
    retrieved = last_retrieved();
    if (retrieved.ssthresh != 24'd25000 || retrieved.cwnd != 24'(TxMss))
      fail($sformatf("repeated timeout: ssthresh %0d cwnd %0d, worked by hand 25000 and 1000",
                     retrieved.ssthresh, retrieved.cwnd));
    send_cmd(CMD_RETRIEVE, T);
    wait_idle();
    retrieved = last_retrieved();
    if (retrieved.cwnd != 24'd2000 || retrieved.ssthresh != 24'd6000 || retrieved.flags.in_recovery)
      fail($sformatf("full ACK: cwnd %0d ssthresh %0d, worked by hand 2000 and 6000",
                     retrieved.cwnd, retrieved.ssthresh));
    others = '{P, E, F, D, W, S};
    foreach (others[i]) send_cmd(CMD_RETRIEVE, others[i]);
    wait_idle();
    if (tx_timeouts < 3) fail("fewer timeouts than expected");
  endtask

  // TRANSMIT, RANDOM
  // Data, ACKs, grants, timers, doorbells and read errors on a few connections, with the timer
  // queue nearly full at random.
  task automatic test_send(int events);
    int ids[$];
    int count;
    gap_percent = 20;
    credit_percent = 30;
    almost_full_percent = 10;
    wait_bound[1] = AllLowerWaitBound;
    wait_bound[2] = AllLowerWaitBound;
    for (int i = 0; i < 6; i++) begin
      int id;
      seq_t una;
      seq_t nxt;
      id = 3 * i + 2;
      ids.push_back(id);
      una = $urandom_range(3) == 0 ? 32'hFFFF_FFFF - $urandom_range(0, 100000) : $urandom;
      nxt = una + $urandom_range(0, 30000);
      install_tx(id, una, nxt, nxt + $urandom_range(0, 200000), $urandom_range(5000, 60000),
                 $urandom_range(2000, 60000), $urandom_range(2000, 100000), i % 2, i % 3 == 0);
    end
    wait_idle();
    foreach (ids[i]) resync(ids[i]);
    count = 0;
    while (count < events) begin
      int id;
      conn_state_t s;
      int pick;
      id = ids[$urandom_range(ids.size() - 1)];
      s = read_state(id);
      pick = $urandom_range(99);
      if (pick < 15) begin
        send_data(id, $urandom_range(1, 1500), $urandom_range(3) == 0);
      end else if (pick < 45) begin
        int unsigned flight;
        flight = s.snd_nxt - s.snd_una;
        if (flight > 200000) flight = 0;
        // Duplicates come in runs of three, so that recovery is entered
        if ($urandom_range(2) == 0) begin
          int window;
          window = $urandom_range(4) == 0 ? $urandom_range(0, 40000) : int'(peers[id].window);
          repeat ($urandom_range(1) ? 3 : 1) send_window_ack(id, s.snd_una, window);
        end
        else begin
          send_window_ack(id, s.snd_una + $urandom_range(0, flight), $urandom_range(5) == 0 ?
            $urandom_range(0, 40000) : int'(peers[id].window), $urandom_range(3) == 0 ? 2 : 0);
        end
      end else if (pick < 62) begin
        send_grant(id, $urandom_range(4) == 0, $urandom_range(3) == 0 ? 65536 :
                   $urandom_range(1, 65536));
      end else if (pick < 70) begin
        // a segment up to snd_nxt, a resend, or a stale record
        seq_t seq_end;
        if ($signed(s.snd_nxt - s.snd_max) > 0 && $urandom_range(2) != 0)
          seq_end = s.snd_max + $urandom_range(1, s.snd_nxt - s.snd_max);
        else seq_end = s.snd_una + $urandom_range(0, 3000) - 500;
        send_sent(id, seq_end, $urandom_range(19) == 0);
      end else if (pick < 80) begin
        send_other(EV_SEND_TAIL, id, s.send_tail + $urandom_range(0, 100000) - 2000);
      end else if (pick < 92) begin
        send_timer(id, 3'($urandom_range(1, 7)), $urandom_range(19) == 0);
      end else if (pick < 95) begin
        send_tx_error(id, s.snd_una + $urandom_range(0, 3000));
      end else if (pick < 98) begin
        send_cmd(CMD_MODIFY, id, '0, 0, 1);
      end else begin
        send_other(EV_CREDIT, id, s.rcv_limit - (32'd1 << s.rcv_ring_log2) +
                   $urandom_range(0, 5000));
      end
      count++;
      if (count % 64 == 0) begin
        wait_idle();
        foreach (ids[i]) resync(ids[i]);
      end
    end
    wait_idle();
    if (tx_fast_retx == 0 || tx_timeouts == 0) fail("no fast retransmit or no timeout");
  endtask
