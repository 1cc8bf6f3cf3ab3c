// Connection lookup: cuckoo table of exact tuples with a recent-connection cache.
module flt_lookup #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type req_t = flt_pkg::lookup_req_t,
    parameter type resp_t = flt_pkg::lookup_resp_t,
    parameter type cmd_t = flt_pkg::lookup_cmd_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  enable_i,
    output logic  init_done_o,
    input  logic  req_valid_i,
    output logic  req_ready_o,
    input  req_t  req_i,
    output logic  resp_valid_o,
    input  logic  resp_ready_i,
    output resp_t resp_o,
    input  logic  cmd_valid_i,
    output logic  cmd_ready_o,
    input  cmd_t  cmd_i,
    output logic  cmd_done_o,
    output logic  cmd_ok_o,
    output logic  cache_hit_o,
    output logic  stash_use_o,
    output logic  insert_fail_o
);

  import flt_lookup_pkg::*;

  localparam int unsigned Buckets = CFG.lookup_buckets;
  localparam int unsigned BucketBits = $clog2(Buckets);
  localparam int unsigned Slots = CFG.lookup_slots;
  localparam int unsigned StashEntries = CFG.lookup_stash;
  localparam int unsigned Candidates = Ways * Slots + StashEntries + 1;
  localparam int unsigned RespDepth = 8;  // covers the pipeline and the FIFO turnaround
  localparam int unsigned CreditBits = $clog2(RespDepth + 1);

  // RAM PORTS
  logic [Ways-1:0][Slots-1:0] ram_en;
  logic [Ways-1:0][Slots-1:0] ram_we;
  logic [Ways-1:0][BucketBits-1:0] ram_addr;
  entry_t [Ways-1:0][Slots-1:0] ram_wdata;
  entry_t [Ways-1:0][Slots-1:0] ram_rdata;

  logic [Ways-1:0][Slots-1:0] engine_en;
  logic [Ways-1:0][Slots-1:0] engine_we;
  logic [Ways-1:0][BucketBits-1:0] engine_addr;
  entry_t engine_wdata;

  // SLOTS AND INIT
  logic lookup_slot_q;  // RAM cycle of the lookup pipeline
  logic engine_slot;
  logic [BucketBits-1:0] sweep_q;
  logic init_done_q;

  // LOOKUP PIPELINE
  logic req_accept;
  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic s4_valid_q;
  logic s5_valid_q;
  req_t s1_req_q;
  req_t s2_req_q;
  req_t s3_req_q;
  req_t s4_req_q;
  req_t s5_req_q;
  chunk_match_t [1:0] s2_older_match_q;  // against the lookups in stages 3 and 5
  logic [1:0] s2_older_valid_q;
  logic s3_cache_hit_q;
  logic s4_cache_hit_q;
  logic s5_cache_hit_q;
  flt_pkg::conn_ref_t s3_cache_conn_q;
  flt_pkg::conn_ref_t s4_cache_conn_q;
  flt_pkg::conn_ref_t s5_cache_conn_q;
  logic s3_no_fill_q;
  logic s4_no_fill_q;
  logic s5_no_fill_q;
  chunk_match_t [Candidates-1:0] s5_match_q;
  logic [Candidates-1:0] s5_valid_vector_q;
  flt_pkg::conn_ref_t [Candidates-1:0] s5_conn_q;

  logic hash_valid;
  logic [Ways-1:0][BucketBits-1:0] hash_bucket;
  logic cache_hit;
  flt_pkg::conn_ref_t cache_conn;
  entry_t [Candidates-1:0] candidates;
  logic [Candidates-1:0] table_hit_vector;
  logic table_hit;
  flt_pkg::conn_ref_t table_conn;
  logic cache_fill;

  // ENGINE SIDE
  entry_t [StashEntries-1:0] stash;
  entry_t moving;
  logic invalidate;
  flt_pkg::tuple_t invalidate_tuple;

  // RESPONSES
  resp_t push_data;
  logic push_ready;
  logic [CreditBits-1:0] credit_q;
  logic [CreditBits-1:0] resp_count;
  logic [2:0] in_flight;
  logic resp_pop;

  assign init_done_o = init_done_q;
  assign engine_slot = init_done_q && !lookup_slot_q;

  // INIT SWEEP AND SLOT PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_slot_q <= 1'b0;
      sweep_q       <= '0;
      init_done_q   <= 1'b0;
    end else begin
      lookup_slot_q <= !lookup_slot_q;
      if (!init_done_q) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == BucketBits'(Buckets - 1)) init_done_q <= 1'b1;
      end
    end
  end

  // ACCEPT
  // A request is taken only three cycles ahead of a lookup RAM cycle, which
  // also limits the rate to one every two cycles.
  assign req_ready_o = init_done_q && enable_i && !lookup_slot_q && credit_q != '0;
  assign req_accept  = req_valid_i && req_ready_o;

  // STAGE 1 TO 3, HASH AND CACHE
  flt_lookup_hash #(
      .CFG(CFG)
  ) u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s1_valid_q),
      .tuple_i    (s1_req_q.tuple),
      .out_valid_o(hash_valid),
      .bucket_o   (hash_bucket)
  );

  flt_lookup_cache #(
      .CFG(CFG)
  ) u_cache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .probe_tuple_i     (s1_req_q.tuple),
      .hit_o             (cache_hit),
      .conn_o            (cache_conn),
      .fill_i            (cache_fill),
      .fill_tuple_i      (s5_req_q.tuple),
      .fill_conn_i       (table_conn),
      .invalidate_i      (invalidate),
      .invalidate_tuple_i(invalidate_tuple)
  );

  // STAGE 4 CANDIDATES
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        candidates[way*Slots+slot] = ram_rdata[way][slot];
      end
    end
    for (int unsigned k = 0; k < StashEntries; k++) begin
      candidates[Ways*Slots+k] = stash[k];
    end
    candidates[Candidates-1] = moving;
  end

  // STAGE 5 RESULT
  // Several candidates can hold the entry in motion, all with the same value.
  always_comb begin
    table_conn = '0;
    for (int unsigned c = 0; c < Candidates; c++) begin
      table_hit_vector[c] = s5_valid_vector_q[c] && (&s5_match_q[c]);
      if (table_hit_vector[c]) table_conn |= s5_conn_q[c];
    end
    table_hit      = |table_hit_vector;

    push_data      = '0;
    push_data.hit  = s5_cache_hit_q || table_hit;
    push_data.conn = s5_cache_hit_q ? s5_cache_conn_q : table_conn;
    push_data.tag  = s5_req_q.tag;
  end

  // A fill is dropped when a delete passed the lookup after its table read,
  // so the cache never keeps a removed tuple.
  assign cache_fill = s5_valid_q && !s5_cache_hit_q && table_hit && !s5_no_fill_q && !invalidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_accept;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_req_q <= req_i;

    s2_req_q <= s1_req_q;
    s2_older_match_q[0] <= chunk_equal(s1_req_q.tuple, s3_req_q.tuple);
    s2_older_match_q[1] <= chunk_equal(s1_req_q.tuple, s5_req_q.tuple);
    s2_older_valid_q <= {s5_valid_q, s3_valid_q};

    s3_req_q <= s2_req_q;
    s3_cache_hit_q <= cache_hit;
    s3_cache_conn_q <= cache_conn;
    s3_no_fill_q        <= (s2_older_valid_q[0] && (&s2_older_match_q[0])) ||
                           (s2_older_valid_q[1] && (&s2_older_match_q[1]));

    s4_req_q <= s3_req_q;
    s4_cache_hit_q <= s3_cache_hit_q;
    s4_cache_conn_q <= s3_cache_conn_q;
    s4_no_fill_q <= s3_no_fill_q || invalidate;

    s5_req_q <= s4_req_q;
    s5_cache_hit_q <= s4_cache_hit_q;
    s5_cache_conn_q <= s4_cache_conn_q;
    s5_no_fill_q <= s4_no_fill_q || invalidate;
    for (int unsigned c = 0; c < Candidates; c++) begin
      s5_match_q[c]        <= chunk_equal(candidates[c].tuple, s4_req_q.tuple);
      s5_valid_vector_q[c] <= candidates[c].valid;
      s5_conn_q[c]         <= candidates[c].conn;
    end
  end

  // ENGINE
  flt_lookup_engine #(
      .CFG  (CFG),
      .cmd_t(cmd_t)
  ) u_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_i          (init_done_q && enable_i),
      .engine_slot_i     (engine_slot),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .done_o            (cmd_done_o),
      .ok_o              (cmd_ok_o),
      .ram_en_o          (engine_en),
      .ram_we_o          (engine_we),
      .ram_addr_o        (engine_addr),
      .ram_wdata_o       (engine_wdata),
      .ram_rdata_i       (ram_rdata),
      .stash_o           (stash),
      .moving_o          (moving),
      .invalidate_o      (invalidate),
      .invalidate_tuple_o(invalidate_tuple),
      .stash_use_o       (stash_use_o),
      .insert_fail_o     (insert_fail_o)
  );

  // BUCKET RAMS
  // One RAM per way and slot, so a move or a delete writes one whole entry.
  for (genvar way = 0; way < Ways; way++) begin : g_way
    always_comb begin
      if (!init_done_q) begin
        ram_addr[way] = sweep_q;
      end else if (lookup_slot_q) begin
        ram_addr[way] = hash_bucket[way];
      end else begin
        ram_addr[way] = engine_addr[way];
      end
    end

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      always_comb begin
        if (!init_done_q) begin
          ram_en[way][slot]    = 1'b1;
          ram_we[way][slot]    = 1'b1;
          ram_wdata[way][slot] = '0;
        end else if (lookup_slot_q) begin
          ram_en[way][slot]    = s3_valid_q && !s3_cache_hit_q;
          ram_we[way][slot]    = 1'b0;
          ram_wdata[way][slot] = '0;
        end else begin
          ram_en[way][slot]    = engine_en[way][slot];
          ram_we[way][slot]    = engine_we[way][slot];
          ram_wdata[way][slot] = engine_wdata;
        end
      end

      flt_ram_sp #(
          .DEPTH(Buckets),
          .WIDTH($bits(entry_t))
      ) u_ram (
          .clk_i  (clk_i),
          .en_i   (ram_en[way][slot]),
          .we_i   (ram_we[way][slot]),
          .addr_i (ram_addr[way]),
          .wdata_i(ram_wdata[way][slot]),
          .rdata_o(ram_rdata[way][slot])
      );
    end
  end

  // RESPONSES
  flt_fifo #(
      .T    (resp_t),
      .DEPTH(RespDepth)
  ) u_resp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s5_valid_q),
      .in_ready_o (push_ready),
      .in_data_i  (push_data),
      .out_valid_o(resp_valid_o),
      .out_ready_i(resp_ready_i),
      .out_data_o (resp_o),
      .count_o    (resp_count)
  );

  assign resp_pop = resp_valid_o && resp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditBits'(RespDepth);
    end else begin
      credit_q <= credit_q - CreditBits'(req_accept) + CreditBits'(resp_pop);
    end
  end

  assign cache_hit_o = s3_valid_q && s3_cache_hit_q;

  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q) + 3'(s4_valid_q) +
                     3'(s5_valid_q);

  // ASSERTIONS
  a_one_lookup_per_two_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_accept |=> !req_accept)
  else $error("flt_lookup: two lookups in consecutive cycles");

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("flt_lookup: request changed before it was accepted");

  a_resp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_valid_o && !resp_ready_i |=> resp_valid_o && $stable(
      resp_o
  ))
  else $error("flt_lookup: response changed while stalled");

  a_push_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s5_valid_q |-> push_ready)
  else $error("flt_lookup: response FIFO full");

  a_credit_balance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(credit_q) + 32'(resp_count) + 32'(in_flight) == RespDepth)
  else $error("flt_lookup: response credits out of balance");

  a_read_in_lookup_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> lookup_slot_q && hash_valid)
  else $error("flt_lookup: table read outside the lookup slot");

  a_stage_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> !s2_valid_q && !s4_valid_q)
  else $error("flt_lookup: lookups closer than two cycles");

  a_nothing_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_q |-> !req_ready_o && !cmd_ready_o)
  else $error("flt_lookup: request taken during the init sweep");

endmodule
