// One frame ring of the host queues: posts, entry reads and records.
module flt_place_host_ring
  import flt_pkg::*;
  import flt_place_host_pkg::*;
#(
    parameter int unsigned QUEUE = QueueExc,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ENTRY_BEATS = 4,
    parameter bit CREDITS = 1'b1,  // posts behind credits, else valid and ready
    parameter int unsigned WAIT_DEPTH = 32,  // frames taken ahead of their slot, without credits
    parameter int unsigned TAIL_BITS = 512,  // record bytes from 64 on
    parameter int unsigned STATUS_BYTE = 21,  // record byte of the check status
    parameter type job_t = flt_place_host_pkg::ring_job_t,
    parameter type copy_t = flt_place_host_pkg::copy_job_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  ring_cfg_t                    ring_i,
    input  logic         [         31:0] prod_i,
    output logic         [         31:0] cons_o,
    // posts
    input  logic                         post_valid_i,
    output logic                         post_ready_o,
    output logic                         credit_o,
    input  job_t                         post_i,
    input  logic         [TAIL_BITS-1:0] tail_i,
    // entry reads
    output logic                         rd_valid_o,
    input  logic                         rd_ready_i,
    output axi_rd_req_t                  rd_o,
    input  logic                         rd_rsp_valid_i,
    input  axi_rd_rsp_t                  rd_rsp_i,
    // frames towards the copy engine
    output logic                         copy_valid_o,
    input  logic                         copy_ready_i,
    output copy_t                        copy_o,
    input  logic                         damage_valid_i,
    input  slot_t                        damage_slot_i,
    // record writes
    output logic                         wr_valid_o,
    input  logic                         wr_ready_i,
    output axi_wr_req_t                  wr_o,
    output logic                         beat_valid_o,
    input  logic                         beat_ready_i,
    output axi_wr_beat_t                 beat_o,
    input  logic                         rsp_valid_i,
    input  queue_rsp_t                   rsp_i,
    // events
    output logic                         irq_o,
    output logic                         err_o
);

  localparam int unsigned EntryBytes = ENTRY_BEATS * BeatBytes;
  localparam int unsigned EntryShift = $clog2(EntryBytes);
  localparam int unsigned IndexBits = $clog2(DEPTH);
  localparam int unsigned PtrBits = IndexBits + 1;
  localparam int unsigned BeatIndexBits = ENTRY_BEATS > 1 ? $clog2(ENTRY_BEATS) : 1;
  localparam logic [1:0] RecordSource = QUEUE == QueueExc ? 2'(SrcExc) : 2'(SrcPass);

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [IndexBits-1:0] index_t;

  // RING GEOMETRY
  // The base is aligned to the ring size, so an entry address is the base
  // with the offset ORed in.
  logic [31:0] mask_q;
  logic [31:0] last_offset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '0;
      last_offset_q <= '0;
    end else begin
      mask_q        <= (32'd1 << (ring_i.log2_entries + 5'(EntryShift))) - 32'd1;
      last_offset_q <= mask_q & ~32'(EntryBytes - 1);
    end
  end

  // SLOTS
  job_t                       jobs          [DEPTH];
  logic       [TAIL_BITS-1:0] tails         [DEPTH];
  logic       [         63:0] entry_addr    [DEPTH];
  frame_len_t                 entry_bytes   [DEPTH];
  logic       [    DEPTH-1:0] entry_valid_q;
  logic       [    DEPTH-1:0] data_done_q;
  logic       [    DEPTH-1:0] phase_q;
  logic       [    DEPTH-1:0] damaged_q;

  ptr_t                       tail_q;
  ptr_t                       fetch_q;
  ptr_t                       copy_q;
  ptr_t                       rec_q;
  ptr_t                       beat_q;
  ptr_t                       used;

  index_t                     tail_index;
  index_t                     fetch_index;
  index_t                     copy_index;
  index_t                     rec_index;
  index_t                     beat_index;
  index_t                     rsp_slot;
  index_t                     done_slot;

  assign tail_index = tail_q[IndexBits-1:0];
  assign fetch_index = fetch_q[IndexBits-1:0];
  assign copy_index = copy_q[IndexBits-1:0];
  assign rec_index = rec_q[IndexBits-1:0];
  assign beat_index = beat_q[IndexBits-1:0];
  assign rsp_slot = rd_rsp_i.tag[IndexBits-1:0];
  assign done_slot = rsp_i.slot[IndexBits-1:0];
  assign used = fetch_q - beat_q;

  // STOP
  logic stopped_q;
  logic read_fault;
  logic write_fault;
  logic stop_event;
  logic stopped_next;

  assign read_fault   = rd_rsp_valid_i && (resp_error(rd_rsp_i.resp) || rd_rsp_i.data[4:0] != '0);
  assign write_fault  = rsp_valid_i && resp_error(rsp_i.resp);
  assign stop_event   = read_fault || write_fault;
  assign stopped_next = stopped_q || stop_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      err_o     <= 1'b0;
    end else begin
      stopped_q <= stopped_next;
      err_o     <= stop_event && !stopped_q;
    end
  end

  // ENTRY PREFETCH
  // A slot is claimed by reading a posted entry, before any frame needs it.
  // The claimed slots not yet filled are the credits or the ready of the ring.
  logic        read_held_q;
  logic        read_taken;
  logic [31:0] claimed_q;
  logic [31:0] fetch_offset_q;

  assign rd_valid_o = (!stopped_q && prod_i != claimed_q && used < ptr_t'(DEPTH)) || read_held_q;
  assign read_taken = rd_valid_o && rd_ready_i;

  always_comb begin
    rd_o      = '0;
    rd_o.addr = ring_i.base | AxiAddrBits'(fetch_offset_q);
    rd_o.len  = '0;
    rd_o.tag  = make_tag(2'd0, 1'(QUEUE), 1'b0, slot_t'(fetch_index));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held_q    <= 1'b0;
      claimed_q      <= '0;
      fetch_q        <= '0;
      fetch_offset_q <= '0;
    end else begin
      read_held_q <= rd_valid_o && !rd_ready_i;
      if (read_taken) begin
        claimed_q      <= claimed_q + 32'd1;
        fetch_q        <= fetch_q + 1'b1;
        fetch_offset_q <= (fetch_offset_q + 32'(EntryBytes)) & mask_q;
      end
    end
  end

  // Bytes 0 to 7 of the entry give the buffer, bytes 8 to 11 its length,
  // kept saturated to the frame length width.
  logic [31:0] entry_length;

  assign entry_length = rd_rsp_i.data[95:64];

  always_ff @(posedge clk_i) begin
    if (rd_rsp_valid_i) begin
      entry_addr[rsp_slot] <= rd_rsp_i.data[63:0];
      if (entry_length[31:FrameLenBits] != '0) entry_bytes[rsp_slot] <= '1;
      else entry_bytes[rsp_slot] <= frame_len_t'(entry_length);
    end
  end

  // POSTS
  typedef struct packed {
    job_t                 job;
    logic [TAIL_BITS-1:0] tail;
  } post_t;

  logic  fill;  // a post enters the slot at tail_q
  post_t fill_post;
  logic  flush_valid;  // a waiting frame of a stopped ring, handed over to be freed
  logic  flush_taken;
  post_t flush_post;

  if (CREDITS) begin : g_credits
    logic unused_flush;

    assign unused_flush = flush_taken;
    assign fill = post_valid_i;
    assign fill_post = '{job: post_i, tail: tail_i};
    assign flush_valid = 1'b0;
    // A credit ring never flushes. A constant word keeps the post input off the copy handoff's timing paths.
    assign flush_post = '0;
    assign post_ready_o = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) credit_o <= 1'b0;
      else credit_o <= read_taken;
    end

`ifndef SYNTHESIS
    a_post_has_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) post_valid_i |-> tail_q != fetch_q)
    else $error("flt_place_host_ring: post without a credit");
`endif

  end else begin : g_ready

    // A frame is taken while a posted entry is left that no earlier frame was
    // given, and waits here for the slot that reads its entry. Entry reads and
    // record writes in flight therefore never refuse a frame. Ready is a flop,
    // computed for the counts after this cycle.
    localparam int unsigned WaitCountBits = $clog2(WAIT_DEPTH + 1);

    logic                      take;
    logic  [             31:0] promised_q;
    logic  [             31:0] promised_next;
    logic                      wait_valid;
    logic                      wait_in_ready;
    post_t                     wait_head;
    logic  [WaitCountBits-1:0] wait_count;

    assign take = post_valid_i && post_ready_o;
    assign promised_next = promised_q + 32'(take);

    flt_fifo #(
        .T    (post_t),
        .DEPTH(WAIT_DEPTH)
    ) u_wait (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (take),
        .in_ready_o (wait_in_ready),
        .in_data_i  ('{job: post_i, tail: tail_i}),
        .out_valid_o(wait_valid),
        .out_ready_i(fill || flush_taken),
        .out_data_o (wait_head),
        .count_o    (wait_count)
    );

    assign fill = wait_valid && !stopped_q && tail_q != fetch_q;
    assign fill_post = wait_head;
    assign flush_valid = wait_valid && stopped_q;
    assign flush_post = wait_head;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        promised_q   <= '0;
        post_ready_o <= 1'b0;
      end else begin
        promised_q <= promised_next;
        post_ready_o <= !stopped_next && prod_i != promised_next
            && 32'(wait_count) + 32'(take) < 32'(WAIT_DEPTH);
      end
    end

    assign credit_o = 1'b0;

`ifndef SYNTHESIS
    a_wait_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> wait_in_ready)
    else $error("flt_place_host_ring: frame taken with the wait queue full");

    a_take_posted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> prod_i != promised_q)
    else $error("flt_place_host_ring: frame taken without a posted entry");
`endif

  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tail_q <= '0;
    else if (fill) tail_q <= tail_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (fill) begin
      jobs[tail_index]  <= fill_post.job;
      tails[tail_index] <= fill_post.tail;
    end
  end

  // COPY HANDOFF
  // A stopped ring still hands its frames over, those of its slots first and
  // then the waiting ones, so that their buffers are freed.
  logic       slot_copy;
  logic       copy_taken;
  frame_len_t copy_bytes;
  job_t       copy_job;
  logic       unused_fields;

  assign slot_copy = copy_q != tail_q;
  assign copy_job = slot_copy ? jobs[copy_index] : flush_post.job;
  assign unused_fields = ^{rd_rsp_i.beat, rd_rsp_i.tag, damage_slot_i, copy_job.fields,
      flush_post.tail};
  assign copy_bytes = !copy_job.has_frame ? '0
      : entry_bytes[copy_index] < copy_job.frame_bytes ? entry_bytes[copy_index]
      : copy_job.frame_bytes;
  assign copy_valid_o = slot_copy ? stopped_q || entry_valid_q[copy_index] : flush_valid;
  assign copy_taken = copy_valid_o && copy_ready_i && slot_copy;
  assign flush_taken = copy_valid_o && copy_ready_i && !slot_copy;

  always_comb begin
    copy_o            = '0;
    copy_o.ring       = 1'(QUEUE);
    copy_o.slot       = slot_t'(copy_index);
    copy_o.discard    = stopped_q;
    copy_o.has_frame  = copy_job.has_frame;
    copy_o.buffer     = copy_job.buffer;
    copy_o.copy_bytes = copy_bytes;
    copy_o.addr       = entry_addr[copy_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) copy_q <= '0;
    else if (copy_taken) copy_q <= copy_q + 1'b1;
  end

  // RECORD REQUESTS
  // A record waits for the write responses of its frame, so the host never
  // sees a record before the bytes it describes.
  logic        write_held_q;
  logic        write_taken;
  logic [31:0] rec_offset_q;
  logic        rec_phase_q;

  assign wr_valid_o  = rec_q != copy_q && data_done_q[rec_index] && (!stopped_q || write_held_q);
  assign write_taken = wr_valid_o && wr_ready_i;

  always_comb begin
    wr_o      = '0;
    wr_o.addr = ring_i.base | AxiAddrBits'(rec_offset_q);
    wr_o.len  = 4'(ENTRY_BEATS - 1);
    wr_o.tag  = make_tag(RecordSource, 1'(QUEUE), 1'b0, slot_t'(rec_index));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q <= 1'b0;
      rec_q        <= '0;
      rec_offset_q <= '0;
      rec_phase_q  <= 1'b1;
    end else begin
      write_held_q <= wr_valid_o && !wr_ready_i;
      if (write_taken) begin
        rec_q        <= rec_q + 1'b1;
        rec_offset_q <= (rec_offset_q + 32'(EntryBytes)) & mask_q;
        if (rec_offset_q == last_offset_q) rec_phase_q <= !rec_phase_q;
      end
    end
  end

  // RECORD BEATS
  logic [BeatIndexBits-1:0] beat_count_q;
  logic                     last_beat;
  logic [     BeatBits-1:0] head_beat;

  // A frame read with an uncorrectable row is reported with every check bit clear
  always_comb begin
    head_beat = '0;
    head_beat[191:128] = jobs[beat_index].fields;
    if (damaged_q[beat_index]) head_beat[STATUS_BYTE*8+:3] = '0;
  end

  assign beat_valid_o = beat_q != rec_q;
  assign last_beat = beat_count_q == BeatIndexBits'(ENTRY_BEATS - 1);

  // Bytes 0 to 15 belong to the host and are not written
  if (ENTRY_BEATS == 1) begin : g_short
    logic unused_tails;

    assign unused_tails = ^tails[0];

    always_comb begin
      beat_o.data = head_beat;
      beat_o.data[BeatBits-1] = phase_q[beat_index];
      beat_o.strb = 32'hFFFF_0000;
    end
  end else begin : g_long
    always_comb begin
      beat_o.strb = '1;
      unique case (beat_count_q)
        2'd0: begin
          beat_o.data = head_beat;
          beat_o.strb = 32'hFFFF_0000;
        end
        2'd1: beat_o.data = '0;
        2'd2: beat_o.data = tails[beat_index][BeatBits-1:0];
        default: beat_o.data = {phase_q[beat_index], tails[beat_index][2*BeatBits-2:BeatBits]};
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      beat_count_q <= '0;
    end else if (beat_valid_o && beat_ready_i) begin
      beat_count_q <= last_beat ? '0 : beat_count_q + 1'b1;
      if (last_beat) beat_q <= beat_q + 1'b1;
    end
  end

  // SLOT FLAGS
  logic rsp_okay;

  assign rsp_okay = rsp_valid_i && !resp_error(rsp_i.resp) && !stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      data_done_q   <= '0;
      phase_q       <= '0;
      damaged_q     <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (read_taken && fetch_index == index_t'(slot)) begin
          entry_valid_q[slot] <= 1'b0;
          data_done_q[slot]   <= 1'b0;
          damaged_q[slot]     <= 1'b0;
        end
        if (damage_valid_i && damage_slot_i[IndexBits-1:0] == index_t'(slot)) begin
          damaged_q[slot] <= 1'b1;
        end
        if (rd_rsp_valid_i && rsp_slot == index_t'(slot)) entry_valid_q[slot] <= 1'b1;
        if (copy_taken && copy_index == index_t'(slot) && copy_bytes == '0) begin
          data_done_q[slot] <= 1'b1;
        end
        if (rsp_okay && rsp_i.data && rsp_i.last && done_slot == index_t'(slot)) begin
          data_done_q[slot] <= 1'b1;
        end
        if (write_taken && rec_index == index_t'(slot)) phase_q[slot] <= rec_phase_q;
      end
    end
  end

  // CONSUMER COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_o <= '0;
      irq_o  <= 1'b0;
    end else begin
      irq_o <= rsp_okay && !rsp_i.data;
      if (rsp_okay && !rsp_i.data) cons_o <= cons_o + 32'd1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill |-> tail_q != fetch_q)
  else $error("flt_place_host_ring: post without a claimed slot");

  a_pointer_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ptr_t'(fetch_q - tail_q) <= used && ptr_t'(tail_q - copy_q) <= used
      && ptr_t'(copy_q - rec_q) <= used
      && ptr_t'(rec_q - beat_q) <= used && used <= ptr_t'(DEPTH))
  else $error("flt_place_host_ring: slot pointers out of order");

  a_entry_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i |-> !entry_valid_q[rsp_slot] && rd_rsp_i.last)
  else $error("flt_place_host_ring: entry read answered twice");

  a_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(
      rd_o
  ))
  else $error("flt_place_host_ring: entry read changed while stalled");

  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("flt_place_host_ring: record request changed while stalled");
`endif

endmodule
