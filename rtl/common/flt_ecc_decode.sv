// SECDED read stage shared by the ECC RAM wrappers: decode, correct and register each lane.
module flt_ecc_decode #(
    parameter int unsigned LANES = 1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  read_i,          // code_i holds read data
    input  logic [LANES*flt_pkg::EccCodeBits-1:0] code_i,
    output logic [LANES*flt_pkg::EccDataBits-1:0] data_o,
    output logic                                  valid_o,
    output logic [                     LANES-1:0] corrected_o,
    output logic [                     LANES-1:0] uncorrectable_o
);

  localparam int unsigned DataBits = flt_pkg::EccDataBits;
  localparam int unsigned CodeBits = flt_pkg::EccCodeBits;

  flt_pkg::ecc_result_t decoded[LANES];

  // DECODE
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      decoded[lane] = flt_pkg::ecc_decode(code_i[lane*CodeBits+:CodeBits]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o         <= 1'b0;
      corrected_o     <= '0;
      uncorrectable_o <= '0;
    end else begin
      valid_o <= read_i;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        corrected_o[lane]     <= read_i && decoded[lane].corrected;
        uncorrectable_o[lane] <= read_i && decoded[lane].uncorrectable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        data_o[lane*DataBits+:DataBits] <= decoded[lane].data;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o))
  else $error("%m: read valid unknown");

  a_flags_only_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !valid_o |-> corrected_o == '0 && uncorrectable_o == '0)
  else $error("%m: error flag without a read");

  a_flags_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (corrected_o & uncorrectable_o) == '0)
  else $error("%m: lane both corrected and uncorrectable");
`endif

endmodule
