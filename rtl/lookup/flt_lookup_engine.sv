// Insert and delete engine of the cuckoo table, with the stash.
module flt_lookup_engine #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type cmd_t = flt_pkg::lookup_cmd_t,
    localparam int unsigned BucketBits = $clog2(CFG.lookup_buckets),
    localparam int unsigned Slots = CFG.lookup_slots,
    localparam int unsigned StashEntries = CFG.lookup_stash
) (
    input logic clk_i,
    input logic rst_ni,
    input logic accept_i,  // init done and enabled
    input logic engine_slot_i,  // the RAMs belong to the engine
    input logic cmd_valid_i,
    output logic cmd_ready_o,
    input cmd_t cmd_i,
    output logic done_o,
    output logic ok_o,
    output logic [flt_lookup_pkg::Ways-1:0][Slots-1:0] ram_en_o,
    output logic [flt_lookup_pkg::Ways-1:0][Slots-1:0] ram_we_o,
    output logic [flt_lookup_pkg::Ways-1:0][BucketBits-1:0] ram_addr_o,
    output flt_lookup_pkg::entry_t ram_wdata_o,
    input flt_lookup_pkg::entry_t [flt_lookup_pkg::Ways-1:0][Slots-1:0] ram_rdata_i,
    output flt_lookup_pkg::entry_t [StashEntries-1:0] stash_o,
    output flt_lookup_pkg::entry_t moving_o,
    output logic invalidate_o,
    output flt_pkg::tuple_t invalidate_tuple_o,
    output logic stash_use_o,
    output logic insert_fail_o
);

  import flt_lookup_pkg::*;

  localparam int unsigned Moves = CFG.lookup_moves;
  localparam int unsigned MoveBits = $clog2(Moves);
  localparam int unsigned LengthBits = $clog2(Moves + 1);
  localparam int unsigned SlotBits = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned StashBits = (StashEntries > 1) ? $clog2(StashEntries) : 1;

  typedef logic [BucketBits-1:0] bucket_t;
  typedef logic [SlotBits-1:0] slot_t;

  typedef enum logic [3:0] {
    ENG_IDLE,
    ENG_HASH,
    ENG_HOME_READ,
    ENG_HOME_WAIT,
    ENG_HOME_CHECK,
    ENG_WALK_HASH,
    ENG_WALK_READ,
    ENG_WALK_WAIT,
    ENG_APPLY_READ,
    ENG_APPLY_LATCH,
    ENG_APPLY_WRITE,
    ENG_WRITE
  } state_e;

  state_e state_q;

  // COMMAND
  flt_pkg::lookup_op_e op_q;
  flt_pkg::tuple_t tuple_q;
  flt_pkg::conn_ref_t conn_q;
  entry_t new_entry;

  // HASH
  logic hash_start_q;
  flt_pkg::tuple_t hash_tuple;
  logic hash_valid;
  logic [Ways-1:0][BucketBits-1:0] hash_bucket;
  bucket_t [Ways-1:0] home_q;

  // HOME BUCKETS
  chunk_match_t [Ways-1:0][Slots-1:0] slot_match_q;
  logic [Ways-1:0][Slots-1:0] slot_valid_q;
  chunk_match_t [StashEntries-1:0] stash_match_q;
  logic [Ways-1:0][Slots-1:0] slot_hit;
  logic [StashEntries-1:0] stash_hit;
  logic [Ways-1:0] way_free;

  // PATH
  logic start_way_q;
  slot_t start_slot_q;
  flt_pkg::tuple_t victim_q;
  logic walk_way_q;  // way of the bucket being examined
  bucket_t walk_bucket_q;
  logic [Slots-1:0] on_path_q;
  logic [Slots-1:0] on_path;
  logic [Moves-1:0] path_way_q;
  bucket_t [Moves-1:0] path_bucket_q;
  slot_t [Moves-1:0] path_slot_q;
  logic [LengthBits-1:0] path_length_q;
  logic [MoveBits-1:0] apply_index_q;
  logic [MoveBits-1:0] next_index;
  slot_t free_slot_q;

  // WRITE TARGET
  logic write_way_q;
  bucket_t write_bucket_q;
  slot_t write_slot_q;

  // STASH AND MOVING ENTRY
  entry_t [StashEntries-1:0] stash_q;
  entry_t moving_q;
  logic moving_valid_q;
  logic stash_free;
  logic [StashBits-1:0] stash_free_index;

  logic [15:0] lfsr_q;

  logic accept;
  logic walk_free;
  slot_t walk_free_slot;
  logic [Slots-1:0] walk_candidates;
  slot_t walk_pick;
  logic stash_hit_any;

  assign accept      = cmd_valid_i && cmd_ready_o;
  assign cmd_ready_o = accept_i && state_q == ENG_IDLE;
  assign new_entry   = '{valid: 1'b1, conn: conn_q, tuple: tuple_q};

  // HASH UNIT
  assign hash_tuple  = (state_q == ENG_HASH) ? tuple_q : victim_q;

  flt_lookup_hash #(
      .CFG(CFG)
  ) u_hash (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hash_start_q),
      .tuple_i    (hash_tuple),
      .out_valid_o(hash_valid),
      .bucket_o   (hash_bucket)
  );

  // HOME CHECK
  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        slot_hit[way][slot] = slot_valid_q[way][slot] && (&slot_match_q[way][slot]);
      end
      way_free[way] = !(&slot_valid_q[way]);
    end
    for (int unsigned k = 0; k < StashEntries; k++) begin
      stash_hit[k] = stash_q[k].valid && (&stash_match_q[k]);
    end
    stash_hit_any = |stash_hit;
  end

  always_comb begin
    stash_free       = 1'b0;
    stash_free_index = '0;
    for (int k = StashEntries - 1; k >= 0; k--) begin
      if (!stash_q[k].valid) begin
        stash_free       = 1'b1;
        stash_free_index = StashBits'(k);
      end
    end
  end

  // WALK STEP
  // The slots already on the path hold other entries once the path is
  // applied, so they are never chosen again.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      on_path[slot] = 1'b0;
      for (int unsigned i = 0; i < Moves; i++) begin
        if (LengthBits'(i) < path_length_q && path_way_q[i] != walk_way_q &&
            path_bucket_q[i] == hash_bucket[!walk_way_q] && path_slot_q[i] == slot_t'(slot)) begin
          on_path[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    walk_free       = 1'b0;
    walk_free_slot  = '0;
    walk_candidates = ~on_path_q;
    walk_pick       = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!ram_rdata_i[walk_way_q][slot].valid) begin
        walk_free      = 1'b1;
        walk_free_slot = slot_t'(slot);
      end
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (walk_candidates[slot]) walk_pick = slot_t'(slot);
    end
    if (Slots > 1 && walk_candidates[lfsr_q[SlotBits-1:0]]) begin
      walk_pick = slot_t'(lfsr_q[SlotBits-1:0]);
    end
  end

  assign next_index = apply_index_q + 1'b1;

  // RAM ACCESS
  always_comb begin
    ram_en_o    = '0;
    ram_we_o    = '0;
    ram_addr_o  = '0;
    ram_wdata_o = new_entry;
    if (engine_slot_i) begin
      case (state_q)
        ENG_HOME_READ: begin
          for (int unsigned way = 0; way < Ways; way++) begin
            ram_en_o[way]   = '1;
            ram_addr_o[way] = home_q[way];
          end
        end
        ENG_WALK_READ: begin
          ram_en_o[walk_way_q]   = '1;
          ram_addr_o[walk_way_q] = walk_bucket_q;
        end
        ENG_APPLY_READ: begin
          ram_en_o[path_way_q[apply_index_q]][path_slot_q[apply_index_q]] = 1'b1;
          ram_addr_o[path_way_q[apply_index_q]] = path_bucket_q[apply_index_q];
        end
        ENG_APPLY_WRITE: begin
          ram_wdata_o = moving_q;
          if (LengthBits'(apply_index_q) == path_length_q - 1'b1) begin
            ram_en_o[walk_way_q][free_slot_q] = 1'b1;
            ram_we_o[walk_way_q][free_slot_q] = 1'b1;
            ram_addr_o[walk_way_q]            = walk_bucket_q;
          end else begin
            ram_en_o[path_way_q[next_index]][path_slot_q[next_index]] = 1'b1;
            ram_we_o[path_way_q[next_index]][path_slot_q[next_index]] = 1'b1;
            ram_addr_o[path_way_q[next_index]] = path_bucket_q[next_index];
          end
        end
        ENG_WRITE: begin
          if (op_q == flt_pkg::LOOKUP_DELETE) ram_wdata_o = '0;
          ram_en_o[write_way_q][write_slot_q] = 1'b1;
          ram_we_o[write_way_q][write_slot_q] = 1'b1;
          ram_addr_o[write_way_q]             = write_bucket_q;
        end
        default: ;
      endcase
    end
  end

  // A delete clears the cache in the cycle the entry leaves the table or stash.
  assign invalidate_tuple_o = tuple_q;
  assign invalidate_o = op_q == flt_pkg::LOOKUP_DELETE &&
                        ((state_q == ENG_WRITE && engine_slot_i) ||
                         (state_q == ENG_HOME_CHECK && !(|slot_hit) && stash_hit_any));

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ENG_IDLE;
      hash_start_q   <= 1'b0;
      done_o         <= 1'b0;
      ok_o           <= 1'b0;
      stash_use_o    <= 1'b0;
      insert_fail_o  <= 1'b0;
      path_length_q  <= '0;
      path_way_q     <= '0;
      path_bucket_q  <= '0;
      path_slot_q    <= '0;
      walk_way_q     <= 1'b0;
      walk_bucket_q  <= '0;
      on_path_q      <= '0;
      free_slot_q    <= '0;
      apply_index_q  <= '0;
      moving_valid_q <= 1'b0;
      for (int unsigned k = 0; k < StashEntries; k++) begin
        stash_q[k] <= '0;
      end
      lfsr_q <= 16'hACE1;
    end else begin
      hash_start_q  <= 1'b0;
      done_o        <= 1'b0;
      ok_o          <= 1'b0;
      stash_use_o   <= 1'b0;
      insert_fail_o <= 1'b0;
      lfsr_q        <= {1'b0, lfsr_q[15:1]} ^ (lfsr_q[0] ? 16'hB400 : 16'h0000);

      case (state_q)
        ENG_IDLE: begin
          if (accept) begin
            hash_start_q <= 1'b1;
            state_q      <= ENG_HASH;
          end
        end

        ENG_HASH: begin
          if (hash_valid) state_q <= ENG_HOME_READ;
        end

        ENG_HOME_READ: begin
          if (engine_slot_i) state_q <= ENG_HOME_WAIT;
        end

        ENG_HOME_WAIT: begin
          state_q <= ENG_HOME_CHECK;
        end

        ENG_HOME_CHECK: begin
          path_length_q <= '0;
          if (op_q == flt_pkg::LOOKUP_DELETE) begin
            if (|slot_hit) begin
              state_q <= ENG_WRITE;
            end else begin
              for (int unsigned k = 0; k < StashEntries; k++) begin
                if (stash_hit[k]) stash_q[k].valid <= 1'b0;
              end
              done_o  <= 1'b1;
              ok_o    <= stash_hit_any;
              state_q <= ENG_IDLE;
            end
          end else if ((|slot_hit) || stash_hit_any) begin
            done_o  <= 1'b1;
            state_q <= ENG_IDLE;
          end else if (|way_free) begin
            state_q <= ENG_WRITE;
          end else begin
            // first move, the victim was latched with the home buckets
            path_way_q[0]    <= start_way_q;
            path_bucket_q[0] <= home_q[start_way_q];
            path_slot_q[0]   <= start_slot_q;
            path_length_q    <= LengthBits'(1);
            walk_way_q       <= start_way_q;
            hash_start_q     <= 1'b1;
            state_q          <= ENG_WALK_HASH;
          end
        end

        ENG_WALK_HASH: begin
          if (hash_valid) begin
            walk_way_q    <= !walk_way_q;
            walk_bucket_q <= hash_bucket[!walk_way_q];
            on_path_q     <= on_path;
            state_q       <= ENG_WALK_READ;
          end
        end

        ENG_WALK_READ: begin
          if (engine_slot_i) state_q <= ENG_WALK_WAIT;
        end

        ENG_WALK_WAIT: begin
          if (walk_free) begin
            free_slot_q   <= walk_free_slot;
            apply_index_q <= MoveBits'(path_length_q - 1'b1);
            state_q       <= ENG_APPLY_READ;
          end else if (!(|walk_candidates) || path_length_q == LengthBits'(Moves)) begin
            // Nothing was moved, so the table is as it was.
            done_o <= 1'b1;
            if (stash_free) begin
              stash_q[stash_free_index] <= new_entry;
              ok_o                      <= 1'b1;
              stash_use_o               <= 1'b1;
            end else begin
              insert_fail_o <= 1'b1;
            end
            state_q <= ENG_IDLE;
          end else begin
            path_way_q[path_length_q[MoveBits-1:0]]    <= walk_way_q;
            path_bucket_q[path_length_q[MoveBits-1:0]] <= walk_bucket_q;
            path_slot_q[path_length_q[MoveBits-1:0]]   <= walk_pick;
            path_length_q                              <= path_length_q + 1'b1;
            hash_start_q                               <= 1'b1;
            state_q                                    <= ENG_WALK_HASH;
          end
        end

        ENG_APPLY_READ: begin
          if (engine_slot_i) state_q <= ENG_APPLY_LATCH;
        end

        ENG_APPLY_LATCH: begin
          moving_valid_q <= 1'b1;
          state_q        <= ENG_APPLY_WRITE;
        end

        ENG_APPLY_WRITE: begin
          if (engine_slot_i) begin
            if (apply_index_q == '0) begin
              state_q <= ENG_WRITE;
            end else begin
              apply_index_q <= apply_index_q - 1'b1;
              state_q       <= ENG_APPLY_READ;
            end
          end
        end

        ENG_WRITE: begin
          if (engine_slot_i) begin
            moving_valid_q <= 1'b0;
            done_o         <= 1'b1;
            ok_o           <= 1'b1;
            state_q        <= ENG_IDLE;
          end
        end

        default: state_q <= ENG_IDLE;
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_q    <= cmd_i.op;
      tuple_q <= cmd_i.tuple;
      conn_q  <= cmd_i.conn;
    end

    if (state_q == ENG_HASH && hash_valid) begin
      home_q <= hash_bucket;
      for (int unsigned k = 0; k < StashEntries; k++) begin
        stash_match_q[k] <= chunk_equal(stash_q[k].tuple, tuple_q);
      end
    end

    if (state_q == ENG_HOME_WAIT) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          slot_match_q[way][slot] <= chunk_equal(ram_rdata_i[way][slot].tuple, tuple_q);
          slot_valid_q[way][slot] <= ram_rdata_i[way][slot].valid;
        end
      end
      start_way_q  <= lfsr_q[15];
      start_slot_q <= slot_t'(lfsr_q[14:14-SlotBits+1]);
      victim_q     <= ram_rdata_i[lfsr_q[15]][slot_t'(lfsr_q[14:14-SlotBits+1])].tuple;
    end

    if (state_q == ENG_WALK_WAIT) begin
      victim_q <= ram_rdata_i[walk_way_q][walk_pick].tuple;
    end

    // Free slot in the home buckets, way 0 and lower slots first
    if (state_q == ENG_HOME_CHECK) begin
      if (op_q == flt_pkg::LOOKUP_DELETE) begin
        for (int way = Ways - 1; way >= 0; way--) begin
          for (int slot = Slots - 1; slot >= 0; slot--) begin
            if (slot_hit[way][slot]) begin
              write_way_q    <= way[0];
              write_bucket_q <= home_q[way];
              write_slot_q   <= slot_t'(slot);
            end
          end
        end
      end else begin
        for (int way = Ways - 1; way >= 0; way--) begin
          for (int slot = Slots - 1; slot >= 0; slot--) begin
            if (!slot_valid_q[way][slot]) begin
              write_way_q    <= way[0];
              write_bucket_q <= home_q[way];
              write_slot_q   <= slot_t'(slot);
            end
          end
        end
      end
    end

    // The last move done, the new entry takes the first path slot
    if (state_q == ENG_APPLY_WRITE && engine_slot_i && apply_index_q == '0) begin
      write_way_q    <= path_way_q[0];
      write_bucket_q <= path_bucket_q[0];
      write_slot_q   <= path_slot_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ENG_APPLY_LATCH) begin
      moving_q <= ram_rdata_i[path_way_q[apply_index_q]][path_slot_q[apply_index_q]];
    end
  end

  assign stash_o  = stash_q;
  assign moving_o = '{valid: moving_valid_q, conn: moving_q.conn, tuple: moving_q.tuple};

  // ASSERTIONS
  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("flt_lookup_engine: command changed before it was accepted");

  a_ram_in_own_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |ram_en_o |-> engine_slot_i)
  else $error("flt_lookup_engine: RAM access outside the engine slot");

  a_moved_entry_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ENG_APPLY_LATCH |->
      ram_rdata_i[path_way_q[apply_index_q]][path_slot_q[apply_index_q]].valid)
  else $error("flt_lookup_engine: path slot empty when its entry was moved");

  a_path_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) path_length_q <= LengthBits'(Moves))
  else $error("flt_lookup_engine: path longer than the move limit");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("flt_lookup_engine: completion longer than one cycle");

endmodule
