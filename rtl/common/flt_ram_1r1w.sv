// Two-port RAM wrapper with one read and one write port.
module flt_ram_1r1w #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i
);

  // STORAGE
  // Macro builds (FLT_SYNTH_MACROS) replace this array with fakeregfile instances.
  logic [WIDTH-1:0] mem[DEPTH];

  // A read of the address being written returns the old word.
  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
    if (rd_en_i) begin
      rd_data_o <= mem[rd_addr_i];
    end
  end

`ifndef SYNTHESIS
  // FAULT INJECTION
  task automatic flip_bit(int unsigned addr, int unsigned bit_index);
    assert (addr < DEPTH && bit_index < WIDTH)
    else $fatal(1, "%m.flip_bit: address %0d or bit %0d out of range", addr, bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
  endtask

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "flt_ram_1r1w: DEPTH must be at least 2");
  end

  a_rd_addr_range :
  assert property (@(posedge clk_i) rd_en_i |-> 32'(rd_addr_i) < DEPTH)
  else $error("flt_ram_1r1w: read address %0d out of range", rd_addr_i);

  a_wr_addr_range :
  assert property (@(posedge clk_i) wr_en_i |-> 32'(wr_addr_i) < DEPTH)
  else $error("flt_ram_1r1w: write address %0d out of range", wr_addr_i);

  a_known_control :
  assert property (@(posedge clk_i) !$isunknown(rd_en_i) && !$isunknown(wr_en_i))
  else $error("flt_ram_1r1w: unknown enable");
`endif

endmodule
