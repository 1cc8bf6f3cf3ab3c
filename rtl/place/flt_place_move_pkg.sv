// Types and CRC-32C shift matrices of the ring-data mover.
package flt_place_move_pkg;

  import flt_pkg::*;

  localparam int unsigned DataEndBits = FrameLenBits + 1;
  localparam int unsigned BurstBytesBits = 10;
  localparam int unsigned CountBits = 4;  // rows, blocks and beats of one burst, minus one

  // BURST AFTER INTAKE
  // Each stage keeps its own queue with the fields it needs.
  typedef struct packed {
    logic [PlaceEntryBits-1:0] entry;
    port_t                     port;
    buf_num_t                  buffer;
    logic                      wait_data;
    logic [DataEndBits-1:0]    data_end;      // one past the last byte in the buffer
    logic [AxiAddrBits-1:0]    addr;
    logic [CountBits-1:0]      len;           // beats minus one
    logic                      digest;
    logic                      digest_chain;
    logic [31:0]               digest_state;
    logic [BurstBytesBits-1:0] bytes;
  } move_issue_t;

  typedef struct packed {
    port_t                  port;
    buf_num_t               buffer;
    logic                   wait_data;
    logic [DataEndBits-1:0] data_end;
    logic [BufRowBits-1:0]  first_row;
    logic [CountBits-1:0]   rows;       // rows read, minus one
  } move_read_t;

  typedef struct packed {
    logic [CountBits-1:0] rows;
    logic [5:0]           rotate;  // source offset minus host offset, modulo a row
    logic                 prime;   // first row only fills the accumulator
    logic [CountBits-1:0] blocks;  // two-beat blocks, minus one
    logic [4:0]           lead;    // first strobed lane of block 0
    logic [5:0]           tail;    // last strobed lane of the last block
    logic                 digest;
  } move_pack_t;

  // Row from the segment buffer
  typedef struct packed {
    logic [RowBits-1:0] data;
    logic               error;
  } move_row_t;

  // Two host beats, realigned
  typedef struct packed {
    logic [RowBits-1:0]  data;
    logic [RowBytes-1:0] strb;
    logic                error;       // a lane of the burst came from an uncorrectable row
    logic                pair;        // upper beat belongs to the burst
    logic                first;       // block 0 of its burst
    logic                last;        // last block of its burst
    logic                digest;
    logic [5:0]          last_bytes;  // lanes of the burst's last beat, 1 to 32
  } move_block_t;

  // Digest job, in burst order
  typedef struct packed {
    logic                      chain;
    logic [31:0]               state;
    logic [BurstBytesBits-1:0] bytes;
  } move_digest_job_t;

  // CRC-32C ZERO SHIFTS
  // Column j of a matrix is the register that bit j alone becomes after the
  // given number of zero bytes. Bytes enter least significant bit first.
  localparam logic [31:0] Crc32cReflected = 32'h82F63B78;
  localparam int unsigned ShiftSteps = PlaceBurstBytes / BeatBytes + 1;

  typedef logic [31:0][31:0] crc_matrix_t;
  typedef crc_matrix_t [BeatBytes-1:0] byte_matrices_t;
  typedef crc_matrix_t [ShiftSteps-1:0] beat_matrices_t;

  function automatic logic [31:0] crc_multiply(crc_matrix_t matrix, logic [31:0] state);
    logic [31:0] result = '0;
    for (int unsigned j = 0; j < 32; j++) begin
      if (state[j]) result ^= matrix[j];
    end
    return result;
  endfunction

  function automatic crc_matrix_t crc_one_byte();
    crc_matrix_t matrix;
    for (int unsigned j = 0; j < 32; j++) begin
      logic [31:0] state = 32'b1 << j;
      for (int unsigned i = 0; i < 8; i++) begin
        state = state[0] ? (state >> 1) ^ Crc32cReflected : state >> 1;
      end
      matrix[j] = state;
    end
    return matrix;
  endfunction

  function automatic byte_matrices_t crc_byte_shifts();
    byte_matrices_t shifts;
    crc_matrix_t one = crc_one_byte();
    for (int unsigned j = 0; j < 32; j++) shifts[0][j] = 32'b1 << j;
    for (int unsigned count = 1; count < BeatBytes; count++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        shifts[count][j] = crc_multiply(one, shifts[count-1][j]);
      end
    end
    return shifts;
  endfunction

  function automatic beat_matrices_t crc_beat_shifts();
    beat_matrices_t shifts;
    byte_matrices_t bytes = crc_byte_shifts();
    crc_matrix_t one = crc_one_byte();
    crc_matrix_t beat;
    for (int unsigned j = 0; j < 32; j++) begin
      beat[j] = crc_multiply(one, bytes[BeatBytes-1][j]);
      shifts[0][j] = 32'b1 << j;
    end
    for (int unsigned count = 1; count < ShiftSteps; count++) begin
      for (int unsigned j = 0; j < 32; j++) begin
        shifts[count][j] = crc_multiply(beat, shifts[count-1][j]);
      end
    end
    return shifts;
  endfunction

endpackage
