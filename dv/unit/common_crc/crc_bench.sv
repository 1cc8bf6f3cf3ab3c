module crc_bench #(
    parameter int unsigned DATA_BYTES = 32
) (
    output bit done_o,
    output int errors_o,
    output int checked_o
);

  timeunit 1ns / 1ps;

  localparam int unsigned DataBits = DATA_BYTES * 8;
  localparam int unsigned CountBits = $clog2(DATA_BYTES + 1);
  localparam int unsigned Latency = 3;

  localparam logic [31:0] PolyCrc32 = 32'h04C11DB7;
  localparam logic [31:0] PolyCrc32c = 32'h1EDC6F41;
  localparam logic [31:0] Residue = 32'hDEBB20E3;

  typedef byte unsigned message_t[$];

  typedef struct {
    logic [31:0] crc32;
    logic [31:0] crc32c;
    logic [31:0] mpeg2;
    longint      due;
  } expect_t;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_first;
  logic                    in_last;
  logic    [ DataBits-1:0] in_data;
  logic    [CountBits-1:0] in_bytes;
  logic                    crc32_valid;
  logic                    crc32c_valid;
  logic                    mpeg2_valid;
  logic    [         31:0] crc32_out;
  logic    [         31:0] crc32c_out;
  logic    [         31:0] mpeg2_out;

  longint                  cycle;
  int                      errors;
  int                      checked;
  expect_t                 expected     [$];

  // DEVICES UNDER TEST
  flt_crc #(
      .POLY      (PolyCrc32),
      .DATA_BYTES(DATA_BYTES)
  ) u_crc32 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_data_i  (in_data),
      .in_bytes_i (in_bytes),
      .out_valid_o(crc32_valid),
      .out_crc_o  (crc32_out)
  );

  flt_crc #(
      .POLY      (PolyCrc32c),
      .DATA_BYTES(DATA_BYTES)
  ) u_crc32c (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_data_i  (in_data),
      .in_bytes_i (in_bytes),
      .out_valid_o(crc32c_valid),
      .out_crc_o  (crc32c_out)
  );

  flt_crc #(
      .POLY      (PolyCrc32),
      .DATA_BYTES(DATA_BYTES),
      .REFLECT   (1'b0)
  ) u_mpeg2 (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_data_i  (in_data),
      .in_bytes_i (in_bytes),
      .out_valid_o(mpeg2_valid),
      .out_crc_o  (mpeg2_out)
  );

  // REFERENCE MODEL
  // Plain bit-serial CRC register, before any final XOR, initial value all ones.
  function automatic logic [31:0] model_crc(logic [31:0] poly, bit reflect, message_t message);
    /* verilator no_inline_task */
    logic [31:0] crc;
    logic [31:0] poly_reflected;
    crc = '1;
    for (int i = 0; i < 32; i++) poly_reflected[i] = poly[31-i];
    foreach (message[i]) begin
      if (reflect) begin
        crc ^= 32'(message[i]);
        repeat (8) crc = crc[0] ? (crc >> 1) ^ poly_reflected : crc >> 1;
      end else begin
        crc ^= {message[i], 24'h0};
        repeat (8) crc = crc[31] ? (crc << 1) ^ poly : crc << 1;
      end
    end
    return crc;
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CHECKER
  always @(posedge clk) begin
    if (rst_n) begin
      if (crc32_valid != crc32c_valid || crc32_valid != mpeg2_valid) begin
        $display("ERROR: output valids disagree at cycle %0d", cycle);
        errors++;
      end
      if (crc32_valid) begin
        if (expected.size() == 0) begin
          $display("ERROR: unexpected result at cycle %0d", cycle);
          errors++;
        end else begin
          expect_t head;
          head = expected.pop_front();
          checked++;
          if (cycle != head.due) begin
            $display("ERROR: result at cycle %0d, expected at %0d", cycle, head.due);
            errors++;
          end
          if (crc32_out !== head.crc32 || crc32c_out !== head.crc32c
              || mpeg2_out !== head.mpeg2) begin
            $display("ERROR: crc32 %h/%h crc32c %h/%h mpeg2 %h/%h (got/expected)", crc32_out,
                     head.crc32, crc32c_out, head.crc32c, mpeg2_out, head.mpeg2);
            errors++;
          end
        end
      end
    end
  end

  // DRIVER
  // Tests queue messages, and one driver process sends them.
  message_t jobs        [$];
  int       job_gaps    [$];
  bit       job_finishes[$];
  bit       flush;
  bit       busy;

  function automatic expect_t model_all(message_t message);
    /* verilator no_inline_task */
    expect_t entry;
    entry.crc32  = model_crc(PolyCrc32, 1'b1, message);
    entry.crc32c = model_crc(PolyCrc32c, 1'b1, message);
    entry.mpeg2  = model_crc(PolyCrc32, 1'b0, message);
    entry.due    = 0;
    return entry;
  endfunction

  // Each beat follows an idle cycle with a chance of gap percent. Without finish there is no last
  // beat.
  function automatic void send(message_t message, int gap = 0, bit finish = 1'b1);
    jobs.push_back(message);
    job_gaps.push_back(gap);
    job_finishes.push_back(finish);
  endfunction

  function automatic bit chance(int percent);
    return percent > 0 && $urandom_range(99) < percent;
  endfunction

  initial begin
    flush    = 1'b0;
    busy     = 1'b0;
    in_valid = 1'b0;
    forever begin
      if (jobs.size() == 0 || flush) begin
        jobs.delete();
        job_gaps.delete();
        job_finishes.delete();
        flush = 1'b0;
        in_valid <= 1'b0;
        @(posedge clk);
      end else begin
        message_t message;
        int       gap;
        bit       finish;
        int       beats;
        busy = 1'b1;
        message = jobs.pop_front();
        gap = job_gaps.pop_front();
        finish = job_finishes.pop_front();
        beats = (message.size() + DATA_BYTES - 1) / DATA_BYTES;
        for (int beat = 0; beat < beats && !flush; beat++) begin
          int count;
          for (bit idle = chance(gap); idle; idle = chance(gap)) begin
            in_valid <= 1'b0;
            @(posedge clk);
          end
          count = (beat == beats - 1) ? message.size() - beat * DATA_BYTES : DATA_BYTES;
          in_valid <= 1'b1;
          in_first <= beat == 0;
          in_last  <= finish && beat == beats - 1;
          in_bytes <= (beat == beats - 1) ? CountBits'(count) : CountBits'($urandom);
          for (int i = 0; i < DATA_BYTES; i++) begin
            in_data[8*i+:8] <= (i < count) ? message[beat*DATA_BYTES+i] : 8'($urandom);
          end
          // A beat presented during reset is held until an edge with the reset released takes it.
          do @(posedge clk); while (!rst_n && !flush);
          if (finish && beat == beats - 1 && !flush) begin
            expect_t entry;
            entry = model_all(message);
            entry.due = cycle + Latency;
            expected.push_back(entry);
          end
        end
        busy = 1'b0;
      end
    end
  end

  task automatic drain();
    wait (jobs.size() == 0 && !busy);
    repeat (Latency + 2) @(posedge clk);
  endtask

  function automatic message_t random_message(int length);
    /* verilator no_inline_task */
    message_t message;
    repeat (length) message.push_back(8'($urandom));
    return message;
  endfunction

  function automatic message_t pattern_message(int length, int start, int step);
    /* verilator no_inline_task */
    message_t message;
    for (int i = 0; i < length; i++) message.push_back(8'(start + i * step));
    return message;
  endfunction

  // Known answers. The CRC-32 values were generated with Python zlib (crc32 XOR 0xFFFFFFFF gives
  // the raw register). The CRC-32C values are the 32-byte examples of RFC 3720 appendix B.4, and
  // the check values of "123456789" are those of the usual CRC catalogue (CRC-32, CRC-32C and
  // CRC-32/MPEG-2).
  // Bits of known select which of the three answers are given.
  task automatic known_answer(message_t message, bit [2:0] known, logic [31:0] crc32,
                              logic [31:0] crc32c, logic [31:0] mpeg2);
    expect_t model;
    model = model_all(message);
    if ((known[0] && model.crc32 !== crc32) || (known[1] && model.crc32c !== crc32c)
        || (known[2] && model.mpeg2 !== mpeg2)) begin
      $display("ERROR: model gave %h %h %h against known answers %h %h %h", model.crc32,
               model.crc32c, model.mpeg2, crc32, crc32c, mpeg2);
      errors++;
    end
    send(message);
  endtask

  task automatic known_answers();
    message_t message;
    known_answer(pattern_message(9, 8'h31, 1), 3'b111, 32'h340BC6D9, 32'h1CF96D7C, 32'h0376E6E7);
    known_answer(pattern_message(64, 0, 1), 3'b001, 32'hEFF13173, '0, '0);
    known_answer(pattern_message(32, 0, 0), 3'b010, '0, 32'h756EC955, '0);
    known_answer(pattern_message(32, 8'hFF, 0), 3'b010, '0, 32'h9D5754BC, '0);
    known_answer(pattern_message(32, 0, 1), 3'b010, '0, 32'hB92286B1, '0);
    known_answer(pattern_message(32, 31, -1), 3'b010, '0, 32'hEEC024A3, '0);

    // A 60-byte frame followed by its FCS (0x7FB0BEE4 from zlib, low byte first) leaves the
    // residue.
    message = pattern_message(60, 3, 7);
    for (int i = 0; i < 4; i++) message.push_back(8'(32'h7FB0BEE4 >> (8 * i)));
    known_answer(message, 3'b001, Residue, '0, '0);
    drain();
  endtask

  // Every last-beat length, for messages of one to three beats, back to back.
  task automatic last_beat_sweep();
    for (int beats = 1; beats <= 3; beats++) begin
      for (int count = 1; count <= DATA_BYTES; count++) begin
        send(random_message((beats - 1) * DATA_BYTES + count));
      end
    end
    drain();
  endtask

  // Random frames followed by their own FCS must leave the residue in the CRC-32 register.
  task automatic residue_frames(int count);
    for (int n = 0; n < count; n++) begin
      message_t    message;
      logic [31:0] fcs;
      message = random_message($urandom_range(60, 1514));
      fcs = ~model_all(message).crc32;
      for (int i = 0; i < 4; i++) message.push_back(fcs[8*i+:8]);
      known_answer(message, 3'b001, Residue, '0, '0);
    end
    drain();
  endtask

  task automatic random_messages(int count, int max_length, int gap);
    for (int n = 0; n < count; n++) begin
      send(random_message($urandom_range(1, max_length)), gap);
    end
    drain();
  endtask

  // A message cut off without a last beat gives no result, and the next first beat restarts.
  task automatic abandoned_message();
    send(random_message(3 * DATA_BYTES), 0, 1'b0);
    send(random_message(DATA_BYTES + 5));
    send(random_message(2 * DATA_BYTES - 1), 0, 1'b0);
    send(random_message(1));
    drain();
  endtask

  // Reset in the middle of traffic, then a message starting in the first cycle after reset.
  task automatic reset_in_traffic();
    for (int n = 0; n < 40; n++) send(random_message($urandom_range(1, 6 * DATA_BYTES)));
    repeat (37) @(posedge clk);
    #2 rst_n = 1'b0;
    flush = 1'b1;
    expected.delete();
    @(posedge clk);
    #1;
    send(random_message(2 * DATA_BYTES + 3));
    send(random_message(DATA_BYTES));
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    drain();
  endtask

  initial begin
    done_o  = 1'b0;
    errors  = 0;
    checked = 0;
    cycle   = 0;
    // Start high so that the falling edge reaches the asynchronous resets.
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    known_answers();
    last_beat_sweep();
    residue_frames(40);
    random_messages(300, 20 * DATA_BYTES, 0);
    random_messages(300, DATA_BYTES, 0);
    random_messages(200, 8 * DATA_BYTES, 25);
    abandoned_message();
    reset_in_traffic();
    random_messages(100, 4 * DATA_BYTES, 10);

    if (expected.size() != 0) begin
      $display("ERROR: %0d results missing", expected.size());
      errors++;
    end
    errors_o  = errors;
    checked_o = checked;
    done_o    = 1'b1;
  end

endmodule
