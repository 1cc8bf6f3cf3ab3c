module tb_common_fifo;

  timeunit 1ns / 1ps;

  localparam int Benches = 5;
  localparam longint WatchdogNs = 2_000_000;

  bit done[Benches];
  int errors[Benches];
  int checked[Benches];

  // FIFOS AND SKID BUFFER
  fifo_bench #(
      .DEPTH  (2),
      .LATENCY(1)
  ) u_fifo_2 (
      .done_o   (done[0]),
      .errors_o (errors[0]),
      .checked_o(checked[0])
  );

  fifo_bench #(
      .DEPTH  (16),
      .LATENCY(1)
  ) u_fifo_16 (
      .done_o   (done[1]),
      .errors_o (errors[1]),
      .checked_o(checked[1])
  );

  fifo_bench #(
      .DEPTH  (64),
      .LATENCY(1)
  ) u_fifo_64 (
      .done_o   (done[2]),
      .errors_o (errors[2]),
      .checked_o(checked[2])
  );

  fifo_bench #(
      .DEPTH  (128),
      .LATENCY(3)
  ) u_fifo_128 (
      .done_o   (done[3]),
      .errors_o (errors[3]),
      .checked_o(checked[3])
  );

  fifo_bench #(
      .DEPTH  (2),
      .SKID   (1'b1),
      .LATENCY(1)
  ) u_skid (
      .done_o   (done[4]),
      .errors_o (errors[4]),
      .checked_o(checked[4])
  );

  // RESET SYNCHRONIZER
  // The output falls with the input at once and rises on the second clock edge after release.
  logic clk;
  logic rst_async_n;
  logic rst_sync_n;
  int   sync_errors;
  bit   sync_done;

  flt_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_async_n),
      .rst_no(rst_sync_n)
  );

  initial begin
    clk = 1'b0;
    forever #4 clk = ~clk;
  end

  initial begin
    sync_errors = 0;
    sync_done   = 1'b0;
    rst_async_n = 1'b1;
    #0.5 rst_async_n = 1'b0;
    #0.5;
    if (rst_sync_n !== 1'b0) sync_errors++;
    repeat (20) begin
      int edges;
      #($urandom_range(1, 7) * 1ns) rst_async_n = 1'b1;
      edges = 0;
      while (rst_sync_n !== 1'b1 && edges < 5) begin
        @(posedge clk);
        edges++;
        #0.1;
      end
      if (edges != 2) begin
        $display("ERROR: reset released after %0d edges", edges);
        sync_errors++;
      end
      repeat ($urandom_range(0, 4)) @(posedge clk);
      #($urandom_range(1, 7) * 1ns) rst_async_n = 1'b0;
      #0.1;
      if (rst_sync_n !== 1'b0) begin
        $display("ERROR: reset output did not fall with its input");
        sync_errors++;
      end
      #($urandom_range(0, 20) * 1ns);
    end
    sync_done = 1'b1;
  end

  initial begin
    int seed;
    int total_errors;
    int total_checked;
    bit all_done;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      begin
        do begin
          #100ns;
          all_done = sync_done;
          foreach (done[i]) all_done &= done[i];
        end while (!all_done);
      end
      #(WatchdogNs * 1ns);
    join_any
    total_errors  = sync_errors;
    total_checked = 0;
    foreach (done[i]) begin
      total_errors += errors[i];
      total_checked += checked[i];
    end
    if (!all_done) $display("TEST FAILED: watchdog expired");
    else if (total_errors == 0 && total_checked > 10000) begin
      $display("TEST PASSED: %0d checks", total_checked);
    end else begin
      $display("TEST FAILED: %0d errors, %0d checks", total_errors, total_checked);
    end
    $finish;
  end

endmodule
