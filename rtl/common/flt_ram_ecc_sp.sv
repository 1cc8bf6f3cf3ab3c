// Single-port RAM with SECDED (72,64) on every 64-bit lane.
module flt_ram_ecc_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned LANES = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  en_i,
    input  logic                                  we_i,
    input  logic [             $clog2(DEPTH)-1:0] addr_i,
    input  logic [LANES*flt_pkg::EccDataBits-1:0] wdata_i,
    output logic [LANES*flt_pkg::EccDataBits-1:0] rdata_o,
    output logic                                  rd_valid_o,
    output logic [                     LANES-1:0] corrected_o,
    output logic [                     LANES-1:0] uncorrectable_o
);

  localparam int unsigned DataBits = flt_pkg::EccDataBits;
  localparam int unsigned CodeBits = flt_pkg::EccCodeBits;

  logic                 [LANES*CodeBits-1:0] write_code;
  logic                 [LANES*CodeBits-1:0] read_code;
  logic                                      read_pending;

  // ENCODE
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      write_code[lane*CodeBits+:CodeBits] = flt_pkg::ecc_encode(wdata_i[lane*DataBits+:DataBits]);
    end
  end

  flt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(LANES * CodeBits)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(write_code),
      .rdata_o(read_code)
  );

  // READ STAGE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending    <= 1'b0;
    end else begin
      read_pending <= en_i && !we_i;
    end
  end

  flt_ecc_decode #(
      .LANES(LANES)
  ) u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_i         (read_pending),
      .code_i         (read_code),
      .data_o         (rdata_o),
      .valid_o        (rd_valid_o),
      .corrected_o    (corrected_o),
      .uncorrectable_o(uncorrectable_o)
  );

`ifndef SYNTHESIS
  // FAULT INJECTION
  // Lane l holds its data in code bits 72*l to 72*l+63 and its check bits above them.
  task automatic flip_bit(int unsigned addr, int unsigned bit_index);
    u_ram.flip_bit(addr, bit_index);
  endtask
`endif

endmodule
