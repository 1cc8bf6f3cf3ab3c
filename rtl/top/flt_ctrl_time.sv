// Timebase: the timer tick and the TCP timestamp clock.
module flt_ctrl_time (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        enable_i,       // CTRL.ENABLE
    input  logic [15:0] tick_cycles_i,  // TICK_CYCLES
    input  logic [15:0] ts_div_i,       // TS_DIV
    output logic        tick_o,
    output logic [31:0] ts_o
);

  // RELOAD VALUES
  // Both dividers count down to zero, so the period is the reload value plus one. Zero and one both
  // give a period of one.
  logic [15:0] tick_reload_q;
  logic [15:0] ts_reload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_reload_q <= '0;
      ts_reload_q   <= '0;
    end else begin
      tick_reload_q <= (tick_cycles_i == '0) ? '0 : tick_cycles_i - 16'd1;
      ts_reload_q   <= (ts_div_i == '0) ? '0 : ts_div_i - 16'd1;
    end
  end

  // TICK DIVIDER
  // The dividers start from their reload values when the block is enabled, so the first tick comes
  // TICK_CYCLES cycles after CTRL.ENABLE is seen.
  logic        running_q;
  logic [15:0] tick_count_q;
  logic        tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      tick_count_q <= '0;
      tick_q       <= 1'b0;
    end else begin
      running_q <= enable_i;
      tick_q    <= 1'b0;
      if (!running_q) begin
        tick_count_q <= tick_reload_q;
      end else if (tick_count_q == '0) begin
        tick_count_q <= tick_reload_q;
        tick_q       <= 1'b1;
      end else begin
        tick_count_q <= tick_count_q - 16'd1;
      end
    end
  end

  assign tick_o = tick_q;

  // TIMESTAMP CLOCK
  logic [15:0] ts_count_q;
  logic [31:0] ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ts_count_q <= '0;
      ts_q       <= '0;
    end else if (!running_q) begin
      ts_count_q <= ts_reload_q;
    end else if (tick_q) begin
      if (ts_count_q == '0) begin
        ts_count_q <= ts_reload_q;
        ts_q       <= ts_q + 32'd1;
      end else begin
        ts_count_q <= ts_count_q - 16'd1;
      end
    end
  end

  assign ts_o = ts_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_tick_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_o && tick_reload_q != '0 |=> !tick_o);

  a_ts_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ts_o != $past(
      ts_o
  ) |-> ts_o == $past(
      ts_o
  ) + 32'd1);

  a_ts_on_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ts_o != $past(ts_o) |-> $past(tick_o));
`endif

endmodule
