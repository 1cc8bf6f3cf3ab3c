// Realigns segment buffer rows to the host address, two beats at a time.
module flt_place_move_pack
  import flt_pkg::*;
  import flt_place_move_pkg::*;
#(
    parameter int unsigned BLOCK_DEPTH = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // burst parameters, in issue order
    input  logic        burst_valid_i,
    output logic        burst_ready_o,
    input  move_pack_t  burst_i,
    // rows of those bursts, in the same order
    input  logic        row_valid_i,
    output logic        row_ready_o,
    input  move_row_t   row_i,
    // realigned blocks
    output logic        block_valid_o,
    input  logic        block_ready_i,
    output move_block_t block_o
);

  // Row r of a burst is rotated so that each lane holds the byte of the host
  // block with the same lane. Lanes at and above 64 - rotate belong to the
  // block before the one the lower lanes start, so a block is the upper lanes
  // of one rotated row over the lower lanes of the row before it.
  logic        [CountBits-1:0] row_count_q;
  logic        [CountBits-1:0] block_count_q;
  logic                        flush_q;  // rows done, last block in the accumulator
  logic        [  RowBits-1:0] accumulator_q;
  logic                        accumulator_error_q;

  logic                        priming;
  logic                        push_ready;
  logic                        row_step;
  logic                        flush_step;
  logic                        push;
  logic                        last_row;
  logic                        last_block;
  logic                        done;
  logic        [  RowBits-1:0] rotated;
  logic        [ RowBytes-1:0] upper;
  logic        [ RowBytes-1:0] in_burst;
  logic        [ RowBytes-1:0] lane_error;
  move_block_t                 block;

  // STEP CONTROL
  assign priming       = burst_i.prime && row_count_q == '0 && !flush_q;
  assign last_row      = row_count_q == burst_i.rows;
  assign last_block    = block_count_q == burst_i.blocks;

  assign row_ready_o   = burst_valid_i && !flush_q && (priming || push_ready);
  assign row_step      = row_ready_o && row_valid_i;
  assign flush_step    = burst_valid_i && flush_q && push_ready;
  assign push          = (row_step && !priming) || flush_step;
  assign done          = push && last_block;
  assign burst_ready_o = done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_count_q   <= '0;
      block_count_q <= '0;
      flush_q       <= 1'b0;
    end else if (done) begin
      row_count_q   <= '0;
      block_count_q <= '0;
      flush_q       <= 1'b0;
    end else begin
      if (row_step) begin
        row_count_q <= row_count_q + 1'b1;
        if (last_row) flush_q <= 1'b1;
      end
      if (push) block_count_q <= block_count_q + 1'b1;
    end
  end

  // ROTATION
  always_comb begin
    logic [2*RowBits-1:0] doubled;
    doubled = {row_i.data, row_i.data};
    rotated = doubled[10'({burst_i.rotate, 3'b000})+:RowBits];
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      upper[lane] = 7'(lane) + 7'(burst_i.rotate) >= 7'(RowBytes);
      in_burst[lane] = (block_count_q != '0 || 6'(lane) >= 6'(burst_i.lead))
                    && (!last_block || 6'(lane) <= burst_i.tail);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_step) begin
      accumulator_q       <= rotated;
      accumulator_error_q <= row_i.error;
    end
  end

  // BLOCK
  always_comb begin
    block = '0;
    for (int unsigned lane = 0; lane < RowBytes; lane++) begin
      logic from_row;
      from_row = upper[lane] && !flush_q;
      lane_error[lane] = from_row ? row_i.error : accumulator_error_q;
      block.data[lane*8+:8] = in_burst[lane] ? (from_row ? rotated[lane*8+:8]
                                                         : accumulator_q[lane*8+:8]) : 8'h00;
      block.strb[lane] = in_burst[lane] && !lane_error[lane];
    end
    block.error      = |(in_burst & lane_error);
    block.pair       = !last_block || burst_i.tail[5];
    block.first      = block_count_q == '0;
    block.last       = last_block;
    block.digest     = burst_i.digest;
    block.last_bytes = 6'(burst_i.tail[4:0]) + 6'd1;
  end

  flt_fifo #(
      .T    (move_block_t),
      .DEPTH(BLOCK_DEPTH)
  ) u_blocks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (push_ready),
      .in_data_i  (block),
      .out_valid_o(block_valid_o),
      .out_ready_i(block_ready_i),
      .out_data_o (block_o),
      .count_o    ()
  );

  // ASSERTIONS
  a_flush_ends_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_step |-> last_block)
  else $error("flt_place_move_pack: rows ran out before the last block");

  a_rows_cover_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    push && !flush_step && last_block |-> last_row)
  else $error("flt_place_move_pack: last block before the last row");

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready)
  else $error("flt_place_move_pack: block pushed into a full queue");

endmodule
