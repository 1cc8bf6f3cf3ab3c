// Recent-connection cache in front of the cuckoo table.
module flt_lookup_cache #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  flt_pkg::tuple_t    probe_tuple_i,      // compared in this cycle
    output logic               hit_o,              // result of the previous cycle's probe
    output flt_pkg::conn_ref_t conn_o,
    input  logic               fill_i,
    input  flt_pkg::tuple_t    fill_tuple_i,
    input  flt_pkg::conn_ref_t fill_conn_i,
    input  logic               invalidate_i,
    input  flt_pkg::tuple_t    invalidate_tuple_i
);

  import flt_lookup_pkg::*;

  localparam int unsigned Entries = CFG.lookup_cache;
  localparam int unsigned IndexBits = $clog2(Entries);

  logic               [  Entries-1:0] valid_q;
  flt_pkg::tuple_t    [  Entries-1:0] tuple_q;
  flt_pkg::conn_ref_t [  Entries-1:0] conn_q;
  logic               [IndexBits-1:0] victim_q;  // round-robin replacement

  logic               [  Entries-1:0] probe_valid_q;
  chunk_match_t       [  Entries-1:0] probe_match_q;
  logic               [  Entries-1:0] replaced_q;  // filled in the previous cycle
  logic                               invalidate_q;
  chunk_match_t       [  Entries-1:0] invalidate_match_q;

  logic               [  Entries-1:0] hit_vector;
  logic               [  Entries-1:0] fill_select;
  logic               [  Entries-1:0] clear_select;
  logic                               free_found;
  logic               [IndexBits-1:0] free_index;
  logic               [IndexBits-1:0] fill_index;

  // PROBE
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      probe_match_q[e]      <= chunk_equal(tuple_q[e], probe_tuple_i);
      invalidate_match_q[e] <= chunk_equal(tuple_q[e], invalidate_tuple_i);
    end
  end

  // An entry refilled since the probe holds a different tuple, so its match
  // is dropped; the lookup then goes to the table.
  always_comb begin
    conn_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      hit_vector[e] = probe_valid_q[e] && (&probe_match_q[e]) && !replaced_q[e];
      if (hit_vector[e]) conn_o |= conn_q[e];
    end
    hit_o = |hit_vector;
  end

  // FILL AND INVALIDATE
  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_found = 1'b1;
        free_index = IndexBits'(e);
      end
    end
    fill_index  = free_found ? free_index : victim_q;
    fill_select = fill_i ? (Entries'(1) << fill_index) : '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      clear_select[e] = invalidate_q && (&invalidate_match_q[e]) && !replaced_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      victim_q      <= '0;
      probe_valid_q <= '0;
      replaced_q    <= '0;
      invalidate_q  <= 1'b0;
    end else begin
      valid_q       <= (valid_q & ~clear_select) | fill_select;
      probe_valid_q <= valid_q;
      replaced_q    <= fill_select;
      invalidate_q  <= invalidate_i;
      if (fill_i && !free_found) begin
        victim_q <= victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (fill_select[e]) begin
        tuple_q[e] <= fill_tuple_i;
        conn_q[e]  <= fill_conn_i;
      end
    end
  end

  // ASSERTIONS
  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_vector))
  else $error("flt_lookup_cache: several entries hit");

  // Entries change only by fills, so checking each fill keeps every tuple cached once.
  for (genvar e = 0; e < Entries; e++) begin : g_unique
    a_fill_unique :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_i && valid_q[e] |-> tuple_q[e] != fill_tuple_i)
    else $error("flt_lookup_cache: tuple filled while entry %0d holds it", e);
  end

endmodule
