module tb_common_ecc;

  timeunit 1ns / 1ps;

  localparam int unsigned EccDepth = 48;
  localparam int unsigned EccLanes = 2;
  localparam int unsigned TwoPortDepth = 32;
  localparam int unsigned TwoPortLanes = 3;
  localparam int unsigned PlainDepth = 16;
  localparam int unsigned PlainWidth = 40;
  localparam int unsigned Latency = 2;
  localparam longint WatchdogNs = 2_000_000;

  localparam int unsigned DataBits = 64;
  localparam int unsigned CodeBits = 72;
  localparam int unsigned MaxLanes = 3;

  typedef logic [MaxLanes*DataBits-1:0] word_t;
  typedef logic [MaxLanes*CodeBits-1:0] flips_t;

  typedef struct {
    longint              due;
    word_t               data;
    logic [MaxLanes-1:0] corrected;
    logic [MaxLanes-1:0] uncorrectable;
    logic [MaxLanes-1:0] check_data;
  } expect_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int checked;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // DEVICES UNDER TEST
  logic                         sp_en;
  logic                         sp_we;
  logic [ $clog2(EccDepth)-1:0] sp_addr;
  logic [EccLanes*DataBits-1:0] sp_wdata;
  logic [EccLanes*DataBits-1:0] sp_rdata;
  logic                         sp_valid;
  logic [         EccLanes-1:0] sp_corrected;
  logic [         EccLanes-1:0] sp_uncorrectable;

  flt_ram_ecc_sp #(
      .DEPTH(EccDepth),
      .LANES(EccLanes)
  ) u_ecc_sp (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .en_i           (sp_en),
      .we_i           (sp_we),
      .addr_i         (sp_addr),
      .wdata_i        (sp_wdata),
      .rdata_o        (sp_rdata),
      .rd_valid_o     (sp_valid),
      .corrected_o    (sp_corrected),
      .uncorrectable_o(sp_uncorrectable)
  );

  logic                             tp_rd_en;
  logic [ $clog2(TwoPortDepth)-1:0] tp_rd_addr;
  logic [TwoPortLanes*DataBits-1:0] tp_rd_data;
  logic                             tp_valid;
  logic [         TwoPortLanes-1:0] tp_corrected;
  logic [         TwoPortLanes-1:0] tp_uncorrectable;
  logic                             tp_wr_en;
  logic [ $clog2(TwoPortDepth)-1:0] tp_wr_addr;
  logic [TwoPortLanes*DataBits-1:0] tp_wr_data;

  flt_ram_ecc_1r1w #(
      .DEPTH(TwoPortDepth),
      .LANES(TwoPortLanes)
  ) u_ecc_tp (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_en_i        (tp_rd_en),
      .rd_addr_i      (tp_rd_addr),
      .rd_data_o      (tp_rd_data),
      .rd_valid_o     (tp_valid),
      .corrected_o    (tp_corrected),
      .uncorrectable_o(tp_uncorrectable),
      .wr_en_i        (tp_wr_en),
      .wr_addr_i      (tp_wr_addr),
      .wr_data_i      (tp_wr_data)
  );

  logic                          plain_sp_en;
  logic                          plain_sp_we;
  logic [$clog2(PlainDepth)-1:0] plain_sp_addr;
  logic [        PlainWidth-1:0] plain_sp_wdata;
  logic [        PlainWidth-1:0] plain_sp_rdata;

  flt_ram_sp #(
      .DEPTH(PlainDepth),
      .WIDTH(PlainWidth)
  ) u_plain_sp (
      .clk_i  (clk),
      .en_i   (plain_sp_en),
      .we_i   (plain_sp_we),
      .addr_i (plain_sp_addr),
      .wdata_i(plain_sp_wdata),
      .rdata_o(plain_sp_rdata)
  );

  logic                          plain_tp_rd_en;
  logic [$clog2(PlainDepth)-1:0] plain_tp_rd_addr;
  logic [        PlainWidth-1:0] plain_tp_rd_data;
  logic                          plain_tp_wr_en;
  logic [$clog2(PlainDepth)-1:0] plain_tp_wr_addr;
  logic [        PlainWidth-1:0] plain_tp_wr_data;

  flt_ram_1r1w #(
      .DEPTH(PlainDepth),
      .WIDTH(PlainWidth)
  ) u_plain_tp (
      .clk_i    (clk),
      .rd_en_i  (plain_tp_rd_en),
      .rd_addr_i(plain_tp_rd_addr),
      .rd_data_o(plain_tp_rd_data),
      .wr_en_i  (plain_tp_wr_en),
      .wr_addr_i(plain_tp_wr_addr),
      .wr_data_i(plain_tp_wr_data)
  );

  // REFERENCE CODE
  // Columns as the code defines them: the weight-three patterns in ascending order, then the first
  // eight weight-five patterns. Check bit r has the column with only bit r set.
  logic [7:0] columns[DataBits];

  function automatic void build_columns();
    int found;
    found = 0;
    for (int pattern = 0; pattern < 256; pattern++) begin
      if ($countones(pattern) == 3) columns[found++] = 8'(pattern);
    end
    for (int pattern = 0; pattern < 256 && found < DataBits; pattern++) begin
      if ($countones(pattern) == 5) columns[found++] = 8'(pattern);
    end
  endfunction

  function automatic logic [CodeBits-1:0] model_encode(logic [DataBits-1:0] data,
                                                       logic [7:0] reference[DataBits]);
    logic [7:0] check;
    check = '0;
    for (int i = 0; i < DataBits; i++) if (data[i]) check ^= reference[i];
    return {check, data};
  endfunction

  function automatic logic [DataBits-1:0] random_data();
    return {$urandom, $urandom};
  endfunction

  // PACKAGE FUNCTIONS
  // Every single flip is corrected, every double flip is flagged, clean words raise nothing.
  function automatic int check_functions(ref int checks, input logic [7:0] reference[DataBits]);
    /* verilator no_inline_task */
    int failures;
    failures = 0;
    for (int n = 0; n < 300; n++) begin
      logic [DataBits-1:0] data;
      logic [CodeBits-1:0] code;
      flt_pkg::ecc_result_t result;
      data = (n < DataBits) ? DataBits'(1) << n : random_data();
      code = flt_pkg::ecc_encode(data);
      if (code !== model_encode(data, reference)) begin
        $display("ERROR: encode of %h gave %h, expected %h", data, code, model_encode(data,
                                                                                      reference));
        failures++;
      end
      result = flt_pkg::ecc_decode(code);
      if (result.data !== data || result.corrected || result.uncorrectable) begin
        $display("ERROR: clean decode of %h", data);
        failures++;
      end
      for (int a = 0; a < CodeBits; a++) begin
        logic [CodeBits-1:0] single;
        single = code;
        single[a] = ~single[a];
        result = flt_pkg::ecc_decode(single);
        checks++;
        if (result.data !== data || !result.corrected || result.uncorrectable) begin
          $display("ERROR: single flip of bit %0d in %h not corrected", a, data);
          failures++;
        end
        if (n < 20) begin
          for (int b = a + 1; b < CodeBits; b++) begin
            logic [CodeBits-1:0] double;
            double = single;
            double[b] = ~double[b];
            result = flt_pkg::ecc_decode(double);
            checks++;
            if (result.corrected || !result.uncorrectable) begin
              $display("ERROR: double flip of bits %0d and %0d in %h not flagged", a, b, data);
              failures++;
            end
          end
        end
      end
    end
    return failures;
  endfunction

  // ECC SINGLE-PORT MODEL AND CHECKER
  word_t   sp_model   [EccDepth];
  flips_t  sp_flips   [EccDepth];
  expect_t sp_expected[$];

  function automatic expect_t predict(word_t data, flips_t flips, int lanes);
    expect_t entry;
    entry.data = data;
    entry.corrected = '0;
    entry.uncorrectable = '0;
    entry.check_data = '0;
    for (int lane = 0; lane < lanes; lane++) begin
      int count;
      count = $countones(flips[lane*CodeBits+:CodeBits]);
      entry.corrected[lane] = count == 1;
      entry.uncorrectable[lane] = count == 2;
      entry.check_data[lane] = count < 2;
    end
    return entry;
  endfunction

  function automatic void compare(string name, expect_t head, word_t data,
                                  logic [MaxLanes-1:0] corrected,
                                  logic [MaxLanes-1:0] uncorrectable, int lanes);
    checked++;
    if (cycle != head.due) begin
      $display("ERROR: %s read data at cycle %0d, expected at %0d", name, cycle, head.due);
      errors++;
    end
    for (int lane = 0; lane < lanes; lane++) begin
      if (corrected[lane] !== head.corrected[lane]
          || uncorrectable[lane] !== head.uncorrectable[lane]) begin
        $display("ERROR: %s lane %0d flags %b%b, expected %b%b", name, lane, corrected[lane],
                 uncorrectable[lane], head.corrected[lane], head.uncorrectable[lane]);
        errors++;
      end
      if (head.check_data[lane]
          && data[lane*DataBits+:DataBits] !== head.data[lane*DataBits+:DataBits]) begin
        $display("ERROR: %s lane %0d data %h, expected %h", name, lane,
                 data[lane*DataBits+:DataBits], head.data[lane*DataBits+:DataBits]);
        errors++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && sp_valid) begin
      if (sp_expected.size() == 0) begin
        $display("ERROR: unexpected single-port read data at cycle %0d", cycle);
        errors++;
      end else begin
        compare("single-port", sp_expected.pop_front(), word_t'(sp_rdata), MaxLanes'(sp_corrected),
                MaxLanes'(sp_uncorrectable), EccLanes);
      end
    end
    if (rst_n && !sp_valid && (sp_corrected != '0 || sp_uncorrectable != '0)) begin
      $display("ERROR: single-port flags without read data");
      errors++;
    end
  end

  // One cycle of the single-port RAM. Operation 0 idles, 1 writes, 2 reads.
  task automatic sp_cycle(int operation, int addr, word_t data);
    sp_en    <= operation != 0;
    sp_we    <= operation == 1;
    sp_addr  <= addr;
    sp_wdata <= data[EccLanes*DataBits-1:0];
    if (operation == 1) begin
      sp_model[addr] = data & word_t'({EccLanes * DataBits{1'b1}});
      sp_flips[addr] = '0;
    end else if (operation == 2) begin
      expect_t entry;
      entry = predict(sp_model[addr], sp_flips[addr], EccLanes);
      entry.due = cycle + Latency + 1;
      sp_expected.push_back(entry);
    end
    @(posedge clk);
  endtask

  task automatic sp_traffic(int cycles, int read_percent);
    repeat (cycles) begin
      int pick;
      pick = $urandom_range(99);
      sp_cycle(pick < read_percent ? 2 : (pick < 90 ? 1 : 0), $urandom_range(EccDepth - 1), {
               random_data(), random_data(), random_data()});
    end
    sp_cycle(0, 0, '0);
  endtask

  // Flips are injected only while the RAM is idle, so that no access races them.
  task automatic sp_inject(int count);
    repeat (Latency + 1) sp_cycle(0, 0, '0);
    #1;
    repeat (count) begin
      int addr;
      int lane;
      int bit_index;
      addr = $urandom_range(EccDepth - 1);
      lane = $urandom_range(EccLanes - 1);
      if ($countones(sp_flips[addr][lane*CodeBits+:CodeBits]) < 2) begin
        do
        bit_index = lane * CodeBits + $urandom_range(CodeBits - 1);
        while (sp_flips[addr][bit_index]);
        u_ecc_sp.flip_bit(addr, bit_index);
        sp_flips[addr][bit_index] = 1'b1;
      end
    end
    @(posedge clk);
  endtask

  task automatic sp_read_all();
    for (int addr = 0; addr < EccDepth; addr++) sp_cycle(2, addr, '0);
    repeat (Latency + 1) sp_cycle(0, 0, '0);
  endtask

  task automatic test_ecc_sp();
    for (int addr = 0; addr < EccDepth; addr++) begin
      sp_cycle(1, addr, {random_data(), random_data(), random_data()});
    end
    sp_read_all();
    sp_traffic(2000, 50);
    for (int round = 0; round < 6; round++) begin
      sp_inject(30);
      sp_read_all();
      sp_traffic(300, 60);
    end

    // One flip in each lane of one word, then both flips in one lane
    sp_cycle(1, 5, {random_data(), random_data(), random_data()});
    repeat (Latency + 1) sp_cycle(0, 0, '0);
    #1;
    u_ecc_sp.flip_bit(5, 3);
    u_ecc_sp.flip_bit(5, CodeBits + 70);
    sp_flips[5][3] = 1'b1;
    sp_flips[5][CodeBits+70] = 1'b1;
    @(posedge clk);
    sp_cycle(2, 5, '0);
    sp_cycle(0, 0, '0);
    #1;
    u_ecc_sp.flip_bit(5, 66);
    sp_flips[5][66] = 1'b1;
    @(posedge clk);
    repeat (Latency + 1) sp_cycle(0, 0, '0);
    sp_cycle(2, 5, '0);
    repeat (Latency + 1) sp_cycle(0, 0, '0);
  endtask

  // ECC TWO-PORT MODEL AND CHECKER
  word_t   tp_model   [TwoPortDepth];
  flips_t  tp_flips   [TwoPortDepth];
  expect_t tp_expected[$];

  always @(posedge clk) begin
    if (rst_n && tp_valid) begin
      if (tp_expected.size() == 0) begin
        $display("ERROR: unexpected two-port read data at cycle %0d", cycle);
        errors++;
      end else begin
        compare("two-port", tp_expected.pop_front(), word_t'(tp_rd_data), MaxLanes'(tp_corrected),
                MaxLanes'(tp_uncorrectable), TwoPortLanes);
      end
    end
    if (rst_n && !tp_valid && (tp_corrected != '0 || tp_uncorrectable != '0)) begin
      $display("ERROR: two-port flags without read data");
      errors++;
    end
  end

  // One cycle of the two-port RAM. A read of the address written in the same cycle sees the old
  // word.
  task automatic tp_cycle(bit read, int read_addr, bit write, int write_addr, word_t data);
    tp_rd_en   <= read;
    tp_rd_addr <= read_addr;
    tp_wr_en   <= write;
    tp_wr_addr <= write_addr;
    tp_wr_data <= data;
    if (read) begin
      expect_t entry;
      entry = predict(tp_model[read_addr], tp_flips[read_addr], TwoPortLanes);
      entry.due = cycle + Latency + 1;
      tp_expected.push_back(entry);
    end
    if (write) begin
      tp_model[write_addr] = data;
      tp_flips[write_addr] = '0;
    end
    @(posedge clk);
  endtask

  task automatic tp_traffic(int cycles, int collide_percent);
    repeat (cycles) begin
      int read_addr;
      int write_addr;
      read_addr = $urandom_range(TwoPortDepth - 1);
      write_addr = ($urandom_range(99) < collide_percent) ? read_addr :
          $urandom_range(TwoPortDepth - 1);
      tp_cycle($urandom_range(99) < 80, read_addr, $urandom_range(99) < 60, write_addr, {
               random_data(), random_data(), random_data()});
    end
    tp_cycle(0, 0, 0, 0, '0);
  endtask

  task automatic tp_inject(int count);
    repeat (Latency + 1) tp_cycle(0, 0, 0, 0, '0);
    #1;
    repeat (count) begin
      int addr;
      int lane;
      int bit_index;
      addr = $urandom_range(TwoPortDepth - 1);
      lane = $urandom_range(TwoPortLanes - 1);
      if ($countones(tp_flips[addr][lane*CodeBits+:CodeBits]) < 2) begin
        do
        bit_index = lane * CodeBits + $urandom_range(CodeBits - 1);
        while (tp_flips[addr][bit_index]);
        u_ecc_tp.flip_bit(addr, bit_index);
        tp_flips[addr][bit_index] = 1'b1;
      end
    end
    @(posedge clk);
  endtask

  task automatic test_ecc_tp();
    for (int addr = 0; addr < TwoPortDepth; addr++) begin
      tp_cycle(0, 0, 1, addr, {random_data(), random_data(), random_data()});
    end
    for (int addr = 0; addr < TwoPortDepth; addr++) tp_cycle(1, addr, 0, 0, '0);
    tp_traffic(2000, 30);
    for (int round = 0; round < 6; round++) begin
      tp_inject(30);
      for (int addr = 0; addr < TwoPortDepth; addr++) tp_cycle(1, addr, 0, 0, '0);
      tp_traffic(300, 30);
    end
  endtask

  // PLAIN RAMS
  logic [PlainWidth-1:0] plain_sp_model[PlainDepth];
  logic [PlainWidth-1:0] plain_tp_model[PlainDepth];

  task automatic test_plain();
    for (int addr = 0; addr < PlainDepth; addr++) begin
      plain_sp_model[addr] = PlainWidth'(random_data());
      plain_tp_model[addr] = PlainWidth'(random_data());
      plain_sp_en <= 1'b1;
      plain_sp_we <= 1'b1;
      plain_sp_addr <= addr;
      plain_sp_wdata <= plain_sp_model[addr];
      plain_tp_wr_en <= 1'b1;
      plain_tp_wr_addr <= addr;
      plain_tp_wr_data <= plain_tp_model[addr];
      @(posedge clk);
    end
    plain_sp_en <= 1'b0;
    plain_tp_wr_en <= 1'b0;
    @(posedge clk);
    u_plain_sp.flip_bit(7, PlainWidth - 1);
    plain_sp_model[7][PlainWidth-1] = ~plain_sp_model[7][PlainWidth-1];
    u_plain_tp.flip_bit(9, 0);
    plain_tp_model[9][0] = ~plain_tp_model[9][0];

    repeat (1000) begin
      int sp_addr;
      int sp_write;
      logic [PlainWidth-1:0] sp_expect;
      int rd_addr;
      int wr_addr;
      int wr_en;
      logic [PlainWidth-1:0] tp_expect;
      logic [PlainWidth-1:0] sp_data;
      logic [PlainWidth-1:0] tp_data;
      sp_addr  = $urandom_range(PlainDepth - 1);
      sp_write = $urandom_range(1);
      rd_addr  = $urandom_range(PlainDepth - 1);
      wr_addr  = $urandom_range(3) == 0 ? rd_addr : $urandom_range(PlainDepth - 1);
      wr_en    = $urandom_range(1);
      sp_data  = PlainWidth'(random_data());
      tp_data  = PlainWidth'(random_data());
      plain_sp_en <= 1'b1;
      plain_sp_we <= sp_write;
      plain_sp_addr <= sp_addr;
      plain_sp_wdata <= sp_data;
      plain_tp_rd_en <= 1'b1;
      plain_tp_rd_addr <= rd_addr;
      plain_tp_wr_en <= wr_en;
      plain_tp_wr_addr <= wr_addr;
      plain_tp_wr_data <= tp_data;
      sp_expect = plain_sp_model[sp_addr];
      tp_expect = plain_tp_model[rd_addr];
      if (sp_write) plain_sp_model[sp_addr] = sp_data;
      if (wr_en) plain_tp_model[wr_addr] = tp_data;
      @(posedge clk);
      #1;
      checked++;
      if (!sp_write && plain_sp_rdata !== sp_expect) begin
        $display("ERROR: plain single-port read %h, expected %h", plain_sp_rdata, sp_expect);
        errors++;
      end
      if (plain_tp_rd_data !== tp_expect) begin
        $display("ERROR: plain two-port read %h, expected %h", plain_tp_rd_data, tp_expect);
        errors++;
      end
    end
    plain_sp_en <= 1'b0;
    plain_tp_rd_en <= 1'b0;
    plain_tp_wr_en <= 1'b0;
    @(posedge clk);
  endtask

  // RESET
  // Reads in flight are dropped by a reset and contents survive it. A read in the first cycle
  // after reset returns data two cycles later.
  task automatic test_reset();
    fork
      sp_traffic(200, 70);
      tp_traffic(200, 20);
    join_none
    repeat (77) @(posedge clk);
    disable fork;
    #2 rst_n = 1'b0;
    sp_expected.delete();
    tp_expected.delete();
    sp_en    <= 1'b0;
    tp_rd_en <= 1'b0;
    tp_wr_en <= 1'b0;
    repeat (3) @(posedge clk);
    if (sp_valid || tp_valid) begin
      $display("ERROR: read valid during reset");
      errors++;
    end
    #1;
    sp_en    <= 1'b1;
    sp_we    <= 1'b0;
    sp_addr  <= 3;
    tp_rd_en <= 1'b1;
    tp_rd_addr <= 4;
    #1 rst_n = 1'b1;
    // The cycle count has already advanced at this point in the cycle.
    begin
      expect_t entry;
      entry = predict(sp_model[3], sp_flips[3], EccLanes);
      entry.due = cycle + Latency;
      sp_expected.push_back(entry);
      entry = predict(tp_model[4], tp_flips[4], TwoPortLanes);
      entry.due = cycle + Latency;
      tp_expected.push_back(entry);
    end
    @(posedge clk);
    sp_en    <= 1'b0;
    tp_rd_en <= 1'b0;
    @(posedge clk);
    sp_read_all();
    repeat (Latency + 2) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors  = 0;
    checked = 0;
    cycle   = 0;
    // Start high so that the falling edge reaches the asynchronous resets.
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    sp_en = 1'b0;
    tp_rd_en = 1'b0;
    tp_wr_en = 1'b0;
    plain_sp_en = 1'b0;
    plain_tp_rd_en = 1'b0;
    plain_tp_wr_en = 1'b0;
    build_columns();
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    @(posedge clk);

    errors += check_functions(checked, columns);
    fork
      test_ecc_sp();
      test_ecc_tp();
      test_plain();
    join
    test_reset();

    if (sp_expected.size() != 0 || tp_expected.size() != 0) begin
      $display("ERROR: %0d and %0d reads missing", sp_expected.size(), tp_expected.size());
      errors++;
    end
    if (errors == 0 && checked > 10000) $display("TEST PASSED: %0d checks", checked);
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checked);
    $finish;
  end

  initial begin
    #(WatchdogNs * 1ns);
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

endmodule
