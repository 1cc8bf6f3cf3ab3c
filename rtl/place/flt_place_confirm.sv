// Placement confirm stage: write responses, written pointer, ACK gate, digests and completions.
module flt_place_confirm
  import flt_pkg::*;
  import flt_place_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type ack_t = flt_pkg::ack_req_t,
    parameter type cmpl_t = flt_pkg::rx_cmpl_t,
    parameter type burst_rsp_t = flt_pkg::place_burst_rsp_t,
    parameter type answer_t = flt_place_pkg::place_ack_answer_t,
    parameter type sent_t = flt_place_pkg::place_ack_sent_t,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    output logic                         init_done_o,
    // mover responses, no ready
    input  logic                         rsp_valid_i,
    input  burst_rsp_t                   rsp_i,
    // front messages, no ready
    input  logic                         msg_valid_i,
    input  message_t                     msg_i,
    input  ack_t                         msg_ack_i,
    // tables
    input  entry_t        [ Entries-1:0] entries_i,
    output job_id_t                      record_job_o,
    input  entry_id_t                    record_index_i,
    output logic                         release_valid_o,
    output entry_id_t                    release_id_o,
    output logic                         record_valid_o,
    output entry_id_t                    record_id_o,
    output entry_t                       record_o,
    output logic                         sync_valid_o,
    output job_id_t                      sync_job_o,
    output logic                         fail_valid_o,
    output conn_id_t                     fail_conn_o,
    output logic                         answered_valid_o,
    output job_id_t                      answered_job_o,
    // drain walks that ended short, no more than one waiting
    input  logic                         broken_valid_i,
    output logic                         broken_ready_o,
    input  conn_ref_t                    broken_i,
    // failure notices towards the front
    output logic                         notice_valid_o,
    input  logic                         notice_ready_i,
    output notice_t                      notice_o,
    // released ACKs and completions
    output logic                         ack_valid_o,
    input  logic                         ack_ready_i,
    output ack_t                         ack_o,
    output logic                         cmpl_valid_o,
    input  logic                         cmpl_ready_i,
    output cmpl_t                        cmpl_o,
    // ACK fields for data segments, and the ACKs they carried
    input  logic                         lookup_valid_i,
    input  conn_ref_t                    lookup_i,
    output logic                         lookup_valid_o,
    output answer_t                      lookup_o,
    input  logic                         sent_valid_i,
    input  sent_t                        sent_i,
    input  logic                         dack_fire_valid_i,
    input  conn_id_t                     dack_fire_i,
    // context command results
    output logic                         ctx_done_o,
    output seq_t                         ctx_confirmed_o,
    // digest start states for the issuer, one cycle after the address
    input  logic          [AddrBits-1:0] point_addr_i,
    output digest_point_t                point_o,
    output logic                         stale_o
);

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned MsgDepth = 16;
  localparam int unsigned NoticeDepth = 16;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned SentDepth = 4;
  localparam int unsigned SweepBacklog = 4;  // responses waiting above which a sweep never forces a slot

  typedef logic [AddrBits-1:0] addr_t;

  typedef enum logic [2:0] {
    OP_NONE  = 3'd0,
    OP_MSG   = 3'd1,
    OP_RSP   = 3'd2,
    OP_QUEUE = 3'd3,
    OP_SWEEP = 3'd4,
    OP_SENT  = 3'd5,
    OP_BREAK = 3'd6
  } op_e;

  typedef struct packed {
    message_t msg;
    ack_t     ack;
  } msg_word_t;

  // INIT
  logic  init_busy;
  addr_t init_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy <= 1'b1;
      init_addr <= '0;
    end else if (init_busy) begin
      init_addr <= init_addr + 1'b1;
      if (32'(init_addr) == Depth - 1) init_busy <= 1'b0;
    end
  end

  assign init_done_o = !init_busy;

  // INPUT QUEUES
  // The response queue holds every outstanding burst, so it cannot overflow.
  logic                               rsp_q_valid;
  logic                               rsp_q_ready;
  logic                               rsp_in_ready;
  burst_rsp_t                         rsp_q;
  logic       [$clog2(Entries+1)-1:0] rsp_count;
  logic                               msg_q_valid;
  logic                               msg_q_ready;
  logic                               msg_in_ready;
  msg_word_t                          msg_q;

  flt_fifo #(
      .T    (burst_rsp_t),
      .DEPTH(Entries)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (rsp_in_ready),
      .in_data_i  (rsp_i),
      .out_valid_o(rsp_q_valid),
      .out_ready_i(rsp_q_ready),
      .out_data_o (rsp_q),
      .count_o    (rsp_count)
  );

  flt_fifo #(
      .T    (msg_word_t),
      .DEPTH(MsgDepth)
  ) u_msg_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (msg_valid_i),
      .in_ready_o (msg_in_ready),
      .in_data_i  ('{msg: msg_i, ack: msg_ack_i}),
      .out_valid_o(msg_q_valid),
      .out_ready_i(msg_q_ready),
      .out_data_o (msg_q),
      .count_o    ()
  );

  // ACKs sent with data. One that finds the queue full is dropped, which only costs a pure ACK.
  logic  sent_q_valid;
  logic  sent_q_ready;
  logic  sent_in_ready;
  sent_t sent_q;

  flt_fifo #(
      .T    (sent_t),
      .DEPTH(SentDepth)
  ) u_sent_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (sent_valid_i && sent_in_ready),
      .in_ready_o (sent_in_ready),
      .in_data_i  (sent_i),
      .out_valid_o(sent_q_valid),
      .out_ready_i(sent_q_ready),
      .out_data_o (sent_q),
      .count_o    ()
  );

  // Connections owed a completion, each at most once
  logic     queue_push;
  conn_id_t queue_push_conn;
  logic     queue_valid;
  logic     queue_ready;
  logic     queue_in_ready;
  conn_id_t queue_conn;

  flt_fifo #(
      .T    (conn_id_t),
      .DEPTH(Depth)
  ) u_cmpl_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_push),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_push_conn),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_conn),
      .count_o    ()
  );

  // OUTPUT QUEUES
  logic                             ack_push;
  ack_t                             ack_push_data;
  logic                             ack_room;
  logic                             cmpl_push;
  cmpl_t                            cmpl_push_data;
  logic    [$clog2(OutDepth+1)-1:0] cmpl_count;
  logic                             cmpl_in_ready;
  logic                             notice_push;
  notice_t                          notice_push_data;
  logic                             notice_in_ready;

  flt_fifo #(
      .T    (cmpl_t),
      .DEPTH(OutDepth)
  ) u_cmpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmpl_push),
      .in_ready_o (cmpl_in_ready),
      .in_data_i  (cmpl_push_data),
      .out_valid_o(cmpl_valid_o),
      .out_ready_i(cmpl_ready_i),
      .out_data_o (cmpl_o),
      .count_o    (cmpl_count)
  );

  flt_fifo #(
      .T    (notice_t),
      .DEPTH(NoticeDepth)
  ) u_notice_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (notice_push),
      .in_ready_o (notice_in_ready),
      .in_data_i  (notice_push_data),
      .out_valid_o(notice_valid_o),
      .out_ready_i(notice_ready_i),
      .out_data_o (notice_o),
      .count_o    ()
  );

  // SWEEP
  logic     sweep_due;
  logic     sweep_starved;
  conn_id_t sweep_conn;

  // SELECT
  // A starved sweep takes a slot ahead of responses only while few responses wait. Above the 64-byte
  // line rate the stage has no spare slot, and a forced sweep would grow the backlog for good.
  // A completion is popped only when the output queue keeps a place for it past the op in flight.
  op_e      select_op;
  op_e      op_q;
  conn_id_t select_conn;
  logic     out_room;

  assign out_room = 32'(cmpl_count) + 32'(op_q != OP_NONE) < OutDepth;

  always_comb begin
    select_op = OP_NONE;
    if (!init_busy) begin
      if (msg_q_valid) select_op = OP_MSG;
      else if (broken_valid_i) select_op = OP_BREAK;
      else if (sweep_due && sweep_starved && 32'(rsp_count) < SweepBacklog) select_op = OP_SWEEP;
      else if (rsp_q_valid) select_op = OP_RSP;
      else if (sent_q_valid) select_op = OP_SENT;
      else if (queue_valid && out_room) select_op = OP_QUEUE;
      else if (sweep_due) select_op = OP_SWEEP;
    end
  end

  assign msg_q_ready    = select_op == OP_MSG;
  assign rsp_q_ready    = select_op == OP_RSP;
  assign queue_ready    = select_op == OP_QUEUE;
  assign sent_q_ready   = select_op == OP_SENT;
  assign broken_ready_o = select_op == OP_BREAK;

  always_comb begin
    unique case (select_op)
      OP_MSG:   select_conn = msg_q.msg.conn.id;
      OP_RSP:   select_conn = entries_i[rsp_q.entry].conn.id;
      OP_QUEUE: select_conn = queue_conn;
      OP_SENT:  select_conn = sent_q.conn.id;
      OP_BREAK: select_conn = broken_i.id;
      default:  select_conn = sweep_conn;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) op_q <= OP_NONE;
    else op_q <= select_op;
  end

  // RECORD INDEX
  // The index is read in the select cycle. A record written by the op in flight is not in the table
  // yet, so its index is forwarded.
  entry_id_t record_index_q;

  assign record_job_o = select_op == OP_RSP ? entries_i[rsp_q.entry].job : msg_q.msg.sync_job;

  always_ff @(posedge clk_i) begin
    if (record_valid_o && record_o.job == record_job_o) record_index_q <= record_id_o;
    else record_index_q <= record_index_i;
  end

  conn_id_t   op_conn_q;
  message_t   op_msg_q;
  ack_t       op_ack_q;
  burst_rsp_t op_rsp_q;
  sent_t      op_sent_q;
  gen_t       op_broken_gen_q;

  always_ff @(posedge clk_i) begin
    op_conn_q       <= select_conn;
    op_msg_q        <= msg_q.msg;
    op_ack_q        <= msg_q.ack;
    op_rsp_q        <= rsp_q;
    op_sent_q       <= sent_q;
    op_broken_gen_q <= broken_i.gen;
  end

  // CONTEXT RAMS
  logic         ctx_wr;
  confirm_ctx_t ctx_wr_data;
  confirm_ctx_t ctx_rd_data;
  logic         body_wr;
  logic         sack_clear;
  ack_t         body_write;
  addr_t        wr_addr;

  assign wr_addr = init_busy ? init_addr : addr_t'(op_conn_q);

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(confirm_ctx_t))
  ) u_ctx_ram (
      .clk_i    (clk_i),
      .rd_en_i  (select_op != OP_NONE),
      .rd_addr_i(addr_t'(select_conn)),
      .rd_data_o(ctx_rd_data),
      .wr_en_i  (ctx_wr || init_busy),
      .wr_addr_i(wr_addr),
      .wr_data_i(init_busy ? '0 : ctx_wr_data)
  );

  // Copy of the digest position for the issuer
  digest_point_t point_wr_data;

  assign point_wr_data = '{
          written: ctx_wr_data.written,
          digest_valid: ctx_wr_data.digest_valid,
          digest_range: ctx_wr_data.digest_range,
          digest_state: ctx_wr_data.digest_state
      };

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(digest_point_t))
  ) u_point_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(point_addr_i),
      .rd_data_o(point_o),
      .wr_en_i  (ctx_wr || init_busy),
      .wr_addr_i(wr_addr),
      .wr_data_i(init_busy ? '0 : point_wr_data)
  );

  // ACK GATE
  gate_view_t gate_view_wr;
  ack_t       body;

  assign gate_view_wr = init_busy ? '0 : '{
          pending: ctx_wr_data.gate_pending,
          threshold: ctx_wr_data.gate_threshold,
          written: ctx_wr_data.written
      };

  flt_place_gate #(
      .CFG  (CFG),
      .ack_t(ack_t)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_busy_i    (init_busy),
      .select_valid_i (select_op != OP_NONE),
      .select_conn_i  (select_conn),
      .sweep_take_i   (select_op == OP_SWEEP),
      .op_conn_i      (op_conn_q),
      .body_wr_i      (body_wr),
      .body_i         (body_write),
      .body_o         (body),
      .view_wr_i      (ctx_wr || init_busy),
      .view_addr_i    (wr_addr),
      .view_i         (gate_view_wr),
      .fire_valid_i   (dack_fire_valid_i),
      .fire_conn_i    (dack_fire_i),
      .sweep_due_o    (sweep_due),
      .sweep_starved_o(sweep_starved),
      .sweep_conn_o   (sweep_conn),
      .push_i         (ack_push),
      .push_data_i    (ack_push_data),
      .room_o         (ack_room),
      .ack_valid_o    (ack_valid_o),
      .ack_ready_i    (ack_ready_i),
      .ack_o          (ack_o)
  );

  // ACK fields for data segments
  tx_view_t tx_view_wr;

  assign tx_view_wr = init_busy ? '0 : '{
          gen: ctx_wr_data.gen,
          written: ctx_wr_data.written,
          known: ctx_wr_data.body_valid,
          rcv_limit: body_wr ? body_write.rcv_limit : body.rcv_limit,
          wscale: body_wr ? body_write.wscale : body.wscale,
          tag: ctx_wr_data.gate_tag
      };

  flt_place_lookup #(
      .CFG     (CFG),
      .answer_t(answer_t)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .view_wr_i     (ctx_wr || init_busy),
      .view_addr_i   (wr_addr),
      .view_i        (tx_view_wr),
      .lookup_valid_i(lookup_valid_i),
      .lookup_i      (lookup_i),
      .lookup_valid_o(lookup_valid_o),
      .lookup_o      (lookup_o)
  );

  logic         last_ctx_wr_q;
  conn_id_t     last_conn_q;
  confirm_ctx_t last_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_ctx_wr_q <= 1'b0;
    else last_ctx_wr_q <= ctx_wr;
  end

  always_ff @(posedge clk_i) begin
    last_conn_q <= op_conn_q;
    last_ctx_q  <= ctx_wr_data;
  end

  confirm_ctx_t r;

  assign r = last_ctx_wr_q && last_conn_q == op_conn_q ? last_ctx_q : ctx_rd_data;

  // OPERANDS
  // verilator lint_off UNUSEDSIGNAL
  entry_t    entry;  // only the flags, generation and start are read here
  entry_t    record;
  entry_t    advance_record;
  // verilator lint_on UNUSEDSIGNAL
  logic      rsp_error;
  logic      record_found;
  entry_id_t record_index;
  entry_t    answered;
  logic      advance_candidate;

  flt_place_record #(
      .burst_rsp_t(burst_rsp_t)
  ) u_record (
      .entries_i          (entries_i),
      .record_index_i     (record_index_q),
      .rsp_op_i           (op_q == OP_RSP),
      .msg_op_i           (op_q == OP_MSG),
      .sync_i             (op_q == OP_MSG && op_msg_q.kind == MSG_DECISION && op_msg_q.sync_valid),
      .sync_job_i         (op_msg_q.sync_job),
      .rsp_i              (op_rsp_q),
      .entry_o            (entry),
      .rsp_error_o        (rsp_error),
      .record_found_o     (record_found),
      .record_index_o     (record_index),
      .record_o           (record),
      .answered_o         (answered),
      .advance_candidate_o(advance_candidate),
      .advance_record_o   (advance_record)
  );

  // UPDATE
  // Every comparison below reads operands from the start of the cycle, and the results are selected.
  logic         advance;
  seq_t         written_next;
  logic         fail;
  logic         soft_notice;
  event_kind_e  fail_kind;
  logic         gate_release;
  logic         sweep_op;
  logic         gate_due;
  confirm_ctx_t next;
  // verilator lint_off UNUSEDSIGNAL
  confirm_ctx_t reported;  // the fields of a completion record
  // verilator lint_on UNUSEDSIGNAL
  logic         emit;

  assign sweep_op = op_q == OP_SWEEP;

  // A data segment stands in for the pending ACK only when no request came after its lookup and
  // every pending request was delayed. Immediate ones (duplicate ACKs, window updates) still
  // leave as pure ACKs, because a segment with data does not count as a duplicate ACK.
  logic sent_clears;
  logic sent_reaches_threshold;
  logic sent_passes_newest;

  assign sent_reaches_threshold = passed(op_sent_q.ack, r.gate_threshold);
  assign sent_passes_newest = passed(op_sent_q.ack, r.gate_newest);
  assign sent_clears = op_q == OP_SENT && r.gen == op_sent_q.conn.gen && r.gate_pending
      && op_sent_q.tag == r.gate_tag && !r.gate_immediate && !r.gate_newest_immediate
      && sent_reaches_threshold;

  // GATE COMPARES
  // Written after the op is either the old written or the end of the advancing record, and the
  // threshold and newest are either the old ones or the new request. Every pair is compared from
  // the start of the cycle and the advance selects, so no subtract waits for another.
  logic ack_in;
  logic new_threshold;
  logic old_reaches_threshold;
  logic old_reaches_request;
  logic old_reaches_newest;
  logic end_reaches_threshold;
  logic end_reaches_request;
  logic end_reaches_newest;
  logic threshold_reached;
  logic newest_ahead;
  logic point_reaches_threshold;
  logic point_reaches_newest;

  assign ack_in = op_q == OP_MSG && op_msg_q.kind == MSG_DECISION && op_msg_q.ack_valid;
  assign new_threshold = !r.gate_pending || op_msg_q.rollback_valid;
  assign old_reaches_threshold = passed(r.written, r.gate_threshold);
  assign old_reaches_request = passed(r.written, op_ack_q.ack);
  assign old_reaches_newest = passed(r.written, r.gate_newest);
  assign end_reaches_threshold = passed(advance_record.end_seq, r.gate_threshold);
  assign end_reaches_request = passed(advance_record.end_seq, op_ack_q.ack);
  assign end_reaches_newest = passed(advance_record.end_seq, r.gate_newest);
  assign gate_due = r.gate_pending && old_reaches_threshold;
  assign point_reaches_threshold = passed(op_msg_q.point, r.gate_threshold);
  assign point_reaches_newest = passed(op_msg_q.point, r.gate_newest);

  always_comb begin
    if (advance) begin
      threshold_reached = ack_in && new_threshold ? end_reaches_request : end_reaches_threshold;
      newest_ahead = !(ack_in ? end_reaches_request : end_reaches_newest);
    end else begin
      threshold_reached = ack_in && new_threshold ? old_reaches_request : old_reaches_threshold;
      newest_ahead = !(ack_in ? old_reaches_request : old_reaches_newest);
    end
  end

  always_comb begin
    next = r;
    ctx_wr = 1'b0;
    body_wr = 1'b0;
    advance = 1'b0;
    fail = 1'b0;
    soft_notice = 1'b0;
    fail_kind = EV_PLACE_FAIL;
    release_valid_o = 1'b0;
    release_id_o = op_rsp_q.entry;
    record_valid_o = 1'b0;
    record_id_o = op_rsp_q.entry;
    record_o = answered;
    sync_valid_o = 1'b0;
    sync_job_o = op_msg_q.sync_job;
    ctx_done_o = 1'b0;
    ctx_confirmed_o = r.written;
    stale_o = 1'b0;
    gate_release = 1'b0;

    unique case (op_q)
      OP_RSP: begin
        ctx_wr = 1'b1;
        // A write error after a read failure is reported once more, as EV_PLACE_FAIL, because host
        // memory may now hold part of the burst
        if (!entry.live) begin
          release_valid_o = 1'b1;
          if (entry.stale) stale_o = 1'b1;
          else if (rsp_error && !r.write_failed && r.gen == entry.conn.gen) fail = 1'b1;
        end else if (rsp_error) begin
          release_valid_o = 1'b1;
          if (!r.write_failed) fail = 1'b1;
        end else if (entry.synced) begin
          release_valid_o = 1'b1;
          if (op_rsp_q.read_error) begin
            fail = !r.failed;
            fail_kind = EV_READ_FAIL;
          end else begin
            advance = advance_candidate && entry.start == r.written && !r.failed;
          end
        end else begin
          // Answered before its commit: kept as the job's record, the older record is dropped
          record_valid_o = 1'b1;
          if (record_found) begin
            release_valid_o = 1'b1;
            release_id_o = record_index;
          end
        end
      end
      OP_MSG: begin
        ctx_wr = 1'b1;
        unique case (op_msg_q.kind)
          MSG_DECISION: begin
            if (op_msg_q.rollback_valid) begin
              next.notices = r.notices == '0 ? '0 : r.notices - 1'b1;
              if (next.notices == '0) begin
                next.failed = 1'b0;
                next.write_failed = 1'b0;
              end
              if (op_msg_q.rollback_error) begin
                next.error_pending = 1'b1;
                next.report = 1'b1;
              end
              // Requests above the rollback point name bytes that are gone. A drained island's
              // request would otherwise hold the gate until the peer resends the whole island, and
              // the peer resends it only as ACKs come.
              if (!point_reaches_threshold) next.gate_threshold = op_msg_q.point;
              if (!point_reaches_newest) next.gate_newest = op_msg_q.point;
            end
            if (op_msg_q.fail_valid && !r.failed) soft_notice = 1'b1;
            if (op_msg_q.sync_valid) begin
              sync_valid_o = 1'b1;
              if (record_found) begin
                release_valid_o = 1'b1;
                release_id_o = record_index;
                if (!r.failed) begin
                  if (record.read_error) begin
                    fail = 1'b1;
                    fail_kind = EV_READ_FAIL;
                  end else begin
                    advance = record.start == r.written;
                  end
                end
              end
            end
            if (op_msg_q.una_valid && op_msg_q.una != r.snd_una) begin
              next.snd_una = op_msg_q.una;
              next.report  = 1'b1;
            end
          end
          MSG_INSTALL: begin
            next = '0;
            next.gen = op_msg_q.conn.gen;
            next.written = op_msg_q.point;
            next.snd_una = op_msg_q.una;
            next.queued = r.queued;
            ctx_done_o = 1'b1;
            ctx_confirmed_o = op_msg_q.point;
          end
          MSG_REMOVE: begin
            next.gen = op_msg_q.conn.gen;
            next.body_valid = 1'b0;
            next.failed = 1'b0;
            next.write_failed = 1'b0;
            next.notices = '0;
            next.gate_pending = 1'b0;
            next.report = 1'b0;
            next.result_valid = '0;
            next.error_pending = 1'b0;
            ctx_done_o = 1'b1;
          end
          default: ctx_done_o = 1'b1;
        endcase
        // Ranges of an install or a digest command; one that ends at or below written is late at once
        if (op_msg_q.kind == MSG_INSTALL || op_msg_q.kind == MSG_DIGEST) begin
          next.digest_valid = 1'b0;
          for (int range = 0; range < Ranges; range++) begin
            seq_t ahead;
            ahead = op_msg_q.ranges[range].end_seq - op_msg_q.point;
            if (op_msg_q.kind == MSG_DIGEST) ahead = op_msg_q.ranges[range].end_seq - r.written;
            next.started[range] = 1'b0;
            next.result_valid[range] = 1'b0;
            next.result_late[range] = 1'b0;
            next.result_end[range] = op_msg_q.ranges[range].end_seq;
            if (op_msg_q.ranges[range].valid && (ahead == '0 || ahead[31])) begin
              next.result_valid[range] = 1'b1;
              next.result_late[range] = 1'b1;
              next.result_crc[range] = '0;
              next.report = 1'b1;
            end
          end
        end
      end
      OP_QUEUE: begin
        ctx_wr = 1'b1;
        next.queued = 1'b0;
      end
      OP_SWEEP: ctx_wr = 1'b1;
      OP_BREAK: begin
        ctx_wr = 1'b1;
        if (r.gen == op_broken_gen_q && !r.write_failed) fail = 1'b1;
      end
      OP_SENT: begin
        ctx_wr = 1'b1;
        if (sent_clears) begin
          if (sent_passes_newest) next.gate_pending = 1'b0;
          else next.gate_threshold = r.gate_newest;
        end
      end
      default:  ;
    endcase

    // Written and the digest state at it
    written_next = next.written;
    if (advance) begin
      written_next = advance_record.end_seq;
      next.written = advance_record.end_seq;
      next.report  = 1'b1;
      if (advance_record.digest) begin
        next.digest_valid = 1'b1;
        next.digest_range = advance_record.range;
        next.digest_state = advance_record.digest_state;
      end
      for (int range = 0; range < Ranges; range++) begin
        logic started;
        started = r.started[range] || advance_record.first_mask[range];
        next.started[range] = started;
        if (advance_record.last_mask[range]) begin
          next.result_valid[range] = 1'b1;
          next.result_late[range] = !started;
          next.result_crc[range] = advance_record.range_crc[range] ^ CrcInit;
          next.started[range] = 1'b0;
          if (advance_record.digest && advance_record.range == range[0]) next.digest_valid = 1'b0;
        end
      end
    end

    // Failure
    if (fail) begin
      next.failed = 1'b1;
      next.gate_pending = 1'b0;
      if (fail_kind == EV_PLACE_FAIL) next.write_failed = 1'b1;
    end

    // A failure stays until every notice sent before it has been answered
    if (fail || soft_notice) next.notices = next.notices + 1'b1;

    // A rollback or failure gives up bytes that a stored SACK block may name, so the stored body
    // loses its blocks. Fewer blocks are always allowed.
    sack_clear = fail || (op_q == OP_MSG && op_msg_q.kind == MSG_DECISION
        && (op_msg_q.rollback_valid || op_msg_q.fail_valid));
    if (sack_clear) body_wr = 1'b1;

    // ACK gate
    if (ack_in && !next.failed) begin
      body_wr = 1'b1;
      next.body_valid = 1'b1;
      next.gate_tag = r.gate_tag + 1'b1;
      if (new_threshold) begin
        next.gate_pending   = 1'b1;
        next.gate_threshold = op_ack_q.ack;
        next.gate_immediate = op_ack_q.immediate;
      end else begin
        next.gate_immediate = r.gate_immediate || op_ack_q.immediate;
      end
      next.gate_newest = op_ack_q.ack;
      next.gate_newest_immediate = op_ack_q.immediate;
    end

    // A delayed ACK that was already due before this operation leaves with it
    if (op_q != OP_NONE && op_q != OP_SENT && next.gate_pending
        && (next.gate_immediate || sweep_op || gate_due) && threshold_reached && ack_room
        && !init_busy) begin
      gate_release = 1'b1;
      if (newest_ahead) begin
        next.gate_threshold = next.gate_newest;
        next.gate_immediate = next.gate_newest_immediate;
      end else begin
        next.gate_pending = 1'b0;
      end
    end

    // Completion, straight to the output queue when it has room, else through the queue
    emit = 1'b0;
    if (next.report && !next.queued && op_q != OP_NONE) begin
      if (32'(cmpl_count) < OutDepth) emit = 1'b1;
      else next.queued = 1'b1;
    end
    reported = next;
    if (emit) begin
      next.report = 1'b0;
      next.result_valid = '0;
      next.error_pending = 1'b0;
    end
    ctx_wr_data = next;
  end

  // a is at or beyond b, modulo 2^32
  function automatic logic passed(seq_t a, seq_t b);
    return $signed(a - b) >= 0;
  endfunction

  // OUTPUTS
  always_comb begin
    ack_push_data = body_wr ? body_write : body;
    ack_push_data.ack = written_next;
  end

  always_comb begin
    body_write = op_ack_q;
    if (!ack_in || next.failed) begin
      body_write = body;
      body_write.sack_count = '0;
      body_write.sack = '0;
    end
  end

  assign ack_push = gate_release;
  assign fail_valid_o = fail;
  assign fail_conn_o = op_conn_q;
  assign answered_valid_o = op_q == OP_RSP;
  assign answered_job_o = entry.job;

  // A segment without job room is rolled back alone, from where its placement would have started
  assign notice_push = fail || soft_notice;
  assign notice_push_data = '{
          kind: soft_notice ? EV_READ_FAIL : fail_kind,
          conn: '{gen: r.gen, id: op_conn_q},
          point: soft_notice ? op_msg_q.point : r.written,
          gentle: soft_notice
      };

  assign queue_push = ctx_wr && !r.queued && ctx_wr_data.queued;
  assign queue_push_conn = op_conn_q;

  assign cmpl_push = emit;

  always_comb begin
    cmpl_push_data = '0;
    cmpl_push_data.conn = '{gen: reported.gen, id: op_conn_q};
    cmpl_push_data.flags[0] = reported.error_pending;
    cmpl_push_data.flags[1] = reported.result_valid[0];
    cmpl_push_data.flags[2] = reported.result_valid[1];
    cmpl_push_data.flags[3] = |(reported.result_valid & reported.result_late);
    cmpl_push_data.confirmed = reported.written;
    cmpl_push_data.snd_una = reported.snd_una;
    cmpl_push_data.digest0 = reported.result_valid[0] ? reported.result_crc[0] : '0;
    cmpl_push_data.digest0_end = reported.result_valid[0] ? reported.result_end[0] : '0;
    cmpl_push_data.digest1 = reported.result_valid[1] ? reported.result_crc[1] : '0;
    cmpl_push_data.digest1_end = reported.result_valid[1] ? reported.result_end[1] : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rsp_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_in_ready);

  a_msg_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_valid_i |-> msg_in_ready);

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_in_ready);

  a_notice_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) notice_push |-> notice_in_ready);

  a_cmpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_push |-> cmpl_in_ready);

  a_notices_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) notice_push |-> r.notices < 2'd3);

  a_rsp_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_q == OP_RSP |-> entry.valid);
`endif

endmodule
