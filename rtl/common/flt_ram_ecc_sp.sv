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
  flt_pkg::ecc_result_t                      decoded      [LANES];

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

  // DECODE
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      decoded[lane] = flt_pkg::ecc_decode(read_code[lane*CodeBits+:CodeBits]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending    <= 1'b0;
      rd_valid_o      <= 1'b0;
      corrected_o     <= '0;
      uncorrectable_o <= '0;
    end else begin
      read_pending <= en_i && !we_i;
      rd_valid_o   <= read_pending;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        corrected_o[lane]     <= read_pending && decoded[lane].corrected;
        uncorrectable_o[lane] <= read_pending && decoded[lane].uncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        rdata_o[lane*DataBits+:DataBits] <= decoded[lane].data;
      end
    end
  end

`ifndef SYNTHESIS
  // FAULT INJECTION
  // Lane l holds its data in code bits 72*l to 72*l+63 and its check bits above them.
  task automatic flip_bit(int unsigned addr, int unsigned bit_index);
    u_ram.flip_bit(addr, bit_index);
  endtask

  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(rd_valid_o))
  else $error("flt_ram_ecc_sp: rd_valid_o unknown");

  a_flags_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_valid_o |-> corrected_o == '0 && uncorrectable_o == '0)
  else $error("flt_ram_ecc_sp: error flag without a read");

  a_flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (corrected_o & uncorrectable_o) == '0)
  else $error("flt_ram_ecc_sp: lane both corrected and uncorrectable");
`endif

endmodule
