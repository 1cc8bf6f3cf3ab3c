// Dynamic-threshold admission with per-connection held counts per pool.
module flt_bufmgr_admit #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type req_t = flt_bufmgr_ext_pkg::admit_req_t,
    parameter type rsp_t = flt_bufmgr_ext_pkg::admit_rsp_t,
    parameter type update_t = flt_bufmgr_ext_pkg::hold_update_t,
    parameter type move_t = flt_bufmgr_ext_pkg::hold_move_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    output logic                                            init_done_o,
    // ADMIT register and pool state
    input  logic                       [               2:0] admit_log2_i,
    input  flt_bufmgr_ext_pkg::count_t [flt_pkg::Pools-1:0] free_count_i,
    // decisions
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  req_t                                            req_i,
    output logic                                            rsp_valid_o,
    output rsp_t                                            rsp_o,
    // island buffers joining or leaving
    input  logic                                            update_valid_i,
    output logic                                            update_ready_o,
    input  update_t                                         update_i,
    // holder list moves, room for three
    output logic                                            move_valid_o,
    input  logic                                            move_ready_i,
    output move_t                                           move_o
);

  import flt_pkg::*;
  import flt_bufmgr_ext_pkg::*;

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned WordBits = Pools * CountBits;
  localparam int unsigned ScaledBits = CountBits + 3;

  typedef logic [AddrBits-1:0] addr_t;
  typedef count_t [Pools-1:0] word_t;
  typedef logic [ScaledBits-1:0] scaled_t;

  typedef struct packed {
    logic     decision;
    conn_id_t id;
    gen_t     gen;
    pool_t    pool;
    logic     up;
  } op_t;

  // INIT
  // The count RAM is cleared after reset, one word a cycle.
  logic  init_busy_q;
  addr_t init_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_addr_q <= '0;
      init_done_o <= 1'b0;
    end else if (init_busy_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (32'(init_addr_q) == Depth - 1) begin
        init_busy_q <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // ISSUE
  // Decisions come at most every other cycle and take the read port first.
  // Updates use the other cycles, while the holder lists have room.
  logic decision_last_q;
  logic take_decision;
  logic take_update;
  op_t  issue;

  assign req_ready_o    = init_done_o && !decision_last_q;
  assign take_decision  = req_valid_i && req_ready_o;
  assign update_ready_o = init_done_o && move_ready_i && !take_decision;
  assign take_update    = update_valid_i && update_ready_o;

  always_comb begin
    issue = '0;
    if (take_decision) begin
      issue.decision = 1'b1;
      issue.id       = req_i.conn;
      issue.pool     = req_i.pool;
    end else begin
      issue.id   = update_i.conn.id;
      issue.gen  = update_i.conn.gen;
      issue.pool = update_i.pool;
      issue.up   = update_i.up;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_last_q <= 1'b0;
    end else begin
      decision_last_q <= take_decision;
    end
  end

  // COUNT RAM
  logic                    read_valid_q;
  op_t                     read_q;
  logic     [WordBits-1:0] read_word;
  logic                    write_en;
  addr_t                   write_addr;
  word_t                   write_word;
  logic                    forward_valid_q;
  conn_id_t                forward_id_q;
  word_t                   forward_word_q;
  word_t                   word;
  count_t                  held;
  count_t                  updated;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(WordBits)
  ) u_counts (
      .clk_i    (clk_i),
      .rd_en_i  (take_decision || take_update),
      .rd_addr_i(addr_t'(issue.id)),
      .rd_data_o(read_word),
      .wr_en_i  (write_en),
      .wr_addr_i(write_addr),
      .wr_data_i(WordBits'(write_word))
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      forward_valid_q <= 1'b0;
    end else begin
      read_valid_q    <= take_decision || take_update;
      forward_valid_q <= read_valid_q && !read_q.decision;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_decision || take_update) read_q <= issue;
    if (read_valid_q && !read_q.decision) begin
      forward_id_q   <= read_q.id;
      forward_word_q <= write_word;
    end
  end

  // UPDATE
  // The RAM returns the old word for a read beside a write of the same
  // connection, so the last written word is forwarded.
  always_comb begin
    word = word_t'(read_word);
    if (forward_valid_q && forward_id_q == read_q.id) word = forward_word_q;
    held    = word[read_q.pool];
    updated = read_q.up ? held + 1'b1 : held - 1'b1;
    if (!read_q.up && held == '0) updated = held;
    write_word = word;
    write_word[read_q.pool] = updated;
    write_en = init_busy_q || (read_valid_q && !read_q.decision);
    write_addr = init_busy_q ? init_addr_q : addr_t'(read_q.id);
    if (init_busy_q) write_word = '0;
  end

  // DECISION
  // c = 2^k. For k >= 0 the free count is shifted up, and for k < 0 the held
  // count is shifted up instead, so the rule needs no divide and no rounding.
  // Codes -4 and -3 act as -2.
  logic    [1:0] shift;
  logic          shift_held;
  scaled_t       scaled_held;
  scaled_t       scaled_free;

  always_comb begin
    shift_held = admit_log2_i[2];
    unique case (admit_log2_i)
      3'b111:                 shift = 2'd1;
      3'b110, 3'b101, 3'b100: shift = 2'd2;
      default:                shift = admit_log2_i[1:0];
    endcase
    scaled_held = shift_held ? ScaledBits'(held) << shift : ScaledBits'(held);
    scaled_free = shift_held ? ScaledBits'(free_count_i[read_q.pool])
                             : ScaledBits'(free_count_i[read_q.pool]) << shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o  <= 1'b0;
      move_valid_o <= 1'b0;
    end else begin
      rsp_valid_o  <= read_valid_q && read_q.decision;
      move_valid_o <= read_valid_q && !read_q.decision && (read_q.up || held != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q && read_q.decision) begin
      rsp_o.conn  <= read_q.id;
      rsp_o.pool  <= read_q.pool;
      rsp_o.held  <= held;
      rsp_o.admit <= scaled_held < scaled_free;
    end
    if (read_valid_q && !read_q.decision) begin
      move_o.conn <= '{gen: read_q.gen, id: read_q.id};
      move_o.pool <= read_q.pool;
      move_o.from <= held;
      move_o.up   <= read_q.up;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (Depth >= 2 && 2 ** AddrBits == Depth)
    else $fatal(1, "flt_bufmgr_admit: conn_count must be a power of two");
  end

  a_decision_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_decision |=> !take_decision)
  else $error("flt_bufmgr_admit: two decisions in consecutive cycles");

  a_no_traffic_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !req_ready_o && !update_ready_o)
  else $error("flt_bufmgr_admit: ready before the count RAM is cleared");

  a_pool_exists :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take_decision || take_update) |-> 32'(issue.pool) < Pools)
  else $error("flt_bufmgr_admit: pool %0d does not exist", issue.pool);

  a_release_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q && !read_q.decision && !read_q.up |-> held != '0)
  else $error("flt_bufmgr_admit: release of connection %0d with nothing held", read_q.id);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_valid_q && !read_q.decision && read_q.up |-> 32'(held) < CFG.buf_count)
  else $error("flt_bufmgr_admit: connection %0d holds every buffer", read_q.id);

  a_rsp_two_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_decision |=> ##1 rsp_valid_o)
  else $error("flt_bufmgr_admit: decision response late");
`endif

endmodule
