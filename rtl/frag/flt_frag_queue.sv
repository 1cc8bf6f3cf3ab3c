// Descriptor requests, walks and finished datagrams of the reassembly unit, in decision order.
module flt_frag_queue #(
    parameter type desc_req_t = flt_pkg::buf_desc_req_t,
    parameter type walk_req_t = flt_pkg::buf_walk_req_t,
    parameter type dgram_t = flt_frag_pkg::frag_dgram_t,
    parameter int unsigned DEPTH = 8,
    parameter int unsigned IN_FLIGHT = 3  // operations decided and not yet queued
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    // from the update stage
    input  logic                                                   push_i,
    input  logic                     [flt_frag_pkg::DescSlots-1:0] desc_mask_i,
    input  desc_req_t                [flt_frag_pkg::DescSlots-1:0] desc_i,
    input  logic                                                   walk_valid_i,
    input  walk_req_t                                              walk_i,
    input  logic                                                   done_valid_i,
    input  flt_frag_pkg::frag_done_t                               done_i,
    output logic                                                   room_o,
    // towards the buffer manager
    output logic                                                   desc_req_valid_o,
    input  logic                                                   desc_req_ready_i,
    output desc_req_t                                              desc_req_o,
    output logic                                                   walk_valid_o,
    input  logic                                                   walk_ready_i,
    output walk_req_t                                              walk_o,
    // datagrams
    output logic                                                   out_valid_o,
    input  logic                                                   out_ready_i,
    output dgram_t                                                 out_o
);

  import flt_frag_pkg::*;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned FoldStages = 3;

  typedef struct packed {
    logic [DescSlots-1:0]      mask;
    desc_req_t [DescSlots-1:0] desc;
    logic                      walk_valid;
    walk_req_t                 walk;
    logic                      done_valid;
    frag_done_t                done;
  } group_t;

  // GROUP FIFO
  logic                         group_in_ready;
  logic                         group_valid;
  logic                         group_pop;
  group_t                       group;
  logic   [$clog2(DEPTH+1)-1:0] group_count;

  flt_fifo #(
      .T    (group_t),
      .DEPTH(DEPTH)
  ) u_groups (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(push_i),
      .in_ready_o(group_in_ready),
      .in_data_i(
      '{
          mask: desc_mask_i,
          desc: desc_i,
          walk_valid: walk_valid_i,
          walk: walk_i,
          done_valid: done_valid_i,
          done: done_i
      }
      ),
      .out_valid_o(group_valid),
      .out_ready_i(group_pop),
      .out_data_o(group),
      .count_o(group_count)
  );

  // SERIALIZER
  // Descriptor requests go first, lowest slot first, then the walk, then the datagram. A walk must
  // not start before the links written ahead of it, because the walker has the first slot of the
  // descriptor table.
  logic [DescSlots-1:0] issued;
  logic [DescSlots-1:0] remaining;
  logic [DescSlots-1:0] lowest;
  logic                 walk_done;
  logic                 desc_last;
  logic                 walk_take;
  logic                 fold_room;
  logic                 done_take;

  assign remaining = group_valid ? group.mask & ~issued : '0;
  assign lowest = remaining & (~remaining + 1'b1);
  assign desc_req_valid_o = remaining != '0;
  assign desc_last = (remaining & ~lowest) == '0;

  always_comb begin
    desc_req_o = group.desc[0];
    for (int s = DescSlots - 1; s >= 0; s--) begin
      if (lowest[s]) desc_req_o = group.desc[s];
    end
  end

  assign walk_valid_o = group_valid && remaining == '0 && group.walk_valid && !walk_done;
  assign walk_o = group.walk;
  assign walk_take = walk_valid_o && walk_ready_i;

  assign done_take = group_valid && remaining == '0 && (!group.walk_valid || walk_done) &&
      group.done_valid && fold_room;

  always_comb begin
    group_pop = 1'b0;
    if (group_valid) begin
      if (remaining != '0) begin
        group_pop = desc_req_ready_i && desc_last && !group.walk_valid && !group.done_valid;
      end else if (group.walk_valid && !walk_done) begin
        group_pop = walk_ready_i;
      end else if (group.done_valid) begin
        group_pop = fold_room;
      end else begin
        group_pop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued    <= '0;
      walk_done <= 1'b0;
    end else begin
      if (group_pop) begin
        issued    <= '0;
        walk_done <= 1'b0;
      end else begin
        if (desc_req_valid_o && desc_req_ready_i) issued <= issued | lowest;
        if (walk_take) walk_done <= 1'b1;
      end
    end
  end

  // FLOW CONTROL
  assign room_o = 32'(group_count) + IN_FLIGHT < DEPTH;

  // CHECKSUM FOLD
  // Stage one takes the datagram. Stage two folds the payload sum and adds it to the pseudo-header
  // terms through a carry-save tree. Stage three folds the total, which can then only read 0xFFFF
  // for a good checksum, since it is at most 0x10006 and never zero with a protocol term in it.
  localparam int unsigned Terms = 7;
  localparam int unsigned TermBits = 19;
  localparam int unsigned Levels = flt_pkg::csa_levels(Terms);

  logic       [        FoldStages-1:0] fold_valid;
  frag_done_t                          fold1;
  logic       [          TermBits-1:0] tree_sum;
  logic       [          TermBits-1:0] tree_carry;
  dgram_t                              fold2;
  logic       [          TermBits-1:0] total2;
  dgram_t                              fold3;
  logic       [                  16:0] total3;
  dgram_t                              folded;
  logic       [$clog2(OutDepth+1)-1:0] out_count;
  logic                                out_in_ready;

  assign fold_room = 32'(out_count) + 32'($countones(fold_valid)) < OutDepth;

  always_comb begin
    logic [TermBits-1:0] rows     [Terms];
    logic [TermBits-1:0] next_rows[Terms];
    logic [TermBits-1:0] a;
    logic [TermBits-1:0] b;
    logic [TermBits-1:0] c;
    rows[0] = TermBits'(fold1.dgram.key.src[31:16]);
    rows[1] = TermBits'(fold1.dgram.key.src[15:0]);
    rows[2] = TermBits'(fold1.dgram.key.dst[31:16]);
    rows[3] = TermBits'(fold1.dgram.key.dst[15:0]);
    rows[4] = TermBits'(fold1.dgram.key.proto);
    rows[5] = TermBits'(fold1.dgram.length);
    rows[6] = TermBits'(fold1.payload_half);
    for (int unsigned level = 0; level < Levels; level++) begin
      next_rows = rows;
      for (int unsigned g = 0; g < flt_pkg::csa_rows_at(Terms, level) / 3; g++) begin
        a = rows[3*g];
        b = rows[3*g+1];
        c = rows[3*g+2];
        next_rows[2*g] = a ^ b ^ c;
        next_rows[2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int unsigned r = 0; r < flt_pkg::csa_rows_at(Terms, level) % 3; r++) begin
        next_rows[2*(flt_pkg::csa_rows_at(Terms, level)/3)+r] =
            rows[3*(flt_pkg::csa_rows_at(Terms, level)/3)+r];
      end
      rows = next_rows;
    end
    tree_sum   = rows[0];
    tree_carry = rows[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_valid <= '0;
    end else begin
      fold_valid <= {fold_valid[FoldStages-2:0], done_take};
    end
  end

  // Seven terms of at most 17 bits cannot carry out of 19 bits.
  always_ff @(posedge clk_i) begin
    if (done_take) fold1 <= group.done;
    fold2        <= dgram_t'(fold1.dgram);
    fold2.l4_sum <= fold1.payload_half[15:0] + 16'(fold1.payload_half[16]);
    total2       <= tree_sum + tree_carry;
    fold3        <= fold2;
    total3       <= {1'b0, total2[15:0]} + 17'(total2[TermBits-1:16]);
  end

  always_comb begin
    folded = fold3;
    folded.l4_csum_ok = total3 == 17'h0FFFF || (fold3.key.proto != 8'd6 && fold3.key.proto != 8'd17);
  end

  flt_fifo #(
      .T    (dgram_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fold_valid[FoldStages-1]),
      .in_ready_o (out_in_ready),
      .in_data_i  (folded),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (out_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  a_group_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> group_in_ready)
  else $error("flt_frag_queue: group pushed into a full queue");

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fold_valid[FoldStages-1] |-> out_in_ready)
  else $error("flt_frag_queue: datagram folded into a full output queue");

  a_desc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_req_valid_o && !desc_req_ready_i |=> desc_req_valid_o && $stable(
      desc_req_o
  ))
  else $error("flt_frag_queue: descriptor request changed while waiting");

  a_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_o && !walk_ready_i |=> walk_valid_o && $stable(
      walk_o
  ))
  else $error("flt_frag_queue: walk request changed while waiting");

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("flt_frag_queue: datagram changed while waiting");
`endif

endmodule
