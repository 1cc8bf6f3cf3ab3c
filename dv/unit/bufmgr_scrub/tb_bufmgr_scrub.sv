// Unit testbench of the segment buffer scrubber.
module tb_bufmgr_scrub;

  import flt_pkg::*;

  parameter int BUILD = 0;

  localparam cfg_t CFG = BUILD == 1 ? CFG_100G : CFG_100G_SMALL;
  localparam int BankRows = CFG.seg_rows / Banks;
  localparam int BankRowBits = $clog2(BankRows);
  localparam int Lanes = RowBits / EccDataBits;

  typedef logic [RowBits-1:0] row_data_t;
  typedef logic [BankRowBits-1:0] bank_row_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                  start;
  logic                  clear_done;
  logic      [Banks-1:0] scrub_valid;
  logic                  scrub_write;
  bank_row_t             scrub_row;
  row_data_t             scrub_data;
  logic      [Banks-1:0] scrub_grant;
  logic      [Banks-1:0] write_valid;
  bank_row_t [Banks-1:0] write_row;
  row_data_t [Banks-1:0] write_data;
  logic      [Banks-1:0] read_valid;
  bank_row_t [Banks-1:0] read_row;
  row_data_t [Banks-1:0] rdata;
  logic      [Banks-1:0] corrected;
  logic      [Banks-1:0] uncorrectable;
  logic                  ev_corrected;
  logic                  ev_uncorrectable;
  logic                  ev_cancelled;
  logic                  sweep_done;

  flt_bufmgr_scrub #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .start_i        (start),
      .clear_done_o   (clear_done),
      .valid_o        (scrub_valid),
      .write_o        (scrub_write),
      .row_o          (scrub_row),
      .data_o         (scrub_data),
      .grant_i        (scrub_grant),
      .written_valid_i(write_valid),
      .written_row_i  (write_row),
      .rdata_i        (rdata),
      .corrected_i    (corrected),
      .uncorrectable_i(uncorrectable),
      .corrected_o    (ev_corrected),
      .uncorrectable_o(ev_uncorrectable),
      .cancelled_o    (ev_cancelled),
      .sweep_done_o   (sweep_done)
  );

  // BANKS
  // Each bank serves the writer first, then the reader, and gives the
  // scrubber only the slots both leave idle.
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [Lanes-1:0] lane_corrected;
    logic [Lanes-1:0] lane_uncorrectable;
    logic             unused_valid;

    assign scrub_grant[bank] = scrub_valid[bank] && !write_valid[bank] && !read_valid[bank];

    flt_ram_ecc_sp #(
        .DEPTH(BankRows),
        .LANES(Lanes)
    ) u_ram (
        .clk_i(clk),
        .rst_ni(rst_n),
        .en_i(write_valid[bank] || read_valid[bank] || scrub_grant[bank]),
        .we_i(write_valid[bank] || (scrub_grant[bank] && scrub_write)),
        .addr_i         (write_valid[bank] ? write_row[bank] : (read_valid[bank] ? read_row[bank] : scrub_row)),
        .wdata_i(write_valid[bank] ? write_data[bank] : scrub_data),
        .rdata_o(rdata[bank]),
        .rd_valid_o(unused_valid),
        .corrected_o(lane_corrected),
        .uncorrectable_o(lane_uncorrectable)
    );

    assign corrected[bank]     = |lane_corrected;
    assign uncorrectable[bank] = |lane_uncorrectable;
  end

  // MODEL
  // Row contents and their error state: 0 clean, 1 one flipped bit, 2 two
  // flipped bits in one lane.
  typedef struct {
    bit        valid;
    int        row;
    row_data_t data;
    int        state;
  } read_t;

  row_data_t memory                                                       [Banks][BankRows];
  int        state                                                        [Banks][BankRows];
  read_t     reads                                                        [Banks][       $];
  int        errors = 0;
  longint    cycle = 0;
  bit        in_reset = 1'b1;
  bit        traffic_on = 1'b0;
  int        write_pct = 20;
  int        read_pct = 30;
  int        hog_bank = -1;  // reader requests this bank every cycle
  int        scrub_bank;  // scrubber's read in flight
  int        scrub_state = -1;
  longint    scrub_event_cycle = -1;
  bit        writeback_open = 0;  // a corrected row awaits its write-back
  int        open_bank;
  int        open_row;
  int        expect_cancel = 0;
  int        seen_corrected = 0;
  int        seen_uncorrectable = 0;
  int        seen_cancelled = 0;
  int        seen_sweeps = 0;
  int        writebacks = 0;
  int        reads_checked = 0;
  int        race_writes = 0;
  int        race_bank = -1;
  longint    last_sweep_cycle = 0;
  longint    sweep_cycles = 0;  // length of the last whole sweep
  int        race_row = -1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic row_data_t random_row();
    row_data_t value;
    for (int i = 0; i < RowBits / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic void model_zero();
    foreach (memory[b, r]) begin
      memory[b][r] = '0;
      state[b][r]  = 0;
    end
  endfunction

  // DRIVER AND CHECKS
  int seed;

  always @(negedge clk) begin
    cycle++;
    if (cycle == 1) process::self().srandom(seed + 1);
    #1;
    for (int b = 0; b < Banks; b++) begin
      automatic int pick = $urandom_range(99);
      write_valid[b] = 0;
      read_valid[b]  = 0;
      write_row[b]   = bank_row_t'($urandom_range(BankRows - 1));
      read_row[b]    = bank_row_t'($urandom_range(BankRows - 1));
      write_data[b]  = random_row();
      if (!in_reset && traffic_on) begin
        if (b == race_bank) begin
          write_valid[b] = 1;
          write_row[b]   = bank_row_t'(race_row);
          race_bank      = -1;
        end else if (b == hog_bank) begin
          read_valid[b] = 1;
        end else if (pick < write_pct) begin
          // Some writes aim at the scrubber's row, to meet its write-back
          write_valid[b] = 1;
          if ($urandom_range(9) == 0) write_row[b] = scrub_row;
        end else if (pick < write_pct + read_pct) begin
          read_valid[b] = 1;
        end
      end
    end
    #3;
    if (rst_n && !in_reset) sample ();
  end

  task automatic sample ();
    // reads returning now
    for (int b = 0; b < Banks; b++) begin
      if (reads[b].size() == 2) begin
        read_t r = reads[b].pop_front();
        if (r.valid) check_read(b, r);
      end
    end

    // scrubber results, one cycle after its data
    if (scrub_event_cycle == cycle) begin
      if (ev_corrected != (scrub_state == 1) || ev_uncorrectable != (scrub_state == 2))
        fail($sformatf(
             "scrub of a row in state %0d reported corrected %0d uncorrectable %0d",
             scrub_state,
             ev_corrected,
             ev_uncorrectable
             ));
      scrub_event_cycle = -1;
    end else if (ev_corrected || ev_uncorrectable) begin
      fail("scrub event without a read");
    end
    seen_corrected += ev_corrected;
    seen_uncorrectable += ev_uncorrectable;
    seen_cancelled += ev_cancelled;
    seen_sweeps += sweep_done;
    if (sweep_done) begin
      if (last_sweep_cycle > 0) sweep_cycles = cycle - last_sweep_cycle;
      last_sweep_cycle = cycle;
    end

    for (int b = 0; b < Banks; b++) begin
      read_t r;
      r.valid = 0;
      // the scrubber's own accesses
      if (!clear_done) begin
        if (scrub_grant[b] && !scrub_write) fail("scrub read before the clear finished");
      end else if (scrub_grant[b] && scrub_write) begin
        writebacks++;
        if (!writeback_open || open_bank != b || open_row != int'(scrub_row))
          fail($sformatf("write-back of bank %0d row %0d that has no corrected read", b, scrub_row
               ));
        if (state[b][scrub_row] != 1)
          fail($sformatf("write-back of a row in state %0d", state[b][scrub_row]));
        if (scrub_data != memory[b][scrub_row])
          fail($sformatf("stale write-back of bank %0d row %0d", b, scrub_row));
        state[b][scrub_row] = 0;
        writeback_open = 0;
      end else if (scrub_grant[b]) begin
        scrub_state = state[b][scrub_row];
        scrub_event_cycle = cycle + 3;
        if (scrub_state == 1) begin
          writeback_open = 1;
          open_bank = b;
          open_row = int'(scrub_row);
        end
      end

      // the testbench's accesses
      if (write_valid[b]) begin
        if (writeback_open && open_bank == b && open_row == int'(write_row[b])) begin
          writeback_open = 0;
          expect_cancel++;
        end
        memory[b][write_row[b]] = write_data[b];
        state[b][write_row[b]]  = 0;
      end else if (read_valid[b]) begin
        r.valid = 1;
        r.row   = int'(read_row[b]);
        r.data  = memory[b][read_row[b]];
        r.state = state[b][read_row[b]];
      end
      reads[b].push_back(r);
    end
  endtask

  function automatic void check_read(int bank, read_t r);
    reads_checked++;
    if (r.state == 2) begin
      if (!uncorrectable[bank])
        fail($sformatf("bank %0d row %0d with two flipped bits read clean", bank, r.row));
    end else begin
      if (uncorrectable[bank]) fail($sformatf("bank %0d row %0d read uncorrectable", bank, r.row));
      if (corrected[bank] != (r.state == 1))
        fail($sformatf(
             "bank %0d row %0d state %0d read with corrected %0d",
             bank,
             r.row,
             r.state,
             corrected[bank]
             ));
      if (rdata[bank] != r.data) fail($sformatf("bank %0d row %0d read wrong data", bank, r.row));
    end
  endfunction

  // WATCHDOG
  initial begin
    longint limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 3_000_000;
    wait (cycle > limit);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $finish;
  end

  // STEPS
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Reset, start in the first cycle after it, and wait for the clear
  task automatic bring_up();
    int waited = 0;
    in_reset = 1;
    traffic_on = 0;
    hog_bank = -1;
    race_bank = -1;
    rst_n = 0;
    cycles(3);
    for (int b = 0; b < Banks; b++) reads[b].delete();
    writeback_open = 0;
    scrub_event_cycle = -1;
    rst_n = 1;
    start = 1;
    in_reset = 0;
    cycles(1);
    start = 0;
    while (!clear_done) begin
      cycles(1);
      if (++waited > BankRows + 10) begin
        fail("clear did not finish");
        break;
      end
    end
    model_zero();
    if (waited < BankRows - 1) fail($sformatf("clear finished after %0d cycles", waited));
  endtask

  task automatic wait_sweeps(int count);
    int target = seen_sweeps + count;
    int waited = 0;
    while (seen_sweeps < target) begin
      cycles(1);
      if (++waited > 20 * CFG.seg_rows * count) begin
        fail("sweep did not finish");
        return;
      end
    end
  endtask

  task automatic inject(int bank, int row, bit double_error);
    int lane = $urandom_range(Lanes - 1);
    int first = $urandom_range(EccCodeBits - 1);
    int second = (first + 1 + $urandom_range(EccCodeBits - 2)) % EccCodeBits;
    case (bank)
      0: g_bank[0].u_ram.flip_bit(row, lane * EccCodeBits + first);
      1: g_bank[1].u_ram.flip_bit(row, lane * EccCodeBits + first);
      2: g_bank[2].u_ram.flip_bit(row, lane * EccCodeBits + first);
      default: g_bank[3].u_ram.flip_bit(row, lane * EccCodeBits + first);
    endcase
    if (double_error) begin
      case (bank)
        0: g_bank[0].u_ram.flip_bit(row, lane * EccCodeBits + second);
        1: g_bank[1].u_ram.flip_bit(row, lane * EccCodeBits + second);
        2: g_bank[2].u_ram.flip_bit(row, lane * EccCodeBits + second);
        default: g_bank[3].u_ram.flip_bit(row, lane * EccCodeBits + second);
      endcase
    end
    state[bank][row] = double_error ? 2 : 1;
  endtask

  // Fill every row with data through the writer
  task automatic fill();
    traffic_on = 1;
    write_pct  = 100;
    read_pct   = 0;
    cycles(BankRows * 6);
    write_pct = 0;
    cycles(4);
  endtask

  // SWEEP
  // Errors injected at a sweep boundary are all found in the next sweep.
  task automatic test_sweep();
    int singles = 0;
    int doubles = 0;
    int corrected_before;
    int uncorrectable_before;
    bring_up();
    fill();
    traffic_on = 0;
    wait_sweeps(1);
    for (int i = 0; i < 40; i++) begin
      int bank = $urandom_range(Banks - 1);
      int row = $urandom_range(BankRows - 1);
      if (state[bank][row] != 0) continue;
      inject(bank, row, i % 4 == 3);
      if (i % 4 == 3) doubles++;
      else singles++;
    end
    corrected_before = seen_corrected;
    uncorrectable_before = seen_uncorrectable;
    wait_sweeps(1);
    $display(
        "sweep: %0d single and %0d double errors injected, %0d corrected and %0d uncorrectable seen",
        singles, doubles, seen_corrected - corrected_before,
        seen_uncorrectable - uncorrectable_before);
    if (seen_corrected - corrected_before != singles)
      fail("corrected count differs from the single errors");
    if (seen_uncorrectable - uncorrectable_before != doubles)
      fail("uncorrectable count differs from the double errors");
    corrected_before = seen_corrected;
    uncorrectable_before = seen_uncorrectable;
    wait_sweeps(1);
    if (seen_corrected != corrected_before) fail("corrected rows found again in the next sweep");
    if (seen_uncorrectable - uncorrectable_before != doubles)
      fail("double errors not seen again in the next sweep");
    // every row read back through the reader
    traffic_on = 1;
    read_pct   = 100;
    cycles(BankRows * 3);
    traffic_on = 0;
    cycles(4);
  endtask

  // WRITE AFTER READ
  // A row with one flipped bit is written by the writer after the scrubber
  // read it, either at once or while the reader holds the bank. The
  // write-back must be dropped, and the writer's data must survive.
  task automatic race_once(bit hold);
    int bank = $urandom_range(Banks - 1);
    int row = $urandom_range(BankRows - 1);
    int waited = 0;
    if (state[bank][row] != 0) return;
    inject(bank, row, 1'b0);
    while (!(scrub_grant[bank] && !scrub_write && int'(scrub_row) == row)) begin
      @(negedge clk);
      #2;
      if (++waited > 40 * CFG.seg_rows) begin
        fail("scrubber never read the row");
        return;
      end
    end
    @(negedge clk);
    if (hold) begin
      hog_bank = bank;
      cycles(2 + $urandom_range(3));
    end
    race_bank = bank;
    race_row  = row;
    race_writes++;
    cycles(1);
    hog_bank = -1;
    cycles(6);
  endtask

  task automatic test_race();
    bring_up();
    fill();
    write_pct = 0;
    read_pct  = 0;
    for (int i = 0; i < 24; i++) race_once(i % 2 == 1);
    traffic_on = 1;
    read_pct   = 100;
    cycles(BankRows * 3);
    traffic_on = 0;
    cycles(4);
    $display("race: %0d writes after a scrub read, %0d write-backs cancelled", race_writes,
             seen_cancelled);
    if (expect_cancel != race_writes) fail("a race did not meet a pending write-back");
  endtask

  // TRAFFIC
  task automatic traffic_phase(int length);
    traffic_on = 1;
    write_pct  = 25;
    read_pct   = 35;
    for (int i = 0; i < length; i++) begin
      @(negedge clk);
      if ($urandom_range(99) < 3) begin
        int bank = $urandom_range(Banks - 1);
        int row = $urandom_range(BankRows - 1);
        if (state[bank][row] == 0) inject(bank, row, $urandom_range(9) == 0);
      end
    end
  endtask

  task automatic test_traffic();
    bring_up();
    fill();
    traffic_phase(6 * CFG.seg_rows);
    // reset in the middle of traffic, then again from the start
    bring_up();
    fill();
    traffic_phase(4 * CFG.seg_rows);
    traffic_on = 0;
    cycles(4);
  endtask

  // MAIN
  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("test=%s", test)) test = "sweep";
    rst_n = 0;
    start = 0;
    write_valid = '0;
    read_valid = '0;
    write_row = '0;
    read_row = '0;
    write_data = '0;
    $display("tb_bufmgr_scrub: build %0d, test %s, seed %0d", BUILD, test, seed);
    case (test)
      "sweep":   test_sweep();
      "race":    test_race();
      "traffic": test_traffic();
      default:   fail($sformatf("unknown test %s", test));
    endcase
    cycles(10);
    if (seen_cancelled != expect_cancel)
      fail($sformatf("%0d write-backs cancelled, expected %0d", seen_cancelled, expect_cancel));
    $display(
        "checked %0d reads, %0d write-backs, %0d cancelled, %0d corrected, %0d uncorrectable, %0d sweeps",
        reads_checked, writebacks, seen_cancelled, seen_corrected, seen_uncorrectable, seen_sweeps);
    $display("last whole sweep took %0d cycles for %0d rows", sweep_cycles, CFG.seg_rows);
    if (reads_checked == 0) fail("nothing was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
