// Newest TSval sent per connection, answered beside placement's ACK number.
module flt_tso_stamp #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input logic clk_i,
    input logic rst_ni,

    // FRAMES WHOSE FIRST BEAT WAS TAKEN, AT MOST ONE A CYCLE
    input logic                      sent_valid_i,
    // The sum of the two halves is for the frames that are passed
    // verilator lint_off UNUSEDSIGNAL
    input flt_tso_pkg::tso_ts_sent_t sent_i,
    // verilator lint_on UNUSEDSIGNAL

    // SEND CONTEXT WRITES
    input logic              clear_valid_i,
    input flt_pkg::conn_id_t clear_conn_i,

    // LOOKUP
    input  logic                        lookup_valid_i,
    input  flt_pkg::conn_ref_t          lookup_i,
    output flt_tso_pkg::tso_ts_answer_t answer_o        // three cycles after the lookup
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  typedef logic [AddrBits-1:0] addr_t;

  typedef struct packed {
    gen_t        gen;
    logic [31:0] ts_val;
  } entry_t;

  // TABLE
  entry_t sent_entry;
  addr_t  sent_addr;
  entry_t ram_data;

  assign sent_entry = '{gen: sent_i.conn.gen, ts_val: sent_i.ts_val};
  assign sent_addr  = sent_i.conn.id[AddrBits-1:0];

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(entry_t))
  ) u_values (
      .clk_i    (clk_i),
      .rd_en_i  (lookup_valid_i),
      .rd_addr_i(lookup_i.id[AddrBits-1:0]),
      .rd_data_o(ram_data),
      .wr_en_i  (sent_valid_i),
      .wr_addr_i(sent_addr),
      .wr_data_i(sent_entry)
  );

  // KNOWN BITS
  // A context write clears the bit after a departure of the same cycle.
  logic [CFG.conn_count-1:0] known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      if (sent_valid_i) known_q[sent_addr] <= 1'b1;
      if (clear_valid_i) known_q[clear_conn_i[AddrBits-1:0]] <= 1'b0;
    end
  end

  // ANSWER
  // The RAM returns the old word for a departure in the read cycle, so that
  // one is kept beside the read. Departures up to the cycle before the answer
  // are then taken in, one compare a cycle, because frames start at least
  // two cycles apart.
  function automatic logic hits(conn_ref_t conn);
    return sent_valid_i && sent_i.conn == conn;
  endfunction

  logic           read_known_q;
  conn_ref_t      read_conn_q;
  logic           early_q;  // departure of the read cycle
  logic    [31:0] early_ts_q;
  tso_ts_answer_t first;
  tso_ts_answer_t first_q;
  conn_ref_t      first_conn_q;
  tso_ts_answer_t second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_known_q <= 1'b0;
      early_q      <= 1'b0;
    end else begin
      read_known_q <= known_q[lookup_i.id[AddrBits-1:0]]
                      && !(clear_valid_i && clear_conn_i[AddrBits-1:0] == lookup_i.id[AddrBits-1:0]);
      early_q      <= lookup_valid_i && hits(lookup_i);
    end
  end

  always_ff @(posedge clk_i) begin
    read_conn_q <= lookup_i;
    early_ts_q  <= sent_i.ts_val;
  end

  always_comb begin
    logic        stored;
    logic        newer;
    logic [31:0] news;
    stored = read_known_q && ram_data.gen == read_conn_q.gen;
    newer  = early_q || hits(read_conn_q);
    news   = early_q ? early_ts_q : sent_i.ts_val;
    first  = '{known: stored, ts_val: ram_data.ts_val};
    if (newer && (!stored || ts_later(news, ram_data.ts_val))) first = '{known: 1'b1, ts_val: news};
  end

  always_ff @(posedge clk_i) begin
    first_q      <= first;
    first_conn_q <= read_conn_q;
  end

  always_comb begin
    second = first_q;
    if (hits(first_conn_q) && (!first_q.known || ts_later(sent_i.ts_val, first_q.ts_val))) begin
      second = '{known: 1'b1, ts_val: sent_i.ts_val};
    end
  end

  always_ff @(posedge clk_i) begin
    answer_o <= second;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.conn_count >= 2 && CFG.conn_count == 2 ** AddrBits && AddrBits <= ConnBits)
    else $fatal(1, "flt_tso_stamp: conn_count must be a power of two up to 2^%0d", ConnBits);
  end

  connection_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lookup_valid_i |-> 32'(lookup_i.id) < CFG.conn_count)
    and (sent_valid_i |-> 32'(sent_i.conn.id) < CFG.conn_count)
    and (clear_valid_i |-> 32'(clear_conn_i) < CFG.conn_count));
`endif

endmodule
