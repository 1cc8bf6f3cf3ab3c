module fifo_bench #(
    parameter int unsigned DEPTH   = 16,
    parameter bit          SKID    = 1'b0,
    parameter int unsigned LATENCY = 1
) (
    output bit done_o,
    output int errors_o,
    output int checked_o
);

  timeunit 1ns / 1ps;

  localparam int unsigned CountBits = $clog2(DEPTH + 1);
  localparam int unsigned Capacity = SKID ? 2 : DEPTH;

  typedef struct packed {
    logic [15:0] sequence_number;
    logic [20:0] payload;
  } item_t;

  logic                   clk;
  logic                   rst_n;
  logic                   in_valid;
  logic                   in_ready;
  item_t                  in_data;
  logic                   out_valid;
  logic                   out_ready;
  item_t                  out_data;
  logic   [CountBits-1:0] count;

  longint                 cycle;
  int                     errors;
  int                     checked;
  item_t                  model     [$];

  if (SKID) begin : g_skid
    flt_skid #(
        .T(item_t)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );
    assign count = CountBits'(model.size());
  end else begin : g_fifo
    flt_fifo #(
        .T    (item_t),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );
  end

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // SOURCE AND SINK
  // The source holds valid and data until they are taken, also across a reset.
  int          in_percent;
  int          out_percent;
  int          single_items;
  logic [15:0] next_sequence;

  always @(posedge clk) begin
    if (!in_valid || (rst_n && in_ready)) begin
      if (single_items > 0 || (in_percent > 0 && $urandom_range(99) < in_percent)) begin
        if (single_items > 0) single_items--;
        in_valid <= 1'b1;
        in_data <= {next_sequence, 21'($urandom)};
        next_sequence <= next_sequence + 1;
      end else begin
        in_valid <= 1'b0;
        in_data  <= 'x;
      end
    end
    out_ready <= out_percent > 0 && $urandom_range(99) < out_percent;
  end

  // CHECKER
  longint pushed_at;
  longint first_seen;
  int     transfers;

  bit     first_cycle;

  always @(posedge clk) first_cycle <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      if (in_ready || out_valid) begin
        $display("ERROR: ready or valid during reset (depth %0d skid %0d)", DEPTH, SKID);
        errors++;
      end
    end else begin
      if (count != CountBits'(model.size())) begin
        $display("ERROR: count %0d, model holds %0d (depth %0d)", count, model.size(), DEPTH);
        errors++;
      end
      // Ready is low in the first cycle after reset and otherwise follows the occupancy exactly.
      if (in_ready != (model.size() < Capacity) && !(first_cycle && !in_ready)) begin
        $display("ERROR: ready %0d with %0d entries (depth %0d skid %0d)", in_ready, model.size(),
                 DEPTH, SKID);
        errors++;
      end
      if (out_valid != (model.size() > 0) && out_valid) begin
        $display("ERROR: valid while empty (depth %0d skid %0d)", DEPTH, SKID);
        errors++;
      end
      if (out_valid && first_seen < 0) first_seen = cycle;
      if (out_valid && out_ready) begin
        item_t head;
        head = model.pop_front();
        checked++;
        transfers++;
        if (out_data !== head) begin
          $display("ERROR: out %h, expected %h (depth %0d skid %0d)", out_data, head, DEPTH, SKID);
          errors++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushed_at = cycle;
      end
    end
  end

  // PHASES
  task automatic run(int cycles, int in_chance, int out_chance);
    in_percent  = in_chance;
    out_percent = out_chance;
    repeat (cycles) @(posedge clk);
  endtask

  task automatic empty_out();
    in_percent  = 0;
    out_percent = 100;
    while (in_valid || model.size() != 0) @(posedge clk);
    repeat (LATENCY + 2) @(posedge clk);
  endtask

  // One item into an empty buffer shows at the output exactly LATENCY cycles after its push.
  task automatic check_latency();
    empty_out();
    first_seen   = -1;
    out_percent  = 0;
    single_items = 1;
    repeat (LATENCY + 4) @(posedge clk);
    checked++;
    if (first_seen - pushed_at != LATENCY) begin
      $display("ERROR: latency %0d, expected %0d (depth %0d skid %0d)", first_seen - pushed_at,
               LATENCY, DEPTH, SKID);
      errors++;
    end
    empty_out();
  endtask

  // With the output stalled the buffer takes exactly its capacity.
  task automatic check_capacity();
    empty_out();
    run(Capacity + LATENCY + 20, 100, 0);
    checked++;
    if (model.size() != Capacity || in_ready) begin
      $display("ERROR: holds %0d with ready %0d, capacity %0d (skid %0d)", model.size(), in_ready,
               Capacity, SKID);
      errors++;
    end
    empty_out();
  endtask

  // With both sides always willing, one item moves every cycle once the pipe is full.
  task automatic check_throughput();
    empty_out();
    run(LATENCY + Capacity + 10, 100, 100);
    transfers = 0;
    run(200, 100, 100);
    checked++;
    if (transfers != 200) begin
      $display("ERROR: %0d transfers in 200 cycles (depth %0d skid %0d)", transfers, DEPTH, SKID);
      errors++;
    end
  endtask

  // Reset while the buffer holds data, with an item held at the input across it.
  task automatic reset_in_traffic();
    run(DEPTH + 30, 90, 30);
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    run(400, 70, 60);
  endtask

  initial begin
    done_o = 1'b0;
    errors = 0;
    checked = 0;
    cycle = 0;
    transfers = 0;
    first_seen = -1;
    pushed_at = 0;
    next_sequence = '0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_percent = 0;
    out_percent = 0;
    single_items = 0;

    // Reset starts high so that its falling edge reaches the flops. An item waits from the
    // start, so it is offered in the first cycle after reset.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_percent = 100;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    run(500, 100, 100);
    run(1000, 50, 50);
    run(1000, 90, 20);
    run(1000, 20, 90);
    run(3 * DEPTH, 100, 0);
    run(3 * DEPTH, 0, 100);
    check_latency();
    check_capacity();
    check_throughput();
    reset_in_traffic();
    run(1000, 60, 60);
    empty_out();

    errors_o  = errors;
    checked_o = checked;
    done_o    = 1'b1;
  end

endmodule
