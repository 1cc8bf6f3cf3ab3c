module tb_egress #(
    parameter int BUILD = 0  // 0 one 100G port, 1 four 25G ports, 2 four ports at layout size
);

  timeunit 1ns; timeprecision 1ps;

  localparam flt_pkg::cfg_t CFG = BUILD == 0 ? flt_pkg::CFG_100G
                                 : BUILD == 1 ? flt_pkg::CFG_4X25G : flt_pkg::CFG_4X25G_SMALL;
  localparam int N = CFG.num_ports;
  localparam int W = CFG.port_bytes;
  localparam int Classes = 4;
  localparam int MaxFrame = BUILD == 2 ? 764 : 9212;  // 24 beats with the FCS at layout size
  localparam longint Watchdog = 200_000;  // a passing run takes about 80,000 cycles in all
  localparam real LineRateGbps = 100.0;  // all ports together

  // FRAMES
  class frame_c;
    byte unsigned data [];
    int           port;
    int           cls;
  endclass

  // Bitwise CRC-32 of IEEE 802.3, written out from the polynomial
  function automatic logic [31:0] crc32(byte unsigned bytes[]);
    logic [31:0] crc = 32'hffff_ffff;
    foreach (bytes[i]) begin
      crc ^= {24'b0, bytes[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void expected_wire(frame_c frame, ref byte unsigned bytes_out[]);
    int length = frame.data.size() < 60 ? 60 : frame.data.size();
    logic [31:0] fcs;
    byte unsigned padded[];
    padded = new[length];
    foreach (padded[i]) padded[i] = i < frame.data.size() ? frame.data[i] : 8'h00;
    fcs = crc32(padded);
    bytes_out = new[length + 4];
    foreach (padded[i]) bytes_out[i] = padded[i];
    for (int i = 0; i < 4; i++) bytes_out[length+i] = fcs[8*i+:8];
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge at the start, so the asynchronous resets take effect
  initial #0.1 rst_n = 1'b0;

  logic           [Classes-1:0] in_valid;
  logic           [Classes-1:0] in_ready;
  flt_pkg::beat_t               in_beat     [Classes];
  logic           [    W*8-1:0] m_tdata     [      N];
  logic           [      W-1:0] m_tkeep     [      N];
  logic           [      N-1:0] m_tlast;
  logic           [      N-1:0] m_tuser;
  logic           [      N-1:0] m_tvalid;
  logic           [      N-1:0] m_tready;
  logic           [      N-1:0] port_credit;
  logic [N-1:0][Classes-1:0] port_left;

  always #1 clk = ~clk;

  flt_egress #(
      .CFG(CFG)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_beat_i    (in_beat),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .port_credit_o(port_credit),
      .port_left_o  (port_left)
  );

  // TEST STATE
  int           errors = 0;
  longint       cycle = 0;
  int           seed;
  frame_c       todo              [Classes] [$];  // frames still to offer, per class
  frame_c       current           [Classes];
  int           offset            [Classes];
  int           gap               [Classes];
  int           gap_max = 4;
  int           ready_pct = 70;
  frame_c       expected          [      N] [$];
  byte unsigned received          [      N] [$];
  int           frames_out = 0;
  int           frames_left = 0;
  int           credit_waits = 0;
  longint       release_cycle = 0;
  longint in_first = -1, in_last = -1, out_first = -1, out_last = -1;
  int class_starts[Classes];
  int directed_lengths[] = '{
      1,
      28,
      29,
      31,
      32,
      33,
      59,
      60,
      61,
      63,
      64,
      65,
      92,
      93,
      96,
      97,
      MaxFrame
  };
  int speed_lengths[] = '{60, 61, MaxFrame < 1500 ? 700 : 1500};
  longint first_out_cycle;
  longint last_out_cycle;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic frame_c new_frame(int cls, int length);
    frame_c frame = new();
    frame.cls  = cls;
    frame.port = N == 1 ? 0 : $urandom_range(N - 1);
    frame.data = new[length];
    foreach (frame.data[i]) frame.data[i] = 8'($urandom);
    return frame;
  endfunction

  function automatic int random_length();
    int pick = $urandom_range(99);
    if (pick < 30) return $urandom_range(1, 64);
    if (pick < 40) return $urandom_range(58, 70);
    if (pick < 98) return $urandom_range(65, MaxFrame < 1500 ? MaxFrame : 1500);
    return $urandom_range(MaxFrame * 8 / 9, MaxFrame);
  endfunction

  // SOURCES
  // Stimulus changes on the falling edge, handshakes are sampled on the
  // rising edge.
  logic [Classes-1:0] fired;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    fired = in_valid & in_ready;
    if (!rst_n) begin
      if (in_ready != '0) fail("input ready during reset");
      if (m_tvalid != '0) fail("output valid during reset");
    end
    if (rst_n && in_first < 0 && fired[0]) in_first = cycle;
    if (rst_n && in_last < 0 && fired[0] && in_beat[0].last) in_last = cycle;
    if (rst_n && out_first < 0 && m_tvalid != '0) out_first = cycle;
    if (rst_n && out_last < 0 && (m_tvalid & m_tready & m_tlast) != '0) out_last = cycle;
    for (int k = 0; k < Classes; k++) begin
      if (rst_n && in_valid[k] && offset[k] == 0 && !port_credit[current[k].port]) credit_waits++;
      if (rst_n && fired[k] && offset[k] == 0) begin
        for (int j = 0; j < k; j++) begin
          if (in_valid[j] && port_credit[current[j].port]) begin
            fail($sformatf("class %0d started while class %0d was waiting", k, j));
          end
        end
        if (!port_credit[current[k].port]) fail("frame started on a port without credit");
        expected[current[k].port].push_back(current[k]);
        class_starts[k]++;
      end
    end
  end

  always @(negedge clk) begin
    for (int k = 0; k < Classes; k++) begin
      if (!rst_n) begin
        current[k]  = null;
        in_valid[k] = 1'b0;
        continue;
      end
      if (fired[k]) begin
        offset[k] += 32;
        if (offset[k] >= current[k].data.size()) current[k] = null;
        fired[k] = 1'b0;
      end
      if (current[k] == null) begin
        if (gap[k] > 0) begin
          gap[k]--;
        end else if (todo[k].size() != 0) begin
          current[k] = todo[k].pop_front();
          offset[k] = 0;
          gap[k] = $urandom_range(gap_max);
        end
      end
      in_valid[k] = current[k] != null;
      in_beat[k]  = '0;
      for (int i = 0; i < 32; i++) in_beat[k].data[8*i+:8] = 8'hA5 ^ 8'(i);
      if (current[k] != null) begin
        int remaining;
        remaining = current[k].data.size() - offset[k];
        in_beat[k].first = offset[k] == 0;
        in_beat[k].last = remaining <= 32;
        in_beat[k].bytes = remaining < 32 ? 6'(remaining) : 6'd32;
        in_beat[k].port = 2'(current[k].port);
        for (int i = 0; i < 32 && i < remaining; i++) begin
          in_beat[k].data[8*i+:8] = current[k].data[offset[k]+i];
        end
      end
    end
  end

  // SINKS
  // Each frame's last beat taken by the MAC is reported once, under the class that sent it.
  always @(posedge clk) begin
    for (int p = 0; p < N; p++) begin
      logic [Classes-1:0] want_left;
      want_left = '0;
      if (rst_n && m_tvalid[p] && m_tready[p] && m_tlast[p] && expected[p].size() != 0)
        want_left[expected[p][0].cls] = 1'b1;
      if (rst_n && port_left[p] != want_left)
        fail($sformatf("port %0d frame-left report 0x%h, expected 0x%h", p, port_left[p], want_left));
      if (rst_n && port_left[p] != '0) frames_left++;
      if (!rst_n) begin
        received[p].delete();
        continue;
      end
      // interface rule: once a frame has started, valid stays high until its last beat
      if (!m_tvalid[p] && received[p].size() != 0) fail($sformatf("port %0d valid dropped inside a frame", p));
      if (m_tvalid[p] && m_tready[p]) begin
        int kept;
        kept = 0;
        last_out_cycle = cycle;
        if (frames_out == 0 && received[p].size() == 0) first_out_cycle = cycle;
        for (int i = 0; i < W; i++) begin
          if (m_tkeep[p][i]) begin
            if (i != kept) fail($sformatf("port %0d tkeep not contiguous", p));
            kept++;
            received[p].push_back(m_tdata[p][8*i+:8]);
          end
        end
        if (kept == 0) fail($sformatf("port %0d empty beat", p));
        if (kept != W && !m_tlast[p]) fail($sformatf("port %0d partial beat before tlast", p));
        if (m_tuser[p]) fail("tuser set");
        if (m_tlast[p]) begin
          byte unsigned model[];
          if (expected[p].size() == 0) begin
            fail($sformatf("port %0d frame with nothing expected", p));
          end else begin
            frame_c frame;
            frame = expected[p].pop_front();
            expected_wire(frame, model);
            if (model.size() != received[p].size()) begin
              fail($sformatf(
                   "port %0d length %0d expected %0d (input %0d)",
                   p,
                   received[p].size(),
                   model.size(),
                   frame.data.size()
                   ));
            end else begin
              foreach (model[i]) begin
                if (model[i] != received[p][i]) begin
                  fail($sformatf(
                       "port %0d input length %0d byte %0d is %02x expected %02x",
                       p,
                       frame.data.size(),
                       i,
                       received[p][i],
                       model[i]
                       ));
                  break;
                end
              end
            end
          end
          frames_out++;
          received[p].delete();
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < N; p++) m_tready[p] = $urandom_range(99) < ready_pct;
  end

  // PHASES
  function automatic int pending();
    int total = 0;
    for (int k = 0; k < Classes; k++) total += todo[k].size() + (current[k] != null);
    for (int p = 0; p < N; p++) total += expected[p].size();
    return total;
  endfunction

  task automatic drain(string phase);
    longint start = cycle;
    while (pending() != 0) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        fail($sformatf("%s: watchdog with %0d frames pending", phase, pending()));
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_pulse(int cycles);
    int busy = 0;
    for (int wait_cycles = 0; wait_cycles < 10000 && busy == 0; wait_cycles++) begin
      @(posedge clk);
      for (int k = 0; k < Classes; k++) busy += current[k] != null && offset[k] != 0;
    end
    $display("reset with %0d classes in mid-frame", busy);
    if (busy == 0) fail("reset did not land in mid-frame");
    #0.5 rst_n = 1'b0;
    for (int p = 0; p < N; p++) expected[p].delete();
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_valid = '0;
    m_tready = '0;
    for (int k = 0; k < Classes; k++) begin
      offset[k] = 0;
      gap[k] = 0;
      class_starts[k] = 0;
    end

    // One frame offered in the first cycle after reset, into an idle pipe
    ready_pct = 100;
    todo[0].push_back(new_frame(0, 100));
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    release_cycle = cycle;
    drain("latency");
    $display(
        "latency: first beat taken in cycle %0d after reset, first beat out %0d cycles later, last beat out %0d cycles after the last beat in",
        in_first - release_cycle, out_first - in_first, out_last - in_last);
    if (in_first - release_cycle > 2) fail("first frame not taken soon after reset");
    ready_pct = 70;

    // Directed lengths around the pad and spill edges
    for (int k = 0; k < Classes; k++) begin
      foreach (directed_lengths[i]) todo[k].push_back(new_frame(k, directed_lengths[i]));
    end
    drain("directed");
    $display("directed: %0d frames out", frames_out);

    // Random frames on all classes with backpressure
    for (int k = 0; k < Classes; k++) begin
      for (int i = 0; i < 600; i++) todo[k].push_back(new_frame(k, random_length()));
    end
    drain("random");
    $display(
        "random: %0d frames out, starts per class %0d %0d %0d %0d, %0d cycles waiting for credit",
        frames_out, class_starts[0], class_starts[1], class_starts[2], class_starts[3],
        credit_waits);
    if (BUILD != 0 && credit_waits == 0) fail("port credit never ran out");

    // Reset in mid-frame, then a frame on every class in the first cycle
    for (int k = 0; k < Classes; k++) begin
      for (int i = 0; i < 40; i++) todo[k].push_back(new_frame(k, random_length()));
    end
    repeat (300 + $urandom_range(200)) @(posedge clk);
    reset_pulse(4);
    for (int k = 0; k < Classes; k++) begin
      todo[k].delete();
      for (int i = 0; i < 5; i++) todo[k].push_back(new_frame(k, random_length()));
    end
    drain("after reset");
    $display("after reset: %0d frames out", frames_out);

    // Throughput with the sink always ready and no gaps
    ready_pct = 100;
    gap_max   = 0;
    foreach (speed_lengths[i]) begin
      int length;
      int count;
      length = speed_lengths[i];
      count = length < 100 ? 400 : 40;
      frames_out = 0;
      // Ports in turn, so no frame waits behind another port's credit
      for (int n = 0; n < count; n++) begin
        frame_c frame;
        frame = new_frame(2, length);
        frame.port = n % N;
        todo[2].push_back(frame);
      end
      drain("throughput");
      $display(
          "throughput: %0d-byte frames, %0.2f cycles a frame, %0.1f Mpps against %0.1f Mpps line rate",
          length, real'(last_out_cycle - first_out_cycle + 1) / real'(count),
          533.0 * real'(count) / real'(last_out_cycle - first_out_cycle + 1),
          LineRateGbps * 1000.0 / (real'(length + 4 + 20) * 8.0));
      if (BUILD == 0 && length == 60 && real'(last_out_cycle - first_out_cycle + 1) > 2.05 * real'(count))
        fail("64-byte frames slower than one every two cycles");
      if (BUILD == 0 && length == 61 && real'(last_out_cycle - first_out_cycle + 1) > 3.05 * real'(count))
        fail("65-byte frames slower than one every three cycles");
      frames_out = 0;
    end

    $display("%0d frames reported as left the MAC", frames_left);
    if (frames_left == 0) fail("no frame reported as left the MAC");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(Watchdog * 10);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
