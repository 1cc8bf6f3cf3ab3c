module tb_rx_port #(
    parameter int unsigned BUILD = 0  // 0 100G, 1 4x25G, 2 and 3 their reduced builds
);

  import flt_pkg::*;

  // CONFIGURATION
  localparam cfg_t CFG = (BUILD == 0) ? CFG_100G :
                         (BUILD == 1) ? CFG_4X25G :
                         (BUILD == 2) ? CFG_100G_SMALL : CFG_4X25G_SMALL;
  localparam int unsigned N = CFG.num_ports;
  localparam int unsigned W = CFG.port_bytes;
  localparam int unsigned WordsPerBeat = BeatBytes / W;
  localparam int unsigned IndexBits = (N > 1) ? $clog2(N) : 1;

  // Figures of the port as specified
  localparam int unsigned FifoBeats = CFG.port_fifo_bytes / BeatBytes;
  localparam int unsigned LimitBytes =
      (9216 <= FifoBeats * 3 / 4 * BeatBytes) ? 9216 : FifoBeats * 3 / 4 * BeatBytes;
  localparam int unsigned AdmitBeats = LimitBytes / BeatBytes + 1;
  localparam int unsigned ReportDelay = 2;  // drop and oversize pulse after the word
  // Last word to last beat, unloaded. Reduced builds keep the FIFO in flops.
  localparam int unsigned PortLatency = (FifoBeats <= 64) ? 3 : 5;
  localparam int unsigned LatencyBound = PortLatency + ((N > 1) ? 1 : 0);
  localparam int unsigned MaxFrames = 1 << 16;
  localparam int unsigned History = 8;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic enable;
  int unsigned cycle = 0;
  int unsigned watchdog_limit;

  bit reset_seen;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge rst_n) reset_seen = 1'b1;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic  [        N-1:0][W*8-1:0] s_tdata;
  logic  [        N-1:0][  W-1:0] s_tkeep;
  logic  [        N-1:0]          s_tlast;
  logic  [        N-1:0]          s_tuser;
  logic  [        N-1:0]          s_tvalid;
  logic  [        N-1:0]          s_tready;
  logic  [        N-1:0]          port_valid;
  logic  [        N-1:0]          port_ready;
  beat_t [        N-1:0]          port_beat;
  logic  [        N-1:0]          drop;
  logic  [        N-1:0]          oversize;
  logic                           out_valid;
  logic                           out_ready;
  beat_t                          out_beat;
  logic  [IndexBits-1:0]          out_index;

  flt_rx_port #(
      .CFG(CFG)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .s_tdata_i  (s_tdata),
      .s_tkeep_i  (s_tkeep),
      .s_tlast_i  (s_tlast),
      .s_tuser_i  (s_tuser),
      .s_tvalid_i (s_tvalid),
      .s_tready_o (s_tready),
      .out_valid_o(port_valid),
      .out_ready_i(port_ready),
      .out_beat_o (port_beat),
      .drop_o     (drop),
      .oversize_o (oversize)
  );

  // The merge drains the ports as the shared pipeline would.
  flt_rx_merge #(
      .N(N),
      .T(beat_t)
  ) merge (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (port_valid),
      .in_ready_o (port_ready),
      .in_data_i  (port_beat),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_beat),
      .out_index_o(out_index)
  );

  // FRAME MODEL
  // Byte 0..3 hold the frame number and byte 4 the port. The rest is a hash of
  // the seed, the frame number and the byte offset.
  int unsigned seed;
  int unsigned frame_length         [MaxFrames];
  bit          frame_bad            [MaxFrames];
  bit          frame_dropped        [MaxFrames];
  bit          frame_out            [MaxFrames];
  int unsigned frame_oversize_pulses[MaxFrames];
  int unsigned frame_last_word_cycle[MaxFrames];
  int unsigned frame_words_sent     [MaxFrames];
  int unsigned next_id;

  function automatic byte unsigned frame_byte(int unsigned id, int unsigned offset,
                                              int unsigned port);
    int unsigned x;
    if (offset < 4) return byte'(id >> (8 * offset));
    if (offset == 4) return byte'(port);
    x = seed ^ (id * 32'h9E3779B1) ^ (offset * 32'h85EBCA77);
    x = x ^ (x >> 15);
    x = x * 32'h2C1B3C6D;
    x = x ^ (x >> 12);
    x = x * 32'h297A2D39;
    x = x ^ (x >> 15);
    return byte'(x);
  endfunction

  function automatic int unsigned expected_length(int unsigned id);
    return (frame_length[id] > LimitBytes) ? LimitBytes : frame_length[id];
  endfunction

  function automatic int unsigned expected_beats(int unsigned id);
    return (expected_length(id) + BeatBytes - 1) / BeatBytes;
  endfunction

  function automatic int unsigned new_frame(int unsigned length, bit bad);
    int unsigned id;
    id = next_id;
    next_id++;
    if (next_id >= MaxFrames) $fatal(1, "tb_rx_port: frame table full");
    frame_length[id] = length;
    frame_bad[id] = bad;
    frame_dropped[id] = 1'b0;
    frame_out[id] = 1'b0;
    frame_oversize_pulses[id] = 0;
    frame_words_sent[id] = 0;
    return id;
  endfunction

  // SCOREBOARD STATE
  int unsigned         sent_q      [N] [      $];  // frames whose first word was taken, in order
  int unsigned         start_cycle [N] [History];
  int unsigned         start_id    [N] [History];
  bit                  start_valid [N] [History];
  int unsigned         limit_cycle [N] [History];
  int unsigned         limit_id    [N] [History];
  bit                  limit_valid [N] [History];
  int unsigned         drops       [N];
  int unsigned         oversizes   [N];
  int unsigned         frames_out  [N];
  int unsigned         beats_out   [N];
  int unsigned         errors;
  int unsigned         max_latency;
  bit                  open        [N];
  int unsigned         open_id     [N];
  int unsigned         open_offset [N];
  int unsigned         open_beats  [N];
  logic        [N-1:0] driving;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic clear_scoreboard();
    for (int p = 0; p < N; p++) begin
      sent_q[p].delete();
      open[p] = 1'b0;
      for (int h = 0; h < History; h++) begin
        start_valid[p][h] = 1'b0;
        limit_valid[p][h] = 1'b0;
      end
    end
  endtask

  // MAC DRIVER
  // Drives one frame on one port, word by word, holding each word until ready.
  // Words change and ready is sampled at the falling edge, so the handshake seen
  // here is the one the DUT takes at the next rising edge. Every caller starts
  // at a falling edge.
  task automatic mac_send(int unsigned port, int unsigned id, int unsigned idle_pct);
    int unsigned length;
    int unsigned words;
    int unsigned w;
    logic [W*8-1:0] data;
    logic [W-1:0] keep;
    bit taken;

    length = frame_length[id];
    words = (length + W - 1) / W;
    w = 0;
    while (w < words) begin
      if (!rst_n) break;

      if (idle_pct != 0 && w != 0 && ($urandom % 100) < idle_pct) begin
        s_tvalid[port] = 1'b0;
        @(negedge clk);
        continue;
      end

      for (int b = 0; b < W; b++) begin
        data[b*8+:8] = frame_byte(id, w * W + b, port);
        keep[b] = (w * W + b) < length;
        if (!keep[b]) data[b*8+:8] = 8'hxx;
      end
      s_tvalid[port] = 1'b1;
      s_tdata[port] = data;
      s_tkeep[port] = keep;
      s_tlast[port] = (w == words - 1);
      s_tuser[port] = (w == words - 1) && frame_bad[id];

      taken = s_tready[port] && rst_n;
      if (taken) begin
        if (w == 0) begin
          sent_q[port].push_back(id);
          start_cycle[port][cycle%History] = cycle;
          start_id[port][cycle%History] = id;
          start_valid[port][cycle%History] = 1'b1;
        end
        if ((w + 1) * W == LimitBytes && w != words - 1) begin
          limit_cycle[port][cycle%History] = cycle;
          limit_id[port][cycle%History] = id;
          limit_valid[port][cycle%History] = 1'b1;
        end
        if (w == words - 1) frame_last_word_cycle[id] = cycle;
        frame_words_sent[id] = w + 1;
      end
      @(negedge clk);
      if (taken) w++;
    end
    s_tvalid[port] = 1'b0;
  endtask

  // Sends frames on one port with the given gaps. A gap of -1 paces the port at
  // its line rate (25 or 100 Gb/s with 20 bytes of preamble and gap a frame).
  task automatic mac_run(int unsigned port, int unsigned count, int unsigned min_length,
                         int unsigned max_length, int gap, int unsigned bad_pct, int unsigned step,
                         int unsigned idle_pct);
    longint unsigned wire_time;
    longint unsigned rate;
    int unsigned length;
    int unsigned id;

    driving[port] = 1'b1;
    rate = (W == 8) ? 25000 : 100000;
    wire_time = longint'(cycle) * rate;
    for (int unsigned i = 0; i < count && rst_n; i++) begin
      length = min_length + ($urandom % (max_length - min_length + 1));
      if (step > 1) length = length - (length % step);
      if (length < min_length) length = min_length;
      id = new_frame(length, ($urandom % 100) < bad_pct);
      if (gap < 0) begin
        while (longint'(cycle) * rate < wire_time) @(negedge clk);
        wire_time = wire_time + longint'(length + 20) * 8 * 533;
      end
      mac_send(port, id, idle_pct);
      if (gap > 0) repeat ($urandom % (gap + 1)) @(negedge clk);
    end
    driving[port] = 1'b0;
  endtask

  // Frames of chosen lengths in order on one port, back to back.
  task automatic mac_list(int unsigned port, int unsigned lengths[$], int unsigned bad_every);
    int unsigned id;
    driving[port] = 1'b1;
    foreach (lengths[i]) begin
      if (!rst_n) break;
      id = new_frame(lengths[i], bad_every != 0 && (i % bad_every) == bad_every - 1);
      mac_send(port, id, 0);
    end
    driving[port] = 1'b0;
  endtask

  // SINK
  int unsigned ready_pct;
  int unsigned stall_until;

  always @(posedge clk) begin
    if (cycle < stall_until) out_ready <= 1'b0;
    else out_ready <= ($urandom % 100) < ready_pct;
  end

  // MONITORS
  // Beats held in a port as seen from outside. These are the words taken of
  // admitted frames, in whole beats, less the beats delivered.
  function automatic int port_level(int unsigned port, int unsigned except_id);
    int level;
    level = 0;
    foreach (sent_q[port][i]) begin
      int unsigned id;
      id = sent_q[port][i];
      if (id == except_id || frame_dropped[id]) continue;
      level += (frame_words_sent[id] + WordsPerBeat - 1) / WordsPerBeat;
    end
    if (open[port]) level -= open_beats[port];
    return level;
  endfunction

  task automatic check_pulses();
    for (int p = 0; p < N; p++) begin
      int unsigned slot;
      slot = (cycle - ReportDelay) % History;

      if (drop[p]) begin
        if (!start_valid[p][slot] || start_cycle[p][slot] != cycle - ReportDelay) begin
          fail($sformatf("port %0d: drop pulse with no frame start two cycles before", p));
        end else begin
          int unsigned id;
          id = start_id[p][slot];
          if (frame_dropped[id]) fail($sformatf("port %0d: frame %0d dropped twice", p, id));
          frame_dropped[id] = 1'b1;
          drops[p]++;
          if (port_level(p, id) + 3 <= int'(FifoBeats - AdmitBeats)) begin
            fail($sformatf(
                 "port %0d: frame %0d dropped with only %0d beats held", p, id, port_level(p, id)));
          end
        end
      end

      if (oversize[p]) begin
        if (!limit_valid[p][slot] || limit_cycle[p][slot] != cycle - ReportDelay) begin
          fail($sformatf("port %0d: oversize pulse with no word at the limit", p));
        end else begin
          frame_oversize_pulses[limit_id[p][slot]]++;
          oversizes[p]++;
        end
      end
    end
  endtask

  task automatic check_beat(int unsigned p, beat_t beat);
    int unsigned id;
    int unsigned length;

    if (beat.port != port_t'(p))
      fail($sformatf("merge index %0d but port field %0d", p, beat.port));
    if (beat.bytes == 0 || beat.bytes > BeatBytes)
      fail($sformatf("port %0d: %0d bytes", p, beat.bytes));
    if (!beat.last && beat.bytes != BeatBytes)
      fail($sformatf("port %0d: short beat inside a frame", p));
    if (!beat.last && beat.error) fail($sformatf("port %0d: error flag before the last beat", p));

    if (beat.first) begin
      if (open[p]) fail($sformatf("port %0d: first beat inside frame %0d", p, open_id[p]));
      id = {beat.data[31:24], beat.data[23:16], beat.data[15:8], beat.data[7:0]};
      if (id >= next_id) begin
        fail($sformatf("port %0d: unknown frame number %0d", p, id));
        return;
      end
      while (sent_q[p].size() != 0 && sent_q[p][0] != id) begin
        if (!frame_dropped[sent_q[p][0]]) begin
          fail($sformatf("port %0d: frame %0d lost (next out is %0d)", p, sent_q[p][0], id));
          frame_dropped[sent_q[p][0]] = 1'b1;  // report it once
        end
        void'(sent_q[p].pop_front());
      end
      if (sent_q[p].size() == 0) begin
        fail($sformatf("port %0d: frame %0d out of order or never sent", p, id));
        return;
      end
      if (frame_dropped[id]) fail($sformatf("port %0d: dropped frame %0d came out", p, id));
      open[p] = 1'b1;
      open_id[p] = id;
      open_offset[p] = 0;
      open_beats[p] = 0;
    end else if (!open[p]) begin
      fail($sformatf("port %0d: beat with no first beat", p));
      return;
    end

    id = open_id[p];
    length = expected_length(id);
    for (int b = 0; b < int'(beat.bytes); b++) begin
      if (open_offset[p] + b >= length) begin
        fail($sformatf("port %0d: frame %0d longer than %0d bytes", p, id, length));
        break;
      end
      if (beat.data[b*8+:8] != frame_byte(id, open_offset[p] + b, p)) begin
        fail($sformatf(
             "port %0d: frame %0d byte %0d is %02x, expected %02x",
             p,
             id,
             open_offset[p] + b,
             beat.data[b*8+:8],
             frame_byte(
                 id, open_offset[p] + b, p
             )
             ));
        break;
      end
    end
    open_offset[p] += beat.bytes;
    open_beats[p]++;
    beats_out[p]++;

    if (beat.last) begin
      if (open_offset[p] != length) begin
        fail($sformatf(
             "port %0d: frame %0d ended at %0d of %0d bytes", p, id, open_offset[p], length));
      end
      if (beat.error != (frame_length[id] > LimitBytes || frame_bad[id])) begin
        fail($sformatf("port %0d: frame %0d error flag %0d", p, id, beat.error));
      end
      if (frame_length[id] <= LimitBytes && frame_words_sent[id] != 0 &&
          cycle - frame_last_word_cycle[id] > max_latency) begin
        max_latency = cycle - frame_last_word_cycle[id];
      end
      frame_out[id] = 1'b1;
      frames_out[p]++;
      open[p] = 1'b0;
      void'(sent_q[p].pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n && reset_seen && s_tready != '0) fail("tready high during reset");
  end

  always @(negedge clk) begin
    if (rst_n && reset_seen) begin
      check_pulses();
      if (out_valid && out_ready) check_beat(out_index, out_beat);
    end
    if (cycle > watchdog_limit) begin
      $display("[%0d] ERROR: watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // Waits until the drivers are done and every frame is out or dropped.
  task automatic drain(int unsigned timeout);
    int unsigned quiet;
    int unsigned start;
    quiet = 0;
    start = cycle;
    while (quiet < 64 && cycle - start < timeout) begin
      @(negedge clk);
      if (out_valid || port_valid != '0 || driving != '0 || s_tvalid != '0) quiet = 0;
      else quiet++;
    end
    for (int p = 0; p < N; p++) begin
      foreach (sent_q[p][i]) begin
        if (!frame_dropped[sent_q[p][i]])
          fail($sformatf("port %0d: frame %0d never came out", p, sent_q[p][i]));
      end
      sent_q[p].delete();
      if (open[p]) fail($sformatf("port %0d: frame %0d left open", p, open_id[p]));
    end
  endtask

  task automatic check_oversize_all(int unsigned first_id);
    for (int unsigned id = first_id; id < next_id; id++) begin
      bit expect_pulse;
      expect_pulse = !frame_dropped[id] && frame_length[id] > LimitBytes &&
          frame_words_sent[id] * W > LimitBytes;
      if (frame_oversize_pulses[id] != (expect_pulse ? 1 : 0)) begin
        fail($sformatf(
             "frame %0d of %0d bytes: %0d oversize pulses",
             id,
             frame_length[id],
             frame_oversize_pulses[id]
             ));
      end
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int unsigned total(int unsigned values[N]);
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < N; p++) sum += values[p];
    return sum;
  endfunction

  // TESTS
  string test;
  int unsigned frame_count;

  task automatic run_all_ports(int unsigned count, int unsigned min_length, int unsigned max_length,
                               int gap, int unsigned bad_pct, int unsigned step,
                               int unsigned idle_pct);
    for (int p = 0; p < N; p++) begin
      automatic int port = p;
      fork
        mac_run(port, count, min_length, max_length, gap, bad_pct, step, idle_pct);
      join_none
    end
    #0;
    wait (driving == '0);
    @(negedge clk);
  endtask

  task automatic test_basic();
    int unsigned lengths[$];
    // Offered while in reset and while disabled, taken only after enable.
    enable   = 1'b0;
    s_tvalid = '1;
    s_tdata  = '0;
    s_tkeep  = '1;
    s_tlast  = '0;
    apply_reset(4);
    repeat (10) begin
      @(negedge clk);
      if (s_tready != '0) fail("tready high while disabled");
    end
    s_tvalid = '0;
    for (int p = 0; p < N; p++) begin
      automatic int port = p;
      fork
        begin
          automatic int unsigned one[$] = '{64};
          mac_list(port, one, 0);
        end
      join_none
    end
    #0;
    enable = 1'b1;
    wait (driving == '0);
    drain(20000);

    // First cycle after a reset, with enable already high
    apply_reset(3);
    lengths = '{64, 65, 66, 95, 96, 97, 127, 128, 129, 1500, 1518, 9018, 64, 65, 64, 65, 2000, 33};
    for (int p = 0; p < N; p++) begin
      automatic int port = p;
      automatic int unsigned list[$] = lengths;
      fork
        mac_list(port, list, 5);
      join_none
    end
    #0;
    wait (driving == '0);
    drain(100000);
    if (total(drops) != 0) fail($sformatf("%0d drops with the sink always ready", total(drops)));
  endtask

  task automatic test_random();
    ready_pct = 90;
    // Enable is dropped a few times during the first part. Words stall, and
    // frames resume where they stopped.
    fork
      repeat (4) begin
        repeat (500 + $urandom % 2000) @(negedge clk);
        enable = 1'b0;
        repeat (1 + $urandom % 50) @(negedge clk);
        enable = 1'b1;
      end
    join_none
    run_all_ports(frame_count, 64, 9018, -1, 5, 1, 0);
    ready_pct = 60;
    run_all_ports(frame_count, 64, 600, 3, 5, 1, 20);
    ready_pct = 95;
    run_all_ports(frame_count, 64, 9018, 0, 5, 1, 0);
    drain(200000);
  endtask

  task automatic test_overflow();
    ready_pct   = 100;
    stall_until = cycle + ((W == 8) ? 8000 : 3000);
    run_all_ports(frame_count, 64, 9018, 0, 0, 1, 0);
    drain(400000);
    for (int p = 0; p < N; p++) begin
      if (drops[p] == 0) fail($sformatf("port %0d: no drop under a long stall", p));
      if (frames_out[p] == 0) fail($sformatf("port %0d: nothing delivered", p));
    end
  endtask

  task automatic test_oversize();
    int unsigned first_id;
    int unsigned lengths  [$];
    first_id = next_id;
    lengths = '{
        LimitBytes - 1,
        LimitBytes,
        LimitBytes + 1,
        64,
        LimitBytes + 32,
        65,
        LimitBytes + 33,
        2 * LimitBytes,
        LimitBytes + 7,
        1000
    };
    ready_pct = 100;
    for (int p = 0; p < N; p++) begin
      automatic int port = p;
      automatic int unsigned list[$] = lengths;
      fork
        mac_list(port, list, 3);
      join_none
    end
    #0;
    wait (driving == '0);
    drain(200000);
    check_oversize_all(first_id);
    for (int p = 0; p < N; p++) begin
      int unsigned expected;
      expected = 0;
      foreach (lengths[i]) if (lengths[i] > LimitBytes) expected++;
      if (oversizes[p] != expected) begin
        fail($sformatf("port %0d: %0d oversize pulses, expected %0d", p, oversizes[p], expected));
      end
    end
    // Now under a random sink, where oversize frames may also be dropped
    first_id  = next_id;
    ready_pct = 50;
    run_all_ports(frame_count / 2, LimitBytes - 40, LimitBytes + 3000, 0, 0, 1, 0);
    drain(400000);
    check_oversize_all(first_id);
  endtask

  task automatic test_reset();
    for (int round = 0; round < 4; round++) begin
      ready_pct = 70 + 10 * round;
      fork
        run_all_ports(frame_count, 64, 3000, 2, 5, 1, 0);
      join_none
      repeat (100 + ($urandom % 1500)) @(negedge clk);
      rst_n = 1'b0;
      wait (driving == '0);
      repeat (1 + $urandom % 4) @(negedge clk);
      clear_scoreboard();
      rst_n = 1'b1;
      // A frame is offered in the first cycle after reset on every port.
      run_all_ports(3, 64, 200, 0, 0, 1, 0);
      drain(100000);
    end
    ready_pct = 90;
    run_all_ports(frame_count, 64, 9018, 0, 5, 1, 0);
    drain(200000);
  endtask

  task automatic test_linerate();
    int unsigned unloaded;
    ready_pct = 100;
    for (int p = 0; p < N; p++) begin
      mac_run(p, 4, 64, 65, 3, 0, 1, 0);
      drain(1000);
    end
    if (max_latency != LatencyBound) fail($sformatf("unloaded latency %0d cycles", max_latency));
    unloaded = max_latency;
    max_latency = 0;
    // 64- and 65-byte frames, back to back in the 100G build and at line rate
    // on each 25G port.
    run_all_ports(frame_count * 4, 64, 65, (W == 8) ? -1 : 0, 0, 1, 0);
    drain(100000);
    if (total(drops) != 0) fail($sformatf("%0d drops at line rate", total(drops)));
    $display("unloaded latency %0d cycles, %0d under load", unloaded, max_latency);
    if (N == 1 && max_latency != LatencyBound) fail($sformatf("latency %0d cycles", max_latency));
  endtask

  task automatic test_fullrate();
    int unsigned start;
    ready_pct = 100;
    start = cycle;
    // Every port sends a word each cycle. Lengths are whole beats so that four
    // 25G ports fill exactly one beat per cycle.
    run_all_ports(frame_count, 64, 9018, 0, 0, BeatBytes, 0);
    drain(400000);
    if (total(drops) != 0) fail($sformatf("%0d drops at full rate", total(drops)));
    // At one beat per cycle the run may exceed its beat count only by the
    // pipeline latency and the idle tail of drain.
    if (N == 1 && LimitBytes >= MaxFrameBytes && cycle - start > total(
            beats_out
        ) + LatencyBound + 72) begin
      fail($sformatf("%0d beats took %0d cycles", total(beats_out), cycle - start));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("frames=%d", frame_count)) frame_count = 40;
    void'($urandom(seed));
    watchdog_limit = 3_000_000;
    errors = 0;
    next_id = 0;
    max_latency = 0;
    ready_pct = 100;
    stall_until = 0;
    driving = '0;
    for (int p = 0; p < N; p++) begin
      drops[p] = 0;
      oversizes[p] = 0;
      frames_out[p] = 0;
      beats_out[p] = 0;
    end
    clear_scoreboard();
    enable = 1'b1;
    s_tvalid = '0;
    s_tdata = '0;
    s_tkeep = '0;
    s_tlast = '0;
    s_tuser = '0;
    out_ready = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    if (test == "basic") begin
      test_basic();
    end else begin
      apply_reset(4);
      case (test)
        "random":   test_random();
        "overflow": test_overflow();
        "oversize": test_oversize();
        "reset":    test_reset();
        "linerate": test_linerate();
        "fullrate": test_fullrate();
        default:    fail($sformatf("unknown test %s", test));
      endcase
    end

    $display(
        "build %0d test %s: %0d frames sent, %0d out, %0d dropped, %0d oversize, %0d beats, max latency %0d, %0d cycles",
        BUILD, test, next_id, total(frames_out), total(drops), total(oversizes), total(beats_out),
        max_latency, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
