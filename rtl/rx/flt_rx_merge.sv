// Round-robin merge of several streams into one, a transfer per cycle.
module flt_rx_merge #(
    parameter  int unsigned N         = 4,
    parameter  type         T         = flt_pkg::beat_t,
    localparam int unsigned IndexBits = (N > 1) ? $clog2(N) : 1
) (
    // Clock and reset are unused in the pass-through for N = 1.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [        N-1:0] in_valid_i,
    output logic [        N-1:0] in_ready_o,
    input  T     [        N-1:0] in_data_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output T                     out_data_o,
    output logic [IndexBits-1:0] out_index_o
);

  if (N == 1) begin : g_single

    // PASS-THROUGH
    assign out_valid_o = in_valid_i[0];
    assign in_ready_o  = out_ready_i;
    assign out_data_o  = in_data_i[0];
    assign out_index_o = '0;

  end else begin : g_arbiter

    typedef struct packed {
      T                     data;
      logic [IndexBits-1:0] index;
    } entry_t;

    // ROUND ROBIN
    // mask_q keeps the inputs above the last one served, so they go first.
    logic   [        N-1:0] mask_q;
    logic   [        N-1:0] masked;
    logic   [        N-1:0] request;
    logic   [        N-1:0] grant;
    logic   [IndexBits-1:0] grant_index;
    logic   [ $bits(T)-1:0] grant_data;
    logic                   slot_ready;
    logic                   advance;
    entry_t                 slot_entry;
    entry_t                 out_entry;

    assign masked  = in_valid_i & mask_q;
    assign request = (|masked) ? masked : in_valid_i;
    assign grant   = request & (~request + 1'b1);
    assign advance = (|in_valid_i) && slot_ready;

    always_comb begin
      grant_index = '0;
      grant_data  = '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (grant[i]) grant_index = grant_index | IndexBits'(i);
        grant_data = grant_data | ({$bits(T) {grant[i]}} & in_data_i[i]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (advance) begin
        mask_q <= ~((grant << 1) - 1'b1);
      end
    end

    assign in_ready_o = grant & {N{slot_ready}};

    // OUTPUT REGISTER
    assign slot_entry = '{data: T'(grant_data), index: grant_index};

    flt_skid #(
        .T(entry_t)
    ) u_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (|in_valid_i),
        .in_ready_o (slot_ready),
        .in_data_i  (slot_entry),
        .out_valid_o(out_valid_o),
        .out_ready_i(out_ready_i),
        .out_data_o (out_entry)
    );

    assign out_data_o  = out_entry.data;
    assign out_index_o = out_entry.index;

    // ASSERTIONS
    // Lint sees the disable iff term as a synchronous use of the reset, so SYNCASYNCNET is off here.
    // verilator lint_off SYNCASYNCNET
    a_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(in_ready_o))
    else $error("flt_rx_merge: more than one input served");

    a_ready_needs_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (in_ready_o & ~in_valid_i) == '0)
    else $error("flt_rx_merge: ready given to an idle input");

    a_no_idle_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (|in_valid_i) && slot_ready |-> (|in_ready_o))
    else $error("flt_rx_merge: free slot left unused");

    a_out_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o && !out_ready_i |=> out_valid_o && $stable(
        out_data_o
    ) && $stable(
        out_index_o
    ))
    else $error("flt_rx_merge: output changed while stalled");
    // verilator lint_on SYNCASYNCNET

  end

endmodule
