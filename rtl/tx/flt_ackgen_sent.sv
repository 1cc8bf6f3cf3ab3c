// Newest ACK number and window sent in a data segment, per connection.
module flt_ackgen_sent #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input logic clk_i,
    input logic rst_ni,

    // DATA SEGMENTS WHOSE FIRST BEAT WAS TAKEN
    input logic [1:0] departed_valid_i,
    input flt_pkg::conn_ref_t [1:0] departed_conn_i,
    input flt_pkg::seq_t [1:0] departed_ack_i,
    input logic [1:0][15:0] departed_window_i,
    input logic [1:0] departed_ts_valid_i,  // the segment carries a TSval
    input logic [1:0][31:0] departed_ts_i,

    // TEMPLATE WRITES
    input logic              clear_valid_i,
    input flt_pkg::conn_id_t clear_conn_i,

    // RECORDS THAT ARRIVE AS DEPARTURES IN THE NEXT CYCLE
    input logic [1:0] coming_valid_i,
    input flt_pkg::conn_ref_t [1:0] coming_conn_i,

    // LOOKUP
    // The answer comes the cycle after the read, as two records in the form
    // of departures. Lane 1 is used only for the departures of that cycle.
    input  logic                          rd_valid_i,
    input  flt_pkg::conn_id_t             rd_conn_i,
    output logic               [1:0]      newest_valid_o,
    output flt_pkg::conn_ref_t [1:0]      newest_conn_o,
    output flt_pkg::seq_t      [1:0]      newest_ack_o,
    output logic               [1:0][15:0] newest_window_o,
    output logic               [1:0]      newest_ts_valid_o,
    output logic               [1:0][31:0] newest_ts_o
);

  import flt_pkg::*;

  typedef struct packed {
    gen_t        gen;
    seq_t        ack;
    logic [15:0] window;
    logic        ts_valid;
    logic [31:0] ts_val;
  } sent_t;

  typedef logic [AddrBits-1:0] addr_t;

  // LATEST DEPARTURE
  // Both paths report in one cycle only for one connection, and then the
  // newer values are kept.
  logic  latest_valid;
  logic  latest_path;
  addr_t latest_addr;
  sent_t latest;

  assign latest_valid = departed_valid_i != '0;
  assign latest_path = departed_valid_i[1] && (!departed_valid_i[0] || flt_ackgen_pkg::fields_ahead(
      departed_ack_i[1], departed_window_i[1], departed_ack_i[0], departed_window_i[0]
  ));
  assign latest_addr = departed_conn_i[departed_valid_i[0] ? 0 : 1].id[AddrBits-1:0];
  assign latest.gen = departed_conn_i[latest_path].gen;
  assign latest.ack = departed_ack_i[latest_path];
  assign latest.window = departed_window_i[latest_path];
  assign latest.ts_valid = departed_ts_valid_i[latest_path];
  assign latest.ts_val = departed_ts_i[latest_path];

  // VALUES
  sent_t ram_data;

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(sent_t))
  ) u_values (
      .clk_i    (clk_i),
      .rd_en_i  (rd_valid_i),
      .rd_addr_i(rd_conn_i[AddrBits-1:0]),
      .rd_data_o(ram_data),
      .wr_en_i  (latest_valid),
      .wr_addr_i(latest_addr),
      .wr_data_i(latest)
  );

  // KNOWN BITS
  // A template write clears the bit after a departure of the same cycle,
  // and a read of that cycle already sees it cleared.
  logic [CFG.conn_count-1:0] known_q;
  logic                      read_cleared;

  assign read_cleared = clear_valid_i && clear_conn_i[AddrBits-1:0] == rd_conn_i[AddrBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else begin
      if (latest_valid) known_q[latest_addr] <= 1'b1;
      if (clear_valid_i) known_q[clear_conn_i[AddrBits-1:0]] <= 1'b0;
    end
  end

  // READ
  // The RAM returns the old word for a departure in the read cycle, so that
  // departure is kept beside it. The departures of the answer cycle are newer
  // still and are answered as they are, because departures of one connection
  // never go back. Whether they hit is decided from the records one cycle
  // ahead, so the answer select comes from a flop.
  logic       read_q;
  logic       read_known_q;
  logic       bypass_q;
  logic [1:0] hit_q;
  addr_t      read_addr_q;
  sent_t      bypass_data_q;
  sent_t      stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_known_q <= 1'b0;
      bypass_q     <= 1'b0;
      hit_q        <= '0;
    end else begin
      read_q       <= rd_valid_i;
      read_known_q <= known_q[rd_conn_i[AddrBits-1:0]] && !read_cleared;
      bypass_q     <= latest_valid && latest_addr == rd_conn_i[AddrBits-1:0] && !read_cleared;
      for (int unsigned p = 0; p < 2; p++) begin
        hit_q[p] <= rd_valid_i && coming_valid_i[p]
                    && coming_conn_i[p].id[AddrBits-1:0] == rd_conn_i[AddrBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) read_addr_q <= rd_conn_i[AddrBits-1:0];
    bypass_data_q <= latest;
  end

  assign stored = bypass_q ? bypass_data_q : ram_data;

  always_comb begin
    if (hit_q != '0) begin
      newest_valid_o    = departed_valid_i & hit_q;
      newest_conn_o     = departed_conn_i;
      newest_ack_o      = departed_ack_i;
      newest_window_o   = departed_window_i;
      newest_ts_valid_o = departed_ts_valid_i;
      newest_ts_o       = departed_ts_i;
    end else begin
      newest_valid_o    = {1'b0, read_q && (bypass_q || read_known_q)};
      newest_conn_o     = {2{conn_ref_t'{gen: stored.gen, id: conn_id_t'(read_addr_q)}}};
      newest_ack_o      = {2{stored.ack}};
      newest_window_o   = {2{stored.window}};
      newest_ts_valid_o = {2{stored.ts_valid}};
      newest_ts_o       = {2{stored.ts_val}};
    end
  end

  // ASSERTIONS
  initial begin
    assert (CFG.conn_count >= 2 && CFG.conn_count == 2 ** AddrBits && AddrBits <= ConnBits)
    else $fatal(1, "flt_ackgen_sent: conn_count must be a power of two up to 2^%0d", ConnBits);
  end

  one_connection_departs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    departed_valid_i == 2'b11 |-> departed_conn_i[0].id == departed_conn_i[1].id);

  records_become_departures :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    departed_valid_i == $past(coming_valid_i));

  connection_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_valid_i |-> 32'(rd_conn_i) < CFG.conn_count)
    and (clear_valid_i |-> 32'(clear_conn_i) < CFG.conn_count)
    and (departed_valid_i[0] |-> 32'(departed_conn_i[0].id) < CFG.conn_count)
    and (departed_valid_i[1] |-> 32'(departed_conn_i[1].id) < CFG.conn_count));

endmodule
