  // EGRESS ORDER TESTS
  // Both directions carry data. The engine sends from its send ring to a peer
  // receiver, and the peer's own segments carry that receiver's ACKs. The
  // checker below follows the ACK number and window of every egress segment
  // of a connection against the segments that left before it.
  typedef struct {
    logic [31:0]     ack;
    logic [15:0]     window;
    logic [31:0]     seq;
    longint unsigned cycle;
    int unsigned     followers;  // pure ACKs with older values that left after it
  } order_mark_t;

  localparam int unsigned OrderMarks = 64;     // data segments of a connection followed by the pure-ACK check
  localparam int unsigned OrderPureAhead = 3;  // newer data segments that no pure ACK with older values may follow

  bit          order_on = 1'b0;
  bit          order_pure_check = 1'b0;
  int unsigned order_ready_percent = 100;        // MAC transmit ready
  order_mark_t order_data_top[int unsigned];     // newest values a data segment has carried
  order_mark_t order_marks[int unsigned][$];     // latest data segments, oldest first
  int unsigned order_data_segments;
  int unsigned order_pure_acks;
  int unsigned order_data_back;
  int unsigned order_pure_back;
  int unsigned order_pure_late;                  // pure ACKs that follow a newer data segment
  int unsigned order_reported;
  bytes_t      order_egress[Ports];

  function automatic void order_fail(string message);
    if (order_reported < 30) $display("[%0d] ERROR %s", cycle, message);
    order_reported++;
    errors++;
  endfunction

  function automatic bit order_older(logic [31:0] ack, logic [15:0] window, order_mark_t mark);
    return flt_ref_pkg::seq_before(ack, mark.ack) || (ack == mark.ack && window < mark.window);
  endfunction

  function automatic bit order_newer(logic [31:0] ack, logic [15:0] window, order_mark_t mark);
    return flt_ref_pkg::seq_after(ack, mark.ack) || (ack == mark.ack && window > mark.window);
  endfunction

  // A data segment never carries older values than one of its connection
  // that left before it. Behind each data segment, one pure ACK already
  // being built may still leave with older values, and no more. ACKs go
  // ahead of data at egress, so an ACK that was being built when a segment
  // left is taken before the second data segment after that one. A pure ACK
  // behind three or more data segments with newer values was not being
  // built when the first of them left.
  function automatic void order_seen(int unsigned port, bytes_t frame);
    flt_peer_pkg::peer_egress_t e;
    string       key;
    int unsigned number;
    order_mark_t top;
    order_mark_t first;
    int unsigned ahead;
    flt_peer_pkg::peer_parse_egress(frame, port, e);
    if (!e.tcp || (e.flags & 8'h10) == 0) return;
    key = tuple_key(port, e.ipv6 ? e.dst_addr : {e.dst_addr[31:0], 96'h0},
                    e.ipv6 ? e.src_addr : {e.src_addr[31:0], 96'h0}, e.dst_port, e.src_port);
    if (!conn_by_tuple.exists(key)) return;
    number = conn_by_tuple[key];

    if (e.payload_len != 0) begin
      order_data_segments++;
      order_marks[number].push_back('{ack: e.ack, window: e.window, seq: e.seq, cycle: cycle, followers: 0});
      if (order_marks[number].size() > OrderMarks) void'(order_marks[number].pop_front());
      if (order_data_top.exists(number) && order_older(e.ack, e.window, order_data_top[number])) begin
        top = order_data_top[number];
        order_data_back++;
        order_fail($sformatf("conn %0d: data segment %08h+%0d carries ACK %08h window %04h after the data segment %08h with ACK %08h window %04h at cycle %0d",
                             number, e.seq, e.payload_len, e.ack, e.window, top.seq, top.ack, top.window,
                             top.cycle));
      end else if (!order_data_top.exists(number) || order_newer(e.ack, e.window, order_data_top[number])) begin
        order_data_top[number] = '{ack: e.ack, window: e.window, seq: e.seq, cycle: cycle, followers: 0};
      end
      return;
    end

    order_pure_acks++;
    if (!order_pure_check || !order_marks.exists(number)) return;
    top.followers = 0;
    ahead = 0;
    foreach (order_marks[number][i]) begin
      if (!order_older(e.ack, e.window, order_marks[number][i])) continue;
      if (ahead == 0) first = order_marks[number][i];
      ahead++;
      order_marks[number][i].followers++;
      if (order_marks[number][i].followers > top.followers) top = order_marks[number][i];
    end
    if (ahead != 0) order_pure_late++;
    if (top.followers > 1) begin
      order_pure_back++;
      order_fail($sformatf("conn %0d: pure ACK %08h window %04h is pure ACK %0d with older values behind the data segment %08h with ACK %08h window %04h, which left %0d cycles before",
                           number, e.ack, e.window, top.followers, top.seq, top.ack, top.window, cycle - top.cycle));
    end else if (ahead >= OrderPureAhead) begin
      order_pure_back++;
      order_fail($sformatf("conn %0d: pure ACK %08h window %04h leaves behind %0d data segments with newer values, the first %08h with ACK %08h window %04h %0d cycles before",
                           number, e.ack, e.window, ahead, first.seq, first.ack, first.window, cycle - first.cycle));
    end
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !order_on) order_egress[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) order_egress[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          order_seen(p, order_egress[p]);
          order_egress[p].delete();
        end
      end
    end
  end

  always @(negedge clk) begin
    if (order_on && order_ready_percent < 100)
      for (int p = 0; p < Ports; p++) tx_hold[p] = $urandom_range(99) >= order_ready_percent;
  end

  // SETUP
  // As rx_start, with the retransmission timer set before enable
  task automatic order_start(int unsigned rto_ticks);
    receive_on = 1'b1;
    set_rate(PortGbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    host.memory.log_writes = 1'b1;
    host.setup_rings();
    if (rto_ticks != 0) begin
      reg_write(RegRtoMin, rto_ticks);
      reg_write(RegRtoInitial, rto_ticks);
    end
    enable_engine();
    host.polling = 1'b1;
    clear_model();
    host.post_exception_entries(SlowExceptionEntries);
    order_data_top.delete();
    order_marks.delete();
    order_data_segments = 0;
    order_pure_acks = 0;
    order_data_back = 0;
    order_pure_back = 0;
    order_pure_late = 0;
    order_reported = 0;
  endtask

  // One connection with data both ways
  function automatic void order_plan(int unsigned number, int unsigned port, int unsigned rx_ring_log2,
                                     longint peer_bytes, int unsigned mss, int unsigned rcv_wscale, bit ipv6);
    plan_connection(number, port, rx_ring_log2, peer_bytes, ipv6, 0);
    conns[number].block.mss = 16'(mss);
    conns[number].block.rcv_wscale = 8'(rcv_wscale);
    conns[number].block.tx_ring_base = SendRingArea + (host_addr_t'(number) << 24);
    conns[number].block.tx_ring_log2 = 8'd18;
    conns[number].block.peer_window = 32'd65535;
    conns[number].block.cwnd = 32'd65535;
  endfunction

  // Runs the peer's streams and waits until both directions are complete.
  task automatic order_run(string label, const ref int unsigned numbers[$], const ref longint sent_back[int unsigned]);
    longint unsigned start;
    bit done;
    run_streams(numbers, P_MSS, 3_000_000);
    start = cycle;
    done = 1'b0;
    while (!done && cycle - start < 1_500_000) begin
      repeat (100) @(negedge clk);
      done = 1'b1;
      foreach (numbers[i]) begin
        int unsigned n;
        n = numbers[i];
        if (conns[n].completed < conns[n].total || !peer_rx[n].done()) done = 1'b0;
      end
    end
    foreach (numbers[i]) begin
      int unsigned n;
      n = numbers[i];
      $display("[%0d] conn %0d: receive %0d of %0d confirmed, engine stream: %s", cycle, n, conns[n].completed,
               conns[n].total, peer_rx[n].summary());
      if (conns[n].completed != conns[n].total)
        fail($sformatf("%s: conn %0d confirmed %0d of %0d bytes", label, n, conns[n].completed, conns[n].total));
      if (!peer_rx[n].done())
        fail($sformatf("%s: conn %0d engine stream delivered to %0d of %0d bytes", label, n,
                       peer_rx[n].rcv_nxt - conns[n].block.iss - 32'd1, sent_back[n]));
      verify_ring(n, conns[n].completed, label);
    end
    if (host.exceptions.size() != 0)
      fail($sformatf("%s: %0d exception records, expected none", label, host.exceptions.size()));
  endtask

  // TEST: DATA SEGMENTS OF THE TWO TRANSMIT PATHS
  // Two connections with 70 to 85 KB each way and MSS 1,200. The peer loses
  // 3 % of the engine's segments for the first 30,000 cycles, so fast
  // retransmissions run beside new data. Reads are answered after 300 to 533
  // cycles, the RTO is 28 ticks (about 15,000 cycles), and the host credits
  // a 16 KiB receive ring in quarter-ring steps at a receive window scale of
  // 0 to 5. A run repeats this on fresh connections order_rounds times.
  localparam int unsigned OrderLossPerMille = 30;
  localparam int unsigned OrderLossCycles = 30_000;
  localparam int unsigned OrderRtoTicks = 28;

  longint unsigned order_loss_until = 0;

  always @(negedge clk) begin
    if (order_loss_until != 0 && cycle >= order_loss_until) begin
      foreach (peer_rx[n]) peer_rx[n].set_impairments(0, 0, 0);
      order_loss_until = 0;
    end
  end

  task automatic test_order_paths();
    string label;
    int unsigned rounds;
    int unsigned lost;
    int unsigned numbers[$];
    longint sent_back[int unsigned];
    label = "order_paths";
    if (!$value$plusargs("order_rounds=%d", rounds)) rounds = 1;
    order_start(OrderRtoTicks);
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    pass_egress_on = 1'b1;  // egress carries data, which the ACK scoreboard does not expect
    // The peer's ACK check fails any ACK that goes back, and the interface lets
    // one pure ACK already being built follow a newer segment.
    peer_ack_checks = 1'b0;
    order_on = 1'b1;
    lost = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      numbers.delete();
      sent_back.delete();
      for (int unsigned i = 0; i < 2; i++) begin
        int unsigned n;
        n = 70 + 2 * round + i;
        order_plan(n, (2 * round + i) % Ports, 14, 70_000 + $urandom_range(15_000), 1200, $urandom_range(5), i == 1);
        sent_back[n] = 70_000 + $urandom_range(15_000);
        numbers.push_back(n);
      end
      install_all(numbers);
      foreach (numbers[i]) begin
        flt_peer_pkg::peer_receiver receiver;
        receiver = peer_rx_open(numbers[i], conns[numbers[i]].seed ^ 32'h5A5A_0000);
        receiver.set_seed($urandom);
        receiver.set_impairments(OrderLossPerMille, 0, 0);
        slow_post(numbers[i], conns[numbers[i]].seed ^ 32'h5A5A_0000, sent_back[numbers[i]]);
      end
      order_loss_until = cycle + OrderLossCycles;
      order_run(label, numbers, sent_back);
      foreach (numbers[i]) lost += peer_rx[numbers[i]].stats.dropped;
    end

    $display("[%0d] FIGURE %s build %0d: %0d rounds, %0d data segments, %0d lost, %0d with older ACK values than an earlier data segment",
             cycle, label, BUILD, rounds, order_data_segments, lost, order_data_back);
    if (lost == 0) fail($sformatf("%s: no segment was lost, so no retransmission ran beside new data", label));
    order_loss_until = 0;
    order_on = 1'b0;
    pass_egress_on = 1'b0;
    peer_ack_checks = 1'b1;
  endtask

  // TEST: PURE ACKS BEHIND NEWER DATA SEGMENTS
  // Two connections per MAC port with data both ways, 536-byte segments out,
  // a 64 KiB receive ring at window scale 12, and the MAC ready in 60 % of
  // cycles, so ACKs and data segments queue at egress.
  localparam int unsigned OrderPureMss = 536;
  localparam int unsigned OrderPureReady = 60;

  task automatic test_order_pure();
    string label;
    int unsigned numbers[$];
    longint sent_back[int unsigned];
    longint bytes;
    label = "order_pure";
    if (!$value$plusargs("order_bytes=%d", bytes)) bytes = 150_000;
    order_start(0);
    pass_egress_on = 1'b1;  // egress carries data, which the ACK scoreboard does not expect
    // The peer's ACK check fails any ACK that goes back, and the interface lets
    // one pure ACK already being built follow a newer segment.
    peer_ack_checks = 1'b0;
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        int unsigned n;
        n = 80 + 2 * p + k;
        order_plan(n, p, 16, bytes, OrderPureMss, 12, 1'b0);
        sent_back[n] = bytes;
        numbers.push_back(n);
      end
    end
    install_all(numbers);
    order_on = 1'b1;
    order_pure_check = 1'b1;
    order_ready_percent = OrderPureReady;
    foreach (numbers[i]) begin
      void'(peer_rx_open(numbers[i], conns[numbers[i]].seed ^ 32'hA5A5_0000));
      slow_post(numbers[i], conns[numbers[i]].seed ^ 32'hA5A5_0000, sent_back[numbers[i]]);
    end
    order_run(label, numbers, sent_back);

    $display("[%0d] FIGURE %s build %0d: %0d data segments, %0d pure ACKs, %0d behind a newer data segment, %0d beyond the one allowed, %0d data segments with older values",
             cycle, label, BUILD, order_data_segments, order_pure_acks, order_pure_late, order_pure_back,
             order_data_back);
    order_ready_percent = 100;
    for (int p = 0; p < Ports; p++) tx_hold[p] = 1'b0;
    order_pure_check = 1'b0;
    order_on = 1'b0;
    pass_egress_on = 1'b0;
    peer_ack_checks = 1'b1;
  endtask

  // DISPATCH
  localparam string OrderTests[2] = '{"order_paths", "order_pure"};

  function automatic bit is_order_test(string test);
    foreach (OrderTests[i]) if (OrderTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  int unsigned order_code = 0;
  bit          order_done = 1'b0;

  task automatic run_order_test(string test);
    foreach (OrderTests[i]) if (OrderTests[i] == test) order_code = i + 1;
    wait (order_done);
  endtask

  initial begin
    wait (order_code == 1);
    test_order_paths();
    order_done = 1'b1;
  end

  initial begin
    wait (order_code == 2);
    test_order_pure();
    order_done = 1'b1;
  end
