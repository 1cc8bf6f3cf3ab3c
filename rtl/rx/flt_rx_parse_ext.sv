// IPv6 extension header walk over the held header window.
module flt_rx_parse_ext
  import flt_pkg::*;
  import flt_rx_parse_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  window_t       window_i,       // must hold still until valid_o
    input  logic    [4:0] l3_offset_i,
    input  logic    [7:0] next_header_i,
    output logic          valid_o,
    output chain_t        chain_o,
    output l4_hdr_t       l4_hdr_o
);

  localparam int unsigned Nodes = ExtBlocks + 1;
  localparam int unsigned Fixed = ExtBlocks;  // node of the IPv6 header itself
  localparam int unsigned NodeBits = 5;
  localparam int unsigned Levels = 4;  // 2^4 steps cover every block

  // The window seen from the start of the IPv6 header. The three VLAN cases are
  // the only offsets, so this is a three-way select per byte.
  function automatic logic [7:0] net_byte(window_t window, logic [4:0] l3, int unsigned index);
    logic [7:0] value;
    unique case (l3)
      5'd18:   value = (18 + index < WindowBytes) ? window[18+index] : 8'h00;
      5'd22:   value = (22 + index < WindowBytes) ? window[22+index] : 8'h00;
      default: value = window[14+index];
    endcase
    return value;
  endfunction

  // STAGE 1: BLOCK FIELDS
  logic [ExtBlocks-1:0][ 7:0] block_next;
  logic [ExtBlocks-1:0][ 7:0] block_len;
  logic [ExtBlocks-1:0][ 7:0] block_segments;
  logic [ExtBlocks-1:0][17:0] block_sum;

  always_comb begin
    int unsigned at;
    for (int unsigned q = 0; q < ExtBlocks; q++) begin
      at = Ipv6HdrBytes + q * ExtBlockBytes;
      block_next[q] = net_byte(window_i, l3_offset_i, at);
      block_len[q] = net_byte(window_i, l3_offset_i, at + 1);
      block_segments[q] = net_byte(window_i, l3_offset_i, at + 3);
      block_sum[q] = '0;
      for (int unsigned w = 0; w < ExtBlockBytes / 2; w++) begin
        block_sum[q] += 18'({
          net_byte(window_i, l3_offset_i, at + 2 * w),
          net_byte(window_i, l3_offset_i, at + 2 * w + 1)
        });
      end
    end
  end

  logic                       s1_valid;
  logic [          4:0]       s1_l3;
  logic [          7:0]       s1_first_next;
  logic [ExtBlocks-1:0][ 7:0] s1_next;
  logic [ExtBlocks-1:0][ 7:0] s1_len;
  logic [ExtBlocks-1:0][ 7:0] s1_segments;
  logic [ExtBlocks-1:0][17:0] s1_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_l3         <= l3_offset_i;
      s1_first_next <= next_header_i;
      s1_next       <= block_next;
      s1_len        <= block_len;
      s1_segments   <= block_segments;
      s1_sum        <= block_sum;
    end
  end

  // STAGE 2: SUCCESSOR OF EACH NODE
  // Node q stands for a skipped header in block q, node Fixed for the IPv6 header.
  // Its successor is the header it names, if that one is skipped too.
  logic [Nodes-1:0][         8:0] target;
  logic [Nodes-1:0][         7:0] target_type;
  logic [Nodes-1:0][NodeBits-1:0] successor;

  always_comb begin
    logic [3:0] block;
    logic       skippable;
    logic       fits;
    for (int unsigned r = 0; r < Nodes; r++) begin
      if (r == Fixed) begin
        target[r] = '0;
        target_type[r] = s1_first_next;
      end else begin
        target[r] = 9'(r) + 9'(s1_len[r]) + 9'd1;
        target_type[r] = s1_next[r];
      end
      block = target[r][3:0];
      fits = target[r] < 9'(ExtBlocks) && target[r] + 9'(s1_len[block]) + 9'd1 <= 9'(ExtBlocks);
      skippable = (target_type[r] == ProtoHopByHop && r == Fixed) ||
          target_type[r] == ProtoDestOpts ||
          (target_type[r] == ProtoRouting && s1_segments[block] == 8'd0);
      successor[r] = (fits && skippable) ? NodeBits'(block) : NodeBits'(r);
    end
  end

  logic                               s2_valid;
  logic [          4:0]               s2_l3;
  logic [    Nodes-1:0][         8:0] s2_target;
  logic [    Nodes-1:0][         7:0] s2_type;
  logic [    Nodes-1:0][NodeBits-1:0] s2_successor;
  logic [ExtBlocks-1:0][        17:0] s2_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid) begin
      s2_l3        <= s1_l3;
      s2_target    <= target;
      s2_type      <= target_type;
      s2_successor <= successor;
      s2_sum       <= s1_sum;
    end
  end

  // STAGE 3: POINTER DOUBLING TO THE LAST SKIPPED HEADER
  logic [NodeBits-1:0] final_node;

  always_comb begin
    logic [Nodes-1:0][NodeBits-1:0] jump;
    logic [Nodes-1:0][NodeBits-1:0] jump_next;
    jump = s2_successor;
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned r = 0; r < Nodes; r++) begin
        jump_next[r] = jump[jump[r]];
      end
      jump = jump_next;
    end
    final_node = jump[Fixed];
  end

  logic                       s3_valid;
  logic [          4:0]       s3_l3;
  logic [          4:0]       s3_blocks;
  logic [          7:0]       s3_type;
  logic [ExtBlocks-1:0][17:0] s3_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid) begin
      s3_l3     <= s2_l3;
      s3_blocks <= 5'(s2_target[final_node]);
      s3_type   <= s2_type[final_node];
      s3_sum    <= s2_sum;
    end
  end

  // STAGE 4: TRANSPORT HEADER AND SKIPPED SUM
  localparam int unsigned RegionBytes = WindowBytes - 14;

  logic [RegionBytes-1:0][7:0] net_region;

  always_comb begin
    for (int unsigned j = 0; j < RegionBytes; j++) begin
      net_region[j] = net_byte(window_i, s3_l3, j);
    end
  end

  always_comb begin
    chain_o.blocks = s3_blocks;
    chain_o.next_header = s3_type;
    chain_o.ext_sum = '0;
    for (int unsigned q = 0; q < ExtBlocks; q++) begin
      if (5'(q) < s3_blocks) begin
        chain_o.ext_sum += 22'(s3_sum[q]);
      end
    end
    for (int unsigned i = 0; i < L4HdrBytes; i++) begin
      l4_hdr_o[i] = net_region[Ipv6HdrBytes+i+32'(s3_blocks)*ExtBlockBytes];
    end
  end

  assign valid_o = s3_valid;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o))
  else $error("flt_rx_parse_ext: valid_o unknown");

  a_window_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    s1_valid || s2_valid || s3_valid |-> $stable(
      window_i
  ))
  else $error("flt_rx_parse_ext: window changed during the walk");

  a_blocks_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid |-> s3_blocks <= 5'(ExtBlocks))
  else $error("flt_rx_parse_ext: walked past 128 bytes");

  a_one_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> !s1_valid && !s2_valid && !s3_valid)
  else $error("flt_rx_parse_ext: walks overlap");
`endif

endmodule
