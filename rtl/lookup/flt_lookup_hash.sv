// Two-stage H3 bucket hashes of a tuple, one for each way.
module flt_lookup_hash #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned BucketBits = $clog2(CFG.lookup_buckets)
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       in_valid_i,
    input  flt_pkg::tuple_t                                            tuple_i,
    output logic                                                       out_valid_o,
    output logic            [flt_lookup_pkg::Ways-1:0][BucketBits-1:0] bucket_o
);

  import flt_lookup_pkg::*;

  logic                                            partial_valid_q;
  logic [    Ways-1:0][BucketBits-1:0][Chunks-1:0] partial_q;
  logic [WideBits-1:0]                             wide_tuple;

  assign wide_tuple = WideBits'(tuple_i);

  // STAGE 1, CHUNK PARITIES
  for (genvar way = 0; way < Ways; way++) begin : g_way
    for (genvar index = 0; index < BucketBits; index++) begin : g_bit
      localparam logic [WideBits-1:0] Mask = hash_mask(way, index);

      for (genvar k = 0; k < Chunks; k++) begin : g_chunk
        always_ff @(posedge clk_i) begin
          if (in_valid_i) begin
            partial_q[way][index][k] <= ^(wide_tuple[k*ChunkBits+:ChunkBits] &
                                          Mask[k*ChunkBits+:ChunkBits]);
          end
        end
      end

      // STAGE 2, FOLD
      always_ff @(posedge clk_i) begin
        if (partial_valid_q) begin
          bucket_o[way][index] <= ^partial_q[way][index];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_valid_q <= 1'b0;
      out_valid_o     <= 1'b0;
    end else begin
      partial_valid_q <= in_valid_i;
      out_valid_o     <= partial_valid_q;
    end
  end

  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_valid_o}))
  else $error("flt_lookup_hash: unknown valid");

endmodule
