module tb_rx_merge #(
    parameter int unsigned N = 4
);

  localparam int unsigned IndexBits = (N > 1) ? $clog2(N) : 1;

  typedef struct packed {
    logic [7:0]  source;
    logic [7:0]  epoch;
    logic [31:0] sequence_number;
    logic [63:0] payload;
  } item_t;

  // CLOCK AND RESET
  logic        clk;
  logic        rst_n;
  bit          reset_seen;
  int unsigned cycle = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(negedge rst_n) reset_seen = 1'b1;

  // DUT
  logic  [        N-1:0] in_valid;
  logic  [        N-1:0] in_ready;
  item_t [        N-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  item_t                 out_data;
  logic  [IndexBits-1:0] out_index;

  flt_rx_merge #(
      .N(N),
      .T(item_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .out_index_o(out_index)
  );

  // MODEL
  function automatic logic [63:0] payload_of(int unsigned source, int unsigned epoch,
                                             int unsigned sequence_number);
    logic [63:0] x;
    x = {32'(sequence_number), 24'(epoch), 8'(source)} * 64'h9E3779B97F4A7C15;
    return x ^ (x >> 29);
  endfunction

  int unsigned errors = 0;
  int unsigned epoch = 0;
  int unsigned valid_pct;
  int unsigned ready_pct;
  bit sources_on;
  bit check_order;  // strict rotation and a beat every cycle
  int unsigned next_sequence[N];  // next item each source offers
  int unsigned expected_sequence[N];
  int unsigned taken_count[N];
  int unsigned out_count[N];
  int unsigned waited[N];  // transfers of other inputs while this one waited
  bit taken[N];
  int unsigned last_index;
  int unsigned total_out = 0;
  int unsigned idle_slots = 0;

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // SOURCES AND SINK
  // Inputs change at the falling edge. A taken item is replaced by the next one,
  // and an offered item stays until it is taken, as AXI4-Stream requires.
  always @(negedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (taken[i]) begin
        taken[i] = 1'b0;
        next_sequence[i]++;
        in_valid[i] = 1'b0;
      end
      if (!in_valid[i] && sources_on && ($urandom % 100) < valid_pct) begin
        in_valid[i] = 1'b1;
        in_data[i] = '{
            source: 8'(i),
            epoch: 8'(epoch),
            sequence_number: next_sequence[i],
            payload: payload_of(i, epoch, next_sequence[i])
        };
      end
    end
    out_ready = ($urandom % 100) < ready_pct;
  end

  // MONITOR
  // Sampled at the rising edge, before the DUT updates, so these are the values
  // of the handshake itself.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (N > 1 && reset_seen && in_ready != '0) fail("input ready during reset");
    end else if (reset_seen) begin
      int unsigned winners;
      winners = 0;
      for (int i = 0; i < N; i++) begin
        if (in_ready[i] && !in_valid[i] && N > 1) fail($sformatf("ready on idle input %0d", i));
        if (in_valid[i] && in_ready[i]) begin
          winners++;
          taken[i] = 1'b1;
          taken_count[i]++;
        end
      end
      if (winners > 1) fail("two inputs taken in one cycle");
      for (int i = 0; i < N; i++) begin
        if (taken[i]) begin
          if (waited[i] > N - 1) fail($sformatf("input %0d waited %0d turns", i, waited[i]));
          waited[i] = 0;
        end else if (in_valid[i] && winners != 0) begin
          waited[i]++;
        end
      end

      if (check_order && N > 1 && !out_valid) idle_slots++;
      if (out_valid && out_ready) begin
        int unsigned source;
        source = out_data.source;
        if (source >= N || out_index != IndexBits'(source)) begin
          fail($sformatf("index %0d for an item of input %0d", out_index, source));
        end else begin
          if (out_data.epoch != 8'(epoch))
            fail($sformatf("item from before the reset on input %0d", source));
          if (out_data.sequence_number != expected_sequence[source]) begin
            fail($sformatf(
                 "input %0d: item %0d, expected %0d",
                 source,
                 out_data.sequence_number,
                 expected_sequence[source]
                 ));
          end
          if (out_data.payload != payload_of(
                  source, out_data.epoch, out_data.sequence_number
              )) begin
            fail($sformatf("input %0d: item %0d corrupted", source, out_data.sequence_number));
          end
          if (check_order && N > 1 && source != (last_index + 1) % N) begin
            fail($sformatf("input %0d served after %0d", source, last_index));
          end
          expected_sequence[source] = out_data.sequence_number + 1;
          out_count[source]++;
          last_index = source;
          total_out++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cycle > 200_000) begin
      $display("[%0d] ERROR: watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // SEQUENCES
  task automatic clear_model();
    for (int i = 0; i < N; i++) begin
      next_sequence[i] = 0;
      expected_sequence[i] = 0;
      taken_count[i] = 0;
      out_count[i] = 0;
      waited[i] = 0;
      taken[i] = 1'b0;
    end
  endtask

  // Reset in mid-traffic. Sources keep offering through the reset, and each
  // offers a new item in the first cycle after it.
  task automatic reset_now(int unsigned cycles);
    @(negedge clk);
    #1;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #1;
    epoch++;
    clear_model();
    for (int i = 0; i < N; i++) begin
      in_valid[i] = 1'b1;
      in_data[i] = '{
          source: 8'(i),
          epoch: 8'(epoch),
          sequence_number: 0,
          payload: payload_of(i, epoch, 0)
      };
    end
    rst_n = 1'b1;
  endtask

  task automatic drain();
    sources_on = 1'b0;
    ready_pct  = 100;
    repeat (20) @(negedge clk);
    for (int i = 0; i < N; i++) begin
      if (in_valid[i]) fail($sformatf("input %0d still offered after drain", i));
      if (taken_count[i] != out_count[i]) begin
        fail($sformatf("input %0d: %0d taken, %0d delivered", i, taken_count[i], out_count[i]));
      end
    end
    sources_on = 1'b1;
  endtask

  task automatic phase(int unsigned cycles, int unsigned valid, int unsigned ready);
    valid_pct = valid;
    ready_pct = ready;
    repeat (cycles) @(negedge clk);
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    in_valid = '0;
    in_data = '0;
    out_ready = 1'b0;
    sources_on = 1'b1;
    check_order = 1'b0;
    valid_pct = 0;
    ready_pct = 0;
    last_index = N - 1;
    clear_model();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_now(2);

    phase(3000, 50, 70);
    phase(1000, 100, 20);
    phase(1000, 10, 100);

    // Saturated: every input always offers and the sink always takes.
    drain();
    ready_pct = 100;
    valid_pct = 100;
    repeat (8) @(negedge clk);
    check_order = 1'b1;
    repeat (500) @(negedge clk);
    check_order = 1'b0;
    if (idle_slots != 0) fail($sformatf("%0d idle output cycles at saturation", idle_slots));

    reset_now(1);
    phase(1500, 70, 60);
    reset_now(3);
    phase(1500, 100, 90);
    drain();

    $display("N %0d: %0d items delivered, %0d cycles", N, total_out, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
