  // RECEIVE PATH TESTS
  localparam int unsigned QueueLimit = 24;         // frames waiting per port
  localparam int unsigned ConnCtrSel = 16'h180;
  localparam int unsigned ConnCtrData = 16'h184;

  typedef enum int unsigned {
    P_MSS,        // payloads of 1 to 1,460 bytes
    P_MIXED,      // frames of 64 to 9,018 bytes
    P_PLANNED     // lengths planned per connection
  } length_policy_e;

  typedef struct {
    longint unsigned due;
    int unsigned     number;
    longint          limit;
  } credit_notice_t;

  int unsigned     planned[int unsigned][$];  // payload lengths, by connection
  credit_notice_t  credit_notices[$];
  int unsigned     credit_due[$];
  int unsigned     credit_deferred[$];         // credits that wait for the connection to settle
  bit              credit_queued[int unsigned];
  int unsigned     fault_percent = 0;
  effect_t         dont_care = '0;             // counters a test cannot predict
  longint unsigned rx_end_cycle = 0;           // last beat of the last frame taken
  longint unsigned rc_aw_cycles[$];
  int unsigned     tag_next = 1;
  bit              stop_streams = 1'b0;
  logic [7:0]      last_gen[int unsigned];
  bit              gen_known[int unsigned];
  bit              stream_hold[int unsigned];   // the peer sends nothing new on the connection
  bit              credit_held[int unsigned];   // the host returns no ring space

  // LAST BEAT AND COMPLETION ISSUE TIMES
  bit rc_aw_held = 1'b0;

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++)
      if (rx_tvalid[p] && rx_tready[p] && rx_tlast[p]) rx_end_cycle = cycle;
    if (awvalid && in_rc_ring(awaddr) && !rc_aw_held) rc_aw_cycles.push_back(cycle);
    rc_aw_held = awvalid && !awready;
  end

  // PROGRESS
  // The first 50,000 cycles with no completion and no ACK after traffic began
  // get a report of every watched handshake, and StallChecks such periods in
  // a row end the run, so a hang costs no more than that.
  localparam int unsigned ProgressCycles = 50_000;
  localparam int unsigned StallChecks = 3;

  int unsigned progress_marks[2];
  int unsigned stalled_checks = 0;

  always @(posedge clk) begin
    if (receive_on && cycle % ProgressCycles == 0) begin
      $display("[%0d] progress: %0d receive completions written, %0d read, %0d ACKs, %0d commands done",
               cycle, rc_written, host.rc_seen, acks_seen, host.cmd_done);
      if (rc_written == progress_marks[0] && acks_seen == progress_marks[1] && rc_written != 0) begin
        stalled_checks++;
        if (stalled_checks == 1) begin
          tb_toe_watch_pkg::report("no progress for 50,000 cycles");
          show_streams(16);
          fork
            show_counters();
          join_none
        end
        if (stalled_checks == StallChecks) begin
          error($sformatf("no receive completion and no ACK for %0d cycles", StallChecks * ProgressCycles));
          finish();
        end
      end else begin
        stalled_checks = 0;
      end
      progress_marks = '{rc_written, acks_seen};
    end
  end

  task automatic show_counters();
    counters_t seen;
    read_counters(seen);
    $write("[%0d] counters at the stall:", cycle);
    for (int i = 0; i < GlobalCounters; i++) if (seen[i] != 0) $write(" %s=%0d", counter_name(i), seen[i]);
    $write("\n");
  endtask

  function automatic void show_streams(int unsigned limit);
    int unsigned shown;
    shown = 0;
    foreach (used_list[i]) begin
      int unsigned n;
      n = used_list[i];
      if (!conns[n].active || shown++ >= limit) continue;
      $display("  conn %0d port %0d: sent %0d of %0d, good %0d, written %0d, completed %0d, acked %0d, credited %0d, peer limit %0d, %0d frames queued",
               n, conns[n].port, conns[n].next_send, conns[n].total, conns[n].good, conns[n].written,
               conns[n].completed, conns[n].acked, conns[n].credited, conns[n].peer_limit,
               inflight[n]);
    end
  endfunction

  // HOST CONSUMER
  // The host takes each completion's bytes at once and returns ring space in
  // quarter-ring steps. The peer sees a credit only CreditDelay cycles later.
  initial begin
    forever begin
      @(negedge clk);
      if (!receive_on) continue;
      while (host.rx_completions.size() != 0) begin
        host_rx_done_t entry;
        int unsigned number;
        longint offset;
        entry = host.rx_completions.pop_front();
        number = entry.conn;
        if (number >= MaxConns || !conns[number].active || entry.gen != conns[number].gen) continue;
        offset = offset_of(number, entry.confirmed, conns[number].consumed);
        if (offset > conns[number].consumed) conns[number].consumed = offset;
        if (!credit_queued[number] && !credit_held[number] &&
            (conns[number].consumed - conns[number].credited >= conns[number].ring_bytes / 4 ||
             (conns[number].consumed >= conns[number].total &&
              conns[number].credited != conns[number].consumed))) begin
          credit_queued[number] = 1'b1;
          credit_due.push_back(number);
        end
      end
      while (credit_due.size() != 0) begin
        int unsigned number;
        longint value;
        number = credit_due.pop_front();
        if (credit_waits(number)) begin
          credit_deferred.push_back(number);
          continue;
        end
        credit_queued[number] = 1'b0;
        if (!conns[number].active || credit_held[number]) begin
          credit_written(number);
          continue;
        end
        value = conns[number].consumed;
        conns[number].credited = value;
        host.credit(12'(number), seq_of(number, value));
        credit_written(number);
        if (int'(number) == trace_acks) $display("[%0d] trace: conn %0d credit to %0d", cycle, number, value);
        credit_notices.push_back('{cycle + CreditDelay, number, value});
      end
      credit_due = credit_deferred;
      credit_deferred.delete();
    end
  end

  always @(negedge clk) begin
    while (credit_notices.size() != 0 && credit_notices[0].due <= cycle) begin
      credit_notice_t notice;
      notice = credit_notices.pop_front();
      if (notice.limit > conns[notice.number].peer_limit)
        conns[notice.number].peer_limit = notice.limit;
    end
  end

  // START AND SETUP
  function automatic void rx_reset_bench();
    foreach (used_list[i]) begin
      conns[used_list[i]].active = 1'b0;
      conns[used_list[i]].used = 1'b0;
    end
    used_list.delete();
    conn_by_tuple.delete();
    segments.delete();
    bursts.delete();
    planned.delete();
    credit_notices.delete();
    credit_due.delete();
    credit_queued.delete();
    inflight.delete();
    stream_hold.delete();
    credit_held.delete();
    rc_written = 0;
    acks_seen = 0;
    pure_acks = 0;
    host.clear_counts();
  endfunction

  task automatic rx_start(real gbps = PortGbps);
    receive_on = 1'b1;
    set_rate(gbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    host.memory.log_writes = 1'b1;
    host.setup_rings();
    enable_engine();
    host.polling = 1'b1;
    clear_model();
  endtask

  // COMMANDS
  task automatic run_command(logic [7:0] opcode, int unsigned number, output host_cmd_done_t done,
                             input logic [31:0] mask = 32'h0, input logic [7:0] expect_status = HostCmdOk);
    logic [31:0] tag;
    tag = tag_next++;
    host.command(opcode, 12'(number), tag, conns[number].block_addr, done, mask);
    if (done.opcode != opcode || done.status != expect_status || done.conn != 12'(number))
      error($sformatf("command %0d on conn %0d: completion opcode %0d status %0d conn %0d, expected status %0d",
                      opcode, number, done.opcode, done.status, done.conn, expect_status));
  endtask

  // Checks the generation a command reports. Install and abort advance it.
  function automatic void check_generation(int unsigned number, logic [7:0] gen, bit advances, string what);
    if (gen[7:4] != 4'h0) fail($sformatf("conn %0d: %s reports generation %0d", number, what, gen));
    if (gen_known[number] && gen != ((last_gen[number] + (advances ? 1 : 0)) & 8'h0F))
      fail($sformatf("conn %0d: %s reports generation %0d after %0d", number, what, gen,
                      last_gen[number]));
    last_gen[number] = gen;
    gen_known[number] = 1'b1;
  endfunction

  function automatic void activate(int unsigned number, logic [7:0] gen);
    conns[number].gen = gen;
    conns[number].active = 1'b1;
    conn_by_tuple[tuple_key(conns[number].port, conns[number].block.remote_ip,
                            conns[number].block.local_ip, conns[number].block.remote_port,
                            conns[number].block.local_port)] = number;
  endfunction

  task automatic install(int unsigned number);
    host_cmd_done_t done;
    host.write_block(conns[number].block_addr, conns[number].block);
    run_command(HostOpInstall, number, done);
    check_generation(number, done.gen, 1'b1, "INSTALL");
    if (done.status == HostCmdOk) activate(number, done.gen);
  endtask

  // Installs many connections with the command ring kept full.
  task automatic install_all(const ref int unsigned numbers[$]);
    int unsigned waiting;
    int unsigned posted;
    longint unsigned start;
    start = cycle;
    foreach (numbers[i]) host.write_block(conns[numbers[i]].block_addr, conns[numbers[i]].block);
    posted = 0;
    waiting = 0;
    while (posted < numbers.size() || waiting != 0) begin
      while (posted < numbers.size() && waiting < (1 << host.cmd_log2) - 1) begin
        host.post_command(HostOpInstall, 12'(numbers[posted]), 32'h1000_0000 | posted,
                          conns[numbers[posted]].block_addr, 32'h0, 1'b0);
        posted++;
        waiting++;
      end
      host.ring_commands();
      begin
        longint unsigned asked;
        asked = cycle;
        while (waiting != 0 && host.cmd_completions.size() == 0 && cycle - asked < 50_000)
          @(negedge clk);
      end
      if (host.cmd_completions.size() == 0 && waiting != 0) begin
        error($sformatf("install: %0d commands not completed", waiting));
        return;
      end
      while (host.cmd_completions.size() != 0) begin
        host_cmd_done_t done;
        int unsigned index;
        done = host.cmd_completions.pop_front();
        index = done.tag & 32'hFFFF;
        waiting--;
        if (done.tag[31:16] != 16'h1000 || index >= numbers.size()) begin
          error($sformatf("install: completion with tag %08h", done.tag));
          continue;
        end
        if (done.opcode != HostOpInstall || done.status != HostCmdOk || done.conn != 12'(numbers[index]))
          error($sformatf("install of conn %0d: opcode %0d status %0d conn %0d", numbers[index],
                          done.opcode, done.status, done.conn));
        else begin
          check_generation(numbers[index], done.gen, 1'b1, "INSTALL");
          activate(numbers[index], done.gen);
        end
      end
    end
    $display("[%0d] FIGURE install_cycles_per_command %.1f (%0d commands)", cycle,
             real'(cycle - start) / real'(numbers.size()), numbers.size());
  endtask

  task automatic wait_confirmed(int unsigned number, longint offset, longint unsigned timeout);
    longint unsigned start;
    start = cycle;
    while (conns[number].completed < offset && cycle - start < timeout) @(negedge clk);
    if (conns[number].completed < offset)
      error($sformatf("conn %0d: not confirmed to %0d after %0d cycles (at %0d)", number, offset,
                      timeout, conns[number].completed));
  endtask

  task automatic wait_delivered(int unsigned number, longint unsigned timeout);
    longint unsigned start;
    start = cycle;
    while (inflight[number] != 0 && cycle - start < timeout) @(negedge clk);
    if (inflight[number] != 0)
      error($sformatf("conn %0d: %0d frames not taken by the MAC port", number, inflight[number]));
  endtask

  // PEER
  function automatic int unsigned pick_length(int unsigned number, length_policy_e policy);
    int unsigned overhead;
    overhead = segment_overhead(number);
    case (policy)
      P_MIXED: begin
        int unsigned frame;
        frame = mixed_length();
        return (frame > overhead) ? frame - overhead : 1;
      end
      P_PLANNED: return (planned[number].size() != 0) ? planned[number][0] : 1;
      default: return 1 + $urandom_range(1459);
    endcase
  endfunction

  function automatic fault_e pick_fault(int unsigned number);
    fault_e choice;
    if ($urandom_range(99) >= fault_percent) return F_NONE;
    choice = fault_e'(1 + $urandom_range(4));
    if (choice == F_IP && conns[number].block.flags[0]) choice = F_L4;
    return choice;
  endfunction

  // Sends the streams of the given connections until every byte has been
  // sent once clean. A fault sends a damaged copy first, and the clean copy
  // follows at once, as a resend would.
  task automatic run_streams(const ref int unsigned numbers[$], input length_policy_e policy,
                             input longint unsigned timeout = 0);
    int unsigned open[$];
    longint unsigned start;
    open = numbers;
    start = cycle;
    while (open.size() != 0 && !stop_streams) begin
      int unsigned sent;
      sent = 0;
      for (int attempt = 0; attempt < 8 && open.size() != 0; attempt++) begin
        int unsigned index;
        int unsigned number;
        int unsigned port;
        longint room;
        int unsigned length;
        logic [7:0] flags;
        fault_e fault;
        index = $urandom_range(open.size() - 1);
        number = open[index];
        port = conns[number].port;
        if (conns[number].next_send >= conns[number].total || !conns[number].active) begin
          open.delete(index);
          continue;
        end
        if (conns[number].paused || stream_hold[number]) continue;
        if (port_queue[port].size() + port_pending[port] >= QueueLimit) continue;
        room = conns[number].peer_limit + conns[number].ring_bytes - conns[number].next_send;
        length = pick_length(number, policy);
        if (length > conns[number].total - conns[number].next_send)
          length = conns[number].total - conns[number].next_send;
        if (length > room) continue;
        if (policy == P_PLANNED && planned[number].size() != 0) void'(planned[number].pop_front());
        flags = 8'h10;
        if (conns[number].next_send + length == conns[number].total || $urandom_range(7) == 0)
          flags |= 8'h08;
        fault = pick_fault(number);
        if (fault != F_NONE) send_segment(number, conns[number].next_send, length, flags, fault);
        send_segment(number, conns[number].next_send, length, flags);
        conns[number].next_send += length;
        sent++;
      end
      if (sent == 0) @(negedge clk);
      if (timeout != 0 && cycle - start > timeout) begin
        error($sformatf("peer: %0d streams not sent after %0d cycles", open.size(), timeout));
        return;
      end
    end
  endtask

  // Waits until every stream is confirmed and acknowledged to its end.
  task automatic wait_streams(const ref int unsigned numbers[$], input longint unsigned timeout);
    longint unsigned start;
    int unsigned missing;
    start = cycle;
    forever begin
      missing = 0;
      foreach (numbers[i]) begin
        int unsigned n;
        n = numbers[i];
        if (conns[n].active && (conns[n].completed < conns[n].total || conns[n].acked < conns[n].total))
          missing++;
      end
      if (missing == 0 || cycle - start > timeout) break;
      repeat (50) @(negedge clk);
    end
    repeat (300) @(negedge clk);
  endtask

  // Final state of every stream
  function automatic void check_streams(const ref int unsigned numbers[$], input string label);
    int unsigned shown;
    int unsigned short_streams;
    shown = 0;
    short_streams = 0;
    foreach (numbers[i]) begin
      int unsigned n;
      n = numbers[i];
      if (!conns[n].active) continue;
      if (conns[n].completed != conns[n].total || conns[n].acked != conns[n].total) begin
        short_streams++;
        if (shown++ < 10)
          fail($sformatf("%s: conn %0d stream of %0d bytes, last completion confirms %0d, last ACK %0d (good %0d, written %0d, %0d completions, %0d ACKs)",
                          label, n, conns[n].total, conns[n].completed, conns[n].acked,
                          conns[n].good, conns[n].written, conns[n].completions, conns[n].acks));
      end
      for (int k = 0; k < 2; k++) begin
        if (conns[n].block.digest_flags[k] && !conns[n].digest_done[k] && shown++ < 10)
          fail($sformatf("%s: conn %0d digest %0d never reported", label, n, k));
      end
      verify_ring(n, conns[n].completed, "final ring");
    end
    if (host.rc_seen != rc_written)
      fail($sformatf("%s: the host read %0d receive completions, %0d were written", label,
                      host.rc_seen, rc_written));
    $display("[%0d] %s: %0d streams, %0d short, %0d receive completions, %0d ACKs", cycle, label,
             numbers.size(), short_streams, rc_written, pure_acks);
  endfunction

  // Counters against the frames sent and the ACKs seen
  task automatic check_rx_counters(string label, const ref counters_t base);
    counters_t seen;
    read_counters(seen);
    expected[CTR_TX_ACKS] = pure_acks;
    for (int i = 0; i < GlobalCounters; i++) begin
      int unsigned delta;
      delta = seen[i] - base[i];
      if (!dont_care[i] && !background_counter(i) && delta != expected[i])
        error($sformatf("%s: %s expected %0d, seen %0d", label, counter_name(i), expected[i], delta));
    end
    $write("[%0d] %s counters:", cycle, label);
    for (int i = 0; i < GlobalCounters; i++)
      if (seen[i] - base[i] != 0 || expected[i] != 0) $write(" %s=%0d", counter_name(i), seen[i] - base[i]);
    $write("\n");
  endtask

  task automatic conn_counter(int unsigned number, int unsigned index, output logic [31:0] value);
    reg_write(ConnCtrSel, {12'h0, 4'(index), 4'h0, 12'(number)});
    reg_read(ConnCtrData, value);
  endtask

  // Per-connection counters of streams sent without faults: every frame is
  // counted as received, and without resends every byte is in order and no
  // segment is dropped or held. Up to 64 connections, spread over the list.
  task automatic check_clean_conn_counters(const ref int unsigned numbers[$], input string label);
    int unsigned step;
    int unsigned checked;
    step = (numbers.size() + 63) / 64;
    checked = 0;
    for (int unsigned i = 0; i < numbers.size(); i += step) begin
      int unsigned n;
      logic [31:0] value[8];
      n = numbers[i];
      if (conns[n].bad_frames != 0) continue;
      for (int k = 0; k < 8; k++) conn_counter(n, k, value[k]);
      checked++;
      if (value[0] != 32'(conns[n].frames))
        error($sformatf("%s: conn %0d counted %0d segments received, %0d sent", label, n, value[0],
                        conns[n].frames));
      if (value[6] != 0) error($sformatf("%s: conn %0d counted %0d placement errors", label, n, value[6]));
      if (conns[n].resends != 0) continue;
      if (value[1] != 32'(conns[n].total) || value[2] != 0 || value[7] != 0)
        error($sformatf("%s: conn %0d counted %0d payload bytes, %0d dropped and %0d held, expected %0d, 0 and 0",
                        label, n, value[1], value[2], value[7], conns[n].total));
    end
    $display("[%0d] %s: per-connection counters of %0d connections checked", cycle, label, checked);
  endtask

  function automatic void plan_ports_evenly(ref int unsigned numbers[$], input int unsigned count,
                                            input int unsigned first = 0);
    numbers.delete();
    for (int unsigned i = 0; i < count; i++) numbers.push_back(first + i);
  endfunction

  // TEST: INSTALL AND ONE CLEAN STREAM
  task automatic test_rx_install();
    int unsigned numbers[$];
    counters_t base;
    host_cmd_done_t done;
    logic [31:0] value;
    logic [31:0] rcv_nxt;
    logic [31:0] state_flags;
    logic [31:0] confirmed_seq;
    rx_start();
    read_counters(base);
    plan_connection(5, 0, 16, 150_000);
    set_digest(5, 0, 100, 5000);
    set_digest(5, 1, 7000, 120_000);
    install(5);
    numbers.push_back(5);

    // refused commands
    conns[6] = conns[5];
    conns[6].block_addr = BlockArea + 6 * HostBlockBytes;
    host.write_block(conns[6].block_addr, conns[6].block);
    run_command(HostOpInstall, 5, done, 32'h0, HostCmdBadConn);
    run_command(HostOpInstall, 6, done, 32'h0, HostCmdDuplicate);
    conns[9].block_addr = BlockArea + 9 * HostBlockBytes;
    conns[7].block_addr = BlockArea + 7 * HostBlockBytes;
    run_command(HostOpModify, 9, done, HostModifyResume, HostCmdBadConn);
    run_command(8'd9, 7, done, 32'h0, HostCmdBadOpcode);
    conns[6].used = 1'b0;

    run_streams(numbers, P_MSS);
    wait_streams(numbers, 400_000);
    check_streams(numbers, "install");

    // per-connection counters of a clean stream
    conn_counter(5, 0, value);
    if (value != conns[5].frames)
      error($sformatf("conn 5: %0d segments received counted, %0d sent", value, conns[5].frames));
    conn_counter(5, 1, value);
    if (value != 32'(conns[5].total))
      error($sformatf("conn 5: %0d payload bytes counted, %0d sent", value, conns[5].total));
    conn_counter(5, 6, value);
    if (value != 0) error($sformatf("conn 5: %0d placement errors counted", value));

    // state written back by RETRIEVE
    run_command(HostOpRetrieve, 5, done);
    check_generation(5, done.gen, 1'b0, "RETRIEVE");
    conns[5].active = 1'b0;
    host.read_block_state(conns[5].block_addr, rcv_nxt, state_flags, confirmed_seq);
    if (confirmed_seq != seq_of(5, conns[5].total) || rcv_nxt != seq_of(5, conns[5].total) ||
        state_flags != 0)
      error($sformatf("RETRIEVE wrote rcv_nxt %08h, flags %08h, confirmed %08h, expected %08h and 0",
                      rcv_nxt, state_flags, confirmed_seq, seq_of(5, conns[5].total)));
    if (host.peek32(conns[5].block_addr + 64) != conns[5].block.irs ||
        host.peek32(conns[5].block_addr + 68) != conns[5].block.iss)
      error($sformatf("after RETRIEVE the block holds IRS %08h and ISS %08h, installed as %08h and %08h",
                      host.peek32(conns[5].block_addr + 64), host.peek32(conns[5].block_addr + 68),
                      conns[5].block.irs, conns[5].block.iss));
    repeat (200) @(negedge clk);
    check_rx_counters("install", base);
  endtask

  // TEST: MANY CONNECTIONS INTERLEAVED
  task automatic test_rx_many(int unsigned count);
    int unsigned numbers[$];
    counters_t base;
    rx_start();
    read_counters(base);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned number;
      number = 37 * i + 11;
      plan_connection(number, i % Ports, 12 + $urandom_range(4), 8_000 + $urandom_range(40_000),
                      i % 3 == 1, (i % 4 == 2) ? 1 : 0);
      if (i % 5 == 0) set_digest(number, 0, $urandom_range(3000), 6000 + $urandom_range(2000));
      numbers.push_back(number);
    end
    install_all(numbers);
    run_streams(numbers, P_MSS);
    wait_streams(numbers, 600_000);
    check_streams(numbers, "many");
    check_clean_conn_counters(numbers, "many");
    check_rx_counters("many", base);
  endtask

  // TEST: DAMAGED FRAMES AMONG CLEAN ONES
  task automatic test_rx_faults(int unsigned count);
    int unsigned numbers[$];
    counters_t base;
    rx_start();
    read_counters(base);
    for (int unsigned i = 0; i < count; i++) begin
      plan_connection(100 + i, i % Ports, 14, 30_000 + $urandom_range(20_000), i % 4 == 3);
      numbers.push_back(100 + i);
    end
    set_digest(100, 0, 10, 20_000);
    install_all(numbers);
    fault_percent = 20;
    run_streams(numbers, P_MSS);
    fault_percent = 0;
    wait_streams(numbers, 600_000);
    check_streams(numbers, "faults");
    check_rx_counters("faults", base);
  endtask

  // TEST: SLVERR ON A RING WRITE
  // One byte in the middle of a 512-byte block of the victim's ring answers
  // one write with SLVERR, so the burst that covers it fails on a middle beat.
  task automatic test_rx_slverr();
    int unsigned numbers[$];
    int unsigned victim;
    counters_t base;
    host_cmd_done_t done;
    logic [31:0] value;
    longint unsigned start;
    host_addr_t bad_byte;
    rx_start();
    read_counters(base);
    failed_bursts.delete();
    for (int unsigned i = 0; i < 4; i++) begin
      plan_connection(200 + i, i % Ports, 16, 60_000);
      numbers.push_back(200 + i);
    end
    victim = 201;
    set_digest(victim, 0, 1000, 50_000);
    install_all(numbers);
    bad_byte = conns[victim].block.rx_ring_base + 64'h5000 + 64'h0C0;
    host.memory.add_error_range(bad_byte, bad_byte, 2'b10, 1'b1, 1'b0, 1);
    fork
      run_streams(numbers, P_MSS);
      begin
        start = cycle;
        while (!conns[victim].paused && cycle - start < 300_000) @(negedge clk);
        if (!conns[victim].paused) error("no ERROR completion after the SLVERR");
        else begin
          // resume once the frames sent before the pause are gone
          wait_delivered(victim, 50_000);
          repeat (500) @(negedge clk);
          $display("[%0d] conn %0d paused at %0d, resuming", cycle, victim,
                   conns[victim].error_confirmed);
          run_command(HostOpModify, victim, done, HostModifyResume);
          check_generation(victim, done.gen, 1'b0, "MODIFY");
          conns[victim].next_send = conns[victim].error_confirmed;
          conns[victim].paused = 1'b0;
        end
      end
    join
    // streams that finished sending before the resume are picked up again
    run_streams(numbers, P_MSS);
    wait_streams(numbers, 400_000);
    check_streams(numbers, "slverr");
    if (conns[victim].error_completions != 1)
      error($sformatf("conn %0d: %0d ERROR completions, expected 1", victim,
                      conns[victim].error_completions));
    conn_counter(victim, 6, value);
    if (value != 1) error($sformatf("conn %0d: %0d placement errors counted, expected 1", victim, value));

    // the failing byte must sit on a middle beat of its burst
    begin
      bit middle;
      middle = 1'b0;
      foreach (failed_bursts[i]) begin
        host_addr_t first;
        longint beat;
        first = (failed_bursts[i].addr >> 5) << 5;
        beat = longint'((bad_byte - first) >> 5);
        $display("[%0d] slverr: burst at 0x%h of %0d beats failed, bad byte on beat %0d", cycle,
                 failed_bursts[i].addr, failed_bursts[i].beats, beat);
        if (bad_byte >= first && beat > 0 && beat < failed_bursts[i].beats - 1) middle = 1'b1;
      end
      if (!middle) error("slverr: no failed burst had its bad byte on a middle beat");
    end
    check_rx_counters("slverr", base);
  endtask

  // TEST: A LONG FRAME THAT FAILS AFTER ITS FIRST BURSTS WERE ANSWERED (DR2)
  task automatic test_rx_dr2();
    int unsigned numbers[$];
    counters_t base;
    int unsigned payload;
    rx_start();
    host.memory.min_latency = 1;
    host.memory.max_latency = 3;
    host.memory.ready_percent = 100;
    host.memory.valid_percent = 100;
    read_counters(base);
    plan_connection(300, 0, 18, 200_000);
    set_digest(300, 0, 0, 100_000);
    numbers.push_back(300);
    install(300);
    payload = MaxFrameBytes - segment_overhead(300);
    for (int round = 0; round < 8; round++) begin
      longint offset;
      offset = conns[300].next_send;
      send_segment(300, offset, payload, 8'h10, F_FCS);
      send_segment(300, offset, 1000, 8'h18, F_NONE);
      conns[300].next_send += 1000;
      // the long frame's early bursts have been answered before its last beat
      repeat (2000) @(negedge clk);
    end
    conns[300].total = conns[300].next_send + 100_000;
    run_streams(numbers, P_MIXED);
    wait_streams(numbers, 400_000);
    check_streams(numbers, "dr2");
    check_rx_counters("dr2", base);
  endtask

  // Runs one FIN of a finished stream through the connection's model with
  // the exception credit the host has left; returns the model's result.
  function automatic flt_ref_pkg::rx_result_e model_fin(flt_ref_pkg::rx_model model,
                                                        int unsigned number, ref int credits);
    flt_ref_pkg::rx_segment_t segment;
    flt_ref_pkg::rx_outcome_t outcome;
    segment = '{seq: seq_of(number, conns[number].total), payload_len: 0, flags: 8'h11,
                ts_valid: 1'b0, ts_val: 32'h0, check: flt_ref_pkg::RX_CHECK_OK, headers_lost: 1'b0};
    model.set_exception_credits(credits);
    outcome = model.segment(segment);
    if (outcome.result == flt_ref_pkg::RX_EXCEPTION) credits--;
    return outcome.result;
  endfunction

  // TEST: EXCEPTION RING FULL WHILE RING DATA FLOWS (DR3)
  task automatic test_rx_dr3();
    int unsigned numbers[$];
    int unsigned fin_conns[2] = '{401, 402};
    counters_t base;
    host_cmd_done_t done;
    logic [31:0] rcv_nxt;
    logic [31:0] state_flags;
    logic [31:0] confirmed_seq;
    bytes_t fin_frame[2];
    flt_ref_pkg::rx_model fin_model[2];
    int credits;
    int unsigned filled;
    rx_start();
    // Host memory that takes line rate, so no segment is rolled back for lack of job room
    host.memory.ready_percent = 100;
    read_counters(base);
    for (int unsigned i = 0; i < 8; i++) begin
      plan_connection(400 + i, i % Ports, 16, (i == 1 || i == 2) ? 3000 : 80_000);
      numbers.push_back(400 + i);
    end
    install_all(numbers);

    foreach (fin_conns[k]) begin
      int unsigned n;
      n = fin_conns[k];
      fin_model[k] = new(conns[n].block.irs, seq_of(n, conns[n].total), conns[n].block.rx_credit,
                         conns[n].block.rx_ring_log2, 4'(conns[n].block.rcv_wscale),
                         conns[n].block.mss, 1'b0, 32'h0);
    end

    // one exception entry, taken by the first FIN
    host.post_exception_entries(1);
    credits = 1;
    filled = 0;
    fork
      run_streams(numbers, P_MSS);
      begin
        foreach (fin_conns[k]) begin
          int unsigned n;
          n = fin_conns[k];
          wait_confirmed(n, conns[n].total, 200_000);
          fin_frame[k] = build_segment(n, conns[n].total, 0, 8'h11, F_NONE);
          send_segment(n, conns[n].total, 0, 8'h11);
          if (model_fin(fin_model[k], n, credits) == flt_ref_pkg::RX_EXCEPTION) filled++;
          wait_delivered(n, 50_000);
          repeat (400) @(negedge clk);
        end
      end
    join
    wait_streams(numbers, 400_000);
    check_streams(numbers, "dr3");
    if (host.exceptions.size() != filled)
      error($sformatf("%0d exception entries filled, the model expects %0d", host.exceptions.size(),
                      filled));

    // room again, and the peer resends the dropped FIN
    host.post_exception_entries(3);
    credits += 3;
    send_segment(fin_conns[1], conns[fin_conns[1]].total, 0, 8'h11);
    if (model_fin(fin_model[1], fin_conns[1], credits) == flt_ref_pkg::RX_EXCEPTION) filled++;
    repeat (3000) @(negedge clk);
    if (host.exceptions.size() != filled)
      error($sformatf("%0d exception entries filled, the model expects %0d", host.exceptions.size(),
                      filled));
    expected[CTR_EXC_DROP] = fin_model[0].counts.exc_drop + fin_model[1].counts.exc_drop;
    foreach (host.exceptions[i]) begin
      host_exception_t entry;
      int unsigned n;
      entry = host.exceptions[i];
      n = fin_conns[i];
      if (entry.reason != 8'd2 || entry.conn != 16'(n) || entry.gen != conns[n].gen ||
          entry.mac_port != 8'(conns[n].port) || entry.length != 16'(fin_frame[i].size() - 4))
        error($sformatf("exception %0d: reason %0d conn %0d gen %0d port %0d length %0d, expected FIN on conn %0d, length %0d",
                        i, entry.reason, entry.conn, entry.gen, entry.mac_port, entry.length, n,
                        fin_frame[i].size() - 4));
      for (int unsigned b = 0; b + 4 < fin_frame[i].size(); b++) begin
        if (host.memory.peek_byte(entry.buffer + b) != fin_frame[i][b]) begin
          error($sformatf("exception %0d: frame byte %0d differs", i, b));
          break;
        end
      end
    end
    run_command(HostOpRetrieve, fin_conns[1], done);
    conns[fin_conns[1]].active = 1'b0;
    host.read_block_state(conns[fin_conns[1]].block_addr, rcv_nxt, state_flags, confirmed_seq);
    if (!state_flags[0] || confirmed_seq != seq_of(fin_conns[1], conns[fin_conns[1]].total))
      error($sformatf("RETRIEVE after FIN wrote flags %08h confirmed %08h", state_flags, confirmed_seq));
    check_rx_counters("dr3", base);
  endtask

  // TEST: RETRIEVE AND ABORT UNDER TRAFFIC, THEN REINSTALL
  task automatic test_rx_abort();
    int unsigned numbers[$];
    int unsigned again[$];
    counters_t base;
    host_cmd_done_t done;
    logic [31:0] rcv_nxt;
    logic [31:0] state_flags;
    logic [31:0] confirmed_seq;
    rx_start();
    read_counters(base);
    dont_care[CTR_LOOKUP_MISS] = 1'b1;
    dont_care[CTR_PASS_DROP] = 1'b1;
    dont_care[CTR_STALE_GEN] = 1'b1;
    for (int unsigned i = 0; i < 6; i++) begin
      plan_connection(500 + i, i % Ports, 15, 120_000);
      numbers.push_back(500 + i);
    end
    install_all(numbers);
    fork
      run_streams(numbers, P_MSS);
      begin
        wait_confirmed(500, 30_000, 200_000);
        run_command(HostOpAbort, 500, done);
        check_generation(500, done.gen, 1'b1, "ABORT");
        conns[500].active = 1'b0;
        wait_confirmed(501, 50_000, 200_000);
        run_command(HostOpRetrieve, 501, done);
        check_generation(501, done.gen, 1'b0, "RETRIEVE");
        conns[501].active = 1'b0;
        host.read_block_state(conns[501].block_addr, rcv_nxt, state_flags, confirmed_seq);
        begin
          longint offset;
          offset = offset_of(501, confirmed_seq, conns[501].completed);
          if (offset < conns[501].completed || offset > confirmable(501) || state_flags != 0)
            error($sformatf("RETRIEVE under traffic: confirmed %0d, flags %08h, last completion %0d, confirmable %0d",
                            offset, state_flags, conns[501].completed, confirmable(501)));
          verify_ring(501, offset, "RETRIEVE");
        end
      end
    join
    wait_streams(numbers, 300_000);
    check_streams(numbers, "abort");

    // reinstall both once their old frames are gone
    wait_delivered(500, 50_000);
    wait_delivered(501, 50_000);
    repeat (500) @(negedge clk);
    for (int unsigned n = 500; n < 502; n++) begin
      int unsigned port;
      port = conns[n].port;
      plan_connection(n, port, 15, 40_000);
      install(n);
      again.push_back(n);
    end
    run_streams(again, P_MSS);
    wait_streams(again, 300_000);
    check_streams(again, "reinstall");
    check_rx_counters("abort", base);
  endtask

  // TEST: RESET IN MID-TRAFFIC
  task automatic test_rx_reset();
    int unsigned numbers[$];
    counters_t zero;
    foreach (zero[i]) zero[i] = 0;
    rx_start();
    for (int unsigned i = 0; i < 4; i++) begin
      plan_connection(600 + i, i % Ports, 16, 1_000_000);
      numbers.push_back(600 + i);
    end
    install_all(numbers);
    fork
      run_streams(numbers, P_MSS);
    join_none
    repeat (20_000) @(negedge clk);
    stop_streams = 1'b1;
    @(negedge clk);
    stop_streams = 1'b0;

    // reset with frames and writes in flight. The poller is stopped first, so
    // that none of its register writes waits out the reset and takes the bus
    // ahead of the first access.
    host.memory.ready_percent = 100;
    host.polling = 1'b0;
    while (host.poll_busy || host.apb.busy) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    mac_rst_n = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      port_queue[p].delete();
      port_error_queue[p].delete();
      port_id_queue[p].delete();
      port_flush[p] = 1'b1;
    end
    host.polling = 1'b0;
    repeat (5) @(negedge clk);
    rx_reset_bench();
    host.memory.log_writes = 1'b1;
    clear_model();
    mac_rst_n = 1'b1;
    rst_n = 1'b1;

    // register access in the first cycle after reset, then setup and a held doorbell
    first_access(RegStatus, StatusCmdIdle);
    host.setup_rings();
    plan_connection(610, 0, 16, 60_000);
    numbers.delete();
    numbers.push_back(610);
    host.write_block(conns[610].block_addr, conns[610].block);
    host.post_command(HostOpInstall, 12'(610), 32'h0000_0610, conns[610].block_addr);
    host.polling = 1'b1;
    reg_write(RegCtrl, 32'h1);

    // a MAC word in the first cycle tready is high
    while (rx_tready[0] == 1'b0) @(negedge clk);
    begin
      frame_plan_t plan;
      bytes_t frame;
      plan = plan_frame(K_UDP4, 80, 0, next_id++);
      frame = build_frame(plan.spec);
      direct_frame(0, frame);
      if (!taken_at_first_ready[0]) error("word offered with the first tready not taken");
      expected[CTR_RX_FRAMES]++;
      expected[CTR_PASS_DROP]++;
    end
    begin
      host_cmd_done_t done;
      host.wait_command(32'h0000_0610, done);
      if (done.status != HostCmdOk) error($sformatf("held INSTALL completed with status %0d", done.status));
      else activate(610, done.gen);
    end
    host.memory.ready_percent = 70;
    run_streams(numbers, P_MSS);
    wait_streams(numbers, 300_000);
    check_streams(numbers, "after reset");
    check_rx_counters("after reset", zero);
  endtask

  // TEST: LAST BEAT TO COMPLETION WRITE, UNLOADED
  // Every write response comes 16 cycles after the last data beat of its
  // burst, in burst order, with ready always high. The first completion AW
  // after a segment's last beat is its completion.
  localparam int unsigned WriteDelay = 16;
  localparam int unsigned LatencyTarget = 64;

  longint unsigned latency_worst;
  longint unsigned latency_total;
  int unsigned     latency_samples;

  task automatic latency_start(int unsigned number, int unsigned ring_log2);
    rx_start();
    host.memory.ready_percent = 100;
    host.memory.valid_percent = 100;
    host.memory.min_latency = WriteDelay;
    host.memory.max_latency = WriteDelay;
    host.memory.in_order_b = 1'b1;
    plan_connection(number, 0, ring_log2, 0);
    latency_worst = 0;
    latency_total = 0;
    latency_samples = 0;
  endtask

  task automatic latency_segment(int unsigned number, int unsigned index, int unsigned length, output bit ok);
    longint unsigned start;
    longint target;
    target = conns[number].next_send + length;
    conns[number].total = target;
    rc_aw_cycles.delete();
    send_segment(number, conns[number].next_send, length, 8'h18);
    conns[number].next_send = target;
    start = cycle;
    while (conns[number].completed < target && cycle - start < 5000) @(negedge clk);
    ok = conns[number].completed >= target;
    if (!ok) begin
      error($sformatf("latency: segment %0d of %0d bytes not completed", index, length));
      return;
    end
    foreach (rc_aw_cycles[k]) begin
      if (rc_aw_cycles[k] >= rx_end_cycle) begin
        longint unsigned latency;
        latency = rc_aw_cycles[k] - rx_end_cycle;
        if (latency > latency_worst) latency_worst = latency;
        latency_total += latency;
        latency_samples++;
        break;
      end
    end
  endtask

  task automatic latency_report(string label);
    $display("[%0d] FIGURE %s completion_latency_cycles worst %0d mean %.1f over %0d segments, target %0d, write response %0d cycles after the last data beat, in order, ready always high",
             cycle, label, latency_worst,
             (latency_samples != 0) ? real'(latency_total) / real'(latency_samples) : 0.0, latency_samples,
             LatencyTarget, WriteDelay);
    if (latency_samples == 0 || latency_worst > LatencyTarget)
      error($sformatf("%s: last beat to completion write, worst %0d cycles, target %0d", label, latency_worst,
                      LatencyTarget));
  endtask

  task automatic test_rx_latency();
    int unsigned numbers[$];
    counters_t base;
    bit ok;
    latency_start(700, 16);
    numbers.push_back(700);
    read_counters(base);
    install(700);
    for (int i = 0; i < 64; i++) begin
      latency_segment(700, i, (i % 2 == 0) ? 1000 : 6 + i, ok);
      if (!ok) break;
      repeat (200) @(negedge clk);
    end
    latency_report("latency");
    wait_streams(numbers, 50_000);
    check_streams(numbers, "latency");
    check_clean_conn_counters(numbers, "latency");
    check_rx_counters("latency", base);
  endtask

  // 48 segments with PSH in frames of 64 to 9,018 bytes, each sent 200 to
  // 800 cycles after the one before completed
  task automatic test_rx_latency_mixed();
    int unsigned numbers[$];
    counters_t base;
    bit ok;
    latency_start(702, 20);
    numbers.push_back(702);
    read_counters(base);
    install(702);
    for (int i = 0; i < 48; i++) begin
      int unsigned frame;
      int unsigned overhead;
      overhead = segment_overhead(702);
      frame = (i == 0) ? MaxFrameBytes : (i == 1) ? 64 : random_length(64, MaxFrameBytes);
      latency_segment(702, i, (frame > overhead) ? frame - overhead : 1, ok);
      if (!ok) break;
      repeat (random_length(200, 800)) @(negedge clk);
    end
    latency_report("latency_mixed");
    wait_streams(numbers, 50_000);
    check_streams(numbers, "latency_mixed");
    check_clean_conn_counters(numbers, "latency_mixed");
    check_rx_counters("latency_mixed", base);
  endtask

  // TEST: LINE RATE WITH NO DROP
  // Frames of 64 to 9,018 bytes at full rate on every port, with write
  // responses 4 to 40 cycles late and ready high nine cycles in ten.
  task automatic test_rx_rate(int unsigned count, int unsigned frames);
    int unsigned numbers[$];
    counters_t base;
    string label;
    longint unsigned offered;
    int unsigned drops;
    real total_gbps;
    int unsigned fixed_length;
    label = $sformatf("rate_%0dconn", count);
    if (!$value$plusargs("rate_length=%d", fixed_length)) fixed_length = 0;
    rx_start();
    host.memory.ready_percent = 90;
    host.memory.valid_percent = 90;
    for (int unsigned i = 0; i < count; i++) begin
      plan_connection(i, i % Ports, (count > 64) ? 14 : 20, 0);
      numbers.push_back(i);
    end
    for (int unsigned f = 0; f < frames; f++) begin
      int unsigned n;
      int unsigned length;
      n = (count == Ports) ? f % Ports : $urandom_range(count - 1);
      length = ((fixed_length != 0) ? fixed_length : mixed_length()) - segment_overhead(n);
      planned[n].push_back(length);
      conns[n].total += length;
    end
    install_all(numbers);
    read_counters(base);
    for (int p = 0; p < Ports; p++) port_clear[p] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    run_streams(numbers, P_PLANNED);
    wait_streams(numbers, 2_000_000);
    check_streams(numbers, label);
    check_clean_conn_counters(numbers, label);
    check_rx_counters(label, base);

    begin
      counters_t seen;
      read_counters(seen);
      drops = (seen[CTR_RX_DROP_FIFO] - base[CTR_RX_DROP_FIFO]) +
              (seen[CTR_RX_DROP_NOBUF] - base[CTR_RX_DROP_NOBUF]) +
              (seen[CTR_RX_DROP_OVERRUN] - base[CTR_RX_DROP_OVERRUN]);
    end
    total_gbps = 0.0;
    offered = 0;
    for (int p = 0; p < Ports; p++) begin
      total_gbps += port_gbps[p];
      offered += port_frames[p];
      if (port_gbps[p] < 0.99 * PortGbps)
        error($sformatf("%s: port %0d offered %.2f Gb/s, below line rate", label, p, port_gbps[p]));
    end
    $display("[%0d] FIGURE %s build %0d: %0d frames of %0d to %0d bytes on %0d connections, %.2f Gb/s taken, %0d dropped, %0d streams complete of %0d",
             cycle, label, BUILD, offered, (fixed_length != 0) ? fixed_length : 64,
             (fixed_length != 0) ? fixed_length : MaxFrameBytes, count, total_gbps, drops,
             count_complete(numbers), count);
  endtask

  function automatic int unsigned count_complete(const ref int unsigned numbers[$]);
    int unsigned done;
    done = 0;
    foreach (numbers[i])
      if (conns[numbers[i]].completed == conns[numbers[i]].total &&
          conns[numbers[i]].acked == conns[numbers[i]].total) done++;
    return done;
  endfunction

  // DISPATCH
  localparam string ReceiveTests[12] = '{"rx_install", "rx_many", "rx_faults", "rx_slverr", "rx_dr2",
                                         "rx_dr3", "rx_abort", "rx_reset", "rx_latency", "rx_rate1",
                                         "rx_rate4096", "rx_latency_mixed"};

  function automatic bit is_receive_test(string test);
    foreach (ReceiveTests[i]) if (ReceiveTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  // Each test runs in its own process, so the simulator compiles each one
  // as a separate routine instead of one very large one.
  int unsigned rx_code = 0;   // position of the test in ReceiveTests, from 1
  int unsigned rx_frames = 0;
  bit          rx_done = 1'b0;

  task automatic run_receive_test_body(string test, int unsigned frames);
    rx_frames = frames;
    foreach (ReceiveTests[i]) if (ReceiveTests[i] == test) rx_code = i + 1;
    wait (rx_done);
  endtask

  initial begin
    wait (rx_code == 1);
    test_rx_install();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 2);
    test_rx_many(24);
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 3);
    test_rx_faults(8);
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 4);
    test_rx_slverr();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 5);
    test_rx_dr2();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 6);
    test_rx_dr3();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 7);
    test_rx_abort();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 8);
    test_rx_reset();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 9);
    test_rx_latency();
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 10);
    test_rx_rate(Ports, rx_frames);
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 11);
    test_rx_rate(MaxConns, rx_frames);
    rx_done = 1'b1;
  end

  initial begin
    wait (rx_code == 12);
    test_rx_latency_mixed();
    rx_done = 1'b1;
  end
