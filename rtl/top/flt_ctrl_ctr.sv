// Per-connection counters, read-modify-written in two RAMs for every counted event.
module flt_ctrl_ctr
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type dec_t = conn_decision_t,
    localparam int unsigned CounterBits = 32
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    // decisions of the connection pipeline
    input logic dec_valid_i,
    input dec_t dec_i,
    input logic dec_freed_i,  // the event's buffer is freed, from the same event's buffer output
    // send-side pulses of the connection pipeline, in the decision slot of their event
    input logic send_dupack_i,
    input logic send_timeout_i,
    input conn_id_t send_conn_i,
    // segments whose first beat went to the egress
    input logic seg_sent_i,
    input conn_id_t seg_sent_conn_i,
    input logic retx_sent_i,
    input conn_id_t retx_sent_conn_i,
    // install
    input logic clear_valid_i,
    input conn_id_t clear_id_i,
    // register window
    input logic [15:0] conn_ctr_sel_i,  // counter index and connection
    output logic [CounterBits-1:0] conn_ctr_data_o
);

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned Counters = 8;
  localparam int unsigned IndexBits = 4;

  // Counter indices of the register window
  localparam int unsigned CtrSegments = 0;
  localparam int unsigned CtrBytes = 1;
  localparam int unsigned CtrDropped = 2;
  localparam int unsigned CtrSent = 3;
  localparam int unsigned CtrRetransmits = 4;
  localparam int unsigned CtrDupAcks = 5;
  localparam int unsigned CtrPlaceErrors = 6;
  localparam int unsigned CtrHeld = 7;

  // The pipeline bank counts events of the connection pipeline and the segment bank counts
  // segments sent. Each takes at most one operation every two cycles. Counter 4 is the sum of
  // the timeouts in one and the retransmitted segments in the other.
  localparam int unsigned PipeSlots = 7;
  localparam int unsigned PipeSlotBits = 3;
  localparam int unsigned PipeSegments = 0;
  localparam int unsigned PipeBytes = 1;
  localparam int unsigned PipeDropped = 2;
  localparam int unsigned PipeTimeouts = 3;
  localparam int unsigned PipeDupAcks = 4;
  localparam int unsigned PipePlaceErrors = 5;
  localparam int unsigned PipeHeld = 6;

  localparam int unsigned SegSlots = 2;
  localparam int unsigned SegSlotBits = 1;
  localparam int unsigned SegSent = 0;
  localparam int unsigned SegRetransmits = 1;

  typedef logic [AddrBits-1:0] addr_t;
  typedef logic [CounterBits-1:0] count_t;

  // DECISION CLASSES
  logic dec_commit;
  logic dec_complete;
  logic dec_datagram;
  logic dec_segment;
  logic dec_dropped;
  logic dec_place_error;
  logic dec_held;

  assign dec_commit = dec_i.kind == EV_COMMIT;
  assign dec_complete = dec_commit && dec_i.outcome == DEC_COMPLETE;
  // A reassembled datagram is completed with an empty payload, because its bytes travel in a chain job.
  // It is taken only with no island held, so rcv_nxt moved exactly past its bytes.
  assign dec_datagram = dec_i.payload_len == '0;
  assign dec_segment = dec_commit && !(dec_i.outcome inside {DEC_STALE, DEC_QUARANTINE});
  // Data at or above rcv_nxt that the island store absorbed as held or refused comes back with its
  // buffer, and then it changed nothing.
  assign dec_dropped = dec_commit && (dec_i.outcome inside {DEC_REJECT, DEC_PAWS, DEC_EXC_DROP, DEC_STOPPED,
      DEC_OLD} || (dec_i.outcome == DEC_ISLAND && dec_freed_i));
  assign dec_held = dec_commit && dec_i.outcome == DEC_ISLAND && !dec_freed_i;
  assign dec_place_error = dec_i.kind == EV_PLACE_FAIL && dec_i.outcome == DEC_ROLLBACK;

  // PIPELINE BANK
  logic                      pipe_init_done;
  logic                      pipe_valid;
  addr_t                     pipe_addr;
  logic   [   PipeSlots-1:0] pipe_one;
  count_t                    pipe_bytes;
  logic   [PipeSlotBits-1:0] pipe_sel_slot;
  logic                      pipe_sel_blank;
  count_t                    pipe_window;

  assign pipe_valid = dec_valid_i || send_dupack_i || send_timeout_i;
  assign pipe_addr = dec_valid_i ? addr_t'(dec_i.conn.id) : addr_t'(send_conn_i);
  assign pipe_bytes = !dec_valid_i || !dec_complete ? '0 :
      dec_datagram ? dec_i.rcv_nxt - dec_i.seq : dec_i.end_seq - dec_i.seq;

  always_comb begin
    pipe_one                  = '0;
    pipe_one[PipeSegments]    = dec_valid_i && dec_segment;
    pipe_one[PipeDropped]     = dec_valid_i && dec_dropped;
    pipe_one[PipeTimeouts]    = send_timeout_i;
    pipe_one[PipeDupAcks]     = send_dupack_i;
    pipe_one[PipePlaceErrors] = dec_valid_i && dec_place_error;
    pipe_one[PipeHeld]        = dec_valid_i && dec_held;
  end

  flt_ctrl_ctr_bank #(
      .DEPTH    (Depth),
      .SLOTS    (PipeSlots),
      .WIDE_SLOT(PipeBytes)
  ) u_pipe_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (pipe_init_done),
      .op_valid_i   (pipe_valid),
      .op_addr_i    (pipe_addr),
      .op_one_i     (pipe_one),
      .op_wide_i    (pipe_bytes),
      .clear_valid_i(clear_valid_i),
      .clear_addr_i (addr_t'(clear_id_i)),
      .sel_addr_i   (addr_t'(conn_ctr_sel_i[ConnBits-1:0])),
      .sel_slot_i   (pipe_sel_slot),
      .sel_blank_i  (pipe_sel_blank),
      .window_o     (pipe_window)
  );

  // SEGMENT BANK
  logic                     seg_init_done;
  logic                     seg_valid;
  addr_t                    seg_addr;
  logic   [   SegSlots-1:0] seg_one;
  logic   [SegSlotBits-1:0] seg_sel_slot;
  logic                     seg_sel_blank;
  count_t                   seg_window;

  assign seg_valid = seg_sent_i || retx_sent_i;
  assign seg_addr  = retx_sent_i ? addr_t'(retx_sent_conn_i) : addr_t'(seg_sent_conn_i);

  always_comb begin
    seg_one                 = '0;
    seg_one[SegRetransmits] = retx_sent_i;
  end

  flt_ctrl_ctr_bank #(
      .DEPTH    (Depth),
      .SLOTS    (SegSlots),
      .WIDE_SLOT(SegSent)
  ) u_seg_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (seg_init_done),
      .op_valid_i   (seg_valid),
      .op_addr_i    (seg_addr),
      .op_one_i     (seg_one),
      .op_wide_i    (CounterBits'(1)),
      .clear_valid_i(clear_valid_i),
      .clear_addr_i (addr_t'(clear_id_i)),
      .sel_addr_i   (addr_t'(conn_ctr_sel_i[ConnBits-1:0])),
      .sel_slot_i   (seg_sel_slot),
      .sel_blank_i  (seg_sel_blank),
      .window_o     (seg_window)
  );

  assign init_done_o = pipe_init_done && seg_init_done;

  // WINDOW
  // The two bank windows are added and registered, so the value reaches the port a cycle after
  // the banks show it.
  logic [IndexBits-1:0] sel_index;
  logic [ ConnBits-1:0] sel_conn;
  logic                 sel_outside;

  assign {sel_index, sel_conn} = conn_ctr_sel_i;
  assign sel_outside = 32'(sel_conn) >= Depth || 32'(sel_index) >= Counters;

  always_comb begin
    pipe_sel_blank = sel_outside;
    pipe_sel_slot  = '0;
    seg_sel_blank  = 1'b1;
    seg_sel_slot   = '0;
    unique case (sel_index)
      IndexBits'(CtrSegments):    pipe_sel_slot = PipeSlotBits'(PipeSegments);
      IndexBits'(CtrBytes):       pipe_sel_slot = PipeSlotBits'(PipeBytes);
      IndexBits'(CtrDropped):     pipe_sel_slot = PipeSlotBits'(PipeDropped);
      IndexBits'(CtrSent): begin
        pipe_sel_blank = 1'b1;
        seg_sel_blank  = sel_outside;
        seg_sel_slot   = SegSlotBits'(SegSent);
      end
      IndexBits'(CtrRetransmits): begin
        pipe_sel_slot = PipeSlotBits'(PipeTimeouts);
        seg_sel_blank = sel_outside;
        seg_sel_slot  = SegSlotBits'(SegRetransmits);
      end
      IndexBits'(CtrDupAcks):     pipe_sel_slot = PipeSlotBits'(PipeDupAcks);
      IndexBits'(CtrPlaceErrors): pipe_sel_slot = PipeSlotBits'(PipePlaceErrors);
      IndexBits'(CtrHeld):        pipe_sel_slot = PipeSlotBits'(PipeHeld);
      default:                    pipe_sel_blank = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conn_ctr_data_o <= '0;
    end else begin
      conn_ctr_data_o <= pipe_window + seg_window;
    end
  end

  // Decision fields the counters do not use
  // verilator lint_off UNUSEDSIGNAL
  logic unused_fields;

  assign unused_fields = ^{dec_i.conn.gen, dec_i.rcv_nxt, dec_i.snd_una, dec_i.payload_offset,
                           dec_i.payload_len, dec_i.buffer};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // ASSERTIONS
  a_dec_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid |=> !pipe_valid)
  else $error("flt_ctrl_ctr: pipeline events in adjacent cycles");

  // A send-side pulse comes in its own event's slot, so it can only meet that event's decision
  a_send_pulse_conn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i && (send_dupack_i || send_timeout_i) |-> dec_i.conn.id == send_conn_i)
  else $error("flt_ctrl_ctr: send-side pulse of another connection than the decision");

  a_send_pulse_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(send_dupack_i && send_timeout_i))
  else $error("flt_ctrl_ctr: duplicate ACK and timeout in one event");

  // The egress takes one class at a time and a data segment is at least two beats
  a_sent_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(seg_sent_i && retx_sent_i))
  else $error("flt_ctrl_ctr: both segmentation paths sent in one cycle");

  a_sent_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_valid |=> !seg_valid)
  else $error("flt_ctrl_ctr: segments sent in adjacent cycles");

  a_clear_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_valid_i |=> !clear_valid_i)
  else $error("flt_ctrl_ctr: clears in adjacent cycles");

  a_no_dec_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> !pipe_valid && !seg_valid)
  else $error("flt_ctrl_ctr: event during the counter clear");

  a_dec_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid |-> 32'(pipe_addr) < Depth)
  else $error("flt_ctrl_ctr: event for connection %0d out of range", pipe_addr);

  a_sent_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seg_valid |-> 32'(seg_addr) < Depth)
  else $error("flt_ctrl_ctr: segment for connection %0d out of range", seg_addr);

  a_clear_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_valid_i |-> 32'(clear_id_i) < Depth)
  else $error("flt_ctrl_ctr: clear for connection %0d out of range", clear_id_i);

  a_banks_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_init_done == seg_init_done)
  else $error("flt_ctrl_ctr: bank clears out of step");

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        dec_valid_i,
        send_dupack_i,
        send_timeout_i,
        seg_sent_i,
        retx_sent_i,
        clear_valid_i,
        conn_ctr_data_o
      }
  ))
  else $error("flt_ctrl_ctr: unknown valid or window data");
`endif

endmodule
