// CRC-32C of each digest burst, with its start state folded in afterwards.
module flt_place_move_digest
  import flt_pkg::*;
  import flt_place_move_pkg::*;
#(
    parameter int unsigned DEPTH = 32
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // jobs in burst order
    input  logic                               job_valid_i,
    output logic                               job_ready_o,
    input  move_digest_job_t                   job_i,
    // beats of digest bursts as W takes them
    input  logic                               beat_valid_i,
    input  logic                               beat_first_i,
    input  logic                               beat_last_i,
    input  logic             [AxiDataBits-1:0] beat_data_i,
    input  logic             [            5:0] beat_bytes_i,
    // state after each burst, in burst order
    output logic                               result_valid_o,
    input  logic                               result_ready_i,
    output logic             [           31:0] result_o
);

  // The CRC of a burst runs from a zero register, so that bursts never wait
  // for each other. The start state s is added afterwards, since for n bytes
  // the register ends at crc0(bytes) XOR s shifted through n zero bytes.
  localparam beat_matrices_t BeatShift = crc_beat_shifts();
  localparam byte_matrices_t ByteShift = crc_byte_shifts();

  logic                    job_valid;
  logic                    job_pop;
  move_digest_job_t        job;
  logic                    partial_valid;
  logic                    partial_push;
  logic                    partial_ready;
  logic             [31:0] partial_crc;
  logic             [31:0] partial;
  logic                    result_ready;
  logic                    second_q;  // combine in its second cycle
  logic             [31:0] shifted_q;  // start state after the whole beats
  logic             [31:0] chain_q;  // end state of the last digest burst
  logic             [31:0] start;
  logic             [31:0] combined;

  // QUEUES
  flt_fifo #(
      .T    (move_digest_job_t),
      .DEPTH(DEPTH)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      .count_o    ()
  );

  // CRC OF THE BYTES
  // Bytes outside the burst arrive as zeros, and leading zeros leave a zero
  // register unchanged, so the first beat needs no byte enables.
  flt_crc #(
      .POLY      (32'h1EDC6F41),
      .DATA_BYTES(BeatBytes),
      .REFLECT   (1'b1),
      .INIT      ('0)
  ) u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid_i),
      .in_first_i (beat_first_i),
      .in_last_i  (beat_last_i),
      .in_data_i  (beat_data_i),
      .in_bytes_i (beat_bytes_i),
      .out_valid_o(partial_push),
      .out_crc_o  (partial_crc)
  );

  flt_fifo #(
      .T    (logic [31:0]),
      .DEPTH(DEPTH)
  ) u_partials (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (partial_push),
      .in_ready_o (partial_ready),
      .in_data_i  (partial_crc),
      .out_valid_o(partial_valid),
      .out_ready_i(job_pop),
      .out_data_o (partial),
      .count_o    ()
  );

  // START STATE
  // Two cycles per burst: whole beats, then the remaining bytes. A chained
  // burst takes the end state the previous burst left in its second cycle.
  assign start    = job.chain ? chain_q : job.state;
  assign combined = crc_multiply(ByteShift[job.bytes[4:0]], shifted_q) ^ partial;
  assign job_pop  = second_q && result_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
      chain_q  <= '0;
    end else if (job_pop) begin
      second_q <= 1'b0;
      chain_q  <= combined;
    end else if (job_valid && partial_valid) begin
      second_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!second_q) shifted_q <= crc_multiply(BeatShift[job.bytes[9:5]], start);
  end

  flt_fifo #(
      .T    (logic [31:0]),
      .DEPTH(DEPTH)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_pop),
      .in_ready_o (result_ready),
      .in_data_i  (combined),
      .out_valid_o(result_valid_o),
      .out_ready_i(result_ready_i),
      .out_data_o (result_o),
      .count_o    ()
  );

  // ASSERTIONS
  a_partial_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) partial_push |-> partial_ready)
  else $error("flt_place_move_digest: more CRC results than digest jobs");

  a_job_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) second_q |-> job_valid && partial_valid)
  else $error("flt_place_move_digest: combine lost its inputs");

  a_bytes_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid_i && job_ready_o |-> job_i.bytes != '0 && 32'(job_i.bytes) <= PlaceBurstBytes)
  else $error("flt_place_move_digest: burst of %0d bytes", job_i.bytes);

endmodule
