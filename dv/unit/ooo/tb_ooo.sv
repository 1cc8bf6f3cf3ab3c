module tb_ooo #(
    parameter int unsigned BUILD   = 2,
    parameter int unsigned ISLANDS = 0   // islands per connection, 0 for the build's own
);

  import flt_pkg::*;
  import flt_ooo_pkg::*;
  import tb_ooo_model_pkg::*;

  localparam cfg_t CFG = with_islands(build_cfg(BUILD));

  function automatic cfg_t with_islands(cfg_t cfg);
    if (ISLANDS != 0) cfg.islands = ISLANDS;
    return cfg;
  endfunction
  localparam int unsigned Conns = CFG.conn_count;
  localparam int unsigned Buffers = CFG.buf_count;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned DescLatency = 3;
  localparam longint Window = 64'h4000_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned seed;
  string test_name;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // DUT
  logic           init_done;
  logic           ev_valid;
  logic           ev_ready;
  ooo_event_t     ev_data;
  logic           next_valid;
  conn_id_t       next_id;
  seq_t           rcv_nxt;
  ooo_act_e       act;
  logic           holds;
  logic           res_valid;
  ooo_result_t    res;
  logic           steal_valid;
  logic           steal_ready;
  ooo_steal_req_t steal_data;
  logic           steal_done;
  ooo_steal_rsp_t steal_rsp;
  logic           desc_valid;
  logic           desc_ready;
  buf_desc_req_t  desc_req;
  logic           desc_rsp_valid;
  buf_desc_rsp_t  desc_rsp;
  fence_t         retired;
  logic           walk_valid;
  logic           walk_ready;
  buf_walk_req_t  walk_req;
  logic           ooo_drop;
  logic           ecc_corrected;
  logic           ecc_uncorrectable;

  flt_ooo #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .init_done_o        (init_done),
      .ev_valid_i         (ev_valid),
      .ev_ready_o         (ev_ready),
      .ev_i               (ev_data),
      .next_valid_i       (next_valid),
      .next_id_i          (next_id),
      .rcv_nxt_i          (rcv_nxt),
      .act_i              (act),
      .holds_o            (holds),
      .res_valid_o        (res_valid),
      .res_o              (res),
      .steal_valid_i      (steal_valid),
      .steal_ready_o      (steal_ready),
      .steal_i            (steal_data),
      .steal_done_o       (steal_done),
      .steal_rsp_o        (steal_rsp),
      .desc_req_valid_o   (desc_valid),
      .desc_req_ready_i   (desc_ready),
      .desc_req_o         (desc_req),
      .desc_rsp_valid_i   (desc_rsp_valid),
      .desc_rsp_i         (desc_rsp),
      .desc_retired_o     (retired),
      .walk_valid_o       (walk_valid),
      .walk_ready_i       (walk_ready),
      .walk_o             (walk_req),
      .ooo_drop_o         (ooo_drop),
      .ecc_corrected_o    (ecc_corrected),
      .ecc_uncorrectable_o(ecc_uncorrectable)
  );

  // STIMULUS
  typedef enum int {
    K_DATA,
    K_CLEAR,
    K_NONE
  } kind_e;

  typedef struct packed {
    kind_e       kind;
    int          id;
    gen_t        gen;
    seq_t        seq;
    int unsigned length;
    int unsigned offset;
    bit          reject;  // connection pipeline refuses the data
  } stim_t;

  // An issued event as it moves down the pipeline
  typedef struct packed {
    bit          valid;
    stim_t       stim;
    int unsigned buffer;
    ooo_act_e    act;
    seq_t        rcv_before;
  } issued_t;

  stim_t       stim_queue             [$];
  int unsigned gap_percent = 0;
  int unsigned desc_stall_percent = 0;
  int unsigned walk_stall_percent = 0;
  bit          present_in_reset = 0;

  // Buffers the bench owns
  typedef enum int {
    B_FREE,
    B_EVENT,
    B_ISLAND
  } buf_state_e;

  buf_state_e buf_state[Buffers];
  int unsigned free_pool[$];
  buf_desc_t table_mem[Buffers];

  int walks_done, drains_done;

  typedef struct {
    fence_t fence;
    owner_t owner;
    piece_t pieces[$];
  } drain_t;

  drain_t drains     [    $];

  // Connection pipeline stand-in
  seq_t   drv_rcv_nxt[Conns];
  gen_t   drv_gen    [Conns];

  function automatic int unsigned take_buffer();
    int unsigned pick, num;
    if (free_pool.size() == 0) return Buffers;
    pick = $urandom_range(free_pool.size() - 1);
    num  = free_pool[pick];
    free_pool.delete(pick);
    if (buf_state[num] != B_FREE) fail($sformatf("buffer %0d allocated while not free", num));
    buf_state[num] = B_EVENT;
    return num;
  endfunction

  function automatic void give_back(int unsigned num);
    if (buf_state[num] == B_FREE) fail($sformatf("buffer %0d released twice", num));
    buf_state[num] = B_FREE;
    table_mem[num] = '0;
    free_pool.push_back(num);
  endfunction

  function automatic void reset_bench();
    free_pool.delete();
    for (int b = 0; b < Buffers; b++) begin
      buf_state[b] = B_FREE;
      table_mem[b] = '0;
      free_pool.push_back(b);
    end
    reset_model();
    drains.delete();
    limit = CFG.islands;
  endfunction

  // Sets a connection's rcv_nxt in the stand-in and in the model
  function automatic void install(int id, seq_t start, gen_t gen);
    conn_c c;
    drv_rcv_nxt[id] = start;
    drv_gen[id] = gen;
    c = conn_of(id);
    c.rcv_nxt = start;
  endfunction

  // DRIVER
  // The event for the next cycle is staged a cycle early, so that it can be announced.
  bit          stage_valid;
  stim_t       stage;
  int unsigned stage_buffer;
  bit          present_valid;
  issued_t     shadow        [6];  // shadow[k] issued k+1 cycles ago
  stim_t       present;

  assign ev_valid = present_valid;

  always_comb begin
    if (present_valid && !ev_ready) begin
      next_valid = 1'b1;
      next_id    = conn_id_t'(ev_data.conn.id);
    end else begin
      next_valid = stage_valid;
      next_id    = conn_id_t'(stage.id);
    end
  end

  task automatic stage_next();
    if (stim_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
      stage = stim_queue.pop_front();
      stage_buffer = 0;
      if (stage.kind == K_DATA && stage.length > 0) stage_buffer = take_buffer();
      if (stage_buffer == Buffers) begin
        stage_buffer = 0;
        stage.kind   = K_NONE;
      end
      stage_valid = 1;
    end else begin
      stage_valid = 0;
    end
  endtask

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!present_in_reset) present_valid <= 1'b0;
    end else begin
      if (!present_valid || ev_ready) begin
        present_valid <= stage_valid;
        present <= stage;
        ev_data <= '{
            conn: '{gen: stage.gen, id: conn_id_t'(stage.id)},
            seq: stage.seq,
            length: frame_len_t'(stage.length),
            offset: frame_len_t'(stage.offset),
            buffer: buf_num_t'(stage_buffer)
        };
        stage_next();
      end
    end
  end

  // Stand-in for the connection pipeline's merged rcv_nxt, with the distance-two bypass
  always_comb begin
    rcv_nxt = drv_rcv_nxt[shadow[1].stim.id];
    if (res_valid && shadow[3].valid && shadow[3].stim.id == shadow[1].stim.id &&
        shadow[3].act == ACT_ADVANCE) begin
      rcv_nxt = res.rcv_nxt;
    end
  end

  assign act = shadow[2].valid ? shadow[2].act : ACT_NONE;

  function automatic ooo_act_e decide(stim_t s, seq_t base);
    seq_t from_start, from_end;
    if (s.kind == K_CLEAR) return ACT_CLEAR;
    if (s.kind == K_NONE || s.reject || s.length == 0) return ACT_NONE;
    from_start = s.seq - base;
    from_end   = s.seq + s.length - base;
    if (from_start == 0) return ACT_ADVANCE;
    if (from_start[31] && from_end != 0 && !from_end[31]) return ACT_ADVANCE;
    if (!from_start[31] && longint'(from_start) < Window) return ACT_INSERT;
    return ACT_NONE;
  endfunction

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (shadow[k]) shadow[k] <= '0;
    end else begin
      shadow[0] <= '{
          valid: ev_valid && ev_ready,
          stim: present,
          buffer: int'(ev_data.buffer),
          act: ACT_NONE,
          rcv_before: '0
      };
      shadow[1] <= shadow[0];
      shadow[2] <= shadow[1];
      shadow[2].act <= decide(shadow[1].stim, rcv_nxt);
      shadow[2].rcv_before <= rcv_nxt;
      for (int k = 3; k < 6; k++) shadow[k] <= shadow[k-1];
      if (res_valid && shadow[3].act == ACT_ADVANCE) drv_rcv_nxt[shadow[3].stim.id] <= res.rcv_nxt;
    end
  end

  // BUFFER MANAGER MODEL
  typedef struct {
    int unsigned   due;
    buf_desc_rsp_t rsp;
  } rsp_slot_t;

  rsp_slot_t   rsp_queue   [$];
  int unsigned walker_busy;
  int          desc_ops;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ready <= 1'b0;
      walk_ready <= 1'b0;
      rsp_queue.delete();
      walker_busy = 0;
    end else begin
      buf_desc_rsp_t r;
      if (desc_valid && desc_ready) begin
        desc_ops++;
        r = '0;
        r.op = desc_req.op;
        r.num = desc_req.num;
        r.data = table_mem[desc_req.num];
        if (desc_req.op == DESC_WRITE) begin
          if (buf_state[desc_req.num] != B_ISLAND)
            fail($sformatf("descriptor write to buffer %0d, which no island holds", desc_req.num));
          if (desc_req.fields.next) table_mem[desc_req.num].next = desc_req.data.next;
          if (desc_req.fields.prev) table_mem[desc_req.num].prev = desc_req.data.prev;
          if (desc_req.fields.offset) table_mem[desc_req.num].offset = desc_req.data.offset;
          if (desc_req.fields.length) table_mem[desc_req.num].length = desc_req.data.length;
          if (desc_req.fields.owner) table_mem[desc_req.num].owner = desc_req.data.owner;
          r.done = desc_req.fields != '0;
        end else if (desc_req.op != DESC_READ) begin
          fail("the store freed a buffer through the descriptor port");
        end
        rsp_queue.push_back('{due: cycle + DescLatency, rsp: r});
      end
      desc_rsp_valid <= 1'b0;
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle + 1) begin
        desc_rsp_valid <= 1'b1;
        desc_rsp <= rsp_queue.pop_front().rsp;
      end
      desc_ready <= $urandom_range(99) >= desc_stall_percent;

      if (walk_valid && walk_ready) begin
        walker_busy = check_walk(walk_req);
      end else if (walker_busy > 0) begin
        walker_busy--;
      end
      walk_ready <= walker_busy == 0 && $urandom_range(99) >= walk_stall_percent;
    end
  end

  // Frees a chain the way the release walker does and compares it with the model's walk
  function automatic int unsigned check_walk(buf_walk_req_t w);
    walk_t       e;
    buf_link_t   link;
    int unsigned n;
    if (walks.size() == 0) begin
      fail($sformatf("walk from buffer %0d that the model does not expect", w.head));
      return 2;
    end
    e = walks.pop_front();
    if (w.owner != e.owner) fail($sformatf("walk owner %p, expected %p", w.owner, e.owner));
    link = '{valid: 1'b1, num: w.head};
    n = 0;
    while (link.valid) begin
      int unsigned num;
      num = link.num;
      if (n >= e.buffers.size() || e.buffers[n] != num) begin
        fail($sformatf(
             "walk reached buffer %0d at step %0d, expected %0d",
             num,
             n,
             n < e.buffers.size() ? int'(e.buffers[n]) : -1
             ));
        return 2 * n + 2;
      end
      if (table_mem[num].owner != w.owner)
        fail($sformatf("walked buffer %0d has owner %p", num, table_mem[num].owner));
      link = table_mem[num].next;
      if (buf_state[num] != B_ISLAND) fail($sformatf("walked buffer %0d was not held", num));
      give_back(num);
      n++;
    end
    if (n != e.buffers.size())
      fail($sformatf("walk freed %0d buffers, expected %0d", n, e.buffers.size()));
    walks_done++;
    return 2 * n + 2;
  endfunction

  // PLACEMENT MODEL
  // A drained chain is read only once the descriptor groups ahead of it have been issued.

  always @(posedge clk) begin
    fence_t wait_left;
    if (rst_ni && drains.size() > 0) begin
      wait_left = retired - drains[0].fence;
      if (!wait_left[FenceBits-1]) begin
        check_drain(drains.pop_front());
      end
    end
  end

  function automatic void check_drain(drain_t d);
    buf_link_t link, back;
    int unsigned n;
    link = '{valid: 1'b1, num: buf_num_t'(d.pieces[0].buffer)};
    back = '0;
    n = 0;
    while (link.valid && n < d.pieces.size()) begin
      int unsigned num;
      num = link.num;
      if (num != d.pieces[n].buffer) begin
        fail($sformatf(
             "drain chain reached buffer %0d at step %0d, expected %0d", num, n, d.pieces[n].buffer
             ));
        return;
      end
      if (table_mem[num].prev != back)
        fail($sformatf(
             "drained buffer %0d (conn %0d, step %0d of %0d) prev link %p",
             num,
             d.owner.id,
             n,
             d.pieces.size(),
             table_mem[num].prev
             ));
      if (table_mem[num].owner != d.owner)
        fail($sformatf("drained buffer %0d owner %p", num, table_mem[num].owner));
      if (int'(table_mem[num].offset) != d.pieces[n].offset ||
          table_mem[num].length != frame_len_t'(d.pieces[n].end_seq - d.pieces[n].start)) begin
        fail($sformatf(
             "drained buffer %0d holds offset %0d length %0d, expected %0d and %0d",
             num,
             table_mem[num].offset,
             table_mem[num].length,
             d.pieces[n].offset,
             d.pieces[n].end_seq - d.pieces[n].start
             ));
      end
      back = '{valid: 1'b1, num: buf_num_t'(num)};
      link = table_mem[num].next;
      give_back(num);
      n++;
    end
    if (link.valid || n != d.pieces.size())
      fail($sformatf("drain chain of %0d buffers, expected %0d", n, d.pieces.size()));
    drains_done++;
  endfunction

  // STEAL REQUESTS
  int unsigned steal_percent = 0;
  int          steal_events_seen;  // events of the victim connection since the request
  int          steal_id;
  gen_t        steal_gen;
  bit          steal_busy;
  int steals_found, steals_empty;
  int steal_force = -1;  // connection of a directed steal request
  bit steal_in_reset = 0;  // present a steal request across the reset release

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_valid <= steal_in_reset && steal_force >= 0;
      steal_data <= '{
          conn: '{
              gen: conn_of(steal_force < 0 ? 0 : steal_force).gen,
              id: conn_id_t'(steal_force < 0 ? 0 : steal_force)
          }
      };
      steal_busy = 0;
    end else begin
      if (steal_valid && steal_ready) begin
        steal_valid <= 1'b0;
        steal_busy = 1;
        steal_force = -1;
        steal_id = int'(steal_data.conn.id);
        steal_gen = steal_data.conn.gen;
        steal_events_seen = 0;
      end else if (!steal_valid && !steal_busy) begin
        int pick;
        pick = -1;
        if (steal_force >= 0) begin
          pick = steal_force;
          steal_force = -1;
        end else if ($urandom_range(999) < steal_percent && conns.num() > 0) begin
          int keys[$];
          foreach (conns[k]) keys.push_back(k);
          pick = keys[$urandom_range(keys.size()-1)];
        end
        if (pick >= 0) begin
          steal_valid <= 1'b1;
          steal_data  <= '{conn: '{gen: conn_of(pick).gen, id: conn_id_t'(pick)}};
        end
      end
      if (steal_done) begin
        string problem;
        if (!steal_busy) fail("steal result without a request");
        steal_busy = 0;
        if (int'(steal_rsp.conn.id) != steal_id) fail("steal result for another connection");
        if (steal_rsp.found) begin
          problem = steal(steal_id, steal_rsp.buffer, steal_rsp.start, steal_rsp.end_seq);
          if (problem != "") fail(problem);
          else give_back(steal_rsp.buffer);
          steals_found++;
        end else begin
          if (tb_ooo_model_pkg::holds(
                  steal_id
              ) && steal_events_seen == 0 && steal_gen == conn_of(
                  steal_id
              ).gen)
            fail($sformatf("steal on connection %0d found nothing", steal_id));
          steals_empty++;
        end
      end
    end
  end

  // CHECKER
  // Results come four cycles after issue, so the model runs in issue order here.
  int outcome_count[8];
  int trims_start, trims_end, replaced_count, far_count, jump_count, results;
  int exp_ooo_drop, dut_ooo_drop;
  ooo_result_t last_res;
  int forward_count[4];
  int ecc_errors[2];
  int trace_id = -1;
  int steal_blocked;  // cycles a waiting steal gave way to its own connection's events

  always @(posedge clk) begin
    if (trace_id >= 0 && rst_ni) begin
      if (dut.issue_steal && int'(dut.steal_held.conn.id) == trace_id)
        $display("%0d trace: steal %s issued", cycle, dut.steal_state.name());
      if (steal_done && int'(steal_rsp.conn.id) == trace_id)
        $display("%0d trace: steal done %p", cycle, steal_rsp);
      if (dut.issue && int'(dut.issue_op.conn.id) == trace_id)
        $display("%0d trace: issue %s", cycle, dut.issue_op.kind.name());
    end
  end

  always @(posedge clk) begin
    issued_t     s;
    ooo_result_t e;
    ooo_result_t got;
    island_c     drained;
    conn_c       c;
    if (rst_ni) begin
      for (int k = 0; k < 4; k++) if (dut.check_valid && dut.check_source[k]) forward_count[k]++;
      if (!dut.slot && dut.steal_waiting && !dut.steal_clear) steal_blocked++;
      dut_ooo_drop += int'(ooo_drop);
      ecc_errors[0] += int'(ecc_corrected);
      ecc_errors[1] += int'(ecc_uncorrectable);
      s = shadow[3];
      if (res_valid != s.valid)
        fail($sformatf("result valid %0d, expected %0d", res_valid, s.valid));
      if (res_valid && s.valid) begin
        c = conn_of(s.stim.id);
        if (s.act != ACT_NONE && s.act != ACT_CLEAR && s.rcv_before != c.rcv_nxt) begin
          fail($sformatf(
               "connection %0d given rcv_nxt %h, model has %h", s.stim.id, s.rcv_before, c.rcv_nxt
               ));
        end
        drained = null;
        unique case (s.act)
          ACT_INSERT:
          e = insert(
            s.stim.id,
            '{gen: s.stim.gen, id: conn_id_t'(s.stim.id)},
            s.stim.seq,
            s.stim.length,
            s.stim.offset,
            s.buffer
          );
          ACT_ADVANCE:
          e = advance(
            s.stim.id,
            '{gen: s.stim.gen, id: conn_id_t'(s.stim.id)},
            s.stim.seq,
            s.stim.length,
            s.stim.offset,
            drained
          );
          ACT_CLEAR:
          e = clear(s.stim.id, '{gen: s.stim.gen, id: conn_id_t'(s.stim.id)}, s.stim.offset,
                    s.stim.length);
          default:
          e = nothing(
            s.stim.id,
            '{gen: s.stim.gen, id: conn_id_t'(s.stim.id)},
            s.stim.seq,
            s.stim.offset,
            s.stim.length
          );
        endcase
        if (steal_busy && s.stim.id == steal_id) steal_events_seen++;
        got = res;
        got.fence = '0;
        if (got !== e) begin
          fail($sformatf(
               {
                 "connection %0d act %s: got %s keep %0d trim %0d/%0d off %0d len %0d rcv %h",
                 " drain %0d %0d %h-%h islands %0d sack %0d %p,\n  expected %s keep %0d",
                 " trim %0d/%0d off %0d len %0d rcv %h drain %0d %0d %h-%h islands %0d",
                 " sack %0d %p"
               },
               s.stim.id,
               s.act.name(),
               got.outcome.name(),
               got.keep,
               got.trim_start,
               got.trim_end,
               got.offset,
               got.length,
               got.rcv_nxt,
               got.drain_valid,
               got.drain.head,
               got.drain.seq,
               got.drain.end_seq,
               got.islands,
               got.sack_count,
               got.sack,
               e.outcome.name(),
               e.keep,
               e.trim_start,
               e.trim_end,
               e.offset,
               e.length,
               e.rcv_nxt,
               e.drain_valid,
               e.drain.head,
               e.drain.seq,
               e.drain.end_seq,
               e.islands,
               e.sack_count,
               e.sack
               ));
        end
        if (s.stim.id == trace_id)
          $display(
              "%0d trace: act %s seq %h len %0d buf %0d rcv %h -> %s islands %0d sack %p",
              cycle,
              s.act.name(),
              s.stim.seq,
              s.stim.length,
              s.buffer,
              s.rcv_before,
              res.outcome.name(),
              res.islands,
              res.sack
          );
        last_res = res;
        results++;
        outcome_count[e.outcome]++;
        trims_start += int'(e.trim_start);
        trims_end += int'(e.trim_end);
        replaced_count += int'(e.replaced);
        far_count += int'(e.far_dropped);
        jump_count += int'(e.jump);
        exp_ooo_drop += int'(e.ooo_drop);
        if (s.stim.kind == K_DATA && s.stim.length > 0 && buf_state[s.buffer] == B_EVENT) begin
          if (e.keep) buf_state[s.buffer] = B_ISLAND;
          else give_back(s.buffer);
        end
        if (e.drain_valid) begin
          drain_t d;
          d.pieces.delete();
          d.fence = res.fence;
          d.owner = '{kind: OWN_CONN, id: conn_id_t'(s.stim.id), gen: e.drain.conn.gen};
          foreach (drained.pieces[p]) d.pieces.push_back(drained.pieces[p]);
          drains.push_back(d);
        end
      end
    end
  end

  // Islands held, seen in the update stage. Every older operation of the connection has been
  // through the model by then.
  always @(posedge clk) begin
    if (rst_ni && shadow[2].valid && holds !== tb_ooo_model_pkg::holds(shadow[2].stim.id)) begin
      fail($sformatf(
           "connection %0d holds_o %0d, expected %0d",
           shadow[2].stim.id,
           holds,
           tb_ooo_model_pkg::holds(
               shadow[2].stim.id
           )
           ));
    end
  end

  // OWNERSHIP
  // Every buffer is either free or on exactly one island chain, in the model's order.
  task automatic check_ownership();
    int seen [int];
    int held;
    foreach (conns[id]) begin
      foreach (conns[id].islands[i]) begin
        island_c isl;
        buf_link_t link, back;
        int n;
        isl = conns[id].islands[i];
        link = '{valid: 1'b1, num: buf_num_t'(isl.pieces[0].buffer)};
        back = '0;
        n = 0;
        while (link.valid) begin
          int num;
          num = link.num;
          if (n >= isl.pieces.size() || isl.pieces[n].buffer != num) begin
            fail($sformatf(
                 "connection %0d island %0d chain reaches buffer %0d at %0d", id, i, num, n));
            break;
          end
          if (seen.exists(num)) fail($sformatf("buffer %0d on two chains", num));
          seen[num] = 1;
          if (buf_state[num] != B_ISLAND) fail($sformatf("chained buffer %0d is not held", num));
          if (table_mem[num].prev != back)
            fail($sformatf("buffer %0d prev link %p", num, table_mem[num].prev));
          if (table_mem[num].owner != '{kind: OWN_CONN, id: conn_id_t'(id), gen: conns[id].gen})
            fail($sformatf("buffer %0d owner %p", num, table_mem[num].owner));
          if (int'(table_mem[num].offset) != isl.pieces[n].offset ||
              table_mem[num].length != frame_len_t'(isl.pieces[n].end_seq - isl.pieces[n].start))
            fail($sformatf(
                 "buffer %0d offset %0d length %0d, expected %0d and %0d",
                 num,
                 table_mem[num].offset,
                 table_mem[num].length,
                 isl.pieces[n].offset,
                 isl.pieces[n].end_seq - isl.pieces[n].start
                 ));
          back = '{valid: 1'b1, num: buf_num_t'(num)};
          link = table_mem[num].next;
          n++;
        end
        if (n != isl.pieces.size())
          fail($sformatf(
               "connection %0d island %0d chain of %0d, expected %0d", id, i, n, isl.pieces.size()
               ));
      end
    end
    held = 0;
    for (int b = 0; b < Buffers; b++) begin
      if (buf_state[b] == B_ISLAND) begin
        held++;
        if (!seen.exists(b)) fail($sformatf("buffer %0d held but on no chain", b));
      end else if (buf_state[b] == B_EVENT) begin
        fail($sformatf("buffer %0d still with an event", b));
      end
    end
    if (held + free_pool.size() != Buffers)
      fail($sformatf("%0d held and %0d free of %0d buffers", held, free_pool.size(), Buffers));
  endtask

  // SEQUENCING
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Waits until every queued event, walk, drain and steal has finished
  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 12) begin
      @(posedge clk);
      if (stim_queue.size() == 0 && !stage_valid && !present_valid && !desc_valid && !walk_valid &&
          walker_busy == 0 && drains.size() == 0 && !steal_valid && !steal_busy &&
          rsp_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  // Resets the unit and every bench model. Installed connections keep their rcv_nxt, which the
  // connection pipeline owns, and lose their islands.
  task automatic do_reset(int cycles, int ids[$]);
    @(negedge clk);
    rst_ni = 1'b0;
    wait_cycles(cycles);
    reset_bench();
    stage_valid = 0;
    foreach (ids[i]) install(ids[i], drv_rcv_nxt[ids[i]], drv_gen[ids[i]]);
    if (present_valid && present.kind == K_DATA && present.length > 0) begin
      foreach (free_pool[i]) begin
        if (free_pool[i] == int'(ev_data.buffer)) begin
          free_pool.delete(i);
          break;
        end
      end
      buf_state[ev_data.buffer] = B_EVENT;
    end
    @(negedge clk);
    rst_ni = 1'b1;
    wait (init_done);
    @(posedge clk);
  endtask

  function automatic void push(kind_e kind, int id, seq_t seq, int unsigned length, bit reject = 0);
    stim_t s;
    s.kind = kind;
    s.id = id;
    s.gen = drv_gen[id];
    s.seq = seq;
    s.length = length;
    s.offset = $urandom_range(0, 120);
    s.reject = reject;
    stim_queue.push_back(s);
  endfunction

  // Runs a list of events and checks the outcome of the last one
  task automatic expect_last(string what, ooo_outcome_e outcome);
    wait_idle();
    if (last_res.outcome != outcome)
      fail($sformatf(
           "%s: last outcome %s, expected %s", what, last_res.outcome.name(), outcome.name()));
  endtask

  `include "tb_ooo_tests.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($value$plusargs("trace=%d", trace_id));
    void'($urandom(seed));
    reset_bench();
    for (int i = 0; i < Conns; i++) begin
      drv_rcv_nxt[i] = '0;
      drv_gen[i] = '0;
    end
    stage_valid = 0;
    rst_ni = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_ni = 1'b1;
    wait (init_done);
    @(posedge clk);

    case (test_name)
      "directed": run_directed();
      "random": run_random();
      "reset": run_reset();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_idle();
    check_ownership();
    if (walks.size() != 0) fail($sformatf("%0d expected walks never came", walks.size()));
    if (dut_ooo_drop != exp_ooo_drop)
      fail($sformatf("OOO_DROP %0d, expected %0d", dut_ooo_drop, exp_ooo_drop));
    $display(
        "results %0d: new %0d joined %0d duplicate %0d refused %0d advanced %0d drained %0d cleared %0d",
        results, outcome_count[OOO_NEW], outcome_count[OOO_JOINED], outcome_count[OOO_DUPLICATE],
        outcome_count[OOO_REFUSED], outcome_count[OOO_ADVANCED], outcome_count[OOO_DRAINED],
        outcome_count[OOO_CLEARED]);
    $display("trims %0d/%0d replaced %0d far drops %0d walks %0d drains %0d steals %0d (%0d empty)",
             trims_start, trims_end, replaced_count, far_count, walks_done, drains_done,
             steals_found, steals_empty);
    $display("forwarded from distance 2/3/4/5: %0d %0d %0d %0d, steal slots given way %0d",
             forward_count[0], forward_count[1], forward_count[2], forward_count[3], steal_blocked);
    $display("descriptor requests %0d, cycles %0d", desc_ops, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
