module csum_bench #(
    parameter int unsigned DATA_BYTES = 32
) (
    output bit done_o,
    output int errors_o,
    output int checked_o
);

  timeunit 1ns / 1ps;

  localparam int unsigned DataBits = DATA_BYTES * 8;
  localparam int unsigned Latency = 3;

  typedef byte unsigned message_t[$];
  typedef bit mask_t[$];

  typedef struct {
    logic [15:0] sum;
    longint      due;
  } expect_t;

  logic                     clk;
  logic                     rst_n;
  logic                     in_valid;
  logic                     in_first;
  logic                     in_last;
  logic    [  DataBits-1:0] in_data;
  logic    [DATA_BYTES-1:0] in_mask;
  logic                     out_valid;
  logic    [          15:0] out_sum;

  longint                   cycle;
  int                       errors;
  int                       checked;
  expect_t                  expected  [$];

  flt_csum_acc #(
      .DATA_BYTES(DATA_BYTES)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .in_data_i  (in_data),
      .in_mask_i  (in_mask),
      .out_valid_o(out_valid),
      .out_sum_o  (out_sum)
  );

  // REFERENCE MODEL
  // RFC 1071 on the message bytes, a masked byte counting as zero. Even offsets are high bytes.
  function automatic logic [15:0] model_sum(message_t message, mask_t mask);
    /* verilator no_inline_task */
    longint unsigned sum;
    sum = 0;
    foreach (message[i]) begin
      if (mask[i]) sum += (i % 2 == 0) ? longint'(message[i]) << 8 : longint'(message[i]);
    end
    while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // CHECKER
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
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
        if (out_sum !== head.sum) begin
          $display("ERROR: sum %h, expected %h (%0d bytes wide)", out_sum, head.sum, DATA_BYTES);
          errors++;
        end
      end
    end
  end

  // DRIVER
  // Tests queue messages of whole beats, and one driver process sends them.
  message_t jobs     [$];
  mask_t    job_masks[$];
  int       job_gaps [$];
  bit       flush;
  bit       busy;

  // A message is sent with an idle cycle before a beat at gap percent.
  function automatic void send(message_t message, mask_t mask, int gap = 0);
    jobs.push_back(message);
    job_masks.push_back(mask);
    job_gaps.push_back(gap);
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
        job_masks.delete();
        job_gaps.delete();
        flush = 1'b0;
        in_valid <= 1'b0;
        @(posedge clk);
      end else begin
        message_t message;
        mask_t    mask;
        int       gap;
        int       beats;
        busy = 1'b1;
        message = jobs.pop_front();
        mask = job_masks.pop_front();
        gap = job_gaps.pop_front();
        beats = message.size() / DATA_BYTES;
        for (int beat = 0; beat < beats && !flush; beat++) begin
          for (bit idle = chance(gap); idle; idle = chance(gap)) begin
            in_valid <= 1'b0;
            @(posedge clk);
          end
          in_valid <= 1'b1;
          in_first <= beat == 0;
          in_last  <= beat == beats - 1;
          for (int i = 0; i < DATA_BYTES; i++) begin
            in_data[8*i+:8] <= message[beat*DATA_BYTES+i];
            in_mask[i]      <= mask[beat*DATA_BYTES+i];
          end
          // A beat presented during reset is held until an edge with the reset released takes it.
          do @(posedge clk); while (!rst_n && !flush);
          if (beat == beats - 1 && !flush) begin
            expect_t entry;
            entry.sum = model_sum(message, mask);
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

  // STIMULUS
  function automatic message_t random_bytes(int beats, int low = 0);
    /* verilator no_inline_task */
    message_t message;
    repeat (beats * DATA_BYTES) message.push_back(8'($urandom_range(low, 255)));
    return message;
  endfunction

  function automatic message_t fill_bytes(int beats, byte unsigned value);
    /* verilator no_inline_task */
    message_t message;
    repeat (beats * DATA_BYTES) message.push_back(value);
    return message;
  endfunction

  // Mask styles: 0 all bytes, 1 random bytes, 2 a random prefix of the last beat.
  function automatic mask_t make_mask(int beats, int style);
    /* verilator no_inline_task */
    mask_t mask;
    int    tail;
    tail = $urandom_range(1, DATA_BYTES);
    for (int i = 0; i < beats * DATA_BYTES; i++) begin
      case (style)
        1: mask.push_back(1'($urandom));
        2: mask.push_back(i < (beats - 1) * DATA_BYTES + tail);
        default: mask.push_back(1'b1);
      endcase
    end
    return mask;
  endfunction

  // Known answers: the numerical example of RFC 1071 section 3 (00 01 f2 03 f4 f5 f6 f7 sums to
  // ddf2), all zeros, and sums that are nonzero multiples of 0xFFFF.
  task automatic known_answers();
    message_t message;
    mask_t    mask;
    logic [15:0] answer;

    message = fill_bytes(1, 8'h00);
    mask = make_mask(1, 2);
    foreach (mask[i]) mask[i] = i < 8;
    message[0] = 8'h00;
    message[1] = 8'h01;
    message[2] = 8'hF2;
    message[3] = 8'h03;
    message[4] = 8'hF4;
    message[5] = 8'hF5;
    message[6] = 8'hF6;
    message[7] = 8'hF7;
    answer = model_sum(message, mask);
    if (answer !== 16'hDDF2) begin
      $display("ERROR: model gave %h for the RFC 1071 example", answer);
      errors++;
    end
    send(message, mask);

    message = fill_bytes(3, 8'h00);
    mask = make_mask(3, 0);
    if (model_sum(message, mask) !== 16'h0000) begin
      $display("ERROR: model sum of zeros is not zero");
      errors++;
    end
    send(message, mask);

    message = fill_bytes(2, 8'hFF);
    mask = make_mask(2, 0);
    if (model_sum(message, mask) !== 16'hFFFF) begin
      $display("ERROR: model sum of ones is not 0xFFFF");
      errors++;
    end
    send(message, mask);

    message = fill_bytes(1, 8'h00);
    mask = make_mask(1, 0);
    message[0] = 8'h80;
    message[3] = 8'hFF;
    message[2] = 8'h7F;
    if (model_sum(message, mask) !== 16'hFFFF) begin
      $display("ERROR: model sum of 0x8000 and 0x7FFF is not 0xFFFF");
      errors++;
    end
    send(message, mask);
    drain();
  endtask

  task automatic random_messages(int count, int max_beats, int style, int gap);
    for (int n = 0; n < count; n++) begin
      int beats;
      beats = $urandom_range(1, max_beats);
      send(random_bytes(beats), make_mask(beats, style), gap);
    end
    drain();
  endtask

  // Messages long enough to carry out of the 32-bit accumulator several times.
  task automatic long_messages();
    int beats;
    beats = (DATA_BYTES == 32) ? 4500 : 17000;
    send(fill_bytes(beats, 8'hFF), make_mask(beats, 0));
    send(random_bytes(beats, 240), make_mask(beats, 0));
    send(random_bytes(beats, 200), make_mask(beats, 1), 5);
    drain();
  endtask

  // Reset in the middle of traffic, then a message starting in the first cycle after reset.
  task automatic reset_in_traffic();
    for (int n = 0; n < 30; n++) send(random_bytes(4), make_mask(4, 1));
    repeat (41) @(posedge clk);
    #2 rst_n = 1'b0;
    flush = 1'b1;
    expected.delete();
    @(posedge clk);
    #1;
    send(random_bytes(3), make_mask(3, 2));
    send(random_bytes(1), make_mask(1, 1));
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
    random_messages(300, 1, 1, 0);
    random_messages(300, 6, 0, 0);
    random_messages(300, 10, 1, 0);
    random_messages(200, 10, 2, 20);
    long_messages();
    reset_in_traffic();
    random_messages(100, 4, 1, 10);

    if (expected.size() != 0) begin
      $display("ERROR: %0d results missing", expected.size());
      errors++;
    end
    errors_o  = errors;
    checked_o = checked;
    done_o    = 1'b1;
  end

endmodule
