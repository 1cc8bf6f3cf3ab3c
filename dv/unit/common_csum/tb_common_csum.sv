module tb_common_csum;

  timeunit 1ns / 1ps;

  localparam longint WatchdogNs = 5_000_000;

  bit done_wide;
  bit done_narrow;
  int errors_wide;
  int errors_narrow;
  int checked_wide;
  int checked_narrow;

  // The 100G beat and the 4 x 25G beat run side by side, each with its own clock and reset.
  csum_bench #(
      .DATA_BYTES(32)
  ) u_wide (
      .done_o   (done_wide),
      .errors_o (errors_wide),
      .checked_o(checked_wide)
  );

  csum_bench #(
      .DATA_BYTES(8)
  ) u_narrow (
      .done_o   (done_narrow),
      .errors_o (errors_narrow),
      .checked_o(checked_narrow)
  );

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fork
      wait (done_wide && done_narrow);
      #(WatchdogNs * 1ns);
    join_any
    if (!(done_wide && done_narrow)) begin
      $display("TEST FAILED: watchdog expired");
    end else if (errors_wide + errors_narrow == 0 && checked_wide > 500
                 && checked_narrow > 500) begin
      $display("TEST PASSED: %0d and %0d messages checked", checked_wide, checked_narrow);
    end else begin
      $display("TEST FAILED: %0d and %0d errors, %0d and %0d messages checked", errors_wide,
               errors_narrow, checked_wide, checked_narrow);
    end
    $finish;
  end

endmodule
