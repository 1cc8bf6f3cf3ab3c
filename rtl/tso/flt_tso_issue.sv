// Cuts a grant into segments and reads its bytes from the send ring.
module flt_tso_issue #(
    parameter type rd_req_t = flt_pkg::axi_rd_req_t,
    parameter int unsigned BUF_BEATS = flt_tso_pkg::BufBeats
) (
    input logic clk_i,
    input logic rst_ni,

    // GRANT WITH ITS CONTEXT
    input  logic                                                     in_valid_i,
    output logic                                                     in_ready_o,
    input  flt_tso_pkg::tso_grant_t                                  in_grant_i,
    // The generation was checked before the grant got here
    // verilator lint_off UNUSEDSIGNAL
    input  flt_tso_pkg::tso_ctx_t                                    in_ctx_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    [flt_tso_pkg::GrantSlotBits-1:0] in_slot_i,

    // STATE OF THE GRANT BEING READ
    input logic          cancel_i,     // cancelled, from the cycle after the cancel
    input logic          una_known_i,
    input flt_pkg::seq_t una_i,        // snd_una of its connection

    // SEGMENT TABLE WRITES
    output logic                                                 seg_valid_o,
    output logic                  [flt_tso_pkg::SegSlotBits-1:0] seg_slot_o,
    output flt_tso_pkg::tso_seg_t                                seg_o,

    // FRONT TRIM OF A SEGMENT THAT SND_UNA HAS ENTERED
    output logic                                         trim_valid_o,
    output logic          [flt_tso_pkg::SegSlotBits-1:0] trim_slot_o,
    output flt_pkg::seq_t                                trim_seq_o,

    // RETIREMENT
    input logic                                retire_i,       // one segment slot freed
    input logic [flt_tso_pkg::BufBeatBits-1:0] retire_beats_i, // buffer beats freed with it

    // READ REQUESTS
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,

    // BEATS OF BURSTS NOT READ, TO THE LANDING
    output logic                        void_valid_o,
    input  logic                        void_ready_i,
    output flt_tso_pkg::tso_tag_t       void_tag_o,
    output logic                  [3:0] void_beat_o
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned OffsetBits = GrantLenBits + 1;  // grant bytes plus the first lane
  localparam int unsigned UsedBits = BufBeatBits + 1;
  localparam int unsigned SlotCountBits = SegSlotBits + 1;
  localparam int unsigned BurstBeats = BurstBytes / BeatBytes;
  localparam int unsigned PageBeats = 4096 / BeatBytes;

  typedef logic [OffsetBits-1:0] offset_t;
  typedef logic [OffsetBits-6:0] beat_index_t;
  typedef logic [SegSlotBits-1:0] slot_t;
  typedef logic [BufBeatBits-1:0] buf_index_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_PREP,
    ST_SIZE,
    ST_END,
    ST_CHECK,
    ST_SEG_SIZE,
    ST_SEG_WRITE,
    ST_ISSUE,
    ST_VOID,
    ST_CAP,
    ST_TRIM,
    ST_TRIM_WAIT
  } state_e;

  state_e state_q;

  // GRANT REGISTERS
  // The header fields of the grant are not needed for reading
  // verilator lint_off UNUSEDSIGNAL
  tso_grant_t grant_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [AxiAddrBits-1:0] base_q;
  logic [31:0] ring_mask_q;
  logic [15:0] mss_q;
  logic [GrantSlotBits-1:0] grant_slot_q;
  logic [31:0] ring_offset_q;  // ring offset of the current burst, beat aligned
  offset_t next_q;  // aligned grant offset of the next burst
  offset_t end_q;  // aligned grant offset after the last byte
  beat_index_t total_beats_q;
  buf_index_t grant_base_q;  // buffer beat of aligned offset 0
  seq_t base_seq_q;  // sequence number at aligned offset 0

  // SEGMENT CUTTING
  logic [GrantLenBits-1:0] remaining_q;  // bytes not yet in a segment
  logic signed [GrantLenBits+1:0] surplus_q;  // remaining minus MSS
  offset_t seg_start_q;
  offset_t seg_covered_q;  // aligned offset after the last allocated segment
  logic seg_done_q;  // the grant's last segment is allocated
  logic [15:0] seg_index_q;
  seq_t seg_seq_q;
  logic [SegLenBits-1:0] seg_length_q;
  logic seg_last_q;
  offset_t seg_end_q;  // aligned offset of the segment's last byte
  seq_t seg_next_seq_q;  // sequence after the segment being cut
  seq_t tag_seq_q;  // first sequence number of the newest segment cut
  slot_t alloc_slot_q;
  logic [SlotCountBits-1:0] slots_used_q;

  // BURSTS
  // A burst carries up to 16 beats from wherever the previous one ended, and
  // stops early only at a 4 KiB page of the ring, which also covers the ring
  // end, or with the grant. Bursts therefore start off the 512-byte grid,
  // which saves about one read in four for one-segment grants. A burst is
  // sized over three cycles, one add or compare each.
  logic [4:0] burst_beats_q;  // 1 to 16
  logic burst_last_q;  // the grant's last burst
  offset_t burst_end_q;  // aligned offset after its last byte in the grant
  beat_index_t beats_left_q;
  logic [UsedBits-1:0] room_limit_q;  // most beats in use that leave room for the burst
  logic [UsedBits-1:0] buf_used_q;
  logic [4:0] beats_to_boundary_q;  // up to 16, fewer before a page end
  logic [7:0] beats_to_page;

  assign beats_to_page = 8'(PageBeats) - {1'b0, ring_offset_q[11:5]};

  // CHECKS
  logic covered;
  logic has_room;
  logic slot_free;
  logic request_q;
  logic passed_q;  // snd_una is at or past the end of every segment cut
  logic skip;
  logic una_enter_q;  // snd_una is at or past the first byte of the burst
  logic una_clear_q;  // and past its first beat
  logic una_tag_q;  // and inside or past the tag segment
  seq_t una_mark_q;  // the snd_una of those three flags
  logic una_step_q;  // una_mark_q changed in this cycle
  beat_index_t una_beats_q;  // beats of the burst below snd_una
  logic [4:0] cap_beats;
  logic trimmed_q;  // the burst waiting to be issued was trimmed for una_mark_q
  logic resize;

  assign covered = seg_covered_q >= burst_end_q;
  assign has_room = buf_used_q <= room_limit_q;
  assign slot_free = slots_used_q < SlotCountBits'(SegSlots);

  // A burst whose segments are cancelled or all acknowledged is not read.
  // Its beats go to the landing as zeros instead, so that those segments
  // complete and are dropped in order.
  assign skip = cancel_i || passed_q;

  // Tag segment: the one that holds the burst's last byte. Segments are
  // allocated only until the burst is covered, so it is the newest one.
  slot_t tag_slot;

  assign tag_slot = alloc_slot_q - slot_t'(1);

  logic issue_fire;
  logic seg_fire;
  logic void_last;
  logic void_enter;
  logic burst_done;
  logic [3:0] void_beat_q;

  // A burst that snd_una has entered since it was checked is checked again
  // before it is read: its beats below snd_una turn void, and the segment
  // that holds snd_una is trimmed first.
  assign resize = una_clear_q || una_enter_q && !(trimmed_q && !una_step_q);
  assign cap_beats = una_beats_q < beat_index_t'(burst_beats_q) ? 5'(una_beats_q) : burst_beats_q;

  assign in_ready_o = state_q == ST_IDLE;
  assign rd_req_valid_o = request_q && !skip && !resize;
  assign issue_fire = rd_req_valid_o && rd_req_ready_i;
  assign seg_fire = state_q == ST_SEG_WRITE;
  assign void_valid_o = state_q == ST_VOID;
  assign void_last = void_valid_o && void_ready_i && 5'(void_beat_q) == burst_beats_q - 5'd1;
  assign burst_done = issue_fire || void_last;

  // Void beats land before the burst is done, so the buffer counts them from
  // the start, as it counts a read from its request
  assign void_enter = skip && (state_q == ST_ISSUE
                               || state_q == ST_CHECK && (covered || seg_done_q) && has_room)
                      || state_q == ST_CAP;

  logic [4:0] enter_beats;

  assign enter_beats = state_q == ST_CAP ? cap_beats : burst_beats_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_IDLE;
      request_q    <= 1'b0;
      trimmed_q    <= 1'b0;
      void_beat_q  <= '0;
      alloc_slot_q <= '0;
      slots_used_q <= '0;
      buf_used_q   <= '0;
      grant_base_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE:      if (in_valid_i) state_q <= ST_SETUP;
        ST_SETUP:     state_q <= ST_PREP;
        ST_PREP:      state_q <= ST_SIZE;
        ST_SIZE:      state_q <= ST_END;
        ST_END:       state_q <= ST_CHECK;
        ST_CHECK: begin
          if (!covered && !seg_done_q) begin
            if (slot_free) state_q <= ST_SEG_SIZE;
          end else if (has_room) begin
            if (skip) begin
              state_q <= ST_VOID;
            end else if (una_clear_q) begin
              state_q <= ST_CAP;
            end else if (una_enter_q) begin
              state_q <= ST_TRIM;
            end else begin
              state_q   <= ST_ISSUE;
              request_q <= 1'b1;
              trimmed_q <= 1'b0;
            end
          end
        end
        ST_SEG_SIZE:  state_q <= ST_SEG_WRITE;
        ST_SEG_WRITE: state_q <= ST_CHECK;
        ST_CAP:       state_q <= ST_VOID;
        // The segment table takes the trim in the next cycle, before any
        // beat of the burst can land
        ST_TRIM:      state_q <= ST_TRIM_WAIT;
        ST_TRIM_WAIT: begin
          state_q   <= ST_ISSUE;
          request_q <= 1'b1;
          trimmed_q <= !una_step_q;
        end
        // A request not yet taken is withdrawn when its burst turns void or
        // snd_una enters it
        ST_ISSUE: begin
          if (skip) begin
            request_q <= 1'b0;
            state_q   <= ST_VOID;
          end else if (resize) begin
            request_q <= 1'b0;
            state_q   <= ST_CHECK;
          end else if (issue_fire) begin
            request_q <= 1'b0;
            state_q   <= burst_last_q ? ST_IDLE : ST_PREP;
            if (burst_last_q) grant_base_q <= grant_base_q + buf_index_t'(total_beats_q);
          end
        end
        ST_VOID: begin
          if (void_valid_o && void_ready_i) void_beat_q <= void_beat_q + 4'd1;
          if (void_last) begin
            void_beat_q <= '0;
            state_q     <= burst_last_q ? ST_IDLE : ST_PREP;
            if (burst_last_q) grant_base_q <= grant_base_q + buf_index_t'(total_beats_q);
          end
        end
        default:      state_q <= ST_IDLE;
      endcase

      if (seg_fire) alloc_slot_q <= alloc_slot_q + slot_t'(1);
      slots_used_q <= slots_used_q + SlotCountBits'(seg_fire) - SlotCountBits'(retire_i);
      buf_used_q <= buf_used_q + (issue_fire || void_enter ? UsedBits'(enter_beats) : '0)
                    - (retire_i ? UsedBits'(retire_beats_i) : '0);
    end
  end

  // DATAPATH
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ST_IDLE: begin
        grant_q       <= in_grant_i;
        base_q        <= in_ctx_i.ring_base;
        ring_mask_q   <= (32'd1 << in_ctx_i.ring_log2) - 32'd1;
        mss_q         <= in_ctx_i.mss;
        grant_slot_q  <= in_slot_i;
        // Ring offset of the first byte, before the mask
        ring_offset_q <= in_grant_i.seq + ~in_ctx_i.iss;
      end
      ST_SETUP: begin
        ring_offset_q <= ring_offset_q & ring_mask_q & ~32'd31;
        base_seq_q <= grant_q.seq - 32'(ring_offset_q[4:0]);
        next_q <= '0;
        end_q <= offset_t'(grant_q.length) + offset_t'(ring_offset_q[4:0]);
        remaining_q <= grant_q.length;
        surplus_q <= (GrantLenBits + 2)'(grant_q.length) - (GrantLenBits + 2)'(mss_q);
        seg_start_q <= offset_t'(ring_offset_q[4:0]);
        seg_covered_q <= offset_t'(ring_offset_q[4:0]);
        seg_done_q <= 1'b0;
        seg_index_q <= '0;
        seg_seq_q <= grant_q.seq;
        total_beats_q <= beat_index_t'((offset_t'(grant_q.length) + offset_t'(ring_offset_q[4:0])
                                        + offset_t'(31)) >> 5);
      end
      ST_PREP: begin
        beats_left_q <= total_beats_q - beat_index_t'(next_q >> 5);
        beats_to_boundary_q <= beats_to_page < 8'(BurstBeats) ? 5'(beats_to_page) : 5'(BurstBeats);
      end
      ST_SIZE: begin
        burst_last_q <= beats_left_q <= beat_index_t'(beats_to_boundary_q);
        burst_beats_q <= beats_left_q <= beat_index_t'(beats_to_boundary_q)
                         ? 5'(beats_left_q) : beats_to_boundary_q;
      end
      ST_END: begin
        burst_end_q  <= burst_last_q ? end_q : next_q + offset_t'({burst_beats_q, 5'd0});
        room_limit_q <= UsedBits'(BUF_BEATS) - UsedBits'(burst_beats_q);
      end
      ST_SEG_SIZE: begin
        seg_last_q <= surplus_q <= 0;
        seg_length_q <= surplus_q > 0 ? SegLenBits'(mss_q) : SegLenBits'(remaining_q);
        seg_end_q    <= seg_start_q + (surplus_q > 0 ? offset_t'(mss_q) : offset_t'(remaining_q))
                        - offset_t'(1);
        seg_next_seq_q <= seg_seq_q + (surplus_q > 0 ? 32'(mss_q) : 32'(remaining_q));
      end
      ST_SEG_WRITE: begin
        remaining_q   <= GrantLenBits'(surplus_q);
        surplus_q     <= surplus_q - (GrantLenBits + 2)'(mss_q);
        seg_start_q   <= seg_end_q + offset_t'(1);
        seg_covered_q <= seg_end_q + offset_t'(1);
        seg_done_q    <= seg_last_q;
        seg_index_q   <= seg_index_q + 16'd1;
        seg_seq_q     <= seg_next_seq_q;
        tag_seq_q     <= seg_seq_q;
      end
      ST_CAP: begin
        burst_beats_q <= cap_beats;
        if (cap_beats != burst_beats_q) burst_last_q <= 1'b0;
      end
      ST_ISSUE, ST_VOID: begin
        if (burst_done) begin
          next_q        <= next_q + offset_t'({burst_beats_q, 5'd0});
          ring_offset_q <= (ring_offset_q + {22'd0, burst_beats_q, 5'd0}) & ring_mask_q;
        end
      end
      default: ;
    endcase
  end

  // The check follows the segment just cut, so that a burst decided right
  // after a cut never counts its new segment as acknowledged.
  seq_t cut_end;

  assign cut_end = state_q == ST_SEG_WRITE ? seg_next_seq_q : seg_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= 1'b0;
    end else if (state_q == ST_IDLE || state_q == ST_SETUP) begin
      passed_q <= 1'b0;
    end else begin
      passed_q <= una_known_i && seq_reached(una_i, cut_end);
    end
  end

  // SND_UNA INSIDE THE BURST
  // Two stages, each with one add or compare. The flags are valid from the
  // second cycle after next_q moves, which the sizing states cover.
  logic ahead_q;  // snd_una is past the grant's first byte
  logic in_tag_q;
  seq_t offset_q;  // aligned offset of snd_una, while ahead
  seq_t seen_q;
  seq_t tag_start;
  logic offset_fits;

  assign tag_start   = state_q == ST_SEG_WRITE ? seg_seq_q : tag_seq_q;
  assign offset_fits = offset_q[31:OffsetBits] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q     <= 1'b0;
      una_enter_q <= 1'b0;
      una_clear_q <= 1'b0;
    end else begin
      ahead_q <= una_known_i && !seq_reached(
          grant_q.seq, una_i
      ) && state_q != ST_IDLE && state_q != ST_SETUP;
      una_enter_q <= ahead_q && offset_fits && offset_q[OffsetBits-1:0] >= next_q;
      una_clear_q <= ahead_q && offset_fits && offset_q[OffsetBits-1:5] > next_q[OffsetBits-1:5];
    end
  end

  always_ff @(posedge clk_i) begin
    offset_q    <= una_i - base_seq_q;
    in_tag_q    <= seq_reached(una_i, tag_start);
    seen_q      <= una_i;
    una_tag_q   <= in_tag_q;
    una_mark_q  <= seen_q;
    una_step_q  <= seen_q != una_mark_q;
    una_beats_q <= offset_q[OffsetBits-1:5] - next_q[OffsetBits-1:5];
  end

  assign trim_valid_o = state_q == ST_TRIM;
  assign trim_slot_o  = una_tag_q ? tag_slot : tag_slot - slot_t'(1);
  assign trim_seq_o   = una_mark_q;

  // SEGMENT OUTPUT
  always_comb begin
    seg_o = '0;
    seg_o.conn = grant_q.conn;
    seg_o.grant = grant_slot_q;
    seg_o.seq = seg_seq_q;
    seg_o.length = seg_length_q;
    seg_o.index = seg_index_q;
    seg_o.first = seg_index_q == '0;
    seg_o.last = seg_last_q;
    seg_o.buf_start = grant_base_q + buf_index_t'(seg_start_q >> 5);
    seg_o.start_lane = seg_start_q[4:0];
    seg_o.beats_m1 = SegBeatBits'((seg_end_q >> 5) - (seg_start_q >> 5));
    seg_o.end_lane = seg_end_q[4:0];
    seg_o.buf_free   = grant_base_q + buf_index_t'(seg_end_q >> 5)
                       + buf_index_t'(seg_last_q || seg_end_q[4:0] == 5'd31);
    seg_o.send_lane = seg_start_q[4:0];
  end

  assign seg_valid_o = seg_fire;
  assign seg_slot_o  = alloc_slot_q;

  // READ REQUEST
  tso_tag_t tag;

  assign void_tag_o  = tag;
  assign void_beat_o = void_beat_q;

  always_comb begin
    tag           = '0;
    tag.slot      = tag_slot;
    tag.beat      = grant_base_q + buf_index_t'(next_q >> 5);
    rd_req_o      = '0;
    rd_req_o.addr = base_q | AxiAddrBits'(ring_offset_q);
    rd_req_o.len  = 4'(burst_beats_q - 5'd1);
    rd_req_o.tag  = tag;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> (rd_req_valid_o || skip || resize) && $stable(
      rd_req_o
  ));

  cap_below :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == ST_CAP |-> una_clear_q && una_beats_q != '0 && !(burst_last_q
                                                                && cap_beats == burst_beats_q))
  else
    $error(
        "flt_tso_issue: cap with clear %0d, %0d beats below of %0d, last %0d, next %0d, offset %0d",
        una_clear_q,
        una_beats_q,
        burst_beats_q,
        burst_last_q,
        next_q,
        offset_q
    );

  void_not_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(void_valid_o && request_q));

  burst_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o |-> {1'b0, rd_req_o.addr[11:5]} + 8'(rd_req_o.len) < 8'(PageBeats)
                       && rd_req_o.addr[4:0] == 5'd0);

  buffer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) buf_used_q <= UsedBits'(BUF_BEATS));

  slot_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_used_q <= SlotCountBits'(SegSlots));

  no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_i |-> slots_used_q != '0 && buf_used_q >= UsedBits'(retire_beats_i));

  grant_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_valid_i && in_ready_o |-> in_grant_i.length != '0
                                 && in_ctx_i.mss >= 16'(MinMss) && in_ctx_i.mss <= 16'(MaxMss)
                                 && in_ctx_i.ring_log2 >= 5'd12 && in_ctx_i.ring_log2 <= 5'd30);

  initial begin
    assert ($bits(rd_req_o.tag) >= $bits(tso_tag_t))
    else $fatal(1, "flt_tso_issue: the read tag must hold %0d bits", $bits(tso_tag_t));
  end

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rd_req_valid_o && !seg_valid_o && !void_valid_o);
`endif

endmodule
