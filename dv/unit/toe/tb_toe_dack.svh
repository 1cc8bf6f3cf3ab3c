  // DELAYED-ACK TESTS
  // One connection with the host's credit held, so that a window update never
  // releases an ACK. The reference model names the ACK each segment owes, and
  // every TCP frame of the connection is logged with the cycle of its first
  // beat at the MAC port.
  localparam int unsigned DackConn = 44;
  localparam int unsigned DackReleaseCycles = 120;   // after the later of confirmation and expiry
  localparam int unsigned DackImmediateCycles = 32;  // after the write response, unloaded
  localparam int unsigned DackSmallBytes = 100;
  localparam int unsigned DackSendBytes = 200;
  localparam int unsigned DackConfirmCycles = 5_000;

  typedef struct {
    longint unsigned cycle;    // first beat
    longint          ack;      // stream offset
    logic [15:0]     window;
    int unsigned     payload;
  } dack_frame_t;

  typedef struct {
    longint                 stop;       // stream offset after the segment
    longint unsigned        confirmed;  // cycle written reached stop
    flt_ref_pkg::rx_ack_e   kind;
    longint                 ack;        // ACK number the model gives, as an offset
  } dack_segment_t;

  bit                       dack_on = 1'b0;
  dack_frame_t              dack_frames[$];
  bytes_t                   dack_wire[Ports];
  longint unsigned          dack_first[Ports];
  longint                   dack_written[Ports];  // confirmed offset at the first beat
  flt_ref_pkg::rx_model     dack_model;
  int unsigned              dack_ticks;
  int unsigned              dack_tick_cycles;
  longint                   dack_bound;           // delayed ACK after its confirmation

  // EGRESS LOG
  function automatic void dack_frame_seen(int unsigned port);
    flt_peer_pkg::peer_egress_t e;
    string       key;
    longint      ack;
    logic [15:0] window;
    flt_peer_pkg::peer_parse_egress(dack_wire[port], port, e);
    if (!e.tcp || (e.flags & 8'h10) == 0) return;
    key = tuple_key(port, e.ipv6 ? e.dst_addr : {e.dst_addr[31:0], 96'h0},
                    e.ipv6 ? e.src_addr : {e.src_addr[31:0], 96'h0}, e.dst_port, e.src_port);
    if (!conn_by_tuple.exists(key) || conn_by_tuple[key] != DackConn) return;
    ack = offset_of(DackConn, e.ack, dack_written[port]);
    window = flt_ref_pkg::rx_window(dack_model.rcv_limit, e.ack, dack_model.rcv_wscale);
    $display("[%0d] dack: %s ACK %0d window %0d, first beat at %0d, written %0d", cycle,
             (e.payload_len != 0) ? "data segment with" : "pure", ack, e.window, dack_first[port],
             dack_written[port]);
    if (ack > dack_written[port])
      fail($sformatf("dack: ACK of %0d leaves while the bytes are written only to %0d", ack, dack_written[port]));
    if (e.window != window)
      fail($sformatf("dack: ACK of %0d advertises window %0d, the credit gives %0d", ack, e.window, window));
    dack_frames.push_back('{cycle: dack_first[port], ack: ack, window: e.window, payload: e.payload_len});
  endfunction

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!bench_rst_n || !dack_on) dack_wire[p].delete();
      else if (tx_tvalid[p] && tx_tready[p]) begin
        if (dack_wire[p].size() == 0) begin
          dack_first[p] = cycle;
          dack_written[p] = conns[DackConn].written;
        end
        for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) dack_wire[p].push_back(tx_tdata[p][8*i+:8]);
        if (tx_tlast[p]) begin
          dack_frame_seen(p);
          dack_wire[p].delete();
        end
      end
    end
  end

  // STEPS
  // Sends one segment, runs it through the model and waits for its bytes to
  // be written. A segment that is not confirmed has confirmed 0.
  task automatic dack_send(int unsigned length, logic [7:0] flags, output dack_segment_t s);
    flt_ref_pkg::rx_segment_t segment;
    flt_ref_pkg::rx_outcome_t outcome;
    longint unsigned          sent;
    s.stop = conns[DackConn].next_send + length;
    conns[DackConn].total = s.stop;
    segment = '{seq: seq_of(DackConn, conns[DackConn].next_send), payload_len: length, flags: flags,
                ts_valid: 1'b0, ts_val: 32'h0, check: flt_ref_pkg::RX_CHECK_OK, headers_lost: 1'b0};
    outcome = dack_model.segment(segment);
    s.kind = outcome.ack;
    s.ack = offset_of(DackConn, outcome.ack_number, s.stop);
    send_segment(DackConn, conns[DackConn].next_send, length, flags);
    conns[DackConn].next_send = s.stop;
    sent = cycle;
    while (conns[DackConn].written < s.stop && cycle - sent < DackConfirmCycles) @(negedge clk);
    s.confirmed = (conns[DackConn].written >= s.stop) ? cycle : 0;
    if (s.confirmed == 0)
      error($sformatf("dack: segment to %0d not confirmed within %0d cycles", s.stop, DackConfirmCycles));
    else void'(dack_model.confirm(seq_of(DackConn, s.stop)));
  endtask

  // Index of the first frame that acknowledges offset, waiting until the
  // deadline; -1 for none.
  task automatic dack_wait_ack(longint offset, longint unsigned deadline, output int found);
    found = -1;
    forever begin
      foreach (dack_frames[i]) begin
        if (dack_frames[i].ack >= offset) begin
          found = i;
          return;
        end
      end
      if (cycle >= deadline) return;
      @(negedge clk);
    end
  endtask

  // The first ACK at or above the segment's end must leave within the
  // segment's own bound of its confirmation and carry one of the ACK
  // numbers allowed. Returns the delay, -1 for none.
  task automatic dack_expect(string label, const ref dack_segment_t s, input longint ack_high,
                             output longint delay);
    int     found;
    longint bound;
    bound = (s.kind == flt_ref_pkg::RX_ACK_DELAYED) ? dack_bound : DackImmediateCycles;
    delay = -1;
    if (s.kind == flt_ref_pkg::RX_ACK_NONE) begin
      error($sformatf("%s: the model owes no ACK for the segment to %0d", label, s.stop));
      return;
    end
    dack_wait_ack(s.stop, s.confirmed + 4 * dack_bound + 2000, found);
    if (found < 0) begin
      error($sformatf("%s: no ACK of %0d within %0d cycles of its confirmation, %s ACK allowed %0d", label, s.stop,
                      4 * dack_bound + 2000, s.kind.name(), bound));
      return;
    end
    delay = longint'(dack_frames[found].cycle) - longint'(s.confirmed);
    $display("[%0d] dack: %s ACK of %0d (%s) leaves %0d cycles after its confirmation, bound %0d", cycle, label,
             s.stop, s.kind.name(), delay, bound);
    if (delay > bound)
      error($sformatf("%s: %s ACK of %0d leaves %0d cycles after its confirmation, DACK_TICKS %0d of %0d cycles allows %0d",
                      label, s.kind.name(), s.stop, delay, dack_ticks, dack_tick_cycles, bound));
    if (dack_frames[found].ack != s.ack && dack_frames[found].ack > ack_high)
      error($sformatf("%s: the ACK of %0d carries %0d, the model gives %0d to %0d", label, s.stop,
                      dack_frames[found].ack, s.ack, ack_high));
  endtask

  // Waits until the timer a segment may have armed has expired.
  task automatic dack_settle(const ref dack_segment_t s);
    while (cycle < s.confirmed + longint'(dack_ticks + 2) * dack_tick_cycles + DackReleaseCycles) @(negedge clk);
  endtask

  // CASES
  // Lone segments without PSH
  task automatic dack_lone(string label, int unsigned segments);
    longint worst;
    longint best;
    worst = -1;
    best = -1;
    for (int i = 0; i < segments; i++) begin
      dack_segment_t s;
      longint        delay;
      dack_send(DackSmallBytes, 8'h10, s);
      if (s.confirmed == 0) break;
      if (s.kind != flt_ref_pkg::RX_ACK_DELAYED)
        error($sformatf("%s: the model gives a %s ACK for a lone segment", label, s.kind.name()));
      dack_expect(label, s, s.ack, delay);
      if (delay < 0) break;
      if (delay > worst) worst = delay;
      if (best < 0 || delay < best) best = delay;
      dack_settle(s);
    end
    $display("[%0d] FIGURE %s build %0d: DACK_TICKS %0d, tick %0d cycles, confirmation to ACK %0d to %0d cycles, bound %0d",
             cycle, label, BUILD, dack_ticks, dack_tick_cycles, best, worst, dack_bound);
  endtask

  // Two segments, the second sent before the first one's timer fires
  task automatic dack_pair(string label, int unsigned length, int unsigned rounds);
    for (int r = 0; r < rounds; r++) begin
      dack_segment_t first;
      dack_segment_t second;
      longint        delay;
      dack_send(length, 8'h10, first);
      if (first.confirmed == 0) break;
      if (length < conns[DackConn].block.mss) begin
        while (cycle < first.confirmed + dack_ticks * dack_tick_cycles / 2) @(negedge clk);
        if (dack_frames.size() != 0 && dack_frames[$].ack >= first.stop)
          $display("[%0d] dack: %s: the first segment was acknowledged before the second was sent", cycle, label);
      end
      dack_send(length, 8'h10, second);
      if (second.confirmed == 0) break;
      if (second.confirmed >= first.confirmed + dack_ticks * dack_tick_cycles)
        error($sformatf("%s: the second segment was confirmed %0d cycles after the first, not before the timer",
                        label, second.confirmed - first.confirmed));
      dack_expect({label, " first"}, first, second.ack, delay);
      dack_expect({label, " second"}, second, second.ack, delay);
      dack_settle(second);
    end
  endtask

  // A data segment of the connection, prepared after the peer's bytes are
  // confirmed, leaves before the timer fires and carries their ACK.
  task automatic dack_data(string label);
    dack_segment_t s;
    int            late;
    int            data_index;
    longint        delay;
    dack_send(DackSmallBytes, 8'h10, s);
    if (s.confirmed == 0) return;
    slow_post(DackConn, conns[DackConn].seed ^ 32'h3C3C_0000, DackSendBytes);

    // the data segment
    data_index = -1;
    while (data_index < 0 && cycle < s.confirmed + dack_ticks * dack_tick_cycles) begin
      foreach (dack_frames[i]) if (dack_frames[i].payload != 0 && data_index < 0) data_index = i;
      @(negedge clk);
    end
    if (data_index < 0) begin
      error($sformatf("%s: no data segment within %0d cycles of the confirmation, so the case did not run", label,
                      dack_ticks * dack_tick_cycles));
      return;
    end
    delay = longint'(dack_frames[data_index].cycle) - longint'(s.confirmed);
    $display("[%0d] FIGURE %s build %0d: data segment %0d cycles after the confirmation, ACK %0d", cycle, label,
             BUILD, delay, dack_frames[data_index].ack);
    if (dack_frames[data_index].ack != s.ack)
      error($sformatf("%s: the data segment prepared after the confirmation carries ACK %0d, the model gives %0d",
                      label, dack_frames[data_index].ack, s.ack));
    for (int i = 0; i < data_index; i++) begin
      if (dack_frames[i].ack >= s.stop) begin
        error($sformatf("%s: a pure ACK of %0d left before the data segment, so the case did not run", label,
                        dack_frames[i].ack));
        return;
      end
    end

    // no pure ACK for bytes the segment acknowledged
    while (cycle < s.confirmed + dack_bound + 1000) @(negedge clk);
    late = 0;
    for (int i = data_index + 1; i < dack_frames.size(); i++) begin
      if (dack_frames[i].payload == 0 && dack_frames[i].ack <= dack_frames[data_index].ack) begin
        late++;
        error($sformatf("%s: pure ACK of %0d leaves %0d cycles after the data segment that carried ACK %0d", label,
                        dack_frames[i].ack, dack_frames[i].cycle - dack_frames[data_index].cycle,
                        dack_frames[data_index].ack));
      end
    end
    $display("[%0d] FIGURE %s build %0d: %0d pure ACKs after the data segment", cycle, label, BUILD, late);
  endtask

  // MANY CONNECTIONS
  // Each connection gets one lone segment, all within a few hundred cycles,
  // so that many delayed ACKs come due together. Every ACK must leave within
  // the bound of one delayed ACK plus 66 cycles for each other due ACK.
  localparam int unsigned DackManyFirst = 300;
  localparam int unsigned DackOtherCycles = 66;
  localparam int unsigned DackManyScan = 20_000;  // past one round of the scan at full size

  bit              dack_many_on = 1'b0;
  longint          dack_many_stop[int unsigned];
  longint unsigned dack_many_confirmed[int unsigned];
  longint unsigned dack_many_acked[int unsigned];  // first beat of the first ACK of the segment
  bytes_t          dack_many_wire[Ports];
  longint unsigned dack_many_start[Ports];

  function automatic void dack_many_seen(int unsigned port);
    flt_peer_pkg::peer_egress_t e;
    string       key;
    int unsigned number;
    flt_peer_pkg::peer_parse_egress(dack_many_wire[port], port, e);
    if (!e.tcp || (e.flags & 8'h10) == 0) return;
    key = tuple_key(port, e.ipv6 ? e.dst_addr : {e.dst_addr[31:0], 96'h0},
                    e.ipv6 ? e.src_addr : {e.src_addr[31:0], 96'h0}, e.dst_port, e.src_port);
    if (!conn_by_tuple.exists(key)) return;
    number = conn_by_tuple[key];
    if (!dack_many_stop.exists(number) || dack_many_acked.exists(number)) return;
    if (offset_of(number, e.ack, dack_many_stop[number]) >= dack_many_stop[number])
      dack_many_acked[number] = dack_many_start[port];
  endfunction

  always @(posedge clk) begin
    if (!bench_rst_n || !dack_many_on) begin
      for (int p = 0; p < Ports; p++) dack_many_wire[p].delete();
    end else begin
      foreach (dack_many_stop[n])
        if (!dack_many_confirmed.exists(n) && conns[n].written >= dack_many_stop[n]) dack_many_confirmed[n] = cycle;
      for (int p = 0; p < Ports; p++) begin
        if (tx_tvalid[p] && tx_tready[p]) begin
          if (dack_many_wire[p].size() == 0) dack_many_start[p] = cycle;
          for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) dack_many_wire[p].push_back(tx_tdata[p][8*i+:8]);
          if (tx_tlast[p]) begin
            dack_many_seen(p);
            dack_many_wire[p].delete();
          end
        end
      end
    end
  end

  // Plusargs: dack_conns, dack_spread (cycles over which the segments are
  // queued), dack_latency_low and dack_latency_high (host memory response delay).
  task automatic dack_many(string label);
    int unsigned numbers[$];
    int unsigned order[$];
    int unsigned count;
    int unsigned spread;
    int unsigned latency_low;
    int unsigned latency_high;
    int unsigned late;
    int unsigned missing;
    longint      bound;
    longint      worst;
    longint unsigned last_confirmed;
    longint unsigned sent;
    counters_t   base;
    if (!$value$plusargs("dack_conns=%d", count)) count = 36;
    if (!$value$plusargs("dack_spread=%d", spread)) spread = 400;
    if (!$value$plusargs("dack_latency_low=%d", latency_low)) latency_low = 4;
    if (!$value$plusargs("dack_latency_high=%d", latency_high)) latency_high = 40;
    bound = dack_bound + longint'(count - 1) * DackOtherCycles;
    host.memory.min_latency = latency_low;
    host.memory.max_latency = latency_high;

    // connections with the host's credit held
    dack_many_stop.delete();
    dack_many_confirmed.delete();
    dack_many_acked.delete();
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned n;
      n = DackManyFirst + i;
      plan_connection(n, i % Ports, 16, DackSmallBytes);
      credit_held[n] = 1'b1;
      numbers.push_back(n);
    end
    read_counters(base);
    install_all(numbers);
    dack_many_on = 1'b1;

    // one lone segment each, in random order
    order = numbers;
    order.shuffle();
    sent = cycle;
    foreach (order[i]) begin
      int unsigned n;
      flt_ref_pkg::rx_model     model;
      flt_ref_pkg::rx_segment_t segment;
      flt_ref_pkg::rx_outcome_t outcome;
      n = order[i];
      model = new(conns[n].block.irs, conns[n].block.rcv_nxt, conns[n].block.rx_credit, 16,
                  conns[n].block.rcv_wscale[3:0], conns[n].block.mss, 1'b0, 32'h0);
      segment = '{seq: seq_of(n, 0), payload_len: DackSmallBytes, flags: 8'h10, ts_valid: 1'b0, ts_val: 32'h0,
                  check: flt_ref_pkg::RX_CHECK_OK, headers_lost: 1'b0};
      outcome = model.segment(segment);
      if (outcome.ack != flt_ref_pkg::RX_ACK_DELAYED)
        error($sformatf("%s: the model gives a %s ACK for the lone segment of conn %0d", label, outcome.ack.name(), n));
      dack_many_stop[n] = DackSmallBytes;
      conns[n].total = DackSmallBytes;
      send_segment(n, 0, DackSmallBytes, 8'h10);
      conns[n].next_send = DackSmallBytes;
      repeat ($urandom_range(2 * spread / count)) @(negedge clk);
    end
    $display("[%0d] dack: %0d segments queued over %0d cycles", cycle, count, cycle - sent);

    // every ACK against its bound
    last_confirmed = 0;
    forever begin
      if (dack_many_confirmed.size() == count && dack_many_acked.size() == count) break;
      if (dack_many_confirmed.size() < count && cycle >= sent + DackConfirmCycles) break;
      if (dack_many_confirmed.size() == count) begin
        if (last_confirmed == 0)
          foreach (dack_many_confirmed[n]) if (dack_many_confirmed[n] > last_confirmed) last_confirmed = dack_many_confirmed[n];
        if (cycle >= last_confirmed + bound + DackManyScan) break;
      end
      @(negedge clk);
    end
    late = 0;
    missing = 0;
    worst = -1;
    foreach (numbers[i]) begin
      int unsigned n;
      longint      delay;
      n = numbers[i];
      if (!dack_many_confirmed.exists(n)) begin
        error($sformatf("%s: segment of conn %0d not confirmed within %0d cycles", label, n, DackConfirmCycles));
        continue;
      end
      if (!dack_many_acked.exists(n)) begin
        missing++;
        error($sformatf("%s: no ACK of conn %0d within %0d cycles of its confirmation at %0d, bound %0d", label, n,
                        cycle - dack_many_confirmed[n], dack_many_confirmed[n], bound));
        continue;
      end
      delay = longint'(dack_many_acked[n]) - longint'(dack_many_confirmed[n]);
      if (delay > worst) worst = delay;
      if (delay > bound) begin
        late++;
        error($sformatf("%s: delayed ACK of conn %0d leaves %0d cycles after its confirmation at %0d, %0d due ACKs with DACK_TICKS %0d of %0d cycles allow %0d",
                        label, n, delay, dack_many_confirmed[n], count, dack_ticks, dack_tick_cycles, bound));
      end
    end
    $display("[%0d] FIGURE %s build %0d: %0d connections, DACK_TICKS %0d, tick %0d cycles, confirmation to ACK at most %0d cycles, bound %0d, %0d late, %0d missing",
             cycle, label, BUILD, count, dack_ticks, dack_tick_cycles, worst, bound, late, missing);

    wait_streams(numbers, 50_000);
    check_streams(numbers, label);
    check_rx_counters(label, base);
    dack_many_on = 1'b0;
  endtask

  // TEST
  task automatic test_dack();
    int unsigned numbers[$];
    int unsigned segments;
    counters_t   base;
    string       mode;
    string       label;
    if (!$value$plusargs("dack_ticks=%d", dack_ticks)) dack_ticks = 1;
    if (!$value$plusargs("tick_cycles=%d", dack_tick_cycles)) dack_tick_cycles = 100;
    if (!$value$plusargs("dack_case=%s", mode)) mode = "lone";
    if (!$value$plusargs("dack_segments=%d", segments)) segments = 5;
    label = {"dack_", mode};
    dack_bound = longint'(dack_ticks + 1) * dack_tick_cycles + DackReleaseCycles;

    // As rx_start, with TICK_CYCLES written before enable, because a later
    // write is ignored and the tick would stay 533 cycles.
    receive_on = 1'b1;
    set_rate(PortGbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    host.memory.log_writes = 1'b1;
    host.setup_rings();
    reg_write(RegTickCycles, dack_tick_cycles);
    enable_engine();
    host.polling = 1'b1;
    clear_model();
    host.memory.ready_percent = 100;
    host.memory.valid_percent = 100;
    reg_write(RegDackTicks, dack_ticks);
    begin
      logic [31:0] value;
      reg_read(RegTickCycles, value);
      if (value != dack_tick_cycles) error($sformatf("%s: TICK_CYCLES reads %0d, %0d was written", label, value,
                                                     dack_tick_cycles));
      reg_read(RegDackTicks, value);
      if (value != dack_ticks) error($sformatf("%s: DACK_TICKS reads %0d, %0d was written", label, value, dack_ticks));
    end
    if (mode == "many") begin
      dack_many(label);
      return;
    end
    plan_connection(DackConn, Ports - 1, 16, 0);
    if (mode == "data") begin
      conns[DackConn].block.tx_ring_base = SendRingArea + (host_addr_t'(DackConn) << 24);
      conns[DackConn].block.tx_ring_log2 = 8'd16;
      conns[DackConn].block.peer_window = 32'd65535;
      conns[DackConn].block.cwnd = 32'd65535;
      pass_egress_on = 1'b1;  // egress carries data, which the ACK scoreboard does not expect
    end
    credit_held[DackConn] = 1'b1;
    numbers.push_back(DackConn);
    dack_model = new(conns[DackConn].block.irs, conns[DackConn].block.rcv_nxt, conns[DackConn].block.rx_credit, 16,
                     conns[DackConn].block.rcv_wscale[3:0], conns[DackConn].block.mss, 1'b0, 32'h0);
    dack_frames.delete();
    dack_on = 1'b1;
    read_counters(base);
    install(DackConn);
    if (mode == "data") void'(peer_rx_open(DackConn, conns[DackConn].seed ^ 32'h3C3C_0000));

    case (mode)
      "lone":       dack_lone(label, segments);
      "pair_full":  dack_pair(label, conns[DackConn].block.mss, 2);
      "pair_small": dack_pair(label, DackSmallBytes, 2);
      "data":       dack_data(label);
      default:      error($sformatf("unknown +dack_case=%s", mode));
    endcase

    if (mode == "data") begin
      longint unsigned start;
      start = cycle;
      while (!peer_rx[DackConn].done() && cycle - start < 50_000) @(negedge clk);
      if (!peer_rx[DackConn].done())
        fail($sformatf("%s: engine stream not delivered and acknowledged: %s", label, peer_rx[DackConn].summary()));
      if (conns[DackConn].completed != conns[DackConn].total)
        fail($sformatf("%s: %0d of %0d bytes confirmed", label, conns[DackConn].completed, conns[DackConn].total));
      verify_ring(DackConn, conns[DackConn].completed, label);
      pass_egress_on = 1'b0;
    end else begin
      wait_streams(numbers, 50_000);
      check_streams(numbers, label);
      check_rx_counters(label, base);
    end
    dack_on = 1'b0;
  endtask

  // DISPATCH
  localparam string DackTests[1] = '{"rx_dack_timer"};

  function automatic bit is_dack_test(string test);
    foreach (DackTests[i]) if (DackTests[i] == test) return 1'b1;
    return 1'b0;
  endfunction

  bit dack_started = 1'b0;
  bit dack_done = 1'b0;

  task automatic run_dack_test(string test);
    dack_started = 1'b1;
    wait (dack_done);
  endtask

  initial begin
    wait (dack_started);
    test_dack();
    dack_done = 1'b1;
  end
