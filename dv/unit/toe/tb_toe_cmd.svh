  // COMMANDS UNDER TRAFFIC
  // One connection receives, sends or both while RETRIEVE or ABORT lands at
  // a random moment, and is installed again after each command. A retrieved
  // block is installed as the engine wrote it back, so both streams must go
  // on without a hole. An aborted connection comes back with a fresh block.
  localparam int unsigned CmdNumber = 40;
  localparam int unsigned CmdRxRingLog2 = 18;
  localparam int unsigned CmdTxRingLog2 = 20;
  localparam int unsigned CmdRxMss = 8920;
  localparam int unsigned CmdTickCycles = 32;

  bit              cmd_on = 1'b0;
  bit              cmd_watch = 1'b0;        // command posted, its completion not yet written
  bit              cmd_closed = 1'b0;       // completion written, next install not yet posted
  longint unsigned cmd_done_cycle = 0;      // AW of the completion
  int unsigned     cmd_port = 0;
  logic [15:0]     cmd_remote_port = '0;
  logic [15:0]     cmd_local_port = '0;
  host_addr_t      cmd_ring_low = '0;       // send ring of the connection
  host_addr_t      cmd_ring_high = '0;
  logic [31:0]     cmd_wire_end = '0;       // sequence after the highest data byte on the wire
  logic [31:0]     cmd_wire_last = '0;      // sequence after the latest data segment on the wire
  bit              cmd_reads[int unsigned][$];  // reads in flight by ARID, set for the send ring
  int unsigned     cmd_reads_open = 0;
  int unsigned     cmd_late_reads = 0;
  int unsigned     cmd_open_at_done = 0;
  int unsigned     cmd_late_frames = 0;
  int unsigned     cmd_late_acks = 0;       // pure ACKs among the late frames
  longint unsigned cmd_last_ack = 0;        // first beat of the connection's latest pure ACK
  int unsigned     cmd_ready_percent = 100; // MAC transmit ready of the connection's port
  int unsigned     cmd_rx_length = CmdRxMss; // peer's segments
  bytes_t          cmd_frame[Ports];
  longint unsigned cmd_frame_start[Ports];

  // READS AND FRAMES AROUND THE COMPLETION
  function automatic void cmd_frame_seen(int unsigned port, bytes_t frame, longint unsigned start);
    flt_peer_pkg::peer_egress_t e;
    logic [31:0] stop;
    flt_peer_pkg::peer_parse_egress(frame, port, e);
    if (!e.tcp || port != cmd_port || e.dst_port != cmd_remote_port || e.src_port != cmd_local_port) return;

    // pure ACKs count as frames of the old generation too
    if (cmd_closed && cycle > cmd_done_cycle) begin
      cmd_late_frames++;
      if (e.payload_len == 0) cmd_late_acks++;
      if (cmd_late_frames <= 5)
        fail($sformatf("conn %0d: %s %08h+%0d ACK %08h of the old generation on the wire from cycle %0d to %0d, completion written at %0d",
                       CmdNumber, (e.payload_len == 0) ? "pure ACK" : "segment", e.seq, e.payload_len, e.ack, start,
                       cycle, cmd_done_cycle));
    end
    if (e.payload_len == 0) begin
      cmd_last_ack = start;
      return;
    end
    stop = e.seq + 32'(e.payload_len);
    if ($signed(stop - cmd_wire_end) > 0) cmd_wire_end = stop;
    cmd_wire_last = stop;
  endfunction

  always @(posedge clk) begin
    if (!bench_rst_n || !cmd_on) begin
      cmd_reads.delete();
      cmd_reads_open = 0;
      for (int p = 0; p < Ports; p++) cmd_frame[p].delete();
    end else begin
      if (arvalid && arready) begin
        bit ring;
        ring = araddr >= cmd_ring_low && araddr < cmd_ring_high;
        cmd_reads[int'(arid)].push_back(ring);
        if (ring) begin
          cmd_reads_open++;
          if (cmd_closed) begin
            cmd_late_reads++;
            if (cmd_late_reads <= 5)
              fail($sformatf("conn %0d: send-ring read at 0x%h issued %0d cycles after the command's completion",
                             CmdNumber, araddr, cycle - cmd_done_cycle));
          end
        end
      end
      if (rvalid && rready && rlast && cmd_reads.exists(int'(rid)) && cmd_reads[int'(rid)].size() != 0)
        if (cmd_reads[int'(rid)].pop_front()) cmd_reads_open--;

      if (cmd_watch && awvalid && awready && awaddr >= host.cc_base &&
          awaddr < host.cc_base + host_addr_t'(16 << host.cc_log2)) begin
        cmd_watch = 1'b0;
        cmd_closed = 1'b1;
        cmd_done_cycle = cycle;
        $display("[%0d] cmd: completion written, latest pure ACK started %0d cycles before", cycle,
                 cycle - cmd_last_ack);
        if (cmd_reads_open != 0) begin
          cmd_open_at_done += cmd_reads_open;
          fail($sformatf("conn %0d: %0d send-ring reads not yet returned when the command's completion is written",
                         CmdNumber, cmd_reads_open));
        end
      end

      for (int p = 0; p < Ports; p++) begin
        if (tx_tvalid[p] && tx_tready[p]) begin
          if (cmd_frame[p].size() == 0) cmd_frame_start[p] = cycle;
          for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) cmd_frame[p].push_back(tx_tdata[p][8*i+:8]);
          if (tx_tlast[p]) begin
            cmd_frame_seen(p, cmd_frame[p], cmd_frame_start[p]);
            cmd_frame[p].delete();
          end
        end
      end
    end
  end

  // Ready of the connection's transmit port drawn every cycle
  always @(negedge clk) begin
    if (cmd_on && cmd_ready_percent < 100) tx_hold[cmd_port] = $urandom_range(99) >= cmd_ready_percent;
  end

  // SETUP
  // As rx_start, with the RTO given in ticks of 32 cycles, so that a run can
  // see bytes lost by a wrong block sent again instead of after the default second.
  task automatic cmd_start(int unsigned rto_ticks);
    receive_on = 1'b1;
    set_rate(PortGbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    host.memory.log_writes = 1'b1;
    host.setup_rings();
    if (rto_ticks != 0) begin
      reg_write(RegTickCycles, CmdTickCycles);
      reg_write(RegRtoMin, rto_ticks);
      reg_write(RegRtoInitial, rto_ticks);
    end
    enable_engine();
    host.polling = 1'b1;
    clear_model();
  endtask

  function automatic void cmd_plan(int unsigned number, longint rx_bytes, int unsigned mss);
    plan_connection(number, Ports - 1, CmdRxRingLog2, rx_bytes);
    conns[number].block.mss = 16'(mss);
    conns[number].block.snd_wscale = 8'd8;
    conns[number].block.peer_window = 32'hFFFF << 8;
    conns[number].block.cwnd = 32'h00FF_FFFF;
    conns[number].block.ssthresh = 32'hFFFF_FFFF;
    conns[number].block.tx_ring_base = SendRingArea + (host_addr_t'(number) << 24);
    conns[number].block.tx_ring_log2 = 8'(CmdTxRingLog2);
    planned[number].delete();
    // resends after each install take lengths from the plan too
    repeat (2 * (rx_bytes / cmd_rx_length) + 64) planned[number].push_back(cmd_rx_length);
    cmd_port = conns[number].port;
    cmd_remote_port = conns[number].block.remote_port;
    cmd_local_port = conns[number].block.local_port;
    cmd_ring_low = conns[number].block.tx_ring_base;
    cmd_ring_high = cmd_ring_low + (host_addr_t'(1) << CmdTxRingLog2);
    cmd_wire_end = conns[number].block.snd_nxt;
    cmd_wire_last = conns[number].block.snd_nxt;
  endfunction

  // Send stream bytes from the last post up to stop go into the ring, then the doorbell
  longint cmd_posted = 0;

  task automatic cmd_post(int unsigned number, longint stop);
    int unsigned seed;
    longint from;
    from = cmd_posted;
    seed = conns[number].seed ^ 32'h5A5A_0000;
    for (longint beat = from & ~longint'(31); beat < stop; beat += 32) begin
      logic [255:0] data;
      logic [31:0] strobes;
      data = '0;
      strobes = '0;
      for (int i = 0; i < 32; i++) begin
        if (beat + i >= from && beat + i < stop) begin
          data[8*i+:8] = payload_byte(seed, int'(beat + i));
          strobes[i] = 1'b1;
        end
      end
      host.memory.write_beat(conns[number].block.tx_ring_base + host_addr_t'(beat), data, strobes);
    end
    peer_rx[number].post(int'(stop - from));
    cmd_posted = stop;
    reg_write(RegSendTail + 16'(4 * number), conns[number].block.iss + 32'd1 + 32'(stop));
  endtask

  // Fresh install of the planned block, with the first part of the send stream behind it
  task automatic cmd_install_fresh(int unsigned number, longint first_bytes);
    cmd_closed = 1'b0;
    install(number);
    cmd_posted = 0;
    if (first_bytes != 0) begin
      void'(peer_rx_open(number, conns[number].seed ^ 32'h5A5A_0000));
      cmd_post(number, first_bytes);
    end
  endtask

  task automatic cmd_streams(int unsigned number, longint rx_bytes);
    int unsigned numbers[$];
    numbers.push_back(number);
    if (rx_bytes != 0) fork
      run_streams(numbers, P_PLANNED);
    join_none
  endtask

  // ONE COMMAND
  // Posts RETRIEVE or ABORT, checks what it wrote back and waits for the old
  // generation's frames to pass before the next install is posted.
  task automatic cmd_cut(int unsigned number, bit abort, int unsigned round, int unsigned settle);
    host_cmd_done_t done;
    logic [31:0] rcv_nxt;
    logic [31:0] state_flags;
    logic [31:0] confirmed_seq;
    logic [31:0] snd_una;
    logic [31:0] snd_nxt;
    longint offset;
    cmd_closed = 1'b0;
    cmd_watch = 1'b1;
    run_command(abort ? HostOpAbort : HostOpRetrieve, number, done);
    check_generation(number, done.gen, abort, abort ? "ABORT" : "RETRIEVE");
    conns[number].active = 1'b0;
    if (cmd_watch) fail($sformatf("conn %0d: no completion AW seen for the command", number));
    if (abort) peer_rx.delete(number);

    // state written back
    if (!abort) begin
      host.read_block_state(conns[number].block_addr, rcv_nxt, state_flags, confirmed_seq);
      offset = offset_of(number, confirmed_seq, conns[number].completed);
      if (rcv_nxt != confirmed_seq)
        fail($sformatf("conn %0d round %0d: RETRIEVE wrote rcv_nxt %0d and confirmed %0d (offsets)", number, round,
                       offset_of(number, rcv_nxt, offset), offset));
      if (offset < conns[number].completed || offset > confirmable(number) || state_flags != 0)
        fail($sformatf("conn %0d round %0d: RETRIEVE wrote confirmed %0d and flags %08h, last completion %0d, confirmable %0d",
                       number, round, offset, state_flags, conns[number].completed, confirmable(number)));
      verify_ring(number, offset, "RETRIEVE");
      if (offset > conns[number].completed) conns[number].completed = offset;
    end

    // the old generation drains, then the send state is compared with the wire
    repeat (settle) @(negedge clk);
    wait_delivered(number, 100_000);
    if (!abort) begin
      snd_una = host.peek32(conns[number].block_addr + 76);
      snd_nxt = host.peek32(conns[number].block_addr + 80);
      // After a timeout the engine goes back to snd_una, so snd_nxt may lie
      // below the highest byte sent, but never below the latest segment's end.
      if ($signed(snd_nxt - cmd_wire_end) > 0 || $signed(snd_nxt - cmd_wire_last) < 0)
        fail($sformatf("conn %0d round %0d: RETRIEVE wrote snd_nxt %0d, the data on the wire ends at %0d and its latest segment at %0d (ISS + 1 = 0)",
                       number, round, snd_nxt - conns[number].block.iss - 32'd1,
                       cmd_wire_end - conns[number].block.iss - 32'd1, cmd_wire_last - conns[number].block.iss - 32'd1));
      if ($signed(snd_nxt - snd_una) < 0)
        fail($sformatf("conn %0d round %0d: RETRIEVE wrote snd_una %08h above snd_nxt %08h", number, round, snd_una,
                       snd_nxt));
      $display("[%0d] FIGURE cmd round %0d: RETRIEVE completion at %0d, rcv_nxt %0d, confirmed %0d, snd_una %0d, snd_nxt %0d, wire end %0d, send tail %0d, peer window %0d, cwnd %0d, ssthresh %0d, late reads %0d, reads open at completion %0d, late segments %0d",
               cycle, round, cmd_done_cycle, offset_of(number, rcv_nxt, offset), offset,
               snd_una - conns[number].block.iss - 32'd1, snd_nxt - conns[number].block.iss - 32'd1,
               cmd_wire_end - conns[number].block.iss - 32'd1,
               host.peek32(conns[number].block_addr + 140) - conns[number].block.iss - 32'd1,
               host.peek32(conns[number].block_addr + 84), host.peek32(conns[number].block_addr + 100),
               host.peek32(conns[number].block_addr + 104), cmd_late_reads, cmd_open_at_done, cmd_late_frames);
    end else begin
      $display("[%0d] FIGURE cmd round %0d: ABORT completion at %0d, late reads %0d, reads open at completion %0d, late segments %0d",
               cycle, round, cmd_done_cycle, cmd_late_reads, cmd_open_at_done, cmd_late_frames);
    end
  endtask

  // Install of the block as RETRIEVE left it. The peer goes back to its last
  // ACK, and its receiver repeats its own last ACK, because ACKs that reached
  // the port while the connection was away are gone.
  task automatic cmd_reinstall(int unsigned number);
    host_cmd_done_t done;
    cmd_closed = 1'b0;
    run_command(HostOpInstall, number, done);
    check_generation(number, done.gen, 1'b1, "INSTALL");
    if (done.status == HostCmdOk) activate(number, done.gen);
    conns[number].next_send = conns[number].peer_acked;
    conns[number].progress_cycle = cycle;
    if (peer_rx.exists(number)) peer_rx[number].send_ack();
  endtask

  function automatic bit cmd_streams_done(int unsigned number, longint rx_bytes, longint tx_bytes);
    if (rx_bytes != 0 && (conns[number].completed < rx_bytes || conns[number].peer_acked < rx_bytes)) return 1'b0;
    if (tx_bytes != 0 && (!peer_rx.exists(number) || !peer_rx[number].done())) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned cmd_draw(int unsigned low, int unsigned high);
    return low + $urandom_range(high - low);
  endfunction

  // TEST BODY
  // Plusargs: cmd_rounds, cmd_rx and cmd_tx (stream bytes), cmd_mss or
  // cmd_mss_low and cmd_mss_high (drawn for every fresh block), cmd_gap_low and
  // cmd_gap_high (cycles from an install to the next command), cmd_settle,
  // cmd_ready (percent of cycles the MAC takes a beat), cmd_memory_ready and
  // cmd_memory_latency (host memory ready percent and longest response delay),
  // cmd_rto (ticks of 32 cycles, 0 for the default), cmd_rx_length (peer's
  // segments) and cmd_abort.
  task automatic test_cmd_cut();
    int unsigned number;
    int unsigned rounds;
    int unsigned rx_bytes;
    int unsigned tx_bytes;
    longint first_bytes;
    longint part_bytes;
    int unsigned mss_low;
    int unsigned mss_high;
    int unsigned gap_low;
    int unsigned gap_high;
    int unsigned settle;
    int unsigned memory_ready;
    int unsigned memory_latency;
    int unsigned rto_ticks;
    bit abort;
    longint unsigned start;
    number = CmdNumber;
    if (!$value$plusargs("cmd_rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("cmd_rx=%d", rx_bytes)) rx_bytes = 0;
    if (!$value$plusargs("cmd_tx=%d", tx_bytes)) tx_bytes = 0;
    if (!$value$plusargs("cmd_mss=%d", mss_low)) begin
      if (!$value$plusargs("cmd_mss_low=%d", mss_low)) mss_low = 1460;
      if (!$value$plusargs("cmd_mss_high=%d", mss_high)) mss_high = mss_low;
    end else mss_high = mss_low;
    if (!$value$plusargs("cmd_gap_low=%d", gap_low)) gap_low = 5_000;
    if (!$value$plusargs("cmd_gap_high=%d", gap_high)) gap_high = 15_000;
    if (!$value$plusargs("cmd_settle=%d", settle)) settle = 2_000;
    if (!$value$plusargs("cmd_ready=%d", cmd_ready_percent)) cmd_ready_percent = 100;
    if (!$value$plusargs("cmd_memory_ready=%d", memory_ready)) memory_ready = 100;
    if (!$value$plusargs("cmd_memory_latency=%d", memory_latency)) memory_latency = 40;
    if (!$value$plusargs("cmd_rto=%d", rto_ticks)) rto_ticks = 0;
    if (!$value$plusargs("cmd_rx_length=%d", cmd_rx_length)) cmd_rx_length = CmdRxMss;
    abort = $test$plusargs("cmd_abort");

    cmd_start(rto_ticks);
    host.memory.ready_percent = memory_ready;
    host.memory.valid_percent = 90;
    host.memory.min_latency = 4;
    host.memory.max_latency = memory_latency;
    // The engine's data segments reach the wire beside its ACKs, which the pure-ACK scoreboard does not take
    if (tx_bytes != 0) pass_egress_on = 1'b1;
    dont_care[CTR_LOOKUP_MISS] = 1'b1;
    dont_care[CTR_PASS_DROP] = 1'b1;
    dont_care[CTR_STALE_GEN] = 1'b1;
    // A retrieved connection gets the rest of its send stream in equal parts, one after each install, so
    // that a doorbell follows every install. An aborted one starts a whole stream again each time.
    first_bytes = abort ? tx_bytes : tx_bytes / 2;
    part_bytes = abort ? 0 : (tx_bytes - first_bytes) / rounds;
    cmd_plan(number, rx_bytes, cmd_draw(mss_low, mss_high));
    cmd_on = 1'b1;
    cmd_install_fresh(number, first_bytes);
    cmd_streams(number, rx_bytes);

    for (int unsigned round = 0; round < rounds; round++) begin
      repeat (cmd_draw(gap_low, gap_high)) @(negedge clk);
      if (cmd_streams_done(number, rx_bytes, tx_bytes)) begin
        fail($sformatf("cmd: streams ended before round %0d; the run needs more data", round));
        break;
      end
      cmd_cut(number, abort, round, settle);
      if (abort) begin
        cmd_plan(number, rx_bytes, cmd_draw(mss_low, mss_high));
        cmd_install_fresh(number, first_bytes);
      end else begin
        cmd_reinstall(number);
        if (part_bytes != 0) cmd_post(number, (round + 1 == rounds) ? tx_bytes : cmd_posted + part_bytes);
      end
      cmd_streams(number, rx_bytes);
    end

    // both streams to their end
    start = cycle;
    while (!cmd_streams_done(number, rx_bytes, tx_bytes) && cycle - start < 1_000_000) repeat (100) @(negedge clk);
    if (rx_bytes != 0) begin
      if (conns[number].completed != rx_bytes)
        fail($sformatf("cmd: conn %0d receive stream confirmed to %0d of %0d", number, conns[number].completed,
                       rx_bytes));
      verify_ring(number, conns[number].completed, "final ring");
    end
    if (tx_bytes != 0) begin
      $display("[%0d] conn %0d engine stream: %s", cycle, number, peer_rx[number].summary());
      if (!peer_rx[number].done())
        fail($sformatf("cmd: conn %0d engine stream delivered to %0d of %0d", number,
                       peer_rx[number].rcv_nxt - conns[number].block.iss - 32'd1, cmd_posted));
      peer_rx[number].final_check();
    end
    $display("[%0d] FIGURE cmd: %0d commands, %0d send-ring reads after a completion, %0d reads open at a completion, %0d old frames on the wire after a completion (%0d pure ACKs)",
             cycle, rounds, cmd_late_reads, cmd_open_at_done, cmd_late_frames, cmd_late_acks);
    cmd_on = 1'b0;
    tx_hold[cmd_port] = 1'b0;
    pass_egress_on = 1'b0;
  endtask

  // DISPATCH
  function automatic bit is_cmd_test(string test);
    return test == "cmd_cut";
  endfunction

  int unsigned cmd_code = 0;
  bit          cmd_done = 1'b0;

  task automatic run_cmd_test(string test);
    cmd_code = 1;
    wait (cmd_done);
  endtask

  initial begin
    wait (cmd_code == 1);
    test_cmd_cut();
    cmd_done = 1'b1;
  end
