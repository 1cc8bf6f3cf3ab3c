  // BUFFERS
  // With islands on, every commit takes a buffer number of its own, so that a number is never in
  // two chains. Without them the numbers are random, as before.
  typedef enum int {
    B_FREE,
    B_EVENT,
    B_ISLAND
  } buf_state_e;

  buf_state_e  buf_state [Buffers];
  buf_desc_t   table_mem [Buffers];
  int unsigned free_pool [$];
  int          walks_done;
  int          drains_done;
  int          islands_kept;
  int          dut_ooo_drop;
  int          exp_ooo_drop;
  int          ooo_drop_total;
  int          outcome_island_count;

  function automatic void reset_buffers();
    free_pool.delete();
    for (int b = 0; b < Buffers; b++) begin
      buf_state[b] = B_FREE;
      table_mem[b] = '0;
      free_pool.push_back(b);
    end
  endfunction

  function automatic buf_num_t take_buffer();
    int unsigned pick, num;
    if (!ooo_enable) return buf_num_t'($urandom);
    if (free_pool.size() == 0) begin
      fail("bench ran out of buffer numbers");
      return '0;
    end
    pick = $urandom_range(free_pool.size() - 1);
    num  = free_pool[pick];
    free_pool.delete(pick);
    buf_state[num] = B_EVENT;
    return buf_num_t'(num);
  endfunction

  function automatic void give_back(int unsigned num);
    if (buf_state[num] == B_FREE) fail($sformatf("buffer %0d released twice", num));
    buf_state[num] = B_FREE;
    table_mem[num] = '0;
    free_pool.push_back(num);
  endfunction

  // A commit's buffer after its decision: kept by an island, or back to the pool
  function automatic void settle_buffer(conn_decision_t d, bit kept_free);
    int unsigned num;
    if (!ooo_enable || d.kind != EV_COMMIT) return;
    num = d.buffer.buffer.num;
    if (buf_state[num] != B_EVENT) return;
    if (d.outcome == DEC_ISLAND && !kept_free) begin
      buf_state[num] = B_ISLAND;
      islands_kept++;
    end else begin
      give_back(num);
    end
  endfunction

  // BUFFER MANAGER STAND-IN
  // Descriptor port with three-cycle responses, and a release walker at two cycles per buffer.
  // Either ready can be held low for long stretches.
  typedef struct {
    int unsigned   due;
    buf_desc_rsp_t rsp;
  } rsp_slot_t;

  rsp_slot_t   rsp_queue          [$];
  int unsigned walker_busy;
  int unsigned desc_stall_percent = 0;
  int unsigned walk_stall_percent = 0;
  int unsigned stall_left = 0;  // cycles left in a long stall of both ports
  bit          long_stalls = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_ready <= 1'b0;
      walk_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
      rsp_queue.delete();
      walker_busy = 0;
    end else begin
      buf_desc_rsp_t r;
      if (desc_valid && desc_ready) begin
        r = '0;
        r.op = desc_req.op;
        r.num = desc_req.num;
        r.data = table_mem[desc_req.num];
        if (desc_req.op == DESC_WRITE) begin
          if (buf_state[desc_req.num] == B_FREE)
            fail($sformatf("descriptor write to free buffer %0d", desc_req.num));
          if (desc_req.fields.next) table_mem[desc_req.num].next = desc_req.data.next;
          if (desc_req.fields.prev) table_mem[desc_req.num].prev = desc_req.data.prev;
          if (desc_req.fields.offset) table_mem[desc_req.num].offset = desc_req.data.offset;
          if (desc_req.fields.length) table_mem[desc_req.num].length = desc_req.data.length;
          if (desc_req.fields.owner) table_mem[desc_req.num].owner = desc_req.data.owner;
          r.done = desc_req.fields != '0;
        end else if (desc_req.op != DESC_READ) begin
          fail("the pipeline freed a buffer through the descriptor port");
        end
        rsp_queue.push_back('{due: cycle + DescLatency, rsp: r});
      end
      desc_rsp_valid <= 1'b0;
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle + 1) begin
        desc_rsp_valid <= 1'b1;
        desc_rsp <= rsp_queue.pop_front().rsp;
      end

      if (long_stalls && stall_left == 0 && $urandom_range(999) == 0) begin
        stall_left = $urandom_range(300, 3000);
      end
      if (stall_left > 0) stall_left--;
      desc_ready <= stall_left == 0 && $urandom_range(99) >= desc_stall_percent;

      if (walk_valid && walk_ready) begin
        walker_busy = check_walk(walk_req);
      end else if (walker_busy > 0) begin
        walker_busy--;
      end
      walk_ready <= stall_left == 0 && walker_busy == 0 && $urandom_range(99) >= walk_stall_percent;
    end
  end

  // Frees a chain the way the release walker does and compares it with the model's walk
  function automatic int unsigned check_walk(buf_walk_req_t w);
    tb_ooo_model_pkg::walk_t e;
    buf_link_t               link;
    int unsigned             n;
    if (tb_ooo_model_pkg::walks.size() == 0) begin
      fail($sformatf("walk from buffer %0d that the model does not expect", w.head));
      return 2;
    end
    e = tb_ooo_model_pkg::walks.pop_front();
    if (w.owner != e.owner) fail($sformatf("walk owner %p, expected %p", w.owner, e.owner));
    link = '{valid: 1'b1, num: w.head};
    n = 0;
    while (link.valid) begin
      int unsigned num;
      num = link.num;
      if (n >= e.buffers.size() || e.buffers[n] != num) begin
        fail($sformatf("walk reached buffer %0d at step %0d", num, n));
        return 2 * n + 2;
      end
      if (buf_state[num] != B_ISLAND) fail($sformatf("walked buffer %0d was not held", num));
      link = table_mem[num].next;
      give_back(num);
      n++;
    end
    if (n != e.buffers.size())
      fail($sformatf("walk freed %0d buffers, expected %0d", n, e.buffers.size()));
    walks_done++;
    return 2 * n + 2;
  endfunction

  // PLACEMENT STAND-IN
  // A drained chain is read once the descriptor groups ahead of it have been issued.
  typedef struct {
    fence_t fence;
    chain_t chain;
  } drain_wait_t;

  drain_wait_t drain_waits[$];

  always @(posedge clk) begin
    fence_t wait_left;
    if (rst_ni && drain_waits.size() > 0) begin
      wait_left = retired - drain_waits[0].fence;
      if (!wait_left[FenceBits-1]) check_drain(drain_waits.pop_front().chain);
    end
  end

  function automatic void check_drain(chain_t d);
    buf_link_t   link;
    buf_link_t   back;
    int unsigned n;
    link = '{valid: 1'b1, num: buf_num_t'(d.pieces[0].buffer)};
    back = '0;
    n = 0;
    while (link.valid && n < d.pieces.size()) begin
      int unsigned num;
      num = link.num;
      if (num != d.pieces[n].buffer) begin
        fail($sformatf("drained chain reached buffer %0d at step %0d, expected %0d", num, n,
                       d.pieces[n].buffer));
        return;
      end
      if (table_mem[num].prev != back || table_mem[num].owner != d.owner ||
          int'(table_mem[num].offset) != d.pieces[n].offset ||
          table_mem[num].length != frame_len_t'(d.pieces[n].end_seq - d.pieces[n].start)) begin
        fail($sformatf("drained buffer %0d holds %p", num, table_mem[num]));
      end
      back = '{valid: 1'b1, num: buf_num_t'(num)};
      link = table_mem[num].next;
      give_back(num);
      n++;
    end
    if (link.valid || n != d.pieces.size())
      fail($sformatf("drained chain of %0d buffers, expected %0d", n, d.pieces.size()));
    drains_done++;
  endfunction

  // RECEIVER STAND-IN
  // Takes the decisions through a queue of ReceiverDepth entries and holds the pipeline, from a
  // register, while fewer than three entries are free.
  localparam int unsigned ReceiverDepth = 8;

  int unsigned receiver_count;
  int unsigned receiver_peak;
  int unsigned receiver_stall_left;
  bit          receiver_stalls = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold <= 1'b0;
      receiver_count = 0;
      receiver_stall_left = 0;
    end else begin
      if (dec_valid || rsp_valid) receiver_count++;
      if (receiver_count > ReceiverDepth)
        fail($sformatf("receiver queue overflow, %0d entries", receiver_count));
      if (receiver_count > receiver_peak) receiver_peak = receiver_count;
      if (receiver_stalls && receiver_stall_left == 0 && $urandom_range(499) == 0) begin
        receiver_stall_left = $urandom_range(50, 2000);
      end
      if (receiver_stall_left > 0) receiver_stall_left--;
      else if (receiver_count > 0 && (!receiver_stalls || $urandom_range(2) == 0)) receiver_count--;
      hold <= receiver_stalls && ReceiverDepth - receiver_count < 3;
    end
  end

  // Cycles in which the island queues or the receiver kept an event out
  int unsigned room_stalls;
  int unsigned hold_stalls;

  int unsigned announce_losses;

  always @(posedge clk) begin
    if (rst_ni && init_done && dut.slot) begin
      room_stalls += int'(!dut.ooo_ready);
      hold_stalls += int'(hold);
      announce_losses += int'(!dut.u_arb.announced_ok);
    end
  end

  // Every buffer an island kept is in exactly one of the model's islands
  function automatic void check_ownership();
    int held[int];
    int count;
    foreach (tb_ooo_model_pkg::conns[id]) begin
      foreach (tb_ooo_model_pkg::conns[id].islands[i]) begin
        foreach (tb_ooo_model_pkg::conns[id].islands[i].pieces[p]) begin
          int unsigned num;
          num = tb_ooo_model_pkg::conns[id].islands[i].pieces[p].buffer;
          if (held.exists(num)) fail($sformatf("buffer %0d in two islands", num));
          held[num] = id;
          if (buf_state[num] != B_ISLAND) fail($sformatf("island buffer %0d is not held", num));
        end
      end
    end
    count = 0;
    for (int b = 0; b < Buffers; b++) count += int'(buf_state[b] == B_ISLAND);
    if (count != held.num()) fail($sformatf("%0d buffers held, the model's islands have %0d", count,
                                           held.num()));
  endfunction

  // STEAL REQUESTS
  // A steal goes to a connection that holds islands. Its result is checked against the model when
  // it arrives, which keeps the order of the pipeline because a steal operation never sits next to
  // an event of its own connection.
  int unsigned steal_per_mille = 0;
  int          steal_id;
  gen_t        steal_gen;
  bit          steal_busy;
  int          steal_events_seen;
  int          steals_found;
  int          steals_empty;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      steal_valid <= 1'b0;
      steal_data  <= '0;
      steal_busy = 0;
    end else begin
      if (dut.issue && steal_busy && int'(dut.issue_event.conn.id) == steal_id)
        steal_events_seen++;
      if (steal_valid && steal_ready) begin
        steal_valid <= 1'b0;
        steal_busy = 1;
        steal_id = int'(steal_data.conn.id);
        steal_gen = steal_data.conn.gen;
        steal_events_seen = 0;
      end else if (!steal_valid && !steal_busy && $urandom_range(999) < steal_per_mille) begin
        int keys[$];
        foreach (tb_ooo_model_pkg::conns[k]) if (tb_ooo_model_pkg::holds(k)) keys.push_back(k);
        if (keys.size() > 0) begin
          int pick;
          pick = keys[$urandom_range(keys.size() - 1)];
          steal_valid <= 1'b1;
          steal_data <= '{
              conn: '{gen: tb_ooo_model_pkg::conn_of(pick).gen, id: conn_id_t'(pick)}
          };
        end
      end
      if (steal_done) begin
        string problem;
        if (!steal_busy) fail("steal result without a request");
        steal_busy = 0;
        if (int'(steal_rsp.conn.id) != steal_id) fail("steal result for another connection");
        if (steal_rsp.found) begin
          problem = tb_ooo_model_pkg::steal(steal_id, steal_rsp.buffer, steal_rsp.start,
                                            steal_rsp.end_seq);
          if (problem != "") fail(problem);
          else give_back(steal_rsp.buffer);
          steals_found++;
        end else begin
          if (tb_ooo_model_pkg::holds(steal_id) && steal_events_seen == 0 &&
              steal_gen == tb_ooo_model_pkg::conn_of(steal_id).gen)
            fail($sformatf("steal on connection %0d found nothing", steal_id));
          steals_empty++;
        end
      end
    end
  end
