module tb_frag #(
    parameter int unsigned BUILD = 0,
    parameter int unsigned HOLES = 0,  // hole-list entries, 0 for the build's own
    parameter bit          RX = 0      // the receive side: key fetch and hand-off around the unit
);

  import flt_pkg::*;
  import flt_frag_pkg::*;
  import tb_frag_model_pkg::*;

  localparam cfg_t CFG = with_holes(build_cfg(BUILD));

  function automatic cfg_t with_holes(cfg_t cfg);
    if (HOLES != 0) cfg.frag_holes = HOLES;
    return cfg;
  endfunction

  localparam int unsigned Buffers = CFG.buf_count;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned LateCycles = 1500;
  localparam int unsigned ResultCycles = 4;  // fragment accepted to its result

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
  logic                      tick;
  tick_t                     timeout_reg;
  logic                      in_valid;
  logic                      in_ready;
  frag_req_t                 in_req;
  logic                      out_valid;
  logic                      out_ready;
  frag_dgram_t               out_dgram;
  logic                      result_valid;
  frag_result_t              result;
  logic                      desc_valid;
  logic                      desc_ready;
  buf_desc_req_t             desc_req;
  logic                      walk_valid;
  logic                      walk_ready;
  logic                      unit_asking;  // the unit's and the hand-off's own descriptor requests
  logic                      unit_served;
  logic                      hand_asking;
  buf_walk_req_t             walk_req;
  logic                      drop_pulse;
  logic                      timeout_pulse;
  logic          [CtxBits:0] busy;
  logic                      query_valid;
  conn_id_t                  query_id;
  gen_t                      query_gen;
  logic                      query_active;
  logic     [Releases-1:0]   released;
  conn_id_t [Releases-1:0]   released_id;
  logic [CFG.frag_contexts-1:0] releasing;

  // In the receive-side build the unit sits inside flt_frag_rx. Its results and datagrams are
  // watched inside, and the bench plays the buffer manager's read and descriptor ports.
  frag_req_t                 in_masked;
  logic                      rd_req_valid;
  logic                      rd_req_ready;
  buf_read_req_t             rd_req;
  logic                      rd_rsp_valid;
  buf_read_rsp_t             rd_rsp;
  logic                      desc_rsp_valid;
  buf_desc_rsp_t             desc_rsp;
  logic                      pass_valid;
  logic                      pass_ready;
  logic                      pass_taken;
  pass_frame_t               pass_frame;
  logic                      out_fire;
  logic                      inner_valid;
  logic                      inner_ready;
  frag_req_t                 inner_req;

  always_comb begin
    in_masked         = in_req;
    in_masked.key.src = '0;
    in_masked.key.dst = '0;
  end

  if (!RX) begin : g_unit
    flt_frag #(
        .CFG(CFG)
    ) dut (
        .clk_i           (clk),
        .rst_ni          (rst_ni),
        .tick_i          (tick),
        .timeout_i       (timeout_reg),
        .in_valid_i      (in_valid),
        .in_ready_o      (in_ready),
        .in_i            (in_req),
        .out_valid_o     (out_valid),
        .out_ready_i     (out_ready),
        .out_o           (out_dgram),
        .result_valid_o  (result_valid),
        .result_o        (result),
        .desc_req_valid_o(desc_valid),
        .desc_req_ready_i(desc_ready),
        .desc_req_o      (desc_req),
        .walk_valid_o    (walk_valid),
        .walk_ready_i    (walk_ready),
        .walk_o          (walk_req),
        .drop_o          (drop_pulse),
        .timeout_o       (timeout_pulse),
        .busy_o          (busy),
        .query_valid_i   (query_valid),
        .query_id_i      (query_id),
        .query_gen_o     (query_gen),
        .query_active_o  (query_active),
        .released_i      (released),
        .released_id_i   (released_id),
        .releasing_o     (releasing)
    );

    assign out_fire     = out_valid && out_ready;
    assign unit_asking  = 1'b0;
    assign unit_served  = 1'b0;
    assign hand_asking  = 1'b0;
    assign inner_valid  = 1'b0;
    assign inner_ready  = 1'b0;
    assign inner_req    = '0;
    assign rd_req_valid = 1'b0;
    assign rd_req       = '0;
    assign pass_valid   = 1'b0;
    assign pass_frame   = '0;
  end else begin : g_rx
    // The bench has no connections, so every TCP datagram misses and is passed through
    logic lookup_valid;
    logic lookup_answer;
    logic commit_valid;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) lookup_answer <= 1'b0;
      else lookup_answer <= lookup_valid;
    end

    always @(posedge clk) if (rst_ni && commit_valid) fail("commit of a datagram with no connection");

    flt_frag_rx #(
        .CFG(CFG)
    ) dut (
        .clk_i             (clk),
        .rst_ni            (rst_ni),
        .tick_i            (tick),
        .timeout_i         (timeout_reg),
        .in_valid_i        (in_valid),
        .in_ready_o        (in_ready),
        .in_i              (in_masked),
        .pass_valid_o      (pass_valid),
        .pass_ready_i      (pass_ready),
        .pass_taken_i      (pass_taken),
        .pass_o            (pass_frame),
        .lookup_valid_o    (lookup_valid),
        .lookup_ready_i    (1'b1),
        .lookup_o          (),
        .lookup_resp_valid_i(lookup_answer),
        .lookup_resp_i     ('0),
        .commit_valid_o    (commit_valid),
        .commit_ready_i    (1'b1),
        .commit_o          (),
        .rd_req_valid_o    (rd_req_valid),
        .rd_req_ready_i    (rd_req_ready),
        .rd_req_o          (rd_req),
        .rd_rsp_valid_i    (rd_rsp_valid),
        .rd_rsp_ready_o    (),
        .rd_rsp_i          (rd_rsp),
        .desc_valid_o      (desc_valid),
        .desc_ready_i      (desc_ready),
        .desc_o            (desc_req),
        .desc_rsp_valid_i  (desc_rsp_valid),
        .desc_rsp_i        (desc_rsp),
        .walk_valid_o      (walk_valid),
        .walk_ready_i      (walk_ready),
        .walk_o            (walk_req),
        .walk_released_i   (released[0]),
        .walk_released_id_i(released_id[0]),
        .query_valid_i     (query_valid),
        .query_id_i        (query_id),
        .query_gen_o       (query_gen),
        .query_active_o    (query_active),
        .releasing_o       (releasing),
        .drop_o            (drop_pulse),
        .timeout_o         (timeout_pulse),
        .busy_o            (busy)
    );

    assign result_valid = dut.u_frag.result_valid_o;
    assign result       = dut.u_frag.result_o;
    assign out_valid    = dut.u_frag.out_valid_o;
    assign out_dgram    = dut.u_frag.out_o;
    assign out_fire     = dut.u_frag.out_valid_o && dut.u_frag.out_ready_i;
    assign inner_valid  = dut.u_frag.in_valid_i;
    assign inner_ready  = dut.u_frag.in_ready_o;
    assign inner_req    = dut.u_frag.in_i;
    assign unit_asking  = dut.u_frag.desc_req_valid_o;
    assign unit_served  = dut.u_frag.desc_req_valid_o && dut.u_frag.desc_req_ready_i;
    assign hand_asking  = dut.u_pass.desc_valid_o;
  end

  // TIMEBASE
  int unsigned tick_period = 64;
  int unsigned tick_count_down = 0;
  longint ticks = 0;
  longint timeout_changed = 0;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tick <= 1'b0;
      tick_count_down = tick_period;
    end else begin
      tick <= 1'b0;
      if (tick_count_down <= 1) begin
        tick <= 1'b1;
        tick_count_down = tick_period;
      end else begin
        tick_count_down--;
      end
      if (tick) ticks++;
    end
  end

  function automatic void set_timeout(int unsigned value);
    timeout_reg = tick_t'(value);
    timeout_changed = ticks;
  endfunction

  // DATAGRAM SOURCE
  // Every datagram is cut from its own payload, which is longer than the datagram so that
  // conflicting fragments can run past its end.
  typedef struct {
    frag_key_t    key;
    byte unsigned bytes[];
    int unsigned  length;
  } source_t;

  source_t sources[$];
  int unsigned next_id = 1;

  typedef struct {
    frag_req_t   req;
    int unsigned source;
  } stim_t;

  stim_t stim_queue[$];

  function automatic frag_key_t new_key();
    frag_key_t k;
    k.src = $urandom();
    k.dst = $urandom();
    case ($urandom_range(
        3
    ))
      0, 1: k.proto = 8'd6;
      2: k.proto = 8'd17;
      default: k.proto = 8'($urandom_range(255));
    endcase
    k.id = 16'(next_id++);
    return k;
  endfunction

  function automatic int unsigned new_source(frag_key_t key, int unsigned length, bit good_sum);
    source_t s;
    logic [15:0] sum;
    s.key = key;
    s.length = length;
    s.bytes = new[length + 64];
    foreach (s.bytes[i]) s.bytes[i] = 8'($urandom());
    if (good_sum && length >= 18 && (key.proto == 6 || key.proto == 17)) begin
      int unsigned at;
      at = key.proto == 6 ? 16 : 6;
      s.bytes[at] = 0;
      s.bytes[at+1] = 0;
      sum = pseudo_sum(key, length, full_sum(s.bytes, length));
      s.bytes[at] = ~sum[15:8];
      s.bytes[at+1] = ~sum[7:0];
    end
    sources.push_back(s);
    return sources.size() - 1;
  endfunction

  function automatic logic [15:0] pseudo_sum(frag_key_t key, int unsigned length,
                                             logic [15:0] payload);
    longint unsigned acc;
    acc = key.src[31:16] + key.src[15:0] + key.dst[31:16] + key.dst[15:0] + key.proto + length +
        payload;
    while (acc >> 16 != 0) acc = (acc & 64'hFFFF) + (acc >> 16);
    return 16'(acc);
  endfunction

  function automatic logic [15:0] slice_sum(int unsigned source, int unsigned start,
                                            int unsigned length);
    byte unsigned part[];
    part = new[length];
    for (int unsigned i = 0; i < length; i++) part[i] = sources[source].bytes[start+i];
    return full_sum(part, length);
  endfunction

  function automatic stim_t fragment(int unsigned source, int unsigned start, int unsigned length,
                                     bit more);
    stim_t s;
    s.source = source;
    s.req = '0;
    s.req.key = sources[source].key;
    s.req.head = '{
        port: port_t'($urandom_range(CFG.num_ports - 1)),
        pool: pool_t'($urandom_range(2)),
        vlan_count: 2'($urandom_range(2)),
        outer_vid: 12'($urandom()),
        l3_offset: 5'd14,
        l4_offset: 8'(34 + 4 * $urandom_range(10))
    };
    s.req.more_frags = more;
    s.req.frag_offset = 13'(start / 8);
    s.req.payload_len = 16'(length);
    s.req.l4_sum = slice_sum(source, start, length);
    return s;
  endfunction

  // Cuts a datagram into fragments of whole 8-byte units
  function automatic void cut(int unsigned source, int unsigned pieces, inout stim_t out[$]);
    int unsigned length, at, size, left;
    length = sources[source].length;
    at = 0;
    for (int unsigned p = 0; p < pieces && at < length; p++) begin
      left = length - at;
      if (p == pieces - 1 || left <= 8) size = left;
      else begin
        size = 8 * $urandom_range(1, (left - 1) / 8 / (pieces - p) + 1);
        if (size >= left) size = left;
      end
      out.push_back(fragment(source, at, size, at + size < length));
      at += size;
    end
  endfunction

  typedef enum int {
    ORDER_FORWARD,
    ORDER_REVERSE,
    ORDER_RANDOM
  } order_e;

  function automatic void arrange(inout stim_t frags[$], input order_e order);
    stim_t tmp;
    int unsigned j;
    case (order)
      ORDER_REVERSE: frags.reverse();
      ORDER_RANDOM: begin
        for (int i = frags.size() - 1; i > 0; i--) begin
          j = $urandom_range(i);
          tmp = frags[i];
          frags[i] = frags[j];
          frags[j] = tmp;
        end
      end
      default: ;
    endcase
  endfunction

  // BUFFER TABLE
  buf_desc_t   table_mem[Buffers];
  bit          in_use   [Buffers];  // given to the unit and not yet freed or taken back
  int unsigned free_pool[      $];

  function automatic int unsigned take_buffer();
    int unsigned pick, num;
    if (free_pool.size() == 0) return Buffers;
    pick = $urandom_range(free_pool.size() - 1);
    num  = free_pool[pick];
    free_pool.delete(pick);
    in_use[num] = 1;
    table_mem[num] = '0;
    table_mem[num].owner = '{kind: OWN_INFLIGHT, id: '0, gen: '0};
    table_mem[num].length = frame_len_t'($urandom_range(64, 1500));
    return num;
  endfunction

  function automatic void give_back(int unsigned num);
    if (!in_use[num]) fail($sformatf("buffer %0d released twice", num));
    in_use[num] = 0;
    retag_done[num] = 0;
    table_mem[num] = '0;
    free_pool.push_back(num);
  endfunction

  // EXPECTATIONS
  typedef struct {
    frag_req_t   req;
    longint      tick;
    int unsigned cycle;
  } accepted_t;

  typedef struct {
    owner_t      owner;
    int unsigned buffers[$];
  } walk_expect_t;

  typedef struct {
    datagram_c   datagram;
    int unsigned source;
    int unsigned accepted;  // cycle the last fragment was accepted
  } out_expect_t;

  // A datagram handed on is held by its taker for a while and then released with one walk
  typedef struct {
    owner_t      owner;
    int unsigned buffers[$];
    int unsigned due;
    bit          chain;  // some buffers were tagged, so the release is reported
  } taken_t;

  taken_t       taken          [         $];
  owner_t       walking_owner;
  int unsigned  taker_hold     = 200;
  int unsigned  audit_checks, audit_releasing;
  int unsigned  query_buffer;
  owner_t       query_owner;
  bit           query_pending;
  int unsigned  query_wait;

  // Receive-side build: fragments waiting for their addresses, row reads, descriptor responses, and
  // the datagrams being handed to the ring buffer by buffer
  typedef struct {
    frag_req_t   req;
    int unsigned source;
    bit          corrupt;
  } fetching_t;

  typedef struct {
    buf_read_rsp_t rsp;
    int unsigned   due;
  } row_read_t;

  typedef struct {
    owner_t      owner;
    port_t       port;
    bit          l4_ok;
    int unsigned buffers[$];
    int unsigned lengths[$];  // each frame's length without the FCS
    int unsigned step;      // buffers before this one are with the ring or freed
  } handoff_t;

  fetching_t     fetching       [$];
  row_read_t     row_reads      [$];
  int unsigned   row_last_due;
  frag_key_t     buffer_key     [Buffers];
  bit            corrupt_next   [Buffers];
  buf_desc_rsp_t desc_pipe      [2];
  bit            desc_pipe_valid[2];
  handoff_t      handoffs       [$];
  bit            drop_expects   [Buffers];
  bit            retag_done     [Buffers];
  int unsigned   read_error_percent = 0;
  int unsigned   ring_full_percent = 0;
  int unsigned   table_share = 0;  // table slots of the writer and the ring's frees are modelled
  int unsigned   table_owed;
  int unsigned   frames_passed, frames_dropped, rows_corrupt;
  int            last_served;  // side given the descriptor port last, 0 the unit, 1 the hand-off
  int unsigned   turns_checked;
  bit            unit_ready_q;  // the unit's in_ready_o in the cycle before

  accepted_t    accepted       [         $];
  int unsigned  accepted_source[         $];
  walk_expect_t walk_expects   [         $];
  out_expect_t  out_expects    [         $];
  bit           free_expects   [   Buffers];
  int unsigned  source_of      [frag_key_t];
  int unsigned count_drop, count_timeout, seen_drop, seen_timeout;
  int unsigned count_complete, count_duplicate, count_fragments;
  int unsigned outcome_seen [8];
  int unsigned walker_busy;
  bit          tight_expiry;
  int unsigned latency_min = '1, latency_max, result_latency_max;
  int unsigned resets_done;
  longint      last_activity;
  int unsigned desc_stall_percent = 0;
  int unsigned walk_stall_percent = 0;
  int unsigned out_stall_percent = 0;
  int unsigned gap_percent = 0;

  function automatic void reset_bench();
    free_pool.delete();
    for (int b = 0; b < Buffers; b++) begin
      table_mem[b] = '0;
      in_use[b] = 0;
      free_expects[b] = 0;
      free_pool.push_back(b);
    end
    reset_model();
    contexts   = CFG.frag_contexts;
    hole_limit = CFG.frag_holes;
    accepted.delete();
    accepted_source.delete();
    walk_expects.delete();
    out_expects.delete();
    taken.delete();
    walker_busy = 0;
    query_pending = 0;
    fetching.delete();
    row_reads.delete();
    row_last_due = 0;
    handoffs.delete();
    last_served = -1;
    table_owed = 0;
    foreach (desc_pipe_valid[i]) desc_pipe_valid[i] = 0;
    for (int b = 0; b < Buffers; b++) begin
      drop_expects[b] = 0;
      corrupt_next[b] = 0;
      retag_done[b] = 0;
    end
  endfunction

  // DRIVER AND MONITOR
  // One block handles every port in a fixed order, results first, so an expectation is always in
  // place before the request it describes.
  int unsigned present_source;

  task automatic load_next();
    if (stim_queue.size() > 0 && $urandom_range(99) >= gap_percent) begin
      stim_t s;
      int unsigned num;
      num = take_buffer();
      if (num == Buffers) begin
        in_valid <= 1'b0;
        return;
      end
      s = stim_queue.pop_front();
      s.req.buffer = buf_num_t'(num);
      buffer_key[num] = s.req.key;
      in_req   <= s.req;
      in_valid <= 1'b1;
      present_source = s.source;
    end else begin
      in_valid <= 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_ni) begin
      if (in_ready) fail("in_ready high during reset");
      unit_ready_q = 0;
      released    <= '0;
      query_valid <= 1'b0;
      rd_rsp_valid <= 1'b0;
      desc_rsp_valid <= 1'b0;
    end else begin
      // RESULTS
      if (result_valid) handle_result(result);

      // The unit takes an operation every other cycle at most
      if ((RX ? inner_ready : in_ready) && unit_ready_q) fail("unit ready in two cycles running");
      unit_ready_q = RX ? inner_ready : in_ready;

      // FRAGMENTS REACHING THE UNIT
      if (RX && inner_valid && inner_ready) take_inner();
      if (RX) serve_rows();
      if (RX) serve_pass();

      // DESCRIPTOR PORT
      if (RX) begin
        desc_rsp_valid <= desc_pipe_valid[1];
        desc_rsp <= desc_pipe[1];
        desc_pipe[1] = desc_pipe[0];
        desc_pipe_valid[1] = desc_pipe_valid[0];
        desc_pipe_valid[0] = 0;
      end
      if (desc_valid && desc_ready) handle_desc(desc_req);
      if (RX && desc_valid && desc_ready) check_turn();
      // At the top level the table takes one request a cycle, and every fragment also costs the
      // writer's descriptor write and the ring's free of its frame. Those go first here.
      desc_ready <= $urandom_range(99) >= desc_stall_percent;
      if (RX && table_share != 0) begin
        if (in_valid && in_ready) table_owed++;
        if (pass_valid && pass_ready && pass_taken) table_owed++;
        if (table_owed > 0) begin
          desc_ready <= 1'b0;
          table_owed--;
        end
      end

      // AUDIT QUERIES
      // The answer belongs to the cycle after the query, so it is sampled at the second edge.
      query_valid <= 1'b0;
      if (query_pending) begin
        query_wait--;
        if (query_wait == 0) begin
          check_query();
          query_pending = 0;
        end
      end else begin
        start_query();
      end

      // WALKER AND TAKER RELEASES
      // A walk's release is reported on the first port when it ends, a taker's on the second.
      released <= '0;
      if (walk_valid && walk_ready) begin
        walker_busy = handle_walk(walk_req);
        walking_owner = walk_req.owner;
      end else if (walker_busy > 0) begin
        walker_busy--;
        if (walker_busy == 0) begin
          released[0]    <= 1'b1;
          released_id[0] <= walking_owner.id;
        end
      end
      release_taken();
      walk_ready <= walker_busy == 0 && $urandom_range(99) >= walk_stall_percent;

      // DATAGRAMS
      if (out_fire) handle_out(out_dgram);
      out_ready <= $urandom_range(99) >= out_stall_percent;

      // COUNTERS
      // Both pulse with the result they count
      if (drop_pulse) seen_drop++;
      if (timeout_pulse) seen_timeout++;
      if (drop_pulse != (result_valid && result.outcome inside {FRAG_DROPPED, FRAG_MALFORMED,
                                                                 FRAG_NO_CONTEXT}))
        fail($sformatf("drop pulse %0d with result valid %0d, outcome %s", drop_pulse,
                       result_valid, result.outcome.name()));
      if (timeout_pulse != (result_valid && result.outcome == FRAG_EXPIRED))
        fail($sformatf("timeout pulse %0d with result valid %0d, outcome %s", timeout_pulse,
                       result_valid, result.outcome.name()));

      // FRAGMENTS
      if (in_valid && in_ready) begin
        if (RX) begin
          fetching.push_back('{req: in_req, source: present_source, corrupt: 0});
        end else begin
          accepted.push_back('{req: in_req, tick: ticks, cycle: cycle});
          accepted_source.push_back(present_source);
        end
        count_fragments++;
        load_next();
      end else if (!in_valid) begin
        load_next();
      end

      if (result_valid || desc_valid || walk_valid || out_valid || in_valid || walker_busy > 0 ||
          taken.size() > 0 || released != '0 || fetching.size() > 0 || row_reads.size() > 0 ||
          handoffs.size() > 0 || rd_rsp_valid || desc_rsp_valid)
        last_activity = cycle;
      if (tick) check_late();
    end
  end

  // The address row: zero but for the source and destination addresses the bench gave the buffer
  function automatic void serve_rows();
    if (rd_rsp_valid) void'(row_reads.pop_front());
    if (rd_req_valid && rd_req_ready) begin
      row_read_t r;
      logic [RowBytes-1:0][7:0] row;
      int unsigned num;
      num = rd_req.num;
      if (rd_req.row != 0) fail($sformatf("address read of row %0d", rd_req.row));
      row = '0;
      for (int i = 0; i < 4; i++) begin
        row[14+12+i] = buffer_key[num].src[8*(3-i)+:8];
        row[14+16+i] = buffer_key[num].dst[8*(3-i)+:8];
      end
      r.rsp = '0;
      r.rsp.data = row;
      r.rsp.tag = rd_req.tag;
      r.rsp.uncorrectable = $urandom_range(99) < read_error_percent;
      corrupt_next[num] = r.rsp.uncorrectable;
      if (r.rsp.uncorrectable) rows_corrupt++;
      r.due = cycle + $urandom_range(2, 8);
      if (r.due < row_last_due) r.due = row_last_due;
      row_last_due = r.due;
      row_reads.push_back(r);
    end
    rd_rsp_valid <= row_reads.size() > 0 && row_reads[0].due <= cycle + 1;
    rd_rsp <= row_reads.size() > 0 ? row_reads[0].rsp : '0;
    rd_req_ready <= $urandom_range(99) >= desc_stall_percent;
  endfunction

  // A fragment reaches the unit with the addresses the bench put in its buffer, or as malformed
  // when the row read failed
  function automatic void take_inner();
    fetching_t f;
    frag_req_t want;
    if (fetching.size() == 0) begin
      fail("fragment reached the unit without being offered");
      return;
    end
    f = fetching.pop_front();
    want = f.req;
    if (corrupt_next[want.buffer]) want.payload_len = '0;
    if (inner_req != want)
      fail($sformatf("fragment of buffer %0d reached the unit as %p, expected %p", want.buffer,
                     inner_req, want));
    accepted.push_back('{req: want, tick: ticks, cycle: cycle});
    accepted_source.push_back(f.source);
  endfunction

  // One frame per chain buffer, in chain order, each retagged before it is offered. A frame the ring
  // refuses is freed later, so the next one may come first.
  function automatic void serve_pass();
    if (pass_valid && pass_ready) begin
      int unsigned num;
      buf_desc_t d;
      if (handoffs.size() == 0) begin
        fail("frame offered with no datagram handed on");
      end else begin
        num = handoffs[0].buffers[handoffs[0].step];
        d = table_mem[num];
        if (32'(pass_frame.buffer.num) != num || pass_frame.cls != CLS_IPV4_FRAG ||
            pass_frame.port != handoffs[0].port || !pass_frame.ip_csum_ok ||
            pass_frame.l4_csum_ok != handoffs[0].l4_ok ||
            32'(pass_frame.length) != handoffs[0].lengths[handoffs[0].step] + 4)
          fail($sformatf("frame %p offered, expected buffer %0d of %0d bytes", pass_frame, num,
                         handoffs[0].lengths[handoffs[0].step] + 4));
        if (d.owner.kind != OWN_INFLIGHT || !retag_done[num])
          fail($sformatf("frame of buffer %0d offered with owner %p", num, d.owner));
        if (pass_taken) begin
          frames_passed++;
          give_back(num);
        end else begin
          frames_dropped++;
          drop_expects[num] = 1;
        end
        next_handoff_step();
      end
    end
    pass_ready <= $urandom_range(99) >= out_stall_percent;
    pass_taken <= $urandom_range(99) >= ring_full_percent;
  endfunction

  function automatic void next_handoff_step();
    handoffs[0].step++;
    if (handoffs[0].step == handoffs[0].buffers.size()) void'(handoffs.pop_front());
  endfunction

  function automatic void release_taken();
    foreach (taken[i]) begin
      if (cycle >= taken[i].due) begin
        foreach (taken[i].buffers[b]) give_back(taken[i].buffers[b]);
        released[1]    <= taken[i].chain;
        released_id[1] <= taken[i].owner.id;
        taken.delete(i);
        return;
      end
    end
  endfunction

  // The audit's view: a buffer under a context's owner belongs to the live datagram of that
  // generation, or to a chain that has not been released yet. A short directed run holds few
  // buffers, so a query draws up to QueryTries buffers to find one under a context.
  localparam int unsigned QueryTries = 16;

  function automatic void start_query();
    int unsigned num;
    for (int unsigned attempt = 0; attempt < QueryTries; attempt++) begin
      num = $urandom_range(Buffers - 1);
      if (in_use[num] && table_mem[num].owner.kind == OWN_FRAG) begin
        query_valid   <= 1'b1;
        query_id      <= table_mem[num].owner.id;
        query_buffer  = num;
        query_owner   = table_mem[num].owner;
        query_pending = 1;
        query_wait    = 2;
        return;
      end
    end
  endfunction

  function automatic void check_query();
    if (!in_use[query_buffer] || table_mem[query_buffer].owner != query_owner) return;
    audit_checks++;
    if (releasing[query_owner.id]) begin
      audit_releasing++;
    end else if (!query_active || query_gen != query_owner.gen) begin
      fail($sformatf(
           "audit would return buffer %0d of owner %p: context active %0d generation %0d",
           query_buffer,
           query_owner,
           query_active,
           query_gen
           ));
    end
  endfunction

  function automatic void learn_owner(datagram_c d, owner_t owner);
    if (!d.owner_known) begin
      foreach (live[i]) begin
        if (live[i] != d && live[i].owner_known && live[i].owner == owner)
          fail($sformatf("owner %p given to two datagrams", owner));
      end
      if (owner.kind != OWN_FRAG || 32'(owner.id) >= CFG.frag_contexts)
        fail($sformatf("bad datagram owner %p", owner));
      d.owner_known = 1;
      d.owner = owner;
    end else if (d.owner != owner) begin
      fail($sformatf("datagram %0d changed owner from %p to %p", d.serial, d.owner, owner));
    end
  endfunction

  function automatic void handle_result(frag_result_t r);
    outcome_seen[r.outcome]++;
    if (r.outcome == FRAG_EXPIRED) begin
      datagram_c d;
      walk_expect_t w;
      d = null;
      foreach (live[i]) if (live[i].owner_known && live[i].owner == r.owner) d = live[i];
      if (d == null) begin
        fail($sformatf("expiry of owner %p, which holds no datagram", r.owner));
        return;
      end
      if (ticks - d.born < longint'(timeout_reg))
        fail($sformatf(
             "datagram %0d expired after %0d ticks, timeout %0d",
             d.serial,
             ticks - d.born,
             timeout_reg
             ));
      w.owner = d.owner;
      foreach (d.pieces[i]) w.buffers.push_back(d.pieces[i].buffer);
      walk_expects.push_back(w);
      retire(d);
      count_timeout++;
      return;
    end
    if (accepted.size() == 0) begin
      fail("result without a fragment");
      return;
    end
    begin
      accepted_t a;
      int unsigned source;
      expect_t x;
      datagram_c earlier;
      a = accepted.pop_front();
      source = accepted_source.pop_front();
      if (cycle - a.cycle > result_latency_max) result_latency_max = cycle - a.cycle;
      if (cycle - a.cycle != ResultCycles)
        fail($sformatf("result %0d cycles after its fragment", cycle - a.cycle));
      if (r.buffer != a.req.buffer)
        fail($sformatf("result for buffer %0d, expected %0d", r.buffer, a.req.buffer));
      earlier = find(a.req.key);
      x = predict(a.req, a.tick);
      if (r.outcome != x.outcome)
        fail($sformatf(
             "fragment key id %0h offset %0d len %0d mf %0d: outcome %s, expected %s",
             a.req.key.id,
             a.req.frag_offset * 8,
             a.req.payload_len,
             a.req.more_frags,
             r.outcome.name(),
             x.outcome.name()
             ));
      if (x.datagram != null && !(x.outcome == FRAG_MALFORMED && earlier == null))
        learn_owner(x.datagram, r.owner);
      if (x.free_buffer) free_expects[a.req.buffer] = 1;
      if (x.walk) begin
        walk_expect_t w;
        w.owner   = x.datagram.owner;
        w.buffers = x.walk_buffers;
        walk_expects.push_back(w);
      end
      if (x.complete) begin
        out_expects.push_back('{datagram: x.datagram, source: source, accepted: a.cycle});
        count_complete++;
      end
      if (x.outcome inside {FRAG_DROPPED, FRAG_MALFORMED, FRAG_NO_CONTEXT}) count_drop++;
      if (x.outcome == FRAG_DUPLICATE) count_duplicate++;
    end
  endfunction

  function automatic void handle_desc(buf_desc_req_t q);
    int unsigned num;
    num = q.num;
    if (RX && num < Buffers) begin
      buf_desc_rsp_t r;
      r = '0;
      r.op = q.op;
      r.num = q.num;
      r.data = table_mem[num];
      // a write guarded by an owner, and a free, take effect only on an owner match
      if (q.op == DESC_FREE || (q.op == DESC_WRITE && q.expected.kind != OWN_FREE))
        r.done = table_mem[num].owner == q.expected && q.expected.kind != OWN_FREE;
      else r.done = q.op == DESC_WRITE && q.fields != '0;
      desc_pipe[0] = r;
      desc_pipe_valid[0] = 1;
      if (q.op == DESC_READ) begin
        fail($sformatf("read of buffer %0d", num));
        return;
      end
      if (q.op == DESC_WRITE && q.data.owner.kind == OWN_INFLIGHT) begin
        int found;
        found = -1;
        foreach (handoffs[h]) foreach (handoffs[h].buffers[b])
          if (handoffs[h].buffers[b] == num && b >= handoffs[h].step) found = h;
        if (found < 0 || retag_done[num])
          fail($sformatf("retag of buffer %0d, which is not waiting to be handed on", num));
        else if (q.expected != handoffs[found].owner)
          fail($sformatf("retag of buffer %0d guarded by %p, expected %p", num, q.expected,
                         handoffs[found].owner));
        if (q.fields != '{owner: 1'b1, default: 1'b0})
          fail($sformatf("retag of buffer %0d writes fields %p", num, q.fields));
        if (!r.done) begin
          fail($sformatf("retag of buffer %0d refused, owner %p", num, table_mem[num].owner));
          return;
        end
        retag_done[num] = 1;
      end
    end
    if (num >= Buffers || !in_use[num]) begin
      fail($sformatf(
           "descriptor request %s for buffer %0d, which the unit does not hold", q.op.name(), num));
      return;
    end
    case (q.op)
      DESC_FREE: begin
        if (table_mem[num].owner != q.expected || q.expected.kind == OWN_FREE) begin
          fail($sformatf(
               "free of buffer %0d refused: owner %p, expected %p",
               num,
               table_mem[num].owner,
               q.expected
               ));
        end else begin
          if (drop_expects[num]) begin
            drop_expects[num] = 0;
            give_back(num);
          end else begin
            if (!free_expects[num]) fail($sformatf("buffer %0d freed unexpectedly", num));
            free_expects[num] = 0;
            give_back(num);
          end
        end
      end
      DESC_WRITE: begin
        if (q.fields.next) table_mem[num].next = q.data.next;
        if (q.fields.prev) table_mem[num].prev = q.data.prev;
        if (q.fields.offset) table_mem[num].offset = q.data.offset;
        if (q.fields.length) table_mem[num].length = q.data.length;
        if (q.fields.owner) table_mem[num].owner = q.data.owner;
      end
      default: fail("descriptor read in the unit build");
    endcase
  endfunction

  // The unit and the hand-off take turns on the descriptor port, so when both ask, the side not
  // served last goes first
  function automatic void check_turn();
    string side[2] = '{"unit", "hand-off"};
    int    served;
    served = unit_served ? 0 : 1;
    if (unit_asking && hand_asking && last_served >= 0) begin
      turns_checked++;
      if (served == last_served)
        fail($sformatf("descriptor port given to the %s twice in a row while the %s waited",
                       side[served], side[1-served]));
    end
    last_served = served;
  endfunction

  // Frees a chain the way the release walker does
  function automatic int unsigned handle_walk(buf_walk_req_t w);
    walk_expect_t e;
    buf_link_t link;
    int unsigned freed[$];
    if (walk_expects.size() == 0) begin
      fail($sformatf("walk from buffer %0d not expected", w.head));
      return 2;
    end
    e = walk_expects.pop_front();
    if (w.owner != e.owner) fail($sformatf("walk owner %p, expected %p", w.owner, e.owner));
    link = '{valid: 1'b1, num: w.head};
    while (link.valid) begin
      int unsigned num;
      num = link.num;
      if (!in_use[num] || table_mem[num].owner != w.owner) begin
        fail($sformatf("walk stopped at buffer %0d with owner %p", num, table_mem[num].owner));
        break;
      end
      link = table_mem[num].next;
      freed.push_back(num);
      give_back(num);
    end
    freed.sort();
    e.buffers.sort();
    if (freed != e.buffers) fail($sformatf("walk freed %p, expected %p", freed, e.buffers));
    return 2 * freed.size() + 2;
  endfunction

  function automatic void handle_out(frag_dgram_t o);
    out_expect_t e;
    datagram_c d;
    piece_t s[$];
    logic [15:0] payload;
    bit ok;
    int unsigned at;
    int unsigned loose;
    int unsigned chain_start;
    if (out_expects.size() == 0) begin
      fail("datagram not expected");
      return;
    end
    e = out_expects.pop_front();
    d = e.datagram;
    if (cycle - e.accepted < latency_min) latency_min = cycle - e.accepted;
    if (cycle - e.accepted > latency_max) latency_max = cycle - e.accepted;
    sorted(d, s);
    if (o.key != d.key) fail($sformatf("datagram key %p, expected %p", o.key, d.key));
    if (o.owner != d.owner) fail($sformatf("datagram owner %p, expected %p", o.owner, d.owner));
    if (32'(o.length) != d.total)
      fail($sformatf("datagram length %0d, expected %0d", o.length, d.total));
    if (o.head != d.head) fail($sformatf("datagram head %p, expected %p", o.head, d.head));

    // independent sum over the whole payload
    payload = full_sum(sources[e.source].bytes, d.total);
    ok = pseudo_sum(d.key, d.total, payload) == 16'hFFFF || (d.key.proto != 6 && d.key.proto != 17);
    if (o.l4_sum != payload) fail($sformatf("datagram sum %h, expected %h", o.l4_sum, payload));
    if (o.l4_csum_ok != ok)
      fail($sformatf("datagram checksum flag %0d, expected %0d", o.l4_csum_ok, ok));

    // Chain in offset order, then taken over as dispatch would. The loose buffers sit on one side of
    // the chain, still as the writer left them, and the datagram gives their links and payload.
    loose = 0;
    foreach (o.loose[i]) if (o.loose[i].valid) loose++;
    if (loose > 0 && !o.loose[0].valid) fail("second loose buffer without a first");
    if (loose + 32'(o.buffers) != s.size())
      fail($sformatf("%0d loose and %0d chain buffers, expected %0d in all", loose, o.buffers, s.size()));
    chain_start = o.loose_head ? loose : 0;
    at = 0;
    foreach (s[i]) begin
      int unsigned num;
      buf_link_t want_prev, want_next;
      num = s[i].buffer;
      want_prev = i > 0 ? '{valid: 1'b1, num: buf_num_t'(s[i-1].buffer)} : '0;
      want_next = i + 1 < s.size() ? '{valid: 1'b1, num: buf_num_t'(s[i+1].buffer)} : '0;
      if (i >= chain_start && i < chain_start + 32'(o.buffers)) begin
        if (i == chain_start && 32'(o.first) != num)
          fail($sformatf("chain starts at %0d, expected %0d", o.first, num));
        if (i == chain_start + 32'(o.buffers) - 1 && 32'(o.last) != num)
          fail($sformatf("chain ends at %0d, expected %0d", o.last, num));
        if (table_mem[num].prev != want_prev || table_mem[num].next != want_next)
          fail($sformatf("buffer %0d links %p and %p, expected %p and %p", num, table_mem[num].prev,
                         table_mem[num].next, want_prev, want_next));
        if (table_mem[num].owner != o.owner)
          fail($sformatf("buffer %0d owner %p", num, table_mem[num].owner));
        if (32'(table_mem[num].offset) != s[i].l4_offset || 32'(table_mem[num].length) != s[i].length)
          fail($sformatf(
               "buffer %0d offset %0d length %0d, expected %0d and %0d",
               num,
               table_mem[num].offset,
               table_mem[num].length,
               s[i].l4_offset,
               s[i].length
               ));
      end else begin
        frag_loose_t l;
        l = o.loose[i < chain_start ? i : i - chain_start - 32'(o.buffers)];
        if (32'(l.num) != num || l.prev != want_prev || l.next != want_next ||
            32'(l.offset) != s[i].l4_offset || 32'(l.length) != s[i].length)
          fail($sformatf("loose buffer %p, expected buffer %0d links %p and %p, offset %0d length %0d",
                         l, num, want_prev, want_next, s[i].l4_offset, s[i].length));
        if (table_mem[num].owner.kind != OWN_INFLIGHT)
          fail($sformatf("loose buffer %0d has owner %p", num, table_mem[num].owner));
      end
      if (s[i].start != at) fail($sformatf("piece at %0d, expected %0d", s[i].start, at));
      at = s[i].stop;
    end
    if (RX) begin
      handoff_t h;
      h.owner = o.owner;
      h.port  = o.head.port;
      h.l4_ok = o.l4_csum_ok;
      h.step  = 0;
      foreach (s[i]) begin
        h.buffers.push_back(s[i].buffer);
        h.lengths.push_back(s[i].l4_offset + s[i].length);
        if (i < chain_start || i >= chain_start + 32'(o.buffers)) retag_done[s[i].buffer] = 1;
      end
      handoffs.push_back(h);
    end else begin
      taken_t t;
      t.owner = o.owner;
      t.chain = o.buffers != 0;
      foreach (s[i]) t.buffers.push_back(s[i].buffer);
      t.due = cycle + $urandom_range(taker_hold);
      taken.push_back(t);
    end
  endfunction

  function automatic void check_late();
    foreach (live[i]) begin
      longint due;
      due = live[i].born + longint'(timeout_reg);
      if (timeout_changed > due) due = timeout_changed;
      // The unit stamps a context up to a tick later than the bench, and the bound in cycles holds
      // only while its queue has room.
      if (tight_expiry ? (ticks - due - 1) * longint'(tick_period) > longint'(CFG.frag_contexts + 12 + tick_period)
                       : ticks - due > longint'(LateCycles / tick_period))
        fail($sformatf(
             "datagram %0d not expired %0d ticks after its deadline", live[i].serial, ticks - due));
    end
  endfunction

  // QUIESCENCE AND OWNERSHIP
  task automatic settle();
    while (stim_queue.size() > 0 || in_valid) @(posedge clk);
    while (cycle - last_activity < 40) @(posedge clk);
  endtask

  // Every buffer the unit holds is owned by exactly one live datagram, and every buffer of a live
  // datagram carries that datagram's owner, but for one edge buffer at either end of its data
  // that may still be the writer's.
  function automatic void check_ownership();
    int unsigned held;
    held = 0;
    foreach (live[i]) begin
      piece_t s[$];
      int unsigned untagged;
      if (!live[i].owner_known) fail($sformatf("live datagram %0d has no owner", live[i].serial));
      sorted(live[i], s);
      untagged = 0;
      foreach (s[p]) begin
        int unsigned num;
        num = s[p].buffer;
        if (in_use[num] && table_mem[num].owner.kind == OWN_INFLIGHT && (p == 0 || p == s.size() - 1)) begin
          untagged++;
          if (untagged > 1)
            fail($sformatf("datagram %0d has two untagged buffers", live[i].serial));
        end else if (!in_use[num] || table_mem[num].owner != live[i].owner)
          fail($sformatf(
               "buffer %0d of datagram %0d has owner %p, expected %p",
               num,
               live[i].serial,
               table_mem[num].owner,
               live[i].owner
               ));
        held++;
      end
    end
    foreach (taken[i]) held += taken[i].buffers.size();
    foreach (handoffs[i]) held += handoffs[i].buffers.size() - handoffs[i].step;
    for (int b = 0; b < Buffers; b++) begin
      if (drop_expects[b]) held++;
      if (in_use[b]) begin
        held--;
        if (free_expects[b]) fail($sformatf("buffer %0d was never freed", b));
      end
    end
    if (held != 0) fail($sformatf("%0d buffers held beyond the live datagrams", -held));
    if (handoffs.size() != 0) fail($sformatf("%0d datagrams still being handed on", handoffs.size()));
    if (fetching.size() != 0) fail($sformatf("%0d fragments still waiting for addresses", fetching.size()));
    if (taken.size() == 0 && walker_busy == 0 && releasing != '0)
      fail($sformatf("contexts %h still releasing with every chain back", releasing));
    if (32'(busy) != live.size())
      fail($sformatf("%0d contexts busy, %0d datagrams live", busy, live.size()));
    if (walk_expects.size() != 0) fail($sformatf("%0d walks never came", walk_expects.size()));
    if (out_expects.size() != 0) fail($sformatf("%0d datagrams never came", out_expects.size()));
    if (accepted.size() != 0) fail($sformatf("%0d fragments without a result", accepted.size()));
  endfunction

  // Lets every context expire, then every buffer must be back
  task automatic flush();
    settle();
    check_ownership();
    set_timeout(0);
    repeat (3 * CFG.frag_contexts + 20) @(posedge clk);
    settle();
    check_ownership();
    if (live.size() != 0) fail($sformatf("%0d datagrams left after the flush", live.size()));
    if (free_pool.size() != Buffers)
      fail($sformatf("%0d buffers leaked", Buffers - free_pool.size()));
    set_timeout(16'hFFFF);
  endtask

  // RESET
  // Reset is asserted and released between clock edges, so no handshake falls on either edge. A
  // fragment being presented stays presented, so it is offered in the first cycle after reset.
  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    reset_bench();
    if (in_valid) begin
      foreach (free_pool[i]) begin
        if (free_pool[i] == 32'(in_req.buffer)) begin
          free_pool.delete(i);
          break;
        end
      end
      in_use[in_req.buffer] = 1;
      table_mem[in_req.buffer].owner = '{kind: OWN_INFLIGHT, id: '0, gen: '0};
    end else if (stim_queue.size() > 0) begin
      int unsigned gap;
      gap = gap_percent;
      gap_percent = 0;
      load_next();
      gap_percent = gap;
    end
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;
    #0;
    if (in_ready) fail("in_ready high in the first cycle after reset");
    @(negedge clk);
    if (!in_valid) fail("no fragment offered after reset");
    if (!in_ready && (!RX || rd_req_ready)) fail("in_ready low in the second cycle after reset");
    resets_done++;
  endtask

  `include "tb_frag_tests.svh"

  initial begin
    in_valid = 1'b0;
    in_req = '0;
    desc_ready = 1'b0;
    walk_ready = 1'b0;
    out_ready = 1'b0;
    timeout_reg = 16'hFFFF;
    query_valid = 1'b0;
    query_id = '0;
    released = '0;
    released_id = '0;
    void'($value$plusargs("hold=%d", taker_hold));
    void'($value$plusargs("read_errors=%d", read_error_percent));
    void'($value$plusargs("ring_full=%d", ring_full_percent));
    void'($value$plusargs("table_share=%d", table_share));
    rd_req_ready = 1'b0;
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    desc_rsp_valid = 1'b0;
    desc_rsp = '0;
    pass_ready = 1'b0;
    pass_taken = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($urandom(seed));
    reset_bench();
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    run_test();
    settle();
    if (seen_drop != count_drop)
      fail($sformatf("FRAG_DROP pulsed %0d times, expected %0d", seen_drop, count_drop));
    if (seen_timeout != count_timeout)
      fail($sformatf("FRAG_TIMEOUT pulsed %0d times, expected %0d", seen_timeout, count_timeout));
    $display(
        "outcomes: %0d accepted, %0d complete, %0d duplicate, %0d dropped, %0d malformed, %0d no context, %0d expired, %0d resets",
        outcome_seen[FRAG_ACCEPTED], outcome_seen[FRAG_COMPLETE], outcome_seen[FRAG_DUPLICATE],
        outcome_seen[FRAG_DROPPED], outcome_seen[FRAG_MALFORMED], outcome_seen[FRAG_NO_CONTEXT],
        outcome_seen[FRAG_EXPIRED], resets_done);
    if (RX)
      $display("hand-off: %0d frames passed, %0d dropped for a full ring, %0d address rows unreadable",
               frames_passed, frames_dropped, rows_corrupt);
    if (RX && count_complete > 0 && frames_passed == 0) fail("no frame reached the ring");
    if (RX) $display("descriptor port: %0d turns checked with both sides asking", turns_checked);
    if (RX && turns_checked == 0) fail("the unit and the hand-off never asked together");
    $display("audit queries: %0d checked, %0d found the chain still releasing", audit_checks,
             audit_releasing);
    if (audit_checks == 0) fail("no audit query was checked");
    $display(
        "latency: result %0d cycles at most, datagram %0d to %0d cycles after its last fragment",
        result_latency_max, latency_min, latency_max);
    $display(
        "%s seed %0d: %0d fragments, %0d datagrams, %0d duplicates, %0d drops, %0d timeouts, %0d cycles",
        test_name, seed, count_fragments, count_complete, count_duplicate, count_drop,
        count_timeout, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
