// Placement issuer: splits ring-data jobs into mover bursts and opens their outstanding entries.
module flt_place_issue
  import flt_pkg::*;
  import flt_place_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type burst_t = flt_pkg::place_burst_t,
    parameter type desc_req_t = flt_pkg::buf_desc_req_t,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count),
    localparam int unsigned IssueCountBits = $clog2(IssueDepth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // jobs from the front
    input  logic                               issue_valid_i,
    input  job_issue_t                         issue_i,
    output logic          [IssueCountBits-1:0] issue_count_o,
    // ingress writer progress
    input  logic                               progress_valid_i,
    input  buf_progress_t                      progress_i,
    // pieces of island chains
    input  logic                               piece_valid_i,
    output logic                               piece_ready_o,
    input  piece_t                             piece_i,
    // tables
    input  job_status_t   [      JobSlots-1:0] jobs_i,
    output logic                               issued_valid_o,
    output job_id_t                            issued_job_o,
    input  logic                               entry_free_valid_i,
    input  entry_id_t                          entry_free_id_i,
    output logic                               alloc_valid_o,
    output entry_t                             alloc_o,
    // changes that end a digest chain
    input  logic                               cancel_valid_i,
    input  conn_id_t                           cancel_conn_i,
    input  logic                               kill_valid_i,
    input  conn_id_t                           kill_conn_i,
    input  logic                               fail_valid_i,
    input  conn_id_t                           fail_conn_i,
    // digest position of the current connection
    output logic          [      AddrBits-1:0] point_addr_o,
    input  digest_point_t                      point_i,
    // bursts towards the mover
    output logic                               burst_valid_o,
    input  logic                               burst_ready_i,
    output burst_t                             burst_o,
    input  logic                               answer_i,            // the mover answered a burst
    // chain buffers whose bursts have all answered
    output logic                               free_valid_o,
    input  logic                               free_ready_i,
    output desc_req_t                          free_o
);

  localparam int unsigned DistBits = 10;
  localparam logic [DistBits-1:0] DistMax = '1;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned FreeDepth = 8;
  localparam int unsigned NumPorts = CFG.num_ports;
  localparam int unsigned DataEndBits = FrameLenBits + 1;
  localparam int unsigned LeadBytes = 2 * PlaceBurstBytes / NumPorts;  // 44 cycles at the port rate

  typedef logic [DistBits-1:0] dist_t;
  typedef logic [DataEndBits-1:0] data_end_t;

  typedef struct packed {
    buf_num_t   buffer;
    frame_len_t bytes;
    logic       last;
  } frame_state_t;

  // PARKED JOBS
  // A cut-through job whose next burst is not yet due steps aside into its port's place while other
  // work waits, so a long frame on one port does not hold the frames of the others. A job of a parked
  // connection stays in the queue, to keep each connection's bursts in stream order.
  job_issue_t [MaxPorts-1:0] parked;  // one place a port, ports outside the build stay empty
  data_end_t  [MaxPorts-1:0] parked_reach;  // end of the next burst at its longest
  logic       [MaxPorts-1:0] parked_valid;
  logic       [MaxPorts-1:0] parked_ready;
  logic                      resume;
  logic       [MaxPorts-1:0] resume_select;
  logic                      queue_other;
  logic                      park;
  job_issue_t                next_job;

  // PARKED CHAIN
  // A chain job whose next piece has not come steps aside while other work waits, because its walk
  // can wait thousands of cycles for a descriptor fence. Pieces name no job, so no other chain job
  // leaves the queue while one is parked.
  job_issue_t                chain_parked;
  logic                      chain_parked_valid;
  logic                      chain_ready;
  logic                      chain_park;
  logic                      queue_plain_other;

  // CURRENT JOB
  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_CALC  = 2'd1,
    ST_EMIT  = 2'd2,
    ST_PIECE = 2'd3   // waiting for the next piece of a chain
  } state_e;

  state_e            state;
  // verilator lint_off UNUSEDSIGNAL
  job_issue_t        job;  // ring offset and start are taken at load
  // verilator lint_on UNUSEDSIGNAL
  seq_t              position;
  logic       [29:0] offset;
  frame_len_t        source;
  buf_num_t          buffer;
  seq_t              piece_end;
  logic              piece_last;
  logic              piece_datagram;
  logic       [29:0] ring_mask;
  logic              load;
  logic              emit;
  logic              drop;
  logic              last_burst;
  logic              piece_done;
  logic              job_done;
  logic              take_piece;

  logic              broken;

  assign ring_mask = 30'((64'(1) << job.ring_log2) - 1);

  // A broken piece ends its chain job at once, with no burst and no buffer
  assign piece_done = state == ST_EMIT && ((emit && last_burst) || drop);
  assign broken = take_piece && piece_i.broken;
  assign job_done = (piece_done && piece_last) || broken;
  assign take_piece = state == ST_PIECE && piece_valid_i;
  assign piece_ready_o = take_piece;

  // QUEUE
  // Jobs wait in arrival order and the oldest one whose connection has no parked job leaves, so a
  // parked connection holds back only its own jobs. The entry taken is masked for one cycle and
  // removed in the next, when the entries above it move down a place. The shift then depends on flops
  // only, because the load that takes an entry ends a long path through the burst checks.
  job_issue_t [    IssueDepth-1:0] queue;
  logic       [IssueCountBits-1:0] queue_count;
  logic       [    IssueDepth-1:0] queue_held;  // a job of its connection is parked
  logic       [    IssueDepth-1:0] queue_open;
  logic       [    IssueDepth-1:0] queue_pick;  // oldest open entry, one-hot
  logic       [    IssueDepth-1:0] queue_shift;  // the removed entry and those above it
  logic       [    IssueDepth-1:0] removal_q;  // entry taken in the last cycle, one-hot or zero
  logic                            removing;
  logic       [    IssueDepth-1:0] queue_other_open;  // open and not the current job's connection
  logic       [    IssueDepth-1:0] queue_chain;
  logic                            queue_valid;
  logic                            queue_ready;
  logic                            queue_push;
  logic       [IssueCountBits-1:0] queue_tail;  // place the pushed job takes
  job_issue_t                      queue_job;

  always_comb begin
    for (int place = 0; place < IssueDepth; place++) begin
      queue_held[place] = chain_parked_valid
          && (queue[place].chain || chain_parked.conn.id == queue[place].conn.id);
      for (int slot = 0; slot < MaxPorts; slot++) begin
        queue_held[place] |= parked_valid[slot] && parked[slot].conn.id == queue[place].conn.id;
      end
      queue_open[place] = 32'(place) < 32'(queue_count) && !queue_held[place] && !removal_q[place];
      queue_other_open[place] = queue_open[place] && queue[place].conn.id != job.conn.id;
      queue_chain[place] = queue[place].chain;
    end
  end

  always_comb begin
    logic below;
    logic removed;
    below   = 1'b0;
    removed = 1'b0;
    for (int place = 0; place < IssueDepth; place++) begin
      queue_pick[place]  = queue_open[place] && !below;
      below              = below || queue_open[place];
      removed            = removed || removal_q[place];
      queue_shift[place] = removed;
    end
  end

  always_comb begin
    queue_job = '0;
    for (int place = 0; place < IssueDepth; place++) begin
      if (queue_pick[place]) queue_job = queue[place];
    end
  end

  assign queue_valid = |queue_open;
  assign queue_push = issue_valid_i;
  assign removing = |removal_q;
  assign queue_tail = queue_count - IssueCountBits'(removing);
  assign issue_count_o = queue_tail;

  // An entry taken above the one being removed moves down with it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count <= '0;
      removal_q   <= '0;
    end else begin
      queue_count <= queue_tail + IssueCountBits'(queue_push);
      removal_q   <= '0;
      if (queue_ready) removal_q <= (queue_pick & ~queue_shift) | ((queue_pick & queue_shift) >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int place = 0; place < IssueDepth - 1; place++) begin
      if (queue_push && 32'(queue_tail) == place) queue[place] <= issue_i;
      else if (queue_shift[place]) queue[place] <= queue[place+1];
    end
    if (queue_push && 32'(queue_tail) == IssueDepth - 1) queue[IssueDepth-1] <= issue_i;
  end

  // FRAME PROGRESS
  // The same view of the ingress writer as the mover keeps. A cut-through burst leaves once no more
  // than LeadBytes of it are still to come. The mover then reads its rows as they arrive, so the last
  // burst of a frame adds no latency, and no burst holds the mover's queue for longer than 44 cycles.
  frame_state_t frames[MaxPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < MaxPorts; port++) begin
        frames[port] <= '{buffer: '0, bytes: '0, last: 1'b1};
      end
    end else if (progress_valid_i) begin
      frames[progress_i.port] <= '{
          buffer: progress_i.buffer,
          bytes: progress_i.bytes,
          last: progress_i.last
      };
    end
  end

  function automatic logic data_in(logic wait_data, port_t port, buf_num_t data_buffer,
                                   data_end_t data_end);
    frame_state_t frame;
    frame = frames[port];
    return !wait_data || frame.buffer != data_buffer || frame.last
        || data_end_t'(frame.bytes) + data_end_t'(LeadBytes) >= data_end;
  endfunction

  always_comb begin
    for (int slot = 0; slot < MaxPorts; slot++) begin
      parked_ready[slot] = parked_valid[slot] &&
          (!jobs_i[parked[slot].id].live ||
           data_in(1'b1, parked[slot].port, parked[slot].buffer, parked_reach[slot]));
    end
  end

  always_comb begin
    resume_select = '0;
    for (int slot = MaxPorts - 1; slot >= 0; slot--) begin
      if (parked_ready[slot]) resume_select = MaxPorts'(1) << slot;
    end
  end

  assign chain_ready = chain_parked_valid && piece_valid_i;

  always_comb begin
    next_job = queue_job;
    for (int slot = 0; slot < MaxPorts; slot++) begin
      if (resume_select[slot]) next_job = parked[slot];
    end
    if (chain_ready) next_job = chain_parked;
  end

  assign resume = (|parked_ready || chain_ready) && (state == ST_IDLE || job_done);
  assign load = resume || (queue_valid && (state == ST_IDLE || job_done));
  assign queue_ready = load && !resume;
  assign queue_other = |queue_other_open;
  assign queue_plain_other = |(queue_other_open & ~queue_chain);
  assign chain_park = state == ST_PIECE && !piece_valid_i && !chain_parked_valid
      && (queue_plain_other || |parked_ready);

  // DISTANCES
  // Each candidate is saturated to ten bits, so the minimum in the next cycle is a narrow tree.
  function automatic dist_t saturate(seq_t value);
    return value[31:DistBits] != '0 ? DistMax : value[DistBits-1:0];
  endfunction

  dist_t              dist_beats;
  dist_t              dist_job;
  dist_t              dist_page;
  dist_t              dist_ring;
  dist_t [Ranges-1:0] dist_range;
  logic  [Ranges-1:0] in_range;
  logic  [Ranges-1:0] at_range_start;
  dist_t [Ranges-1:0] dist_range_end;

  always_ff @(posedge clk_i) begin
    if (state == ST_CALC) begin
      dist_beats <= dist_t'(PlaceBurstBytes) - dist_t'(offset[4:0]);
      dist_job   <= saturate(piece_end - position);
      dist_page  <= saturate(seq_t'(PageBytes) - seq_t'(offset[11:0]));
      dist_ring  <= saturate(seq_t'(ring_mask) + 1'b1 - seq_t'(offset));
      for (int range = 0; range < Ranges; range++) begin
        seq_t to_start;
        seq_t to_end;
        logic reached;
        to_start = job.ranges[range].start - position;
        to_end   = job.ranges[range].end_seq - position;
        reached  = to_start == '0 || to_start[31];
        in_range[range] <= job.ranges[range].valid && reached && to_end != '0 && !to_end[31];
        at_range_start[range] <= job.ranges[range].valid && to_start == '0;
        dist_range_end[range] <= saturate(to_end);
        if (!job.ranges[range].valid || (reached && (to_end == '0 || to_end[31]))) begin
          dist_range[range] <= DistMax;
        end else begin
          dist_range[range] <= reached ? saturate(to_end) : saturate(to_start);
        end
      end
    end
  end

  // BURST LENGTH
  // A burst holds at most 16 beats, so one that starts inside a beat is shorter than 512 bytes. The
  // shortest distance is found by comparing every pair at once, and an earlier term wins a tie.
  localparam int unsigned Terms = 4 + Ranges;

  dist_t              length;
  dist_t [ Terms-1:0] terms;
  logic  [ Terms-1:0] term_least;
  logic               digest;
  logic               digest_range;
  logic               digest_first;

  assign terms = {dist_range, dist_ring, dist_page, dist_job, dist_beats};

  always_comb begin
    length = '0;
    for (int term = 0; term < Terms; term++) begin
      term_least[term] = 1'b1;
      for (int other = 0; other < Terms; other++) begin
        if (other < term && terms[other] <= terms[term]) term_least[term] = 1'b0;
        if (other > term && terms[other] < terms[term]) term_least[term] = 1'b0;
      end
      length |= term_least[term] ? terms[term] : '0;
    end
  end

  // Ranges must not overlap; where they do, range 0 is folded
  assign digest = |in_range;
  assign digest_range = !in_range[0];
  assign digest_first = at_range_start[digest_range];

  // The job ends with this burst when no other term is shorter than its distance
  always_comb begin
    last_burst = 1'b1;
    for (int term = 0; term < Terms; term++) begin
      if (terms[term] < dist_job) last_burst = 1'b0;
    end
  end

  // DIGEST START STATE
  logic             chain_valid;
  conn_ref_t        chain_conn;
  seq_t             chain_end;
  logic             chained;
  logic             point_ready;
  logic      [31:0] start_state;

  assign point_addr_o = AddrBits'(job.conn.id);
  assign chained = chain_valid && chain_conn == job.conn && chain_end == position;
  assign point_ready = point_i.written == position;

  always_comb begin
    start_state = CrcInit;
    if (!digest_first && point_i.digest_valid && point_i.digest_range == digest_range) begin
      start_state = point_i.digest_state;
    end
  end

  // EMIT
  // A job whose live bit has gone is dropped at its next burst. A digest burst that cannot chain
  // waits until written reaches its start and takes the confirmed state from there.
  // verilator lint_off UNUSEDSIGNAL
  job_status_t status;
  // verilator lint_on UNUSEDSIGNAL
  logic        digest_ok;
  logic        out_ready;
  entry_t      entry;

  // A chain piece's bursts wait for a place in the free queue, which the last one takes
  logic        free_in_ready;
  logic        free_room;

  assign status = jobs_i[job.id];
  assign drop = state == ST_EMIT && !status.live && free_room;
  assign digest_ok = !digest || digest_first || chained || point_ready;
  assign free_room = !job.chain || free_in_ready;

  // A burst still short of LeadBytes waits, or parks while there is other work. The end of the burst
  // is checked for every length term at once and the shortest term's result is taken, to keep the
  // adder off the path behind the length compare.
  logic             data_ok;
  logic [Terms-1:0] term_data_ok;

  always_comb begin
    for (int term = 0; term < Terms; term++) begin
      term_data_ok[term] = data_in(
          job.wait_data, job.port, buffer, data_end_t'(source) + data_end_t'(terms[term])
      );
    end
  end

  assign data_ok = |(term_data_ok & term_least);
  assign emit = state == ST_EMIT && status.live && digest_ok && entry_free_valid_i && out_ready
      && free_room && data_ok;
  assign park = state == ST_EMIT && status.live && !data_ok && !job.chain
      && !parked_valid[job.port] && (queue_other || |parked_ready);

  always_comb begin
    entry = '0;
    entry.valid = 1'b1;
    entry.live = status.live;
    entry.committed = status.committed;
    entry.synced = status.synced;
    entry.conn = job.conn;
    entry.job = job.id;
    entry.start = position;
    entry.end_seq = position + seq_t'(length);
    entry.digest = digest;
    entry.range = digest_range;
    for (int range = 0; range < Ranges; range++) begin
      entry.first_mask[range] = in_range[range] && at_range_start[range];
      entry.last_mask[range]  = in_range[range] && dist_range_end[range] == length;
    end
  end

  assign alloc_valid_o = emit;
  assign alloc_o = entry;
  assign issued_valid_o = job_done;
  assign issued_job_o = job.id;

  // OUTPUT STAGE
  logic   out_valid;
  burst_t out_burst;

  always_comb begin
    out_burst = '0;
    out_burst.entry = entry_free_id_i;
    out_burst.conn = job.conn;
    out_burst.port = job.port;
    out_burst.buffer = buffer;
    out_burst.src_offset = source;
    out_burst.addr = job.ring_base | AxiAddrBits'(offset);
    out_burst.bytes = 10'(length);
    out_burst.wait_data = job.wait_data;
    out_burst.digest = digest;
    out_burst.digest_chain = digest && !digest_first && chained;
    out_burst.digest_state = start_state;
  end

  assign out_valid = emit;

  flt_skid #(
      .T(burst_t)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (out_burst),
      .out_valid_o(burst_valid_o),
      .out_ready_i(burst_ready_i),
      .out_data_o (burst_o)
  );

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state       <= ST_IDLE;
      chain_valid <= 1'b0;
    end else begin
      if (load) state <= next_job.chain ? ST_PIECE : ST_CALC;
      else if (broken) state <= ST_IDLE;
      else if (take_piece) state <= ST_CALC;
      else if (chain_park) state <= ST_IDLE;
      else if (state == ST_CALC) state <= ST_EMIT;
      else if (job_done || park) state <= ST_IDLE;
      else if (piece_done) state <= ST_PIECE;
      else if (emit) state <= ST_CALC;

      if (emit && digest) chain_valid <= 1'b1;
      if ((cancel_valid_i && cancel_conn_i == chain_conn.id) || (kill_valid_i && kill_conn_i == chain_conn.id)
          || (fail_valid_i && fail_conn_i == chain_conn.id)) begin
        chain_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      job        <= next_job;
      position   <= next_job.start;
      offset     <= next_job.ring_offset;
      source     <= next_job.src_offset;
      buffer     <= next_job.buffer;
      piece_end  <= next_job.end_seq;
      piece_last <= !next_job.chain;
    end else if (take_piece) begin
      position       <= piece_i.start;
      source         <= piece_i.src_offset;
      buffer         <= piece_i.buffer;
      piece_end      <= piece_i.end_seq;
      piece_last     <= piece_i.last;
      piece_datagram <= piece_i.datagram;
    end else if (emit) begin
      position <= position + seq_t'(length);
      offset   <= (offset + 30'(length)) & ring_mask;
      source   <= source + frame_len_t'(length);
    end
    if (emit && digest) begin
      chain_conn <= job.conn;
      chain_end  <= position + seq_t'(length);
    end
  end

  data_end_t park_reach;
  dist_t     park_span;

  assign park_span  = dist_job > dist_t'(PlaceBurstBytes) ? dist_t'(PlaceBurstBytes) : dist_job;
  assign park_reach = data_end_t'(source) + data_end_t'(park_span);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_valid <= '0;
    end else begin
      if (resume && !chain_ready) parked_valid <= parked_valid & ~resume_select;
      if (park) parked_valid[job.port] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) chain_parked_valid <= 1'b0;
    else if (chain_park) chain_parked_valid <= 1'b1;
    else if (resume && chain_ready) chain_parked_valid <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (chain_park) begin
      chain_parked <= job;
      chain_parked.start <= position;
      chain_parked.ring_offset <= offset;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      parked_reach[job.port] <= park_reach;
      parked[job.port] <= job;
      parked[job.port].start <= position;
      parked[job.port].ring_offset <= offset;
      parked[job.port].src_offset <= source;
    end
  end

  // CHAIN BUFFER FREES
  // A chain buffer is freed once the mover has answered every burst issued up to its last one. The
  // mover answers in issue order, so a count of bursts issued and answered is enough.
  typedef struct packed {
    buf_num_t    buffer;
    conn_ref_t   conn;
    logic        datagram;
    logic [15:0] ticket;
  } chain_free_t;

  logic        [15:0] issued_count;
  logic        [15:0] answered_count;
  logic               free_push;
  chain_free_t        free_push_data;
  logic               free_q_valid;
  logic               free_q_ready;
  chain_free_t        free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_count   <= '0;
      answered_count <= '0;
    end else begin
      if (emit) issued_count <= issued_count + 1'b1;
      if (answer_i) answered_count <= answered_count + 1'b1;
    end
  end

  assign free_push = piece_done && job.chain;
  assign free_push_data = '{
          buffer: buffer,
          conn: job.conn,
          datagram: piece_datagram,
          ticket: issued_count + 16'(emit)
      };

  flt_fifo #(
      .T    (chain_free_t),
      .DEPTH(FreeDepth)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (free_push),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_push_data),
      .out_valid_o(free_q_valid),
      .out_ready_i(free_q_ready),
      .out_data_o (free_q),
      .count_o    ()
  );

  assign free_valid_o = free_q_valid && $signed(answered_count - free_q.ticket) >= 0;
  assign free_q_ready = free_valid_o && free_ready_i;

  always_comb begin
    free_o = '0;
    free_o.op = DESC_FREE;
    free_o.num = free_q.buffer;
    free_o.expected = chain_owner(free_q.conn, free_q.datagram);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A dropped piece leaves the position behind, so only live chains are checked
  a_piece_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_piece && status.live && !piece_i.broken |-> piece_i.start == position);

  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push |-> free_in_ready);

  a_park_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park |-> 32'(job.port) < NumPorts && !job.chain && job.wait_data);

  a_park_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_ready |-> $onehot(
      queue_pick
  ) && (queue_pick & queue_held) == '0);

  a_chain_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_park |-> job.chain && !load && !chain_parked_valid);

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i |-> 32'(issue_count_o) < IssueDepth);

  a_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> length != '0 && 32'(length) + 32'(offset[4:0]) <= PlaceBurstBytes);

  a_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> 32'(offset[11:0]) + 32'(length) <= PageBytes);

  a_ring_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> 64'(offset) + 64'(length) <= (64'(1) << job.ring_log2));
`endif

endmodule
