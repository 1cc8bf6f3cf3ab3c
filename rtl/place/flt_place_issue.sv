// Placement issuer: splits ring-data jobs into mover bursts and opens their outstanding entries.
module flt_place_issue
  import flt_pkg::*;
  import flt_place_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type burst_t = flt_pkg::place_burst_t,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count),
    localparam int unsigned IssueCountBits = $clog2(IssueDepth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // jobs from the front
    input  logic                               issue_valid_i,
    input  job_issue_t                         issue_i,
    output logic          [IssueCountBits-1:0] issue_count_o,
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
    output burst_t                             burst_o
);

  localparam int unsigned DistBits = 10;
  localparam logic [DistBits-1:0] DistMax = '1;
  localparam int unsigned PageBytes = 4096;

  typedef logic [DistBits-1:0] dist_t;

  // QUEUE
  logic       queue_valid;
  logic       queue_ready;
  logic       queue_in_ready;
  job_issue_t queue_job;

  flt_fifo #(
      .T    (job_issue_t),
      .DEPTH(IssueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (issue_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_job),
      .count_o    (issue_count_o)
  );

  // CURRENT JOB
  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_CALC = 2'd1,
    ST_EMIT = 2'd2
  } state_e;

  state_e            state;
  // verilator lint_off UNUSEDSIGNAL
  job_issue_t        job;  // ring offset and start are taken at load
  // verilator lint_on UNUSEDSIGNAL
  seq_t              position;
  logic       [29:0] offset;
  frame_len_t        source;
  logic       [29:0] ring_mask;
  logic              load;
  logic              emit;
  logic              drop;
  logic              last_burst;

  assign ring_mask = 30'((64'(1) << job.ring_log2) - 1);
  assign load = queue_valid && (state == ST_IDLE || (state == ST_EMIT && ((emit && last_burst) || drop)));
  assign queue_ready = load;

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
      dist_job   <= saturate(job.end_seq - position);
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
  // A burst holds at most 16 beats, so one that starts inside a beat is shorter than 512 bytes.
  dist_t length;
  logic  digest;
  logic  digest_range;
  logic  digest_first;

  always_comb begin
    length = dist_beats;
    if (dist_job < length) length = dist_job;
    if (dist_page < length) length = dist_page;
    if (dist_ring < length) length = dist_ring;
    for (int range = 0; range < Ranges; range++) begin
      if (dist_range[range] < length) length = dist_range[range];
    end
  end

  // Ranges must not overlap; where they do, range 0 is folded
  assign digest = |in_range;
  assign digest_range = !in_range[0];
  assign digest_first = at_range_start[digest_range];
  assign last_burst = length == dist_job;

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

  assign status = jobs_i[job.id];
  assign drop = state == ST_EMIT && !status.live;
  assign digest_ok = !digest || digest_first || chained || point_ready;
  assign emit = state == ST_EMIT && status.live && digest_ok && entry_free_valid_i && out_ready;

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
  assign issued_valid_o = state == ST_EMIT && ((emit && last_burst) || drop);
  assign issued_job_o = job.id;

  // OUTPUT STAGE
  logic   out_valid;
  burst_t out_burst;

  always_comb begin
    out_burst = '0;
    out_burst.entry = entry_free_id_i;
    out_burst.conn = job.conn;
    out_burst.port = job.port;
    out_burst.buffer = job.buffer;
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
      if (load) state <= ST_CALC;
      else if (state == ST_CALC) state <= ST_EMIT;
      else if (state == ST_EMIT && ((emit && last_burst) || drop)) state <= ST_IDLE;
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
      job      <= queue_job;
      position <= queue_job.start;
      offset   <= queue_job.ring_offset;
      source   <= queue_job.src_offset;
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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i |-> queue_in_ready);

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
