// Waiting ACK requests, one per connection, newest fields kept.
module flt_ackgen_queue #(
    parameter int unsigned DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  flt_pkg::ack_req_t in_req_i,

    output logic              out_valid_o,
    input  logic              out_ready_i,
    output flt_pkg::ack_req_t out_req_o,
    output logic              out_superseded_o, // drop the head instead of sending it

    // DATA SEGMENTS WHOSE FIRST BEAT WAS TAKEN
    input logic [1:0] departed_valid_i,
    input flt_pkg::conn_ref_t [1:0] departed_conn_i,
    input flt_pkg::seq_t [1:0] departed_ack_i,
    input logic [1:0][15:0] departed_window_i,

    output logic coalesced_o  // a waiting request was replaced
);

  import flt_pkg::*;

  localparam int unsigned PtrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);

  // INPUT REGISTER
  logic     arrival_valid;
  logic     arrival_ready;
  ack_req_t arrival;

  flt_skid #(
      .T(ack_req_t)
  ) u_in_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_req_i),
      .out_valid_o(arrival_valid),
      .out_ready_i(arrival_ready),
      .out_data_o (arrival)
  );

  // PASSED BY DATA SEGMENTS
  function automatic flt_ackgen_pkg::passed_t passed(ack_req_t request);
    return flt_ackgen_pkg::passed(
        flt_ackgen_pkg::fields_of(
            request
        ),
        departed_valid_i,
        departed_conn_i,
        departed_ack_i,
        departed_window_i
    );
  endfunction

  // ENTRIES
  ack_req_t                 slot_q       [DEPTH];
  logic     [    DEPTH-1:0] used_q;
  logic     [    DEPTH-1:0] superseded_q;
  logic     [  PtrBits-1:0] head_q;
  logic     [  PtrBits-1:0] tail_q;
  logic     [CountBits-1:0] count_q;
  logic     [    DEPTH-1:0] match;
  logic                     take;
  logic                     merge;
  logic                     append;
  logic                     pop;

  assign out_valid_o      = used_q[head_q];
  assign out_req_o        = slot_q[head_q];
  assign out_superseded_o = superseded_q[head_q];
  assign pop              = out_valid_o && out_ready_i;
  assign arrival_ready    = count_q != CountBits'(DEPTH);
  assign take             = arrival_valid && arrival_ready;

  // The head entry leaving in this cycle is not merged into, because its
  // fields are already on their way to the template read.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = used_q[i] && slot_q[i].conn.id == arrival.conn.id && !(pop && head_q == PtrBits'(i));
    end
  end

  assign merge  = take && match != '0;
  assign append = take && match == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      coalesced_o <= 1'b0;
    end else begin
      if (pop) begin
        used_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      if (append) begin
        used_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end
      count_q     <= count_q + CountBits'(append) - CountBits'(pop);
      coalesced_o <= merge;
    end
  end

  // An arrival's raise is the same as writing its passed values
  // verilator lint_off UNUSEDSIGNAL
  flt_ackgen_pkg::passed_t arrival_passed;
  flt_ackgen_pkg::passed_t slot_passed    [DEPTH];
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    arrival_passed = passed(arrival);
    for (int unsigned i = 0; i < DEPTH; i++) slot_passed[i] = passed(slot_q[i]);
  end

  // The head leaving in this cycle has already been issued or dropped.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if ((merge && match[i]) || (append && tail_q == PtrBits'(i))) begin
        slot_q[i]        <= arrival;
        slot_q[i].ack    <= arrival_passed.ack;
        slot_q[i].window <= arrival_passed.window;
      end else if (used_q[i] && !(pop && head_q == PtrBits'(i)) && slot_passed[i].raise) begin
        slot_q[i].ack    <= slot_passed[i].ack;
        slot_q[i].window <= slot_passed[i].window;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      superseded_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if ((merge && match[i]) || (append && tail_q == PtrBits'(i)))
          superseded_q[i] <= arrival_passed.drop;
        else if (used_q[i] && !(pop && head_q == PtrBits'(i)) && slot_passed[i].drop)
          superseded_q[i] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2 && DEPTH == 2 ** PtrBits)
    else $fatal(1, "flt_ackgen_queue: DEPTH must be a power of two");
  end

  one_entry_per_connection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> $onehot0(match));

  count_matches_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountBits'($countones(
      used_q
  )));

  entries_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != '0 |-> used_q[head_q]);

endmodule
