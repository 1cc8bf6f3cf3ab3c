module tb_ref_rfc1624;
  import flt_ref_pkg::*;

  // Example of RFC 1624 section 4 (also Network Algorithmics, chapter 9, section 9.6, exercise 2)
  localparam logic [15:0] FieldOld = 16'h5555;
  localparam logic [15:0] FieldNew = 16'h3285;
  localparam logic [15:0] RestSum = 16'hCD7A;
  localparam logic [15:0] ChecksumOld = 16'hDD2F;
  localparam logic [15:0] ChecksumNew = 16'h0000;
  localparam logic [15:0] Rfc1141Result = 16'hFFFF;

  int errors = 0;
  int checks = 0;

  task automatic expect_equal(string what, logic [15:0] expected, logic [15:0] seen);
    checks++;
    if (expected !== seen) begin
      $display("%%Error: %s expected %h seen %h", what, expected, seen);
      errors++;
    end
  endtask

  function automatic logic [15:0] random_rest(int unsigned words);
    logic [15:0] sum;
    sum = '0;
    repeat (words) sum = csum_add(sum, 16'($urandom()));
    return sum;
  endfunction

  initial begin
    logic        [15:0] rest;
    logic        [15:0] old_field;
    logic        [15:0] new_field;
    logic        [15:0] checksum;
    logic        [15:0] full;
    logic        [15:0] incremental;
    byte_q_t            data;
    int unsigned        seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // SECTION 4 EXAMPLE
    expect_equal("old checksum", ChecksumOld, csum_recompute(RestSum, FieldOld));
    expect_equal("recomputed new checksum", ChecksumNew, csum_recompute(RestSum, FieldNew));
    expect_equal("eqn. 3 new checksum", ChecksumNew, csum_incremental(
                 ChecksumOld, FieldOld, FieldNew));
    expect_equal("eqn. 3 against recomputation", csum_recompute(RestSum, FieldNew),
                 csum_incremental(csum_recompute(RestSum, FieldOld), FieldOld, FieldNew));
    expect_equal("RFC 1141 form gives negative zero", Rfc1141Result, csum_incremental_rfc1141(
                 ChecksumOld, FieldOld, FieldNew));

    // RANDOM FIELDS
    // Eqn. 3 must match a full recomputation in every case, including fields that sum to zero.
    for (int trial = 0; trial < 20000; trial++) begin
      rest = (trial % 5 == 0) ? 16'hFFFF - FieldOld : random_rest(1 + $urandom_range(30));
      old_field = (trial % 7 == 0) ? 16'h0000 : 16'($urandom());
      new_field = (trial % 3 == 0) ? ~rest : 16'($urandom());
      if (trial % 11 == 0) new_field = 16'hFFFF;
      checksum = csum_recompute(rest, old_field);
      full = csum_recompute(rest, new_field);
      incremental = csum_incremental(checksum, old_field, new_field);
      if (incremental !== full) begin
        $display("%%Error: trial %0d rest %h m %h m' %h: eqn. 3 %h, recomputed %h", trial, rest,
                 old_field, new_field, incremental, full);
        errors++;
      end
      checks++;
    end

    // RFC 1071 AND CRC CHECK VALUES
    data = {8'h00, 8'h01, 8'hF2, 8'h03, 8'hF4, 8'hF5, 8'hF6, 8'hF7};
    expect_equal("RFC 1071 section 3 example sum", 16'hDDF2, csum_bytes(data, 0, data.size()));
    data = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
    checks++;
    if (crc32(
            data, 0, data.size()
        ) !== 32'hCBF43926 || crc32c(
            data, 0, data.size()
        ) !== 32'hE3069283) begin
      $display("%%Error: CRC check values %h %h", crc32(data, 0, data.size()), crc32c(
               data, 0, data.size()));
      errors++;
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #1ms;
    $display("%%Error: watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
