// Descriptor and walk queues of the out-of-order store, in the order the operations were decided.
module flt_ooo_queue #(
    parameter type desc_req_t = flt_pkg::buf_desc_req_t,
    parameter type walk_req_t = flt_pkg::buf_walk_req_t,
    parameter int unsigned GROUP_DEPTH = 8,
    parameter int unsigned WALK_DEPTH = 8,
    parameter int unsigned IN_FLIGHT = 4  // operations issued and not yet queued
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // from the output stage
    input  logic                                           group_valid_i,
    input  logic                [flt_ooo_pkg::DescOps-1:0] group_mask_i,
    input  desc_req_t           [flt_ooo_pkg::DescOps-1:0] group_i,
    input  logic                                           walk_valid_i,
    input  walk_req_t                                      walk_i,
    output flt_ooo_pkg::fence_t                            fence_o,
    output flt_ooo_pkg::fence_t                            retired_o,
    output logic                                           room_o,
    // towards the buffer manager
    output logic                                           desc_req_valid_o,
    input  logic                                           desc_req_ready_i,
    output desc_req_t                                      desc_req_o,
    output logic                                           walk_valid_o,
    input  logic                                           walk_ready_i,
    output walk_req_t                                      walk_o
);

  import flt_ooo_pkg::*;

  typedef struct packed {
    logic [DescOps-1:0]      mask;
    desc_req_t [DescOps-1:0] req;
  } group_t;

  typedef struct packed {
    walk_req_t walk;
    fence_t    fence;
  } walk_entry_t;

  // GROUP FIFO
  logic                               group_in_ready;
  logic                               group_out_valid;
  logic                               group_pop;
  group_t                             group_head;
  logic   [$clog2(GROUP_DEPTH+1)-1:0] group_count;
  logic   [              DescOps-1:0] issued;
  logic   [              DescOps-1:0] remaining;
  logic   [              DescOps-1:0] first;
  fence_t                             pushed;

  flt_fifo #(
      .T    (group_t),
      .DEPTH(GROUP_DEPTH)
  ) u_groups (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (group_valid_i),
      .in_ready_o (group_in_ready),
      .in_data_i  ('{mask: group_mask_i, req: group_i}),
      .out_valid_o(group_out_valid),
      .out_ready_i(group_pop),
      .out_data_o (group_head),
      .count_o    (group_count)
  );

  // SERIALIZER
  // One request a cycle from the head group, lowest slot first.
  assign remaining = group_out_valid ? group_head.mask & ~issued : '0;
  assign first = remaining & (~remaining + 1'b1);
  assign desc_req_valid_o = remaining != '0;
  assign group_pop = desc_req_valid_o && desc_req_ready_i && (remaining & ~first) == '0;

  always_comb begin
    desc_req_o = group_head.req[0];
    for (int i = DescOps - 1; i >= 0; i--) begin
      if (first[i]) desc_req_o = group_head.req[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued    <= '0;
      pushed    <= '0;
      retired_o <= '0;
    end else begin
      if (group_pop) issued <= '0;
      else if (desc_req_valid_o && desc_req_ready_i) issued <= issued | first;
      if (group_valid_i) pushed <= pushed + 1'b1;
      if (group_pop) retired_o <= retired_o + 1'b1;
    end
  end

  assign fence_o = pushed + fence_t'(group_valid_i);

  // WALK FIFO
  // A walk starts only once every descriptor group decided before it has been issued, because the
  // walker has the first slot of the descriptor table and would otherwise overtake the links.
  logic                                   walk_in_ready;
  logic                                   walk_out_valid;
  walk_entry_t                            walk_head;
  logic        [$clog2(WALK_DEPTH+1)-1:0] walk_count;
  fence_t                                 walk_wait;
  logic                                   walk_free;

  flt_fifo #(
      .T    (walk_entry_t),
      .DEPTH(WALK_DEPTH)
  ) u_walks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walk_valid_i),
      .in_ready_o (walk_in_ready),
      .in_data_i  ('{walk: walk_i, fence: fence_o}),
      .out_valid_o(walk_out_valid),
      .out_ready_i(walk_ready_i && walk_free),
      .out_data_o (walk_head),
      .count_o    (walk_count)
  );

  // The head remembers that its fence was reached, because a long wait for the walker could
  // otherwise carry the difference past the sign bit.
  logic walk_reached;

  assign walk_wait = retired_o - walk_head.fence;
  assign walk_free = walk_reached || !walk_wait[FenceBits-1];
  assign walk_valid_o = walk_out_valid && walk_free;
  assign walk_o = walk_head.walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_reached <= 1'b0;
    end else begin
      if (walk_valid_o && walk_ready_i) walk_reached <= 1'b0;
      else if (walk_valid_o) walk_reached <= 1'b1;
    end
  end

  // FLOW CONTROL
  assign room_o = 32'(group_count) + IN_FLIGHT <= GROUP_DEPTH &&
      32'(walk_count) + IN_FLIGHT <= WALK_DEPTH;

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (GROUP_DEPTH < 2 ** (FenceBits - 1))
    else $fatal(1, "flt_ooo_queue: fence counter too narrow for %0d groups", GROUP_DEPTH);
  end

  a_group_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_i |-> group_in_ready)
  else $error("flt_ooo_queue: descriptor group pushed into a full queue");

  a_group_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_valid_i |-> group_mask_i != '0)
  else $error("flt_ooo_queue: empty descriptor group");

  a_walk_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_valid_i |-> walk_in_ready)
  else $error("flt_ooo_queue: walk pushed into a full queue");

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ))
  else $error("flt_ooo_queue: descriptor request changed while waiting");

  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(
      walk_o
  ))
  else $error("flt_ooo_queue: walk request changed while waiting");
`endif

endmodule
