// Reset synchronizer, asserted asynchronously and released on the clock.
module flt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stages;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_no = stages[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_output :
  assert property (@(posedge clk_i) !$isunknown(rst_no))
  else $error("flt_rst_sync: rst_no unknown");

  a_release_delay :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(stages[0]))
  else $error("flt_rst_sync: release skipped a stage");
`endif

endmodule
