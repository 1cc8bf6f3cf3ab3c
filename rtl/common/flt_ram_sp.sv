// Single-port RAM wrapper with a one-cycle read.
module flt_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  // STORAGE
`ifdef FLT_SYNTH_MACROS
  // Arrays above the flow's memory limit become a grid of fakeram macros, and
  // smaller ones stay in flops. Writes are whole words, so no mask is needed.
  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroKinds = 3;
  localparam int unsigned MacroDepth[MacroKinds] = '{64, 256, 2048};
  localparam int unsigned MacroWidth[MacroKinds] = '{256, 256, 39};

  function automatic int unsigned tile_count(int unsigned kind);
    return ((DEPTH + MacroDepth[kind] - 1) / MacroDepth[kind]) *
        ((WIDTH + MacroWidth[kind] - 1) / MacroWidth[kind]);
  endfunction

  // Fewest tiles wins, and a tie goes to the smaller macro
  function automatic int unsigned macro_kind();
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < MacroKinds; kind++) begin
      if (tile_count(kind) < tile_count(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH > FlopBitsMax) begin : g_macros
    localparam int unsigned Kind = macro_kind();
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
    localparam int unsigned TileAddrBits = $clog2(TileDepth);
    localparam int unsigned Banks = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned BankBits = Banks > 1 ? $clog2(Banks) : 1;
    localparam int unsigned PaddedWidth = Columns * TileWidth;

    logic [TileAddrBits-1:0] tile_addr;
    logic [    BankBits-1:0] bank;
    logic [       Banks-1:0] bank_hit;
    logic [       Banks-1:0] read_bank;  // one-hot
    logic [ PaddedWidth-1:0] tile_wdata;
    logic [ PaddedWidth-1:0] bank_rdata [Banks];

    assign tile_addr  = TileAddrBits'(addr_i);
    assign bank       = BankBits'(32'(addr_i) >> TileAddrBits);
    assign tile_wdata = PaddedWidth'(wdata_i);

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic select;
      assign bank_hit[b] = 32'(bank) == b;
      assign select = en_i && bank_hit[b];

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (Kind == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (bank_rdata[b][c*TileWidth+:TileWidth])
          );
        end else if (Kind == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (bank_rdata[b][c*TileWidth+:TileWidth])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
              .rd_out (bank_rdata[b][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // READ DATA
    // The bank of a read is kept one-hot, so each select flop drives one
    // word of AND gates instead of every level of a bank mux.
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        read_bank <= bank_hit;
      end
    end

    always_comb begin
      logic [PaddedWidth-1:0] merged;
      merged = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        merged |= bank_rdata[b] & {PaddedWidth{read_bank[b]}};
      end
      rdata_o = WIDTH'(merged);
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end else if (en_i) begin
        rdata_o <= mem[addr_i];
      end
    end
  end
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end else if (en_i) begin
      rdata_o <= mem[addr_i];
    end
  end
`endif

`ifndef SYNTHESIS
  // FAULT INJECTION
  task automatic flip_bit(int unsigned addr, int unsigned bit_index);
`ifdef FLT_SYNTH_MACROS
    $fatal(1, "%m.flip_bit: not available in a macro build");
`else
    assert (addr < DEPTH && bit_index < WIDTH)
    else $fatal(1, "%m.flip_bit: address %0d or bit %0d out of range", addr, bit_index);
    mem[addr][bit_index] = ~mem[addr][bit_index];
`endif
  endtask

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "flt_ram_sp: DEPTH must be at least 2");
  end

  a_addr_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("flt_ram_sp: address %0d out of range", addr_i);

  a_known_control :
  assert property (@(posedge clk_i) !$isunknown(en_i) && (!en_i || !$isunknown(we_i)))
  else $error("flt_ram_sp: unknown enable");
`endif

endmodule
