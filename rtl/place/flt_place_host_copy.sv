// Copy engine of the frame rings: buffer rows to host bursts, then the free.
module flt_place_host_copy
  import flt_pkg::*;
  import flt_place_host_pkg::*;
#(
    parameter int unsigned STAGE_ROWS = 16,
    parameter type copy_t = flt_place_host_pkg::copy_job_t,
    parameter type read_req_t = flt_pkg::buf_read_req_t,
    parameter type read_rsp_t = flt_pkg::buf_read_rsp_t,
    parameter type free_req_t = flt_pkg::buf_desc_req_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // frames of the two rings
    input  logic         [1:0] job_valid_i,
    output logic         [1:0] job_ready_o,
    input  copy_t              job_i         [2],
    // segment buffer reads, responses always taken
    output logic               rd_req_valid_o,
    input  logic               rd_req_ready_i,
    output read_req_t          rd_req_o,
    input  logic               rd_rsp_valid_i,
    input  read_rsp_t          rd_rsp_i,
    // buffer frees
    output logic               free_valid_o,
    input  logic               free_ready_i,
    output free_req_t          free_o,
    // frame bursts
    output logic               wr_valid_o,
    input  logic               wr_ready_i,
    output axi_wr_req_t        wr_o,
    output logic               beat_valid_o,
    input  logic               beat_ready_i,
    output axi_wr_beat_t       beat_o,
    // frames read with an uncorrectable row, by ring
    output logic         [1:0] damage_valid_o,
    output slot_t              damage_slot_o
);

  localparam int unsigned StageCountBits = $clog2(STAGE_ROWS + 1);
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned FreeDepth = 4;

  typedef struct packed {
    logic [RowBits-1:0] data;
    logic               one_beat;    // last row of a frame with an odd beat count
    logic               last_row;
    logic [4:0]         last_bytes;  // bytes in the frame's last beat, 0 for 32
  } stage_t;

  typedef struct packed {
    logic                     ring;
    slot_t                    slot;
    logic [AxiAddrBits-1:0]   addr;
    logic [BeatCountBits-1:0] beats;
  } burst_job_t;

  typedef struct packed {
    buf_num_t buffer;
    logic     wait_rows;  // free only after the frame's last row has returned
  } free_entry_t;

  // JOB PICK
  // The rings take turns, and a ring alone is served back to back.
  logic  last_pick_q;
  logic  pick;
  copy_t job;
  logic  row_active_q;
  logic  burst_in_ready;
  logic  free_in_ready;
  logic  row_jobs_ready;
  logic  job_taken;
  logic  has_rows;

  assign pick = job_valid_i[!last_pick_q] ? !last_pick_q : last_pick_q;
  assign job = job_i[pick];
  assign job_taken = job_valid_i[pick] && job_ready_o[pick];
  assign has_rows = !job.discard && job.copy_bytes != '0;

  always_comb begin
    job_ready_o = '0;
    job_ready_o[pick] = !row_active_q && burst_in_ready && free_in_ready && row_jobs_ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_pick_q <= 1'b0;
    else if (job_taken) last_pick_q <= pick;
  end

  // ROW READS
  // A read is issued only with room in the stage for its row, so responses
  // are never held back and the shared read port never waits on this unit.
  buf_num_t                        row_buffer_q;
  logic       [  RowCountBits-1:0] row_q;
  logic       [  RowCountBits-1:0] row_last_q;
  logic                            beats_odd_q;
  logic       [               4:0] last_bytes_q;
  logic       [StageCountBits-1:0] stage_count;
  logic       [StageCountBits-1:0] reads_out_q;
  logic                            row_room;
  logic                            read_taken;
  logic                            last_row;
  frame_len_t                      rows_bytes;
  frame_len_t                      beats_bytes;

  assign rows_bytes = job.copy_bytes + frame_len_t'(RowBytes - 1);
  assign beats_bytes = job.copy_bytes + frame_len_t'(BeatBytes - 1);
  assign row_room = stage_count + reads_out_q < StageCountBits'(STAGE_ROWS);
  assign rd_req_valid_o = row_active_q && row_room;
  assign read_taken = rd_req_valid_o && rd_req_ready_i;
  assign last_row = row_q == row_last_q;

  always_comb begin
    rd_req_o          = '0;
    rd_req_o.num      = row_buffer_q;
    rd_req_o.row      = row_q;
    rd_req_o.tag[6]   = last_row;
    rd_req_o.tag[5]   = last_row && beats_odd_q;
    rd_req_o.tag[4:0] = last_row ? last_bytes_q : row_q[4:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_active_q <= 1'b0;
      row_q        <= '0;
      row_last_q   <= '0;
      row_buffer_q <= '0;
      beats_odd_q  <= 1'b0;
      last_bytes_q <= '0;
      reads_out_q  <= '0;
    end else begin
      if (job_taken && has_rows) begin
        row_active_q <= 1'b1;
        row_q        <= '0;
        row_last_q   <= RowCountBits'(rows_bytes >> 6) - 1'b1;
        row_buffer_q <= job.buffer;
        beats_odd_q  <= beats_bytes[5];
        last_bytes_q <= job.copy_bytes[4:0];
      end else if (read_taken) begin
        row_q <= row_q + 1'b1;
        if (last_row) row_active_q <= 1'b0;
      end
      reads_out_q <= reads_out_q + StageCountBits'(read_taken) - StageCountBits'(rd_rsp_valid_i);
    end
  end

  // DAMAGE
  // Frames with rows in flight, oldest first, for the ECC flags of their rows
  typedef struct packed {
    logic  ring;
    slot_t slot;
  } row_job_t;

  row_job_t row_job_in;
  row_job_t row_job_head;
  logic     row_job_done;
  logic     damaged_q;
  logic     unused_corrected;

  assign row_job_in.ring = job.ring;
  assign row_job_in.slot = job.slot;
  assign row_job_done = rd_rsp_valid_i && rd_rsp_i.tag[6];
  assign unused_corrected = rd_rsp_i.corrected;

  flt_fifo #(
      .T    (row_job_t),
      .DEPTH(FreeDepth)
  ) u_row_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_taken && has_rows),
      .in_ready_o (row_jobs_ready),
      .in_data_i  (row_job_in),
      .out_valid_o(),
      .out_ready_i(row_job_done),
      .out_data_o (row_job_head),
      .count_o    ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      damaged_q      <= 1'b0;
      damage_valid_o <= '0;
      damage_slot_o  <= '0;
    end else begin
      damage_valid_o <= '0;
      if (row_job_done) begin
        damaged_q <= 1'b0;
        damage_valid_o[row_job_head.ring] <= damaged_q || rd_rsp_i.uncorrectable;
        damage_slot_o <= row_job_head.slot;
      end else if (rd_rsp_valid_i && rd_rsp_i.uncorrectable) begin
        damaged_q <= 1'b1;
      end
    end
  end

  // STAGE
  stage_t stage_in;
  stage_t stage_out;
  logic   stage_in_ready;
  logic   stage_valid;
  logic   stage_pop;

  assign stage_in.data = rd_rsp_i.data;
  assign stage_in.one_beat = rd_rsp_i.tag[5];
  assign stage_in.last_row = rd_rsp_i.tag[6];
  assign stage_in.last_bytes = rd_rsp_i.tag[4:0];

  flt_fifo #(
      .T    (stage_t),
      .DEPTH(STAGE_ROWS)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_rsp_valid_i),
      .in_ready_o (stage_in_ready),
      .in_data_i  (stage_in),
      .out_valid_o(stage_valid),
      .out_ready_i(stage_pop),
      .out_data_o (stage_out),
      .count_o    (stage_count)
  );

  // BURST JOBS
  burst_job_t burst_in;
  burst_job_t burst_head;
  logic       burst_head_valid;
  logic       burst_load;

  assign burst_in.ring  = job.ring;
  assign burst_in.slot  = job.slot;
  assign burst_in.addr  = job.addr;
  assign burst_in.beats = BeatCountBits'(beats_bytes >> 5);

  flt_fifo #(
      .T    (burst_job_t),
      .DEPTH(BurstDepth)
  ) u_burst_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_taken && has_rows),
      .in_ready_o (burst_in_ready),
      .in_data_i  (burst_in),
      .out_valid_o(burst_head_valid),
      .out_ready_i(burst_load),
      .out_data_o (burst_head),
      .count_o    ()
  );

  // BURSTS
  // A burst is requested only once all of its beats sit in the stage, so W
  // never waits for the segment buffer. The length and last flag of the next
  // burst are registered from the values that the load or the step leaves, so
  // the request depends on flops alone.
  logic                      burst_active_q;
  logic                      burst_ring_q;
  slot_t                     burst_slot_q;
  logic  [  AxiAddrBits-1:0] burst_addr_q;
  logic  [BeatCountBits-1:0] beats_left_q;
  logic  [BeatCountBits-1:0] staged_beats_q;
  logic  [BeatCountBits-1:0] burst_beats_q;
  logic                      burst_last_q;
  logic                      burst_taken;
  logic  [             12:0] page_next;
  logic  [BeatCountBits-1:0] step_left;
  logic  [BeatCountBits-1:0] load_beats;
  logic  [BeatCountBits-1:0] step_beats;

  function automatic logic [BeatCountBits-1:0] burst_length(logic [6:0] page_beat,
                                                            logic [BeatCountBits-1:0] beats_left);
    logic [BeatCountBits-1:0] page_beats;
    logic [BeatCountBits-1:0] length;
    page_beats = BeatCountBits'(8'd128 - {1'b0, page_beat});
    length = BeatCountBits'(AxiMaxBeats);
    if (page_beats < length) length = page_beats;
    if (beats_left < length) length = beats_left;
    return length;
  endfunction

  assign burst_load  = !burst_active_q && burst_head_valid;
  assign wr_valid_o  = burst_active_q && staged_beats_q >= burst_beats_q;
  assign burst_taken = wr_valid_o && wr_ready_i;
  assign page_next   = {1'b0, burst_addr_q[11:0]} + {burst_beats_q[7:0], 5'b0};
  assign step_left   = beats_left_q - burst_beats_q;
  assign load_beats  = burst_length(burst_head.addr[11:5], burst_head.beats);
  assign step_beats  = burst_length(page_next[11:5], step_left);

  always_comb begin
    wr_o      = '0;
    wr_o.addr = burst_addr_q;
    wr_o.len  = 4'(burst_beats_q - 1'b1);
    wr_o.tag  = make_tag(2'(SrcCopy), burst_ring_q, burst_last_q, burst_slot_q);
  end

  logic [1:0] staged_in;

  assign staged_in = !rd_rsp_valid_i ? 2'd0 : rd_rsp_i.tag[5] ? 2'd1 : 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_active_q <= 1'b0;
      burst_ring_q   <= 1'b0;
      burst_slot_q   <= '0;
      burst_addr_q   <= '0;
      beats_left_q   <= '0;
      burst_beats_q  <= '0;
      burst_last_q   <= 1'b0;
      staged_beats_q <= '0;
    end else begin
      if (burst_load) begin
        burst_active_q <= 1'b1;
        burst_ring_q   <= burst_head.ring;
        burst_slot_q   <= burst_head.slot;
        burst_addr_q   <= burst_head.addr;
        beats_left_q   <= burst_head.beats;
        burst_beats_q  <= load_beats;
        burst_last_q   <= load_beats == burst_head.beats;
      end else if (burst_taken) begin
        beats_left_q <= step_left;
        burst_beats_q <= step_beats;
        burst_last_q <= step_beats == step_left;
        burst_addr_q[11:0] <= page_next[11:0];
        if (page_next[12]) burst_addr_q[AxiAddrBits-1:12] <= burst_addr_q[AxiAddrBits-1:12] + 1'b1;
        if (burst_last_q) burst_active_q <= 1'b0;
      end
      staged_beats_q <= staged_beats_q + BeatCountBits'(staged_in)
          - (burst_taken ? burst_beats_q : '0);
    end
  end

  // BEATS
  logic half_q;
  logic frame_last_beat;

  assign beat_valid_o = stage_valid;
  assign frame_last_beat = stage_out.last_row && (stage_out.one_beat || half_q);
  assign stage_pop = beat_valid_o && beat_ready_i && (stage_out.one_beat || half_q);

  always_comb begin
    beat_o.data = half_q ? stage_out.data[RowBits-1:BeatBits] : stage_out.data[BeatBits-1:0];
    beat_o.strb = '1;
    if (frame_last_beat && stage_out.last_bytes != '0) begin
      beat_o.strb = (AxiStrbBits'(1) << stage_out.last_bytes) - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) half_q <= 1'b0;
    else if (beat_valid_o && beat_ready_i) half_q <= !stage_pop;
  end

  // FREES
  // The free waits for the frame's last row, so the buffer cannot be taken
  // by ingress while this unit still reads it.
  free_entry_t                      free_in;
  free_entry_t                      free_head;
  logic                             free_head_valid;
  logic                             free_taken;
  logic        [StageCountBits-1:0] last_rows_q;

  assign free_in.buffer = job.buffer;
  assign free_in.wait_rows = has_rows;

  flt_fifo #(
      .T    (free_entry_t),
      .DEPTH(FreeDepth)
  ) u_frees (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_taken && job.has_frame),
      .in_ready_o (free_in_ready),
      .in_data_i  (free_in),
      .out_valid_o(free_head_valid),
      .out_ready_i(free_taken),
      .out_data_o (free_head),
      .count_o    ()
  );

  assign free_valid_o = free_head_valid && (!free_head.wait_rows || last_rows_q != '0);
  assign free_taken   = free_valid_o && free_ready_i;

  always_comb begin
    free_o          = '0;
    free_o.op       = DESC_FREE;
    free_o.num      = free_head.buffer;
    free_o.expected = '{kind: OWN_INFLIGHT, id: '0, gen: '0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_rows_q <= '0;
    else begin
      last_rows_q <= last_rows_q + StageCountBits'(rd_rsp_valid_i && rd_rsp_i.tag[6])
          - StageCountBits'(free_taken && free_head.wait_rows);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> stage_in_ready)
  else $error("flt_place_host_copy: row response without stage room");

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> reads_out_q != '0)
  else $error("flt_place_host_copy: row response without a read");

  a_beats_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged_beats_q <= BeatCountBits'(2 * stage_count))
  else $error("flt_place_host_copy: more beats claimed than staged");

  a_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("flt_place_host_copy: row read changed while stalled");

  a_burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("flt_place_host_copy: burst changed while stalled");

  a_free_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_o && !free_ready_i |=> free_valid_o && $stable(
      free_o
  ))
  else $error("flt_place_host_copy: free changed while stalled");

  a_no_page_cross :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o |-> {1'b0, burst_addr_q[11:0]} + {burst_beats_q[7:0], 5'b0} <= 13'h1000)
  else $error("flt_place_host_copy: burst crosses 4 KiB");

  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_o |-> burst_addr_q[4:0] == '0)
  else $error("flt_place_host_copy: burst not beat aligned");
`endif

endmodule
