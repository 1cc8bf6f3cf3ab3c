// Peer SACK scoreboard: update from ACKs, clear at an RTO, and the retransmit query.
module flt_rtx_sack #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type QUERY_T = flt_rtx_pkg::rtx_query_t,
    parameter type ANSWER_T = flt_rtx_pkg::rtx_answer_t,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input logic clk_i,
    input logic rst_ni,
    // clear after reset
    input logic init_i,
    input logic [AddrBits-1:0] init_addr_i,
    // update, read in the issue cycle and applied one cycle later
    input logic read_i,
    input logic [AddrBits-1:0] read_addr_i,
    input logic update_i,
    input flt_pkg::gen_t update_gen_i,
    input logic update_ack_valid_i,
    input flt_pkg::seq_t update_ack_i,
    input logic update_clear_i,
    input logic [2:0] update_count_i,
    input flt_pkg::sack_block_t [flt_rtx_pkg::SackBlocks-1:0] update_block_i,
    // query
    input logic query_valid_i,
    output logic query_ready_o,
    input QUERY_T query_i,
    input logic query_slot_i,  // cycles free of update reads
    output logic answer_valid_o,
    output ANSWER_T answer_o
);

  import flt_pkg::*;
  import flt_rtx_pkg::*;

  localparam int unsigned EntryBits = $bits(sack_entry_t);
  localparam int unsigned Candidates = 2 * SackBlocks;

  typedef logic [AddrBits-1:0] addr_t;

  // SCOREBOARD RAM
  // Update reads and query reads alternate cycles, so the single read port never conflicts.
  // The address follows the query cycles, so the late update read drives only the enable.
  logic        ram_read;
  addr_t       ram_read_addr;
  sack_entry_t ram_data;
  logic        ram_write;
  addr_t       ram_write_addr;
  sack_entry_t ram_write_data;
  logic        query_take;

  assign query_ready_o = query_slot_i && !init_i;
  assign query_take = query_valid_i && query_ready_o;
  assign ram_read = read_i || query_take;
  assign ram_read_addr = query_slot_i ? addr_t'(query_i.conn.id) : read_addr_i;

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH(EntryBits)
  ) u_board (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_addr),
      .rd_data_o(ram_data),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_addr),
      .wr_data_i(ram_write_data)
  );

  // UPDATE STAGE 1: OFFSETS
  // Block right edges are compared with the ACK, and every old block with every new one.
  addr_t                                        up1_addr;
  logic                                         up2_valid;
  addr_t                                        up2_addr;
  gen_t                                         up2_gen;
  logic                                         up2_clear;
  sack_block_t [Candidates-1:0]                 up2_block;
  logic        [Candidates-1:0]                 up2_live;
  logic        [SackBlocks-1:0][SackBlocks-1:0] up2_left_ok;  // old left at or below new right
  logic        [SackBlocks-1:0][SackBlocks-1:0] up2_right_ok;  // new left at or below old right
  scoreboard_t                                  old_board;
  logic                                         up1_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up1_read  <= 1'b0;
      up2_valid <= 1'b0;
    end else begin
      up1_read  <= read_i;
      up2_valid <= update_i;
    end
  end

  always_ff @(posedge clk_i) begin
    up1_addr <= read_addr_i;
  end

  assign old_board = (ram_data.valid && ram_data.gen == update_gen_i) ? ram_data.board : '0;

  always_ff @(posedge clk_i) begin
    up2_addr  <= up1_addr;
    up2_gen   <= update_gen_i;
    up2_clear <= update_clear_i;
    for (int i = 0; i < SackBlocks; i++) begin
      up2_block[i] <= update_block_i[i];
      up2_block[SackBlocks+i] <= old_board.block[i];
      up2_live[i] <= 3'(i) < update_count_i && $signed(
          update_block_i[i].right - update_block_i[i].left
      ) > 0 && (!update_ack_valid_i || $signed(
          update_block_i[i].right - update_ack_i
      ) > 0);
      up2_live[SackBlocks+i] <= 3'(i) < old_board.count && (!update_ack_valid_i || $signed(
          old_board.block[i].right - update_ack_i
      ) > 0);
      for (int j = 0; j < SackBlocks; j++) begin
        up2_left_ok[i][j]  <= $signed(update_block_i[i].right - old_board.block[j].left) >= 0;
        up2_right_ok[i][j] <= $signed(old_board.block[j].right - update_block_i[i].left) >= 0;
      end
    end
  end

  // UPDATE STAGE 2: MERGE
  // New blocks first, then old blocks that touch no kept new block, four at most.
  logic        [Candidates-1:0] keep;
  scoreboard_t                  merged;

  always_comb begin
    keep = up2_live;
    for (int j = 0; j < SackBlocks; j++) begin
      for (int i = 0; i < SackBlocks; i++) begin
        if (up2_live[i] && up2_left_ok[i][j] && up2_right_ok[i][j]) begin
          keep[SackBlocks+j] = 1'b0;
        end
      end
    end
    merged = '0;
    for (int k = 0; k < Candidates; k++) begin
      if (keep[k] && merged.count < 3'(SackBlocks)) begin
        merged.block[merged.count[1:0]] = up2_block[k];
        merged.count = merged.count + 3'd1;
      end
    end
    if (up2_clear) merged = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_write <= 1'b0;
    end else begin
      ram_write <= init_i || up2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    ram_write_addr <= init_i ? init_addr_i : up2_addr;
    ram_write_data <= init_i ? '0 : '{valid: 1'b1, gen: up2_gen, board: merged};
  end

  // QUERY STAGE 1: POSITION AGAINST EACH BLOCK
  logic                         q1_valid;
  QUERY_T                       q1_query;
  logic                         q2_valid;
  QUERY_T                       q2_query;
  scoreboard_t                  q2_board;
  logic        [SackBlocks-1:0] q2_inside;
  scoreboard_t                  query_board;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q1_valid <= 1'b0;
      q2_valid <= 1'b0;
    end else begin
      q1_valid <= query_take;
      q2_valid <= q1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    q1_query <= query_i;
  end

  assign query_board = (ram_data.valid && ram_data.gen == q1_query.conn.gen) ? ram_data.board : '0;

  always_ff @(posedge clk_i) begin
    q2_query <= q1_query;
    q2_board <= query_board;
    for (int i = 0; i < SackBlocks; i++) begin
      q2_inside[i] <= 3'(i) < query_board.count && $signed(q1_query.seq - query_board.block[i].left)
          >= 0 && $signed(query_board.block[i].right - q1_query.seq) > 0;
    end
  end

  // QUERY STAGE 2: SKIP THE HELD BLOCK
  logic        q3_valid;
  conn_ref_t   q3_conn;
  seq_t        q3_end;
  scoreboard_t q3_board;
  seq_t        q3_seq;
  seq_t        skip_seq;

  always_comb begin
    skip_seq = q2_query.seq;
    for (int i = SackBlocks - 1; i >= 0; i--) begin
      if (q2_inside[i]) skip_seq = q2_board.block[i].right;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q3_valid <= 1'b0;
    end else begin
      q3_valid <= q2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    q3_conn  <= q2_query.conn;
    q3_end   <= q2_query.end_seq;
    q3_board <= q2_board;
    q3_seq   <= skip_seq;
  end

  // QUERY STAGE 3: OFFSETS FROM THE NEW START
  logic                               q4_valid;
  conn_ref_t                          q4_conn;
  seq_t                               q4_end;
  scoreboard_t                        q4_board;
  seq_t                               q4_seq;
  logic        [SackBlocks-1:0][31:0] q4_offset;
  logic        [          31:0]       q4_end_offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q4_valid <= 1'b0;
    end else begin
      q4_valid <= q3_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    q4_conn       <= q3_conn;
    q4_end        <= q3_end;
    q4_board      <= q3_board;
    q4_seq        <= q3_seq;
    q4_end_offset <= q3_end - q3_seq;
    for (int i = 0; i < SackBlocks; i++) begin
      q4_offset[i] <= q3_board.block[i].left - q3_seq;
    end
  end

  // QUERY STAGE 4: NEAREST BLOCK AHEAD
  logic                                         q5_valid;
  conn_ref_t                                    q5_conn;
  seq_t                                         q5_end;
  scoreboard_t                                  q5_board;
  seq_t                                         q5_seq;
  logic                                         q5_past_end;
  logic        [SackBlocks-1:0]                 q5_ahead;
  logic        [SackBlocks-1:0][SackBlocks-1:0] q5_before;  // block i starts before block j

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q5_valid <= 1'b0;
    end else begin
      q5_valid <= q4_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    q5_conn     <= q4_conn;
    q5_end      <= q4_end;
    q5_board    <= q4_board;
    q5_seq      <= q4_seq;
    q5_past_end <= q4_end_offset[31] || q4_end_offset == '0;
    for (int i = 0; i < SackBlocks; i++) begin
      q5_ahead[i] <= 3'(i) < q4_board.count && !q4_offset[i][31] && q4_offset[i] != '0
          && q4_offset[i] < q4_end_offset;
      for (int j = 0; j < SackBlocks; j++) begin
        q5_before[i][j] <= q4_offset[i] < q4_offset[j] || (q4_offset[i] == q4_offset[j] && i <= j);
      end
    end
  end

  // QUERY STAGE 5: ANSWER
  seq_t hole_end;

  always_comb begin
    hole_end = q5_end;
    for (int i = 0; i < SackBlocks; i++) begin
      logic nearest;
      nearest = q5_ahead[i];
      for (int j = 0; j < SackBlocks; j++) begin
        if (j != i && q5_ahead[j] && !q5_before[i][j]) nearest = 1'b0;
      end
      if (nearest) hole_end = q5_board.block[i].left;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_o <= 1'b0;
    end else begin
      answer_valid_o <= q5_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    answer_o.conn    <= q5_conn;
    answer_o.seq     <= q5_past_end ? q5_end : q5_seq;
    answer_o.end_seq <= q5_past_end ? q5_end : hole_end;
    answer_o.board   <= q5_board;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_read_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && query_take))
  else $error("flt_rtx_sack: update and query read in one cycle");

  a_update_follows_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_i |-> up1_read)
  else $error("flt_rtx_sack: update without its read");

  a_board_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write |-> ram_write_data.board.count <= 3'(SackBlocks))
  else $error("flt_rtx_sack: more than four blocks");

  a_known_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {answer_valid_o, query_ready_o}
  ))
  else $error("flt_rtx_sack: unknown handshake");
`endif

endmodule
