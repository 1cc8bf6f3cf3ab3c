  // TSVAL ORDER
  // Every run: no data segment of a connection leaves a MAC port with a TSval
  // below one of an earlier segment of the same connection (RFC 7323 sections
  // 3.2 and 5.3). Pure ACKs that go back are counted but not failed, because
  // the interface lets one pure ACK already being built follow newer values.
  // Only the headers of each frame are kept, and a bench reset forgets every
  // connection.
  localparam int unsigned TsvalHeaderBytes = 160;

  typedef struct {
    logic [31:0]     top;        // highest TSval sent
    logic [31:0]     top_seq;
    bit              top_data;
    longint unsigned top_cycle;
  } tsval_last_t;

  tsval_last_t     tsval_last[string];
  bytes_t          tsval_wire[Ports];
  int unsigned     tsval_frame_bytes[Ports];
  longint unsigned tsval_start[Ports];
  int unsigned     tsval_checked = 0;
  int unsigned     tsval_data_back = 0;
  int unsigned     tsval_pure_back = 0;

  function automatic logic [31:0] tsval_get32(const ref bytes_t frame, input int unsigned at);
    return {frame[at], frame[at+1], frame[at+2], frame[at+3]};
  endfunction

  // Headers of a TCP frame with the timestamps option; returns 0 for any other frame.
  function automatic bit tsval_parse(int unsigned port, const ref bytes_t frame, output string key,
                                     output logic [31:0] seq, output logic [31:0] value,
                                     output int unsigned payload);
    int unsigned l3;
    int unsigned l4;
    int unsigned datagram;
    int unsigned option;
    int unsigned stop;
    logic [15:0] ethertype;
    key = "";
    seq = '0;
    value = '0;
    payload = 0;
    if (frame.size() < 14) return 1'b0;
    l3 = 14;
    ethertype = {frame[12], frame[13]};
    for (int tag = 0; tag < 2 && ethertype inside {16'h8100, 16'h88A8, 16'h9100} && frame.size() >= l3 + 4;
         tag++) begin
      ethertype = {frame[l3+2], frame[l3+3]};
      l3 += 4;
    end

    // addresses and ports
    if (ethertype == 16'h0800) begin
      if (frame.size() < l3 + 20 || frame[l3+9] != 8'd6 || {frame[l3+6][5:0], frame[l3+7]} != 0) return 1'b0;
      l4 = l3 + 4 * int'(frame[l3][3:0]);
      datagram = int'({frame[l3+2], frame[l3+3]});
      if (frame.size() < l4 + 20) return 1'b0;
      key = $sformatf("%0d/%08h/%08h", port, tsval_get32(frame, l3 + 12), tsval_get32(frame, l3 + 16));
      payload = datagram - (l4 - l3);
    end else if (ethertype == 16'h86DD) begin
      if (frame.size() < l3 + 60 || frame[l3+6] != 8'd6) return 1'b0;
      l4 = l3 + 40;
      datagram = 40 + int'({frame[l3+4], frame[l3+5]});
      key = $sformatf("%0d/%08h%08h%08h%08h/%08h%08h%08h%08h", port, tsval_get32(frame, l3 + 8),
                      tsval_get32(frame, l3 + 12), tsval_get32(frame, l3 + 16), tsval_get32(frame, l3 + 20),
                      tsval_get32(frame, l3 + 24), tsval_get32(frame, l3 + 28), tsval_get32(frame, l3 + 32),
                      tsval_get32(frame, l3 + 36));
      payload = datagram - 40;
    end else begin
      return 1'b0;
    end
    key = $sformatf("%s/%08h", key, tsval_get32(frame, l4));  // both ports
    seq = tsval_get32(frame, l4 + 4);
    stop = l4 + 4 * int'(frame[l4+12][7:4]);
    if (stop < l4 + 20 || payload < stop - l4 || frame.size() < stop) return 1'b0;
    payload -= stop - l4;

    // timestamps option
    option = l4 + 20;
    while (option < stop) begin
      if (frame[option] == 8'd1) begin
        option++;
        continue;
      end
      if (frame[option] == 8'd0 || option + 1 >= stop || frame[option+1] < 2) return 1'b0;
      if (frame[option] == 8'd8 && frame[option+1] == 8'd10 && option + 10 <= stop) begin
        value = tsval_get32(frame, option + 2);
        return 1'b1;
      end
      option += int'(frame[option+1]);
    end
    return 1'b0;
  endfunction

  function automatic void tsval_seen(int unsigned port, longint unsigned start);
    string       key;
    logic [31:0] seq;
    logic [31:0] value;
    int unsigned payload;
    tsval_last_t last;
    if (!tsval_parse(port, tsval_wire[port], key, seq, value, payload)) return;
    tsval_checked++;
    if (!tsval_last.exists(key)) begin
      tsval_last[key] = '{top: value, top_seq: seq, top_data: payload != 0, top_cycle: start};
      return;
    end
    last = tsval_last[key];
    if (flt_ref_pkg::seq_before(value, last.top)) begin
      if (payload != 0) begin
        tsval_data_back++;
        if (tsval_data_back <= 10)
          fail($sformatf("tsval: port %0d data segment %08h+%0d starts at cycle %0d with TSval %08h, below TSval %08h of the %s %08h that started at %0d",
                         port, seq, payload, start, value, last.top, last.top_data ? "data segment" : "pure ACK",
                         last.top_seq, last.top_cycle));
      end else begin
        tsval_pure_back++;
        if (tsval_pure_back <= 10)
          $display("[%0d] tsval: port %0d pure ACK %08h starts at cycle %0d with TSval %08h, below TSval %08h of %08h at %0d",
                   cycle, port, seq, start, value, last.top, last.top_seq, last.top_cycle);
      end
    end else begin
      tsval_last[key] = '{top: value, top_seq: seq, top_data: payload != 0, top_cycle: start};
    end
  endfunction

  always @(posedge clk) begin
    if (!bench_rst_n) begin
      tsval_last.delete();
      for (int p = 0; p < Ports; p++) begin
        tsval_wire[p].delete();
        tsval_frame_bytes[p] = 0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (tx_tvalid[p] && tx_tready[p]) begin
          if (tsval_frame_bytes[p] == 0) tsval_start[p] = cycle;
          if (tsval_frame_bytes[p] < TsvalHeaderBytes)
            for (int i = 0; i < PortBytes; i++) if (tx_tkeep[p][i]) tsval_wire[p].push_back(tx_tdata[p][8*i+:8]);
          tsval_frame_bytes[p] += PortBytes;
          if (tx_tlast[p]) begin
            tsval_seen(p, tsval_start[p]);
            tsval_wire[p].delete();
            tsval_frame_bytes[p] = 0;
          end
        end
      end
    end
  end

  final begin
    if (tsval_checked != 0)
      $display("FIGURE tsval: %0d frames with timestamps, %0d data segments and %0d pure ACKs with a TSval below an earlier one",
               tsval_checked, tsval_data_back, tsval_pure_back);
  end

  // TEST: TSVAL OF RETRANSMISSIONS PASSING NEW DATA
  // Two connections with timestamps and SACK send to a peer that loses 3 % of
  // their segments for the first 40,000 cycles and answers with pure ACKs that
  // carry its own timestamps. MSS is 1,200, reads are answered after 300 to
  // 533 cycles and a timestamp unit is 2,000 cycles (TICK_CYCLES 20, TS_DIV
  // 100), so the timestamp clock often moves between a grant of new data and
  // a fast retransmission that passes it. The peer follows RFC 7323 and drops
  // a segment whose TSval is below TS.Recent, which must never happen.
  localparam int unsigned TsvalTickCycles = 20;
  localparam int unsigned TsvalDiv = 100;
  localparam int unsigned TsvalRtoTicks = 750;      // 15,000 cycles
  localparam int unsigned TsvalLossPerMille = 30;
  localparam int unsigned TsvalLossCycles = 40_000;
  localparam int unsigned TsvalMss = 1200;

  task automatic test_tsval_paths();
    string       label;
    int unsigned numbers[$];
    longint      bytes[int unsigned];
    int unsigned lost;
    int unsigned paws;
    longint unsigned start;
    longint unsigned loss_end;
    bit          done;
    int unsigned base_back;
    label = "tsval_paths";
    base_back = tsval_data_back;

    // As order_start, with the tick and the timestamp unit written before enable
    receive_on = 1'b1;
    set_rate(PortGbps);
    apply_reset(20);
    rx_reset_bench();
    gen_known.delete();
    host.memory.log_writes = 1'b1;
    host.setup_rings();
    reg_write(RegTickCycles, TsvalTickCycles);
    reg_write(RegTsDiv, TsvalDiv);
    reg_write(RegRtoMin, TsvalRtoTicks);
    reg_write(RegRtoInitial, TsvalRtoTicks);
    enable_engine();
    host.polling = 1'b1;
    clear_model();
    host.post_exception_entries(SlowExceptionEntries);
    host.memory.min_latency = 300;
    host.memory.max_latency = 533;
    pass_egress_on = 1'b1;  // egress carries data, which the ACK scoreboard does not expect
    peer_ack_checks = 1'b0;

    // The bench's own data segments carry no timestamps option, which the
    // engine drops once timestamps are on, so the peer sends only its ACKs.
    for (int unsigned i = 0; i < 2; i++) begin
      int unsigned n;
      n = 90 + i;
      order_plan(n, i % Ports, 14, 0, TsvalMss, $urandom_range(5), i == 1);
      conns[n].block.flags[1] = 1'b1;  // timestamps
      conns[n].block.flags[2] = 1'b1;  // SACK permitted
      conns[n].block.ts_recent = 32'h0100_0000 + 32'(n);
      conns[n].block.ts_offset = 32'h7000_0000 ^ 32'(n << 12);
      bytes[n] = 90_000 + $urandom_range(20_000);
      numbers.push_back(n);
    end
    install_all(numbers);
    foreach (numbers[i]) begin
      flt_peer_pkg::peer_receiver receiver;
      receiver = peer_rx_open(numbers[i], conns[numbers[i]].seed ^ 32'h5A5A_0000);
      receiver.set_seed($urandom);
      receiver.set_impairments(TsvalLossPerMille, 0, 0);
      slow_post(numbers[i], conns[numbers[i]].seed ^ 32'h5A5A_0000, bytes[numbers[i]]);
    end

    // loss for a while, then both streams to their end
    start = cycle;
    loss_end = cycle + TsvalLossCycles;
    done = 1'b0;
    while (!done && cycle - start < 1_500_000) begin
      repeat (100) @(negedge clk);
      if (loss_end != 0 && cycle >= loss_end) begin
        foreach (numbers[i]) peer_rx[numbers[i]].set_impairments(0, 0, 0);
        loss_end = 0;
      end
      done = 1'b1;
      foreach (numbers[i]) if (!peer_rx[numbers[i]].done()) done = 1'b0;
    end

    // results
    lost = 0;
    paws = 0;
    foreach (numbers[i]) begin
      int unsigned n;
      n = numbers[i];
      $display("[%0d] conn %0d engine stream: %s", cycle, n, peer_rx[n].summary());
      lost += peer_rx[n].stats.dropped;
      paws += peer_rx[n].stats.paws;
      if (!peer_rx[n].done())
        fail($sformatf("%s: conn %0d engine stream delivered to %0d of %0d bytes", label, n,
                       peer_rx[n].rcv_nxt - conns[n].block.iss - 32'd1, bytes[n]));
      else peer_rx[n].final_check();
    end
    $display("[%0d] FIGURE %s build %0d: %0d segments lost, %0d dropped by the peer's PAWS test, %0d data segments with a TSval below an earlier one",
             cycle, label, BUILD, lost, paws, tsval_data_back - base_back);
    if (lost == 0) fail($sformatf("%s: no segment was lost, so no retransmission passed new data", label));
    if (paws != 0)
      fail($sformatf("%s: the peer dropped %0d segments whose TSval lies below its TS.Recent (RFC 7323 section 5.3)",
                     label, paws));
    if (host.exceptions.size() != 0)
      fail($sformatf("%s: %0d exception records, expected none", label, host.exceptions.size()));
    pass_egress_on = 1'b0;
    peer_ack_checks = 1'b1;
  endtask

  // DISPATCH
  function automatic bit is_tsval_test(string test);
    return test == "tsval_paths";
  endfunction

  bit tsval_started = 1'b0;
  bit tsval_done = 1'b0;

  task automatic run_tsval_test(string test);
    tsval_started = 1'b1;
    wait (tsval_done);
  endtask

  initial begin
    wait (tsval_started);
    test_tsval_paths();
    tsval_done = 1'b1;
  end
