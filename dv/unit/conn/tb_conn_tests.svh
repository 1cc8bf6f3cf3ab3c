  // DIRECTED
  task automatic test_directed();
    localparam int A = 5;
    localparam int B = 9;
    localparam int C = 40;
    commit_event_t c;
    seq_t          start;
    seq_t          una;
    seq_t          point;

    gap_percent = 0;
    install(A, 1);
    install(B, 1);
    install(C, 0);
    wait_idle();
    foreach (seen_rsps[i]) if (seen_rsps[i].status != CMD_OK) fail("install refused");

    // A, B, A two cycles apart
    start = peers[A].next_seq;
    accept_cycles.delete();
    send_data(A, 1000);
    send_data(B, 1000);
    send_data(A, 1000);
    wait_idle();
    expect_outcomes("A B A", '{DEC_COMPLETE, DEC_COMPLETE, DEC_COMPLETE});
    if (accept_cycles[1] - accept_cycles[0] != 2 || accept_cycles[2] - accept_cycles[1] != 2) begin
      fail("A B A events were not two cycles apart");
    end
    if (seen_decs[$].rcv_nxt != start + 2000) fail("A B A: rcv_nxt did not advance by 2000");

    // one connection at 64-byte frames
    accept_cycles.delete();
    repeat (8) send_data(A, 10);
    wait_idle();
    expect_outcomes("64-byte frames", '{8{DEC_COMPLETE}});
    for (int i = 1; i < 8; i++) begin
      if (accept_cycles[i] - accept_cycles[i-1] != 2) fail("64-byte frames were not two cycles apart");
    end
    if (seen_decs[$].rcv_nxt != start + 2080) fail("64-byte frames: rcv_nxt is not start + 2080");

    // pure ACKs, a duplicate without a credit, one past snd_nxt with a credit
    una = peers[A].ack;
    send_pure_ack(A, 500);
    send_pure_ack(A, 700);
    wait_idle();
    expect_outcomes("pure ACKs", '{DEC_ACK, DEC_ACK});
    if (seen_decs[$].snd_una != una + 1200) fail("pure ACKs: snd_una is not snd_una + 1200");
    send_pure_ack(A, 0);
    wait_idle();
    expect_outcomes("duplicate ACK without credit", '{DEC_EXC_DROP});
    credits_to_give = 1;
    repeat (4) @(posedge clk);
    send_pure_ack(A, 32'h0020_0000);
    peers[A].ack -= 32'h0020_0000;
    wait_idle();
    expect_outcomes("ACK past snd_nxt", '{DEC_EXCEPTION});
    if (seen_excs[$].reason != EXC_UNCLASSIFIED || !seen_excs[$].has_frame) fail("ACK past snd_nxt: wrong record");

    // PAWS: an old timestamp draws an immediate ACK, a missing one is dropped silently
    seen_acks.delete();
    c = make_commit(A, peers[A].next_seq, peers[A].ack, 100, 8'h10, read_state(A).ts_recent - 32'd5);
    send_raw(c);
    c = make_commit(A, peers[A].next_seq, peers[A].ack, 100, 8'h10, peers[A].ts);
    c.hdr.tcp.ts_valid = 1'b0;
    send_raw(c);
    send_data(A, 100);
    wait_idle();
    expect_outcomes("PAWS", '{DEC_PAWS, DEC_PAWS, DEC_COMPLETE});
    if (seen_acks.size() != 2 || !seen_acks[0].immediate || seen_acks[0].ack != start + 2080) begin
      fail("PAWS: no immediate ACK of rcv_nxt");
    end

    // failed verdicts and a dropped buffer leave rcv_nxt alone
    c = make_commit(A, peers[A].next_seq, peers[A].ack, 300, 8'h10, peers[A].ts);
    c.verdict.fcs_ok = 1'b0;
    send_raw(c);
    c.verdict.fcs_ok = 1'b1;
    c.verdict.l4_csum_ok = 1'b0;
    send_raw(c);
    c.verdict.l4_csum_ok = 1'b1;
    c.buffer.dropped = 1'b1;
    send_raw(c);
    send_data(A, 300);
    wait_idle();
    expect_outcomes("failed verdicts", '{DEC_REJECT, DEC_REJECT, DEC_REJECT, DEC_COMPLETE});
    if (seen_decs[$].rcv_nxt != start + 2480) fail("failed verdicts: rcv_nxt moved");

    // stale generation
    c = make_commit(A, peers[A].next_seq, peers[A].ack, 100, 8'h10, peers[A].ts);
    c.conn.gen -= 1'b1;
    send_raw(c);
    send_other(EV_READ_FAIL, A, start, -1);
    wait_idle();
    expect_outcomes("stale", '{DEC_STALE, DEC_STALE});

    // an exception without a credit drops the frame and keeps the state
    if (tb_conn_model_pkg::credits != 0) fail("credits left over");
    c = make_commit(A, peers[A].next_seq + 32'd5000, peers[A].ack, 100, 8'h10, peers[A].ts);
    send_raw(c);
    send_data(A, 100);
    wait_idle();
    expect_outcomes("exception without credit", '{DEC_EXC_DROP, DEC_COMPLETE});

    // ACK every second full-sized segment and at once on PSH
    seen_acks.delete();
    repeat (4) send_data(B, int'(read_state(B).mss));
    send_data(B, 100, 1);
    send_data(B, 100);
    wait_idle();
    expect_outcomes("ACK policy", '{6{DEC_COMPLETE}});
    if (seen_acks.size() != 6) fail("ACK policy: not one request per segment");
    else if ({seen_acks[0].immediate, seen_acks[1].immediate, seen_acks[2].immediate,
              seen_acks[3].immediate, seen_acks[4].immediate, seen_acks[5].immediate} != 6'b010110) begin
      fail("ACK policy: wrong immediate pattern");
    end

    // RST at rcv_nxt stops the connection
    credits_to_give = 1;
    repeat (4) @(posedge clk);
    c = make_commit(C, peers[C].next_seq, peers[C].ack, 0, 8'h14, 0);
    send_raw(c);
    send_data(C, 100);
    wait_idle();
    expect_outcomes("RST", '{DEC_EXCEPTION, DEC_STOPPED});
    if (seen_excs[$].reason != EXC_RST) fail("RST: wrong reason");

    // placement failure pauses until a resume
    point = peers[B].next_seq - 32'd500;
    send_other(EV_PLACE_FAIL, B, point);
    peers[B].next_seq = point;
    wait_idle();
    send_data(B, 200);
    wait_idle();
    send_cmd(CMD_MODIFY, B, '0, 1);
    wait_idle();
    peers[B].next_seq = point;
    send_data(B, 200);
    wait_idle();
    expect_outcomes("placement failure", '{DEC_ROLLBACK, DEC_STOPPED, DEC_COMPLETE});
    if (seen_decs[$].rcv_nxt != point + 200) fail("placement failure: rcv_nxt not rolled back");

    // single-bit error is corrected
    inject(B, 0);
    send_data(B, 100);
    wait_idle();
    expect_outcomes("single-bit error", '{DEC_COMPLETE});
    if (dut_corrected != 1) fail("single-bit error not reported");

    // double-bit error on A with data in flight
    credits_to_give = 1;
    send_data(A, 100);
    send_data(A, 100);
    wait_idle();
    inject(A, 1);
    send_data(A, 100);
    send_data(B, 100);
    send_data(A, 100);
    send_data(B, 100);
    send_data(A, 100);
    wait_idle();
    expect_outcomes("double-bit error", '{DEC_COMPLETE, DEC_COMPLETE, DEC_QUARANTINE, DEC_COMPLETE,
                                          DEC_QUARANTINE, DEC_COMPLETE, DEC_QUARANTINE});
    if (seen_excs[$].reason != EXC_QUARANTINE || seen_excs[$].conn.id != A) fail("no quarantine exception");
    if (dut_error != 1) fail("double-bit error: no error pulse");
    check_quarantine();
    if (quar_count != 1) fail("double-bit error: quarantine count is not 1");
    install(A, 1);
    wait_idle();
    if (seen_rsps[$].status != CMD_BAD_CONN) fail("install over a quarantined connection accepted");
    send_cmd(CMD_ABORT, A);
    wait_idle();
    if (seen_rsps[$].status != CMD_OK) fail("abort of a quarantined connection refused");
    install(A, 1);
    wait_idle();
    send_data(A, 100);
    wait_idle();
    expect_outcomes("after abort", '{DEC_COMPLETE});
    check_quarantine();

    // retrieve returns the state and removes the connection
    send_cmd(CMD_RETRIEVE, B);
    wait_idle();
    if (seen_rsps[$].status != CMD_OK || seen_rsps[$].state.rcv_nxt != peers[B].next_seq) begin
      fail("retrieve: wrong rcv_nxt");
    end
    send_data(B, 100);
    wait_idle();
    expect_outcomes("after retrieve", '{DEC_STALE});
  endtask

  // RANDOM
  task automatic resync(int id);
    conn_state_t s;
    s = read_state(id);
    peers[id].next_seq = s.rcv_nxt;
    peers[id].ack = s.snd_una;
    peers[id].window = s.expected_word[15:0];
    peers[id].gen = s.gen;
    peers[id].ts_on = s.flags.ts_on;
    if (s.flags.ts_on) peers[id].ts = s.ts_recent + 32'd1;
  endtask

  task automatic test_random(int events, int unsigned stop_at = 0);
    int ids[$];
    int id;
    int hot;
    int pick;
    int length;
    conn_state_t s;
    commit_event_t c;

    while (ids.size() < 24) begin
      id = $urandom_range(Depth - 1);
      if (!(id inside {ids})) begin
        ids.push_back(id);
        install(id, $urandom_range(4) != 0);
      end
    end
    hot = ids[0];
    credit_percent = 6;

    for (int n = 0; n < events; n++) begin
      if (stop_at != 0 && cycle >= stop_at) break;
      while (commit_queue.size() > 3 || other_queue.size() > 1 || cmd_queue.size() > 1) @(posedge clk);
      if (n % 500 == 0) gap_percent = $urandom_range(1) ? 0 : 30;
      id = $urandom_range(99) < 40 ? hot : ids[$urandom_range(ids.size() - 1)];
      hot = id;
      if (outstanding[id] == 0) begin
        s = read_state(id);
        if (!s.flags.installed && !is_quarantined(id)) begin
          install(id, $urandom_range(4) != 0);
          continue;
        end
        if (s.flags.fin_seen || s.flags.rst_seen || is_quarantined(id)) begin
          send_cmd(CMD_ABORT, id);
          continue;
        end
        if (s.flags.paused) begin
          send_cmd(CMD_MODIFY, id, '0, 1);
          continue;
        end
        resync(id);
      end

      pick = $urandom_range(999);
      length = $urandom_range(1) ? int'(read_state(id).mss) : $urandom_range(1, 1500);
      if (length == 0) length = 64;
      c = make_commit(id, peers[id].next_seq, peers[id].ack, length, 8'h10, peers[id].ts);
      if (pick < 600) begin
        send_data(id, length, $urandom_range(99) < 15);
      end else if (pick < 700) begin
        send_pure_ack(id, $urandom_range(1, 3000));
      end else if (pick < 730) begin
        case ($urandom_range(4))
          0: c.verdict.fcs_ok = 1'b0;
          1: c.verdict.ip_csum_ok = 1'b0;
          2: c.verdict.l4_csum_ok = 1'b0;
          3: c.verdict.truncated = 1'b1;
          default: c.verdict.mac_error = 1'b1;
        endcase
        send_raw(c);
      end else if (pick < 750) begin
        c.buffer.dropped = 1'b1;
        send_raw(c);
      end else if (pick < 770) begin
        c.hdr.tcp.ts_val -= 32'($urandom_range(1, 100_000));
        send_raw(c);
      end else if (pick < 790) begin
        c.hdr.tcp.seq += 32'($urandom_range(1, 100_000)) * ($urandom_range(1) ? 1 : -1);
        send_raw(c);
      end else if (pick < 800) begin
        c.conn.gen += gen_t'($urandom_range(1, 15));
        send_raw(c);
      end else if (pick < 815) begin
        c.hdr.tcp.word4[15:0] += 16'($urandom_range(1, 100));
        send_raw(c);
      end else if (pick < 822) begin
        c.hdr.tcp.word4[16+:8] |= 8'(1 << ($urandom_range(3) == 3 ? TcpUrg : $urandom_range(2)));
        send_raw(c);
      end else if (pick < 827) begin
        c.hdr.tcp.ts_valid = 1'b0;
        send_raw(c);
      end else if (pick < 837) begin
        peers[id].next_seq -= 32'($urandom_range(2000));
        send_other(EV_PLACE_FAIL, id, peers[id].next_seq);
      end else if (pick < 847) begin
        peers[id].next_seq -= 32'($urandom_range(2000));
        send_other(EV_READ_FAIL, id, peers[id].next_seq);
      end else if (pick < 870) begin
        send_other(EV_CREDIT, id, peers[id].next_seq + 32'($urandom_range(5000)));
      end else if (pick < 878) begin
        send_cmd(CMD_RETRIEVE, id);
      end else if (pick < 882) begin
        send_cmd(CMD_ABORT, id);
      end else if (pick < 887) begin
        send_cmd(CMD_INSTALL, id, make_block(id, 1));
      end else if (pick < 893) begin
        inject(id, 0);
      end else if (pick < 896) begin
        inject(id, 1);
      end else if (pick < 900) begin
        credit_percent = credit_percent == 0 ? 6 : 0;
      end else begin
        send_pure_ack(id, 0);
      end
    end
  endtask

  // RESET IN TRAFFIC
  task automatic test_reset();
    for (int round = 0; round < 3; round++) begin
      test_random(100_000, cycle + 800 + $urandom_range(800));
      do_reset(2 + $urandom_range(3), 1);
      wait_idle();
      expect_outcomes("first event after reset", '{DEC_STALE});
    end
    test_random(600);
  endtask

  // FAIRNESS UNDER A COMMIT BACKLOG
  // A commit is valid in every slot, with the other port and the command port never empty.
  task automatic test_fairness(int events);
    int ids[$];
    int id;
    int hot;
    int pick;
    int slots;
    real share;

    while (ids.size() < 8) begin
      id = $urandom_range(Depth - 1);
      if (!(id inside {ids})) begin
        ids.push_back(id);
        install(id, $urandom_range(3) != 0);
      end
    end
    wait_idle();
    foreach (ids[i]) resync(ids[i]);
    hot = ids[0];
    gap_percent = 0;
    credit_percent = 6;

    // fill all three ports before the window opens
    repeat (4) send_data(hot, 10);
    send_other(EV_CREDIT, hot, peers[hot].next_seq);
    send_cmd(CMD_MODIFY, ids[1], '0, 0);
    send_cmd(CMD_MODIFY, ids[2], '0, 0);
    repeat (2) @(posedge clk);
    saturated = 1;

    for (int n = 0; n < events;) begin
      while (commit_queue.size() > 3 && other_queue.size() > 1 && cmd_queue.size() > 1)
        @(posedge clk);
      if (commit_queue.size() <= 3) begin
        id = $urandom_range(99) < 40 ? hot : ids[$urandom_range(ids.size() - 1)];
        hot = id;
        pick = $urandom_range(9);
        if (pick < 6) send_data(id, 10, $urandom_range(9) == 0);
        else if (pick < 8) send_data(id, $urandom_range(1, 1460));
        else send_pure_ack(id, $urandom_range(1, 3000));
        n++;
      end
      if (other_queue.size() <= 1) begin
        id = ids[$urandom_range(ids.size() - 1)];
        send_other(EV_CREDIT, id, peers[id].next_seq + 32'($urandom_range(5000)));
      end
      if (cmd_queue.size() <= 1) send_cmd(CMD_MODIFY, ids[$urandom_range(ids.size() - 1)], '0, 0);
    end
    saturated = 0;

    slots = saturated_accepts[0] + saturated_accepts[1] + saturated_accepts[2];
    share = real'(saturated_accepts[0]) / real'(slots);
    $display("saturated window: %0d slots, commit %0d other %0d command %0d, commit share %.3f",
             slots, saturated_accepts[0], saturated_accepts[1], saturated_accepts[2], share);
    if (saturated_gaps != 0) begin
      fail($sformatf("%0d slots of the window without a commit", saturated_gaps));
    end
    if (share < 149.0 / 266.0) fail("commits fell below 149 M of 266 M events/s");
    if (share < 2.0 / 3.0 - 0.005) fail("commits took fewer than two slots in three");
    if (saturated_accepts[1] == 0 || saturated_accepts[2] == 0) fail("a lower port was starved");
  endtask
