// Receive completion ring writer and interrupt moderation.
module flt_place_host_cmpl
  import flt_pkg::*;
  import flt_place_host_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter type cmpl_t = flt_pkg::rx_cmpl_t
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                tick_i,
    input  ring_cfg_t           ring_i,
    input  logic         [31:0] cons_i,
    output logic         [31:0] prod_o,
    input  logic         [15:0] mod_count_i,
    input  logic         [15:0] mod_time_i,
    // completions
    input  logic                cmpl_valid_i,
    output logic                cmpl_ready_o,
    input  cmpl_t               cmpl_i,
    // record writes
    output logic                wr_valid_o,
    input  logic                wr_ready_i,
    output axi_wr_req_t         wr_o,
    output logic                beat_valid_o,
    input  logic                beat_ready_i,
    output axi_wr_beat_t        beat_o,
    input  logic                rsp_valid_i,
    input  axi_resp_e           rsp_i,
    // events
    output logic                irq_o,
    output logic                err_o
);

  localparam int unsigned EntryShift = $clog2(BeatBytes);
  localparam int unsigned IndexBits = $clog2(DEPTH);
  localparam int unsigned PtrBits = IndexBits + 1;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [IndexBits-1:0] index_t;

  // RING GEOMETRY
  logic [31:0] mask_q;
  logic [31:0] last_offset_q;
  logic [31:0] limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '0;
      last_offset_q <= '0;
      limit_q       <= '0;
    end else begin
      mask_q        <= (32'd1 << (ring_i.log2_entries + 5'(EntryShift))) - 32'd1;
      last_offset_q <= mask_q & ~32'(BeatBytes - 1);
      limit_q       <= cons_i + (32'd1 << ring_i.log2_entries);
    end
  end

  // STOP
  logic stopped_q;
  logic stop_event;

  assign stop_event = rsp_valid_i && resp_error(rsp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
      err_o     <= 1'b0;
    end else begin
      stopped_q <= stopped_q || stop_event;
      err_o     <= stop_event && !stopped_q;
    end
  end

  // INTAKE
  // A completion counts against the ring from the cycle it is taken. The
  // limit lags RC_CONS by a cycle, which only errs towards a full ring.
  // A stopped ring takes completions and drops them, so placement never
  // waits on it.
  cmpl_t             slots        [DEPTH];
  logic  [DEPTH-1:0] phase_q;
  ptr_t              tail_q;
  ptr_t              req_q;
  ptr_t              beat_q;
  ptr_t              used;
  ptr_t              used_next;
  logic  [     31:0] taken_q;
  logic  [     31:0] taken_plus_q;
  logic              take;
  logic              store;
  logic              release_slot;
  logic              full_next;
  logic              stopped_next;

  assign used = tail_q - beat_q;
  assign take = cmpl_valid_i && cmpl_ready_o;
  assign store = take && !stopped_q;
  assign used_next = used + ptr_t'(store) - ptr_t'(release_slot);
  assign full_next = (store ? taken_plus_q : taken_q) == limit_q;
  assign stopped_next = stopped_q || stop_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_ready_o <= 1'b0;
      tail_q       <= '0;
      taken_q      <= '0;
      taken_plus_q <= 32'd1;
    end else begin
      cmpl_ready_o <= stopped_next || (!full_next && used_next < ptr_t'(DEPTH));
      if (store) begin
        tail_q       <= tail_q + 1'b1;
        taken_q      <= taken_plus_q;
        taken_plus_q <= taken_plus_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) slots[tail_q[IndexBits-1:0]] <= cmpl_i;
  end

  // RECORD REQUESTS
  logic          write_held_q;
  logic          write_taken;
  logic   [31:0] req_offset_q;
  logic          req_phase_q;
  index_t        req_index;

  assign req_index   = req_q[IndexBits-1:0];
  assign wr_valid_o  = req_q != tail_q && (!stopped_q || write_held_q);
  assign write_taken = wr_valid_o && wr_ready_i;

  always_comb begin
    wr_o      = '0;
    wr_o.addr = ring_i.base | AxiAddrBits'(req_offset_q);
    wr_o.len  = '0;
    wr_o.tag  = make_tag(2'(SrcCmpl), 1'b0, 1'b0, slot_t'(req_index));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q <= 1'b0;
      req_q        <= '0;
      req_offset_q <= '0;
      req_phase_q  <= 1'b1;
      phase_q      <= '0;
    end else begin
      write_held_q <= wr_valid_o && !wr_ready_i;
      if (write_taken) begin
        req_q              <= req_q + 1'b1;
        req_offset_q       <= (req_offset_q + 32'(BeatBytes)) & mask_q;
        phase_q[req_index] <= req_phase_q;
        if (req_offset_q == last_offset_q) req_phase_q <= !req_phase_q;
      end
    end
  end

  // RECORD BEAT
  index_t beat_index;
  cmpl_t  record;

  assign beat_index = beat_q[IndexBits-1:0];
  assign record = slots[beat_index];
  assign beat_valid_o = beat_q != req_q;
  assign release_slot = beat_valid_o && beat_ready_i;

  always_comb begin
    beat_o.strb = '1;
    beat_o.data = '0;
    beat_o.data[15:0] = 16'(record.conn.id);
    beat_o.data[23:16] = 8'(record.conn.gen);
    beat_o.data[31:24] = 8'(record.flags);
    beat_o.data[63:32] = record.confirmed;
    beat_o.data[95:64] = record.snd_una;
    beat_o.data[127:96] = record.digest0;
    beat_o.data[159:128] = record.digest0_end;
    beat_o.data[191:160] = record.digest1;
    beat_o.data[223:192] = record.digest1_end;
    beat_o.data[BeatBits-1] = phase_q[beat_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_q <= '0;
    else if (release_slot) beat_q <= beat_q + 1'b1;
  end

  // PRODUCER COUNT
  logic written;

  assign written = rsp_valid_i && !resp_error(rsp_i) && !stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prod_o <= '0;
    else if (written) prod_o <= prod_o + 32'd1;
  end

  // MODERATION
  // A count of zero acts as one. The timer counts ticks from the first
  // completion not yet signalled, and a raise by either rule restarts both.
  logic [15:0] pending_q;
  logic [15:0] ticks_q;
  logic [15:0] pending_plus;
  logic [15:0] ticks_plus;
  logic [15:0] pending_next;
  logic [15:0] ticks_next;
  logic        timing;
  logic        count_hit;
  logic        time_hit;

  // Limits are compared with the incremented counts, so no adder sits behind the register inputs
  assign pending_plus = pending_q + 1'b1;
  assign ticks_plus = ticks_q + 1'b1;
  assign timing = pending_q != '0 && mod_time_i != '0;
  assign pending_next = written ? pending_plus : pending_q;
  assign ticks_next = timing && tick_i ? ticks_plus : ticks_q;
  assign count_hit = written && pending_plus >= mod_count_i;
  assign time_hit = timing && tick_i && ticks_plus >= mod_time_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      ticks_q   <= '0;
      irq_o     <= 1'b0;
    end else begin
      irq_o <= count_hit || time_hit;
      if (count_hit || time_hit) begin
        pending_q <= '0;
        ticks_q   <= '0;
      end else begin
        pending_q <= pending_next;
        ticks_q   <= ticks_next;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store |-> used < ptr_t'(DEPTH))
  else $error("flt_place_host_cmpl: completion with every slot in use");

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store |-> taken_q - cons_i < (32'd1 << ring_i.log2_entries))
  else $error("flt_place_host_cmpl: completion taken into a full ring");

  a_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_i && !stopped_q |-> prod_o != taken_q)
  else $error("flt_place_host_cmpl: write response without a record");

  a_write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_o && !wr_ready_i |=> wr_valid_o && $stable(
      wr_o
  ))
  else $error("flt_place_host_cmpl: record request changed while stalled");

  a_ready_in_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !cmpl_ready_o)
  else $error("flt_place_host_cmpl: ready in the first cycle after reset");
`endif

endmodule
