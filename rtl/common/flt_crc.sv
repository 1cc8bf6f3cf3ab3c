// Streaming parallel CRC-32 with matrices built at elaboration.
module flt_crc #(
    parameter logic        [31:0] POLY       = 32'h04C11DB7,
    parameter int unsigned        DATA_BYTES = 32,
    parameter bit                 REFLECT    = 1'b1,
    parameter logic        [31:0] INIT       = '1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            in_valid_i,
    input  logic                            in_first_i,
    input  logic                            in_last_i,
    input  logic [        DATA_BYTES*8-1:0] in_data_i,
    input  logic [$clog2(DATA_BYTES+1)-1:0] in_bytes_i,
    output logic                            out_valid_o,
    output logic [                    31:0] out_crc_o
);

  localparam int unsigned CrcBits = 32;
  localparam int unsigned DataBits = DATA_BYTES * 8;
  localparam int unsigned CountBits = $clog2(DATA_BYTES + 1);
  localparam int unsigned PadBits = $clog2(DATA_BYTES);

  typedef logic [CrcBits-1:0] crc_t;
  typedef crc_t [DataBits-1:0] data_columns_t;
  typedef logic [CrcBits-1:0][DataBits-1:0] data_matrix_t;
  typedef logic [CrcBits-1:0][CrcBits-1:0] state_matrix_t;
  typedef state_matrix_t [PadBits-1:0] unshift_matrices_t;

  // MATRIX CONSTRUCTION
  function automatic crc_t reverse(crc_t value);
    crc_t result;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      result[i] = value[CrcBits-1-i];
    end
    return result;
  endfunction

  localparam crc_t PolyReflected = reverse(POLY);

  // The reflected register is kept bit-reversed, and its bytes enter least significant bit first.
  function automatic crc_t shift_byte(crc_t state, logic [7:0] data);
    logic feedback;
    for (int unsigned i = 0; i < 8; i++) begin
      if (REFLECT) begin
        feedback = state[0] ^ data[i];
        state = (state >> 1) ^ (feedback ? PolyReflected : '0);
      end else begin
        feedback = state[CrcBits-1] ^ data[7-i];
        state = (state << 1) ^ (feedback ? POLY : '0);
      end
    end
    return state;
  endfunction

  // Undoes one zero bit. With the x^0 term set, the bit shifted out shows at the far end.
  function automatic crc_t unshift_bit(crc_t state);
    logic feedback;
    if (REFLECT) begin
      feedback = state[CrcBits-1];
      state ^= feedback ? PolyReflected : '0;
      return {state[CrcBits-2:0], feedback};
    end else begin
      feedback = state[0];
      state ^= feedback ? POLY : '0;
      return {feedback, state[CrcBits-1:1]};
    end
  endfunction

  function automatic crc_t apply_state(state_matrix_t matrix, crc_t value);
    crc_t result;
    for (int unsigned row = 0; row < CrcBits; row++) begin
      result[row] = ^(matrix[row] & value);
    end
    return result;
  endfunction

  // Columns are built from the last byte backwards, each byte one zero byte further from the end.
  function automatic data_columns_t build_data_columns();
    data_columns_t columns;
    for (int unsigned i = 0; i < 8; i++) begin
      columns[DataBits-8+i] = shift_byte('0, 8'(1) << i);
    end
    for (int i = DataBits - 9; i >= 0; i--) begin
      columns[i] = shift_byte(columns[i+8], 8'h00);
    end
    return columns;
  endfunction

  function automatic data_matrix_t build_data_matrix(data_columns_t columns);
    data_matrix_t matrix;
    for (int unsigned i = 0; i < DataBits; i++) begin
      for (int unsigned row = 0; row < CrcBits; row++) begin
        matrix[row][i] = columns[i][row];
      end
    end
    return matrix;
  endfunction

  // A state bit acts exactly like the message bit it meets first, so the state
  // matrix is a selection of data columns.
  function automatic state_matrix_t build_state_matrix(data_columns_t columns);
    state_matrix_t matrix;
    int unsigned   position;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      position = REFLECT ? i : 8 * ((CrcBits - 1 - i) / 8) + i % 8;
      for (int unsigned row = 0; row < CrcBits; row++) begin
        matrix[row][i] = columns[position][row];
      end
    end
    return matrix;
  endfunction

  // Undo 8, 16, 32 ... zero bits by squaring the one-byte inverse.
  function automatic unshift_matrices_t build_unshift_matrices();
    unshift_matrices_t matrices;
    crc_t column;
    for (int unsigned i = 0; i < CrcBits; i++) begin
      column = crc_t'(1) << i;
      for (int unsigned step = 0; step < 8; step++) begin
        column = unshift_bit(column);
      end
      for (int unsigned row = 0; row < CrcBits; row++) begin
        matrices[0][row][i] = column[row];
      end
    end
    for (int unsigned k = 1; k < PadBits; k++) begin
      for (int unsigned i = 0; i < CrcBits; i++) begin
        column = apply_state(matrices[k-1], apply_state(matrices[k-1], crc_t'(1) << i));
        for (int unsigned row = 0; row < CrcBits; row++) begin
          matrices[k][row][i] = column[row];
        end
      end
    end
    return matrices;
  endfunction

  localparam data_columns_t DataColumns = build_data_columns();
  localparam data_matrix_t DataMatrix = build_data_matrix(DataColumns);
  localparam state_matrix_t StateMatrix = build_state_matrix(DataColumns);
  localparam unshift_matrices_t UnshiftMatrices = build_unshift_matrices();
  localparam crc_t InitShifted = apply_state(StateMatrix, INIT);

  // STAGE 1: DATA MATRIX
  logic [DataBits-1:0] padded_data;
  logic                beat_valid;
  logic                beat_first;
  logic                beat_last;
  logic [ PadBits-1:0] beat_pad;
  crc_t                beat_term;

  always_comb begin
    for (int unsigned i = 0; i < DATA_BYTES; i++) begin
      padded_data[8*i+:8] = (!in_last_i || i < 32'(in_bytes_i)) ? in_data_i[8*i+:8] : 8'h00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      beat_first <= in_first_i;
      beat_last  <= in_last_i;
      beat_pad   <= in_last_i ? PadBits'(CountBits'(DATA_BYTES) - in_bytes_i) : '0;
      for (int unsigned row = 0; row < CrcBits; row++) begin
        beat_term[row] <= ^(DataMatrix[row] & padded_data);
      end
    end
  end

  // STAGE 2: STATE UPDATE
  crc_t               state;
  logic               state_last;
  logic [PadBits-1:0] state_pad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_last <= 1'b0;
    end else begin
      state_last <= beat_valid && beat_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      state     <= (beat_first ? InitShifted : apply_state(StateMatrix, state)) ^ beat_term;
      state_pad <= beat_pad;
    end
  end

  // STAGE 3: PAD REMOVAL
  crc_t unpadded;

  always_comb begin
    unpadded = state;
    for (int unsigned k = 0; k < PadBits; k++) begin
      if (state_pad[k]) begin
        unpadded = apply_state(UnshiftMatrices[k], unpadded);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= state_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_last) begin
      out_crc_o <= unpadded;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (DATA_BYTES >= 4 && POLY[0])
    else $fatal(1, "flt_crc: needs DATA_BYTES of at least 4 and a polynomial with an x^0 term");
  end

  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o))
  else $error("flt_crc: out_valid_o unknown");

  a_last_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_last_i |-> in_bytes_i != '0 && 32'(in_bytes_i) <= DATA_BYTES)
  else $error("flt_crc: last beat with %0d bytes", in_bytes_i);
`endif

endmodule
