// Two-entry skid buffer with a registered ready.
module flt_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic accept;
  logic out_load;
  logic skid_valid;
  T     skid_data;

  assign accept   = in_valid_i && in_ready_o;
  assign out_load = !out_valid_o || out_ready_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      skid_valid  <= 1'b0;
      in_ready_o  <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_o <= skid_valid || accept;
        skid_valid  <= 1'b0;
        in_ready_o  <= 1'b1;
      end else if (accept) begin
        skid_valid <= 1'b1;
        in_ready_o <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (out_load && skid_valid) begin
      out_data_o <= skid_data;
    end else if (out_load && accept) begin
      out_data_o <= in_data_i;
    end
    if (!out_load && accept) begin
      skid_data <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({out_valid_o, in_ready_o}))
  else $error("flt_skid: unknown control output");

  logic out_stalled;
  assign out_stalled = out_valid_o && !out_ready_i;

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> out_valid_o)
  else $error("flt_skid: valid dropped while stalled");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_stalled |=> $stable(out_data_o))
  else $error("flt_skid: output changed while stalled");

  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !skid_valid)
  else $error("flt_skid: skid entry overwritten");
`endif

endmodule
