// Wait for the ACK frames issued before a template write to leave their MAC ports.
module flt_ackgen_drain #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned N = CFG.num_ports
) (
    input logic clk_i,
    input logic rst_ni,

    input logic write_i,  // template write taken

    // FRAMES THROUGH THE GENERATOR, EACH STEP IN ISSUE ORDER
    input logic           issue_i,   // request issued into the frame pipeline
    input logic           built_i,   // frame into the frame queue
    input logic           stale_i,   // frame dropped by the builder, two stages ahead of built_i
    input logic           pop_i,     // frame out of the frame queue, sent or dropped
    input logic           dropped_i, // that frame was dropped
    input logic [2:0]     queued_i,  // frames in the frame queue
    input logic           start_i,   // first beat into the output skid
    input flt_pkg::port_t port_i,    // port of that beat

    input logic [N-1:0] left_i,  // last beat of an ACK frame taken by the MAC

    output logic drained_o  // every frame issued up to the last write has left
);

  import flt_pkg::*;

  localparam int unsigned StageBits = 3;  // the pipeline and the queue hold four frames each
  localparam int unsigned HeldBits = $clog2(CFG.port_fifo_bytes / BeatBytes + 8);

  typedef logic [StageBits-1:0] stage_count_t;
  typedef logic [HeldBits-1:0] held_t;

  function automatic int unsigned port_index(port_t port);
    return N == 1 ? 0 : int'(port);
  endfunction

  // FRAMES IN FLIGHT
  // Frames between issue and the queue, and per port between their first
  // beat into the skid and their last beat taken by the MAC. Both stretches
  // keep issue order, the second one per port.
  stage_count_t front_q;
  stage_count_t front_next;
  held_t        held_q    [N];
  held_t        held_next [N];
  logic         leaves;
  logic [1:0]   stale_q;  // drops moved to the stage where frames are built

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= '0;
    else stale_q <= {stale_q[0], stale_i};
  end

  assign leaves     = built_i || stale_q[1];
  assign front_next = front_q + stage_count_t'(issue_i) - stage_count_t'(leaves);

  always_comb begin
    for (int unsigned q = 0; q < N; q++) begin
      held_next[q] = held_q[q] + held_t'(start_i && port_index(port_i) == q) - held_t'(left_i[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= '0;
      for (int unsigned q = 0; q < N; q++) held_q[q] <= '0;
    end else begin
      front_q <= front_next;
      for (int unsigned q = 0; q < N; q++) held_q[q] <= held_next[q];
    end
  end

  // FRAMES OWED TO THE LAST WRITE
  // A write marks the frames then in the pipeline, in the queue and on each
  // port. A marked frame leaving the pipeline into the queue stays marked
  // there, and a marked frame leaving the queue marks every frame ahead of
  // it on its port, which includes itself because its first beat went first.
  stage_count_t wait_front_q;
  stage_count_t wait_queue_q;
  held_t        wait_port_q  [N];
  logic         marked_leave;
  logic         marked_pop;
  port_t        pop_port_q;  // port of the frame being serialized

  assign marked_leave = leaves && wait_front_q != '0;
  assign marked_pop   = pop_i && !dropped_i && wait_queue_q != '0;

  always_ff @(posedge clk_i) begin
    if (start_i) pop_port_q <= port_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_front_q <= '0;
      wait_queue_q <= '0;
      for (int unsigned q = 0; q < N; q++) wait_port_q[q] <= '0;
    end else if (write_i) begin
      wait_front_q <= front_next;
      wait_queue_q <= stage_count_t'(queued_i) + stage_count_t'(built_i) - stage_count_t'(pop_i);
      for (int unsigned q = 0; q < N; q++) wait_port_q[q] <= held_next[q];
    end else begin
      wait_front_q <= wait_front_q - stage_count_t'(marked_leave);
      wait_queue_q <= wait_queue_q + stage_count_t'(marked_leave && built_i)
                      - stage_count_t'(pop_i && wait_queue_q != '0);
      for (int unsigned q = 0; q < N; q++) begin
        if (marked_pop && port_index(pop_port_q) == q) wait_port_q[q] <= held_next[q];
        else if (left_i[q] && wait_port_q[q] != '0) wait_port_q[q] <= wait_port_q[q] - 1'b1;
      end
    end
  end

  always_comb begin
    drained_o = wait_front_q == '0 && wait_queue_q == '0;
    for (int unsigned q = 0; q < N; q++) drained_o &= wait_port_q[q] == '0;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  front_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    front_q <= stage_count_t'(4) && wait_front_q <= front_q && !(built_i && stale_q[1])
    && !(leaves && front_q == '0));

  queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_queue_q <= stage_count_t'(4));

  for (genvar q = 0; q < N; q++) begin : g_port_checks
    port_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      left_i[q] |-> held_q[q] != '0);

    port_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_port_q[q] <= held_q[q]);
  end
`endif

endmodule
