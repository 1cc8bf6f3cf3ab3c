// Transmit segmentation with a separate path for retransmissions.
module flt_tso_pair #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type rd_req_t = flt_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = flt_pkg::axi_rd_rsp_t,
    parameter type ack_answer_t = flt_tso_pkg::tso_ack_answer_t,
    parameter type ack_sent_t = flt_tso_pkg::tso_ack_sent_t,
    parameter int unsigned RETX_BUF_BEATS = 512
) (
    input logic clk_i,
    input logic rst_ni,

    // GRANTS
    input  logic                    grant_valid_i,
    output logic                    grant_ready_o,
    input  flt_tso_pkg::tso_grant_t grant_i,
    input  logic                    retx_grant_valid_i,
    output logic                    retx_grant_ready_o,
    input  flt_tso_pkg::tso_grant_t retx_grant_i,

    // SEND CONTEXT WRITE
    input  logic                  ctx_wr_valid_i,
    output logic                  ctx_wr_ready_o,
    input  flt_pkg::conn_id_t     ctx_wr_conn_i,
    input  flt_tso_pkg::tso_ctx_t ctx_wr_data_i,
    output logic                  ctx_done_o,      // both paths have sent what they had decided
    output flt_pkg::conn_id_t     ctx_done_conn_o,
    input  logic                  ack_drained_i,   // ACK frames built before the last template write have left

    // TRANSMIT RESUME FROM THE COMMAND PATH
    input logic              resume_valid_i,
    input flt_pkg::conn_id_t resume_conn_i,
    input flt_pkg::seq_t     resume_seq_i,

    // NEW SND_UNA FROM THE CONNECTION PIPELINE
    input logic               una_valid_i,
    input flt_pkg::conn_ref_t una_conn_i,
    input flt_pkg::seq_t      una_i,

    // TEMPLATE READ
    output logic                   tpl_rd_valid_o,
    input  logic                   tpl_rd_ready_i,
    output flt_pkg::conn_id_t      tpl_rd_conn_o,
    input  logic                   tpl_rd_rsp_valid_i,
    input  flt_pkg::ack_template_t tpl_rd_rsp_data_i,

    // ACK NUMBER AND WINDOW OF EACH SEGMENT, FROM PLACEMENT
    output logic               ack_lookup_valid_o,
    output flt_pkg::conn_ref_t ack_lookup_o,
    input  logic               ack_answer_valid_i,
    input  ack_answer_t        ack_answer_i,
    output logic               ack_sent_valid_o,
    output ack_sent_t          ack_sent_o,

    // ORDER WITH PURE ACKS
    input logic order_query_valid_i,  // head of the ACK generator queue
    input flt_pkg::conn_ref_t order_conn_i,
    input flt_pkg::seq_t order_ack_i,
    input logic [15:0] order_window_i,
    output logic order_busy_o,  // a decided frame has not started
    output logic order_hold_o,  // hold the head, a frame behind it is older
    output logic [1:0] departed_valid_o,  // first beats taken, new data in bit 0
    output flt_pkg::conn_ref_t [1:0] departed_conn_o,
    output flt_pkg::seq_t [1:0] departed_ack_o,
    output logic [1:0][15:0] departed_window_o,
    output logic [1:0][15:0] departed_part_o,  // ACK number and window summed
    output logic [1:0] departed_ts_valid_o,  // the segment carries a TSval
    output logic [1:0][31:0] departed_ts_o,

    // TSVAL OF PURE ACKS WHOSE FIRST BEAT WAS TAKEN
    input logic                      ack_ts_valid_i,
    input flt_tso_pkg::tso_ts_sent_t ack_ts_i,

    // HOST READS, ONE CLIENT PORT OF FLT_AXI PER PATH
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,
    output logic    retx_rd_req_valid_o,
    input  logic    retx_rd_req_ready_i,
    output rd_req_t retx_rd_req_o,
    input  logic    retx_rd_rsp_valid_i,
    input  rd_rsp_t retx_rd_rsp_i,

    // FRAMES FOR EGRESS CLASSES EG_NEW AND EG_RETX
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output flt_pkg::beat_t out_beat_o,
    output logic           retx_out_valid_o,
    input  logic           retx_out_ready_i,
    output flt_pkg::beat_t retx_out_beat_o,

    // FRAMES THAT LEFT THE MAC PORTS, BY EGRESS CLASS
    input logic [CFG.num_ports-1:0][flt_pkg::EgressClasses-1:0] port_left_i,

    // SEGMENTS SENT, BOTH PATHS IN THE ORDER THEIR FIRST BEATS WERE TAKEN
    output logic                   seg_sent_valid_o,
    input  logic                   seg_sent_ready_i,
    output flt_tso_pkg::tso_sent_t seg_sent_o,

    // READ ERRORS OF BOTH PATHS
    output logic                    err_valid_o,
    input  logic                    err_ready_i,
    output flt_tso_pkg::tso_error_t err_o,

    // EVENTS
    output logic              sent_o,
    output flt_pkg::conn_id_t sent_conn_o,       // connection of the frame started
    output logic              stale_o,
    output logic              refused_o,
    output logic              retx_sent_o,
    output flt_pkg::conn_id_t retx_sent_conn_o,
    output logic              retx_stale_o,
    output logic              retx_refused_o
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned Paths = 2;
  localparam int unsigned NewPath = 0;
  localparam int unsigned RetxPath = 1;
  localparam int unsigned DoneCountBits = 3;  // each path holds at most four writes
  localparam int unsigned AnswerDelay = 3;
  localparam int unsigned SentDepth = 8;
  localparam int unsigned SentPtrBits = $clog2(SentDepth);

  // PER-PATH SIGNALS
  logic       [Paths-1:0] grant_valid;
  logic       [Paths-1:0] grant_ready;
  tso_grant_t             grant          [Paths];
  logic       [Paths-1:0] ctx_ready;
  logic       [Paths-1:0] ctx_done;
  conn_id_t               ctx_done_conn  [Paths];
  logic       [Paths-1:0] tpl_valid;
  logic       [Paths-1:0] tpl_ready;
  conn_id_t               tpl_conn       [Paths];
  logic       [Paths-1:0] tpl_rsp_valid;
  logic       [Paths-1:0] req_valid;
  logic       [Paths-1:0] req_ready;
  rd_req_t                req            [Paths];
  logic       [Paths-1:0] rsp_valid;
  rd_rsp_t                rsp            [Paths];
  logic       [Paths-1:0] beat_valid;
  logic       [Paths-1:0] beat_ready;
  beat_t                  beat           [Paths];
  logic       [Paths-1:0] err_valid;
  logic       [Paths-1:0] err_ready;
  tso_error_t             err            [Paths];
  logic       [Paths-1:0] sent;
  conn_id_t               sent_conn      [Paths];
  logic       [Paths-1:0] stale;
  logic       [Paths-1:0] refused;
  logic       [Paths-1:0] lookup_ready;
  logic       [Paths-1:0] lookup_valid;
  conn_ref_t              lookup         [Paths];
  logic       [Paths-1:0] answer_valid;
  logic       [Paths-1:0] sent_ack_valid;
  ack_sent_t              sent_ack       [Paths];
  logic       [Paths-1:0] order_busy;
  logic       [Paths-1:0] order_hold;
  logic [Paths-1:0][CFG.num_ports-1:0] left;
  logic       [Paths-1:0] start_valid;
  tso_sent_t              start          [Paths];
  logic                   start_hold;
  logic       [Paths-1:0] ts_sent_valid;
  tso_ts_sent_t           ts_sent        [Paths];
  logic       [Paths-1:0] ts_passed_valid;
  tso_ts_sent_t           ts_passed      [Paths];
  tso_ts_answer_t         ts_answer;

  assign grant_valid[NewPath]  = grant_valid_i;
  assign grant_valid[RetxPath] = retx_grant_valid_i;
  assign grant[NewPath]        = grant_i;
  assign grant[RetxPath]       = retx_grant_i;
  assign grant_ready_o         = grant_ready[NewPath];
  assign retx_grant_ready_o    = grant_ready[RetxPath];

  assign req_ready[NewPath]    = rd_req_ready_i;
  assign req_ready[RetxPath]   = retx_rd_req_ready_i;
  assign rsp_valid[NewPath]    = rd_rsp_valid_i;
  assign rsp_valid[RetxPath]   = retx_rd_rsp_valid_i;
  assign rsp[NewPath]          = rd_rsp_i;
  assign rsp[RetxPath]         = retx_rd_rsp_i;
  assign rd_req_valid_o        = req_valid[NewPath];
  assign rd_req_o              = req[NewPath];
  assign retx_rd_req_valid_o   = req_valid[RetxPath];
  assign retx_rd_req_o         = req[RetxPath];

  assign beat_ready[NewPath]   = out_ready_i;
  assign beat_ready[RetxPath]  = retx_out_ready_i;
  assign out_valid_o           = beat_valid[NewPath];
  assign out_beat_o            = beat[NewPath];
  assign retx_out_valid_o      = beat_valid[RetxPath];
  assign retx_out_beat_o       = beat[RetxPath];

  assign sent_o                = sent[NewPath];
  assign stale_o               = stale[NewPath];
  assign refused_o             = refused[NewPath];
  assign retx_sent_o           = sent[RetxPath];
  assign sent_conn_o           = sent_conn[NewPath];
  assign retx_sent_conn_o      = sent_conn[RetxPath];
  assign retx_stale_o          = stale[RetxPath];
  assign retx_refused_o        = refused[RetxPath];

  for (genvar q = 0; q < CFG.num_ports; q++) begin : g_left
    assign left[NewPath][q]  = port_left_i[q][EG_NEW];
    assign left[RetxPath][q] = port_left_i[q][EG_RTX];
  end

  // CONTEXT WRITES GO TO BOTH PATHS
  assign ctx_wr_ready_o        = &ctx_ready;

  // PATHS
  for (genvar p = 0; p < Paths; p++) begin : g_path
    flt_tso #(
        .CFG         (CFG),
        .rd_req_t    (rd_req_t),
        .rd_rsp_t    (rd_rsp_t),
        .ack_answer_t(ack_answer_t),
        .ack_sent_t  (ack_sent_t),
        .BUF_BEATS   (p == RetxPath ? RETX_BUF_BEATS : CFG.tx_buf_bytes / BeatBytes)
    ) u_tso (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .grant_valid_i      (grant_valid[p]),
        .grant_ready_o      (grant_ready[p]),
        .grant_i            (grant[p]),
        .ctx_wr_valid_i     (ctx_wr_valid_i && ctx_wr_ready_o),
        .ctx_wr_ready_o     (ctx_ready[p]),
        .ctx_wr_conn_i      (ctx_wr_conn_i),
        .ctx_wr_data_i      (ctx_wr_data_i),
        .ctx_done_o         (ctx_done[p]),
        .ctx_done_conn_o    (ctx_done_conn[p]),
        .resume_valid_i     (resume_valid_i),
        .resume_conn_i      (resume_conn_i),
        .resume_seq_i       (resume_seq_i),
        .una_valid_i        (una_valid_i),
        .una_conn_i         (una_conn_i),
        .una_i              (una_i),
        .ack_lookup_ready_i (lookup_ready[p]),
        .ack_lookup_valid_o (lookup_valid[p]),
        .ack_lookup_o       (lookup[p]),
        .ack_answer_valid_i (answer_valid[p]),
        .ack_answer_i       (ack_answer_i),
        .ack_sent_valid_o   (sent_ack_valid[p]),
        .ack_sent_o         (sent_ack[p]),
        .order_query_valid_i(order_query_valid_i),
        .order_conn_i       (order_conn_i),
        .order_ack_i        (order_ack_i),
        .order_window_i     (order_window_i),
        .order_busy_o       (order_busy[p]),
        .order_hold_o       (order_hold[p]),
        .departed_valid_o   (departed_valid_o[p]),
        .departed_conn_o    (departed_conn_o[p]),
        .departed_ack_o     (departed_ack_o[p]),
        .departed_window_o  (departed_window_o[p]),
        .departed_part_o    (departed_part_o[p]),
        .passed_valid_i     (departed_valid_o[Paths-1-p]),
        .passed_conn_i      (departed_conn_o[Paths-1-p]),
        .passed_ack_i       (departed_ack_o[Paths-1-p]),
        .passed_window_i    (departed_window_o[Paths-1-p]),
        .passed_part_i      (departed_part_o[Paths-1-p]),
        .ts_answer_i        (ts_answer),
        .passed_ts_valid_i  (ts_passed_valid[p]),
        .passed_ts_i        (ts_passed[p]),
        .departed_ts_valid_o(ts_sent_valid[p]),
        .departed_ts_o      (ts_sent[p]),
        .tpl_rd_valid_o     (tpl_valid[p]),
        .tpl_rd_ready_i     (tpl_ready[p]),
        .tpl_rd_conn_o      (tpl_conn[p]),
        .tpl_rd_rsp_valid_i (tpl_rsp_valid[p]),
        .tpl_rd_rsp_data_i  (tpl_rd_rsp_data_i),
        .rd_req_valid_o     (req_valid[p]),
        .rd_req_ready_i     (req_ready[p]),
        .rd_req_o           (req[p]),
        .rd_rsp_valid_i     (rsp_valid[p]),
        .rd_rsp_i           (rsp[p]),
        .out_valid_o        (beat_valid[p]),
        .out_ready_i        (beat_ready[p]),
        .out_beat_o         (beat[p]),
        .port_left_i        (left[p]),
        .seg_sent_valid_o   (start_valid[p]),
        .seg_sent_o         (start[p]),
        .seg_sent_hold_i    (start_hold),
        .err_valid_o        (err_valid[p]),
        .err_ready_i        (err_ready[p]),
        .err_o              (err[p]),
        .sent_o             (sent[p]),
        .sent_conn_o        (sent_conn[p]),
        .stale_o            (stale[p]),
        .refused_o          (refused[p])
    );
  end

  // NEWEST TSVAL SENT
  // A segment leaves with the newest TSval sent on its connection when that
  // is above its grant's, so TSval never goes back on the wire (RFC 7323
  // section 5.3). The egress starts frames at least two cycles apart, so at
  // most one of the three sources reports in a cycle.
  logic         ts_any_valid;
  tso_ts_sent_t ts_any;

  assign ts_any_valid = |ts_sent_valid || ack_ts_valid_i;
  assign ts_any = ts_sent_valid[NewPath] ? ts_sent[NewPath]
                  : ts_sent_valid[RetxPath] ? ts_sent[RetxPath] : ack_ts_i;

  for (genvar p = 0; p < Paths; p++) begin : g_ts_passed
    assign ts_passed_valid[p]  = ts_sent_valid[Paths-1-p] || ack_ts_valid_i;
    assign ts_passed[p]        = ts_sent_valid[Paths-1-p] ? ts_sent[Paths-1-p] : ack_ts_i;
    assign departed_ts_valid_o[p] = ts_sent_valid[p];
    assign departed_ts_o[p]       = ts_sent[p].ts_val;
  end

  flt_tso_stamp #(
      .CFG(CFG)
  ) u_stamp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sent_valid_i  (ts_any_valid),
      .sent_i        (ts_any),
      .clear_valid_i (ctx_wr_valid_i && ctx_wr_ready_o),
      .clear_conn_i  (ctx_wr_conn_i),
      .lookup_valid_i(ack_lookup_valid_o),
      .lookup_i      (ack_lookup_o),
      .answer_o      (ts_answer)
  );

  // TEMPLATE READS
  // Retransmissions read first, and a read that waits keeps the port. The
  // answer comes two cycles after the read is taken and goes back to the
  // path that made it.
  logic       tpl_pick;  // path offered to the template port
  logic       tpl_hold_q;
  logic       tpl_held_q;
  logic [1:0] tpl_taken_q;
  logic [1:0] tpl_owner_q;

  assign tpl_pick       = tpl_hold_q ? tpl_held_q : tpl_valid[RetxPath];
  assign tpl_rd_valid_o = |tpl_valid;
  assign tpl_rd_conn_o  = tpl_conn[tpl_pick];

  always_comb begin
    tpl_ready = '0;
    tpl_ready[tpl_pick] = tpl_rd_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tpl_taken_q <= '0;
      tpl_owner_q <= '0;
      tpl_hold_q  <= 1'b0;
      tpl_held_q  <= 1'b0;
    end else begin
      tpl_hold_q  <= tpl_rd_valid_o && !tpl_rd_ready_i;
      tpl_held_q  <= tpl_pick;
      tpl_taken_q <= {tpl_taken_q[0], tpl_rd_valid_o && tpl_rd_ready_i};
      tpl_owner_q <= {tpl_owner_q[0], tpl_pick};
    end
  end

  always_comb begin
    tpl_rsp_valid = '0;
    tpl_rsp_valid[tpl_owner_q[1]] = tpl_rd_rsp_valid_i && tpl_taken_q[1];
  end

  // ACK LOOKUPS
  // The paths take turns, one cycle each, so a decision waits at most one
  // cycle. The answer goes to the path whose turn it was three cycles before.
  logic                   turn_q;
  logic [AnswerDelay-1:0] answer_owner_q;

  assign lookup_ready[NewPath]  = !turn_q;
  assign lookup_ready[RetxPath] = turn_q;
  assign ack_lookup_valid_o     = lookup_valid[turn_q];
  assign ack_lookup_o           = lookup[turn_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q         <= 1'b0;
      answer_owner_q <= '0;
    end else begin
      turn_q         <= !turn_q;
      answer_owner_q <= {answer_owner_q[AnswerDelay-2:0], turn_q};
    end
  end

  always_comb begin
    answer_valid = '0;
    answer_valid[answer_owner_q[AnswerDelay-1]] = ack_answer_valid_i;
  end

  // Returns of both paths in one cycle keep the retransmission's. Placement
  // may lose a return, which costs at most a pure ACK.
  assign ack_sent_valid_o = |sent_ack_valid;
  assign ack_sent_o       = sent_ack_valid[RetxPath] ? sent_ack[RetxPath] : sent_ack[NewPath];

  assign order_busy_o     = |order_busy;
  assign order_hold_o     = |order_hold;

  // READ ERRORS
  // The path on the port is held until its record is taken.
  logic err_pick;
  logic err_hold_q;
  logic err_held_q;

  assign err_pick    = err_hold_q ? err_held_q : err_valid[RetxPath];
  assign err_valid_o = err_valid[err_pick];
  assign err_o       = err[err_pick];

  always_comb begin
    err_ready = '0;
    err_ready[err_pick] = err_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_hold_q <= 1'b0;
      err_held_q <= 1'b0;
    end else begin
      err_hold_q <= err_valid_o && !err_ready_i;
      err_held_q <= err_pick;
    end
  end

  // SEGMENTS SENT
  // Both paths can start a frame in one cycle, new data first in the queue.
  // New frames are held once four places are taken, which leaves room for
  // the first beats already offered.
  tso_sent_t [SentDepth-1:0] sent_q;
  logic [SentPtrBits-1:0] sent_head_q;
  logic [SentPtrBits-1:0] sent_tail_q;
  logic [SentPtrBits:0] sent_count_q;
  logic sent_pop;

  assign start_hold       = sent_count_q >= (SentPtrBits + 1)'(SentDepth - 4);
  assign seg_sent_valid_o = sent_count_q != '0;
  assign seg_sent_o       = sent_q[sent_head_q];
  assign sent_pop         = seg_sent_valid_o && seg_sent_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_head_q  <= '0;
      sent_tail_q  <= '0;
      sent_count_q <= '0;
    end else begin
      sent_head_q <= sent_head_q + SentPtrBits'(sent_pop);
      sent_tail_q  <= sent_tail_q + SentPtrBits'(start_valid[NewPath])
                      + SentPtrBits'(start_valid[RetxPath]);
      sent_count_q <= sent_count_q + (SentPtrBits + 1)'(start_valid[NewPath])
                      + (SentPtrBits + 1)'(start_valid[RetxPath]) - (SentPtrBits + 1)'(sent_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid[NewPath]) begin
      sent_q[sent_tail_q] <= start[NewPath];
    end
    if (start_valid[RetxPath]) begin
      sent_q[sent_tail_q+SentPtrBits'(start_valid[NewPath])] <= '{
          conn: start[RetxPath].conn,
          seq: start[RetxPath].seq,
          seq_end: start[RetxPath].seq_end,
          retransmit: 1'b1
      };
    end
  end

  // CONTEXT WRITE DONE
  // Both paths report their writes in write order. The second report of each
  // write gives the done pulse. Reports that meet in one cycle can be of two
  // writes, when one path is ahead, and the pulse then names the older.
  // The pulse also waits for the pure ACKs built with the template that the
  // command wrote before the send context, since they can still wait in the
  // egress.
  logic     [DoneCountBits-1:0] early_q   [Paths];  // reports not yet matched by the other path
  logic                         done;
  conn_id_t                     done_conn;
  logic                         done_held_q;

  always_comb begin
    done      = 1'b0;
    done_conn = ctx_done_conn[NewPath];
    if (&ctx_done) begin
      done = 1'b1;
      if (early_q[NewPath] != '0) done_conn = ctx_done_conn[RetxPath];
    end else if (ctx_done[NewPath] && early_q[RetxPath] != '0) begin
      done = 1'b1;
    end else if (ctx_done[RetxPath] && early_q[NewPath] != '0) begin
      done      = 1'b1;
      done_conn = ctx_done_conn[RetxPath];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q[NewPath]  <= '0;
      early_q[RetxPath] <= '0;
      ctx_done_o        <= 1'b0;
      done_held_q       <= 1'b0;
    end else begin
      ctx_done_o  <= (done || done_held_q) && ack_drained_i;
      done_held_q <= (done || done_held_q) && !ack_drained_i;
      if (ctx_done[NewPath] && !ctx_done[RetxPath]) begin
        if (early_q[RetxPath] != '0) early_q[RetxPath] <= early_q[RetxPath] - 1'b1;
        else early_q[NewPath] <= early_q[NewPath] + 1'b1;
      end
      if (ctx_done[RetxPath] && !ctx_done[NewPath]) begin
        if (early_q[NewPath] != '0) early_q[NewPath] <= early_q[NewPath] - 1'b1;
        else early_q[RetxPath] <= early_q[RetxPath] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done) ctx_done_conn_o <= done_conn;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  template_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tpl_rd_valid_o && !tpl_rd_ready_i |=> tpl_rd_valid_o && $stable(
      tpl_rd_conn_o
  ));

  template_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tpl_rd_rsp_valid_i |-> tpl_taken_q[1]);

  error_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_o
  ));

  done_matched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (early_q[NewPath] == '0 || early_q[RetxPath] == '0)
    && early_q[NewPath] <= DoneCountBits'(4) && early_q[RetxPath] <= DoneCountBits'(4));

  done_one_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done && done_held_q));

  done_same_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    &ctx_done && early_q[NewPath] == '0 && early_q[RetxPath] == '0
    |-> ctx_done_conn[NewPath] == ctx_done_conn[RetxPath]);

  sent_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_count_q <= (SentPtrBits + 1)'(SentDepth));

  sent_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seg_sent_valid_o && !seg_sent_ready_i |=> seg_sent_valid_o && $stable(
      seg_sent_o
  ));

  lookup_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lookup_valid & ~lookup_ready) == '0);

  idle_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !tpl_rd_valid_o && !err_valid_o && !ctx_done_o && !ctx_wr_ready_o
                && !ack_lookup_valid_o && !ack_sent_valid_o && !seg_sent_valid_o);
`endif

endmodule
