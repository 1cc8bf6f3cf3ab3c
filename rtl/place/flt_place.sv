// Host placement: ring data, ACK gate, completions, exception and pass-through records.
module flt_place
  import flt_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type spec_t = flt_pkg::place_spec_t,
    parameter type dec_t = flt_pkg::conn_decision_t,
    parameter type ack_t = flt_pkg::ack_req_t,
    parameter type exc_t = flt_pkg::conn_exception_t,
    parameter type ctx_cmd_t = flt_pkg::place_ctx_cmd_t,
    parameter type ctx_rsp_t = flt_pkg::place_ctx_rsp_t,
    parameter type ack_answer_t = flt_place_pkg::place_ack_answer_t,
    parameter type ack_sent_t = flt_place_pkg::place_ack_sent_t,
    parameter type tx_error_t = flt_place_pkg::place_tx_error_t
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic tick_i,  // one pulse per timer tick
    // configuration
    input ring_cfg_t rc_ring_i,
    input ring_cfg_t ex_ring_i,
    input ring_cfg_t pr_ring_i,
    input logic [31:0] rc_cons_i,
    input logic [31:0] ex_prod_i,
    input logic [31:0] pr_prod_i,
    output logic [31:0] rc_prod_o,
    output logic [31:0] ex_cons_o,
    output logic [31:0] pr_cons_o,
    input logic [15:0] irq_mod_count_i,
    input logic [15:0] irq_mod_time_i,
    // header phase, from dispatch; a frame not taken is not speculated
    input logic spec_valid_i,
    input spec_t spec_i,
    // ingress writer progress
    input logic progress_valid_i,
    input buf_progress_t progress_i,
    // connection pipeline outputs, one event's worth every two cycles, no ready
    input logic dec_valid_i,
    input dec_t dec_i,
    input logic buf_valid_i,
    input conn_buf_t buf_i,
    input logic ack_valid_i,
    input ack_t ack_i,
    input logic dack_fire_valid_i = 1'b0,  // delayed-ACK timer fired
    input conn_id_t dack_fire_i = '0,
    input logic drain_valid_i,  // island drain, only with its decision
    // verilator lint_off UNUSEDSIGNAL
    input place_job_t drain_i,  // the chain's links give the lengths
    // verilator lint_on UNUSEDSIGNAL
    input logic [15:0] drain_fence_i,
    output logic drain_room_o,  // the pipeline may grant events that can start a drain
    input logic exc_valid_i,
    input exc_t exc_i,
    output logic exc_credit_o,
    // placement failures and receive credits towards the connection pipeline
    output logic other_valid_o,
    input logic other_ready_i,
    output conn_other_t other_o,
    // receive credit doorbells
    input logic credit_valid_i,
    output logic credit_ready_o,
    input doorbell_t credit_i,
    // pass-through frames from dispatch; a frame finding ready low is dropped
    input logic pass_valid_i,
    output logic pass_ready_o,
    input pass_frame_t pass_i,
    // context commands from the command queue
    input logic ctx_valid_i,
    output logic ctx_ready_o,
    input ctx_cmd_t ctx_i,
    output logic ctx_done_o,
    output ctx_rsp_t ctx_rsp_o,
    // released ACKs
    output logic ack_valid_o,
    input logic ack_ready_i,
    output ack_t ack_o,
    // ACK fields of data segments, answered three cycles after the lookup, and the ACKs they carried
    input logic ack_lookup_valid_i,
    input conn_ref_t ack_lookup_i,
    output logic ack_lookup_valid_o,
    output ack_answer_t ack_lookup_o,
    input logic ack_sent_valid_i,
    input ack_sent_t ack_sent_i,
    // send-ring read errors, each written as a completion of its own
    input logic tx_error_valid_i,
    output logic tx_error_ready_o,
    input tx_error_t tx_error_i,
    // segment buffer reads and frees
    output logic rd_req_valid_o,
    input logic rd_req_ready_i,
    output buf_read_req_t rd_req_o,
    input logic rd_rsp_valid_i,
    output logic rd_rsp_ready_o,
    input buf_read_rsp_t rd_rsp_i,
    output logic free_valid_o,
    input logic free_ready_i,
    output buf_desc_req_t free_o,
    // descriptor reads of drained chains
    input logic [15:0] desc_retired_i,
    output logic desc_valid_o,
    input logic desc_ready_i,
    output buf_desc_req_t desc_o,
    input logic desc_rsp_valid_i,
    input buf_desc_rsp_t desc_rsp_i,
    // AXI write clients: 0 ring data, 1 records and frames
    output logic [1:0] wr_req_valid_o,
    input logic [1:0] wr_req_ready_i,
    output axi_wr_req_t wr_req_o[2],
    output logic [1:0] wr_beat_valid_o,
    input logic [1:0] wr_beat_ready_i,
    output axi_wr_beat_t wr_beat_o[2],
    input logic [1:0] wr_rsp_valid_i,
    input axi_wr_rsp_t wr_rsp_i,
    // AXI read client: ring entries of the exception and pass-through rings
    output logic rd_axi_valid_o,
    input logic rd_axi_ready_i,
    output axi_rd_req_t rd_axi_o,
    input logic rd_axi_rsp_valid_i,
    input axi_rd_rsp_t rd_axi_rsp_i,
    // events
    output logic [IrqSources-1:0] irq_event_o,  // RX_COMPLETION, EXCEPTION, PASS_RX
    output logic [ErrCauses-1:0] err_event_o,  // EXC_AXI, PASS_RX_AXI, COMPLETION_AXI
    output logic stale_o
);


  import flt_place_pkg::*;

  localparam int unsigned AddrBits = $clog2(CFG.conn_count);
  localparam int unsigned OtherDepth = 4;
  localparam int unsigned IssueCountBits = $clog2(IssueDepth + 1);
  localparam int unsigned HostTagBit = BufReadTagBits - 1;
  localparam int unsigned FlagTxError = 4;  // completion flag of a send-ring read error

  // INIT
  logic front_init_done;
  logic confirm_init_done;

  assign init_done_o = front_init_done && confirm_init_done;

  // TABLES
  logic                       job_free_valid;
  job_id_t                    job_free_id;
  logic        [   JobBits:0] job_free_count;
  logic                       create_valid;
  job_status_t                create_job;
  logic                       commit_valid;
  job_id_t                    commit_job;
  logic                       cancel_valid;
  conn_id_t                   cancel_conn;
  logic                       kill_valid;
  conn_id_t                   kill_conn;
  logic                       kill_stale;
  logic                       issued_valid;
  job_id_t                    issued_job;
  logic                       entry_free_valid;
  entry_id_t                  entry_free_id;
  logic                       alloc_valid;
  entry_t                     alloc_entry;
  logic                       release_entry_valid;
  entry_id_t                  release_entry_id;
  logic                       record_valid;
  entry_id_t                  record_id;
  entry_t                     record_entry;
  job_id_t                    record_job;
  entry_id_t                  record_index;
  logic                       sync_valid;
  job_id_t                    sync_job;
  logic                       fail_valid;
  conn_id_t                   fail_conn;
  job_status_t [JobSlots-1:0] jobs;
  entry_t      [ Entries-1:0] entries;
  release_t                   busy_release;
  logic                       busy;
  logic                       answered_valid;
  job_id_t                    answered_job;
  logic                       ticket_take;
  logic                       drained;

  flt_place_table u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .job_free_valid_o  (job_free_valid),
      .job_free_id_o     (job_free_id),
      .job_free_count_o  (job_free_count),
      .create_valid_i    (create_valid),
      .create_i          (create_job),
      .commit_valid_i    (commit_valid),
      .commit_job_i      (commit_job),
      .cancel_valid_i    (cancel_valid),
      .cancel_conn_i     (cancel_conn),
      .kill_valid_i      (kill_valid),
      .kill_conn_i       (kill_conn),
      .kill_stale_i      (kill_stale),
      .issued_valid_i    (issued_valid),
      .issued_job_i      (issued_job),
      .entry_free_valid_o(entry_free_valid),
      .entry_free_id_o   (entry_free_id),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc_entry),
      .release_valid_i   (release_entry_valid),
      .release_id_i      (release_entry_id),
      .record_valid_i    (record_valid),
      .record_id_i       (record_id),
      .record_i          (record_entry),
      .record_job_i      (record_job),
      .record_index_o    (record_index),
      .sync_valid_i      (sync_valid),
      .sync_job_i        (sync_job),
      .fail_valid_i      (fail_valid),
      .fail_conn_i       (fail_conn),
      .answered_valid_i  (answered_valid),
      .answered_job_i    (answered_job),
      .jobs_o            (jobs),
      .entries_o         (entries),
      .busy_release_i    (busy_release),
      .busy_o            (busy),
      .ticket_take_i     (ticket_take),
      .drained_o         (drained)
  );

  // FRONT
  walk_t drain_walk;

  assign drain_walk = '{
          place: 1'b0,
          conn: drain_i.conn,
          head: drain_i.head,
          seq: drain_i.seq,
          start: drain_i.seq,
          end_seq: drain_i.end_seq,
          fence: drain_fence_i,
          datagram: drain_i.datagram
      };

  logic                             notice_valid;
  logic                             notice_ready;
  notice_t                          notice;
  logic                             issue_valid;
  job_issue_t                       issue_job;
  logic        [IssueCountBits-1:0] issue_count;
  logic                             msg_valid;
  message_t                         msg;
  ack_t                             msg_ack;
  logic                             front_other_valid;
  conn_other_t                      front_other;
  logic                             other_room;
  logic                             release_valid;
  release_t                         frame_release;
  logic                             front_stale;
  logic                             ctx_busy;
  logic                             ctx_accept;
  logic                             walk_valid;
  walk_t                            walk;

  flt_place_front #(
      .CFG      (CFG),
      .spec_t   (spec_t),
      .dec_t    (dec_t),
      .ack_t    (ack_t),
      .ctx_cmd_t(ctx_cmd_t)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (front_init_done),
      .spec_valid_i    (spec_valid_i && init_done_o),
      .spec_i          (spec_i),
      .dec_valid_i     (dec_valid_i),
      .dec_i           (dec_i),
      .buf_valid_i     (buf_valid_i),
      .buf_i           (buf_i),
      .ack_valid_i     (ack_valid_i),
      .ack_i           (ack_i),
      .drain_valid_i   (drain_valid_i),
      .drain_i         (drain_walk),
      .notice_valid_i  (notice_valid),
      .notice_ready_o  (notice_ready),
      .notice_i        (notice),
      .credit_valid_i  (credit_valid_i && init_done_o),
      .credit_ready_o  (credit_ready_o),
      .credit_i        (credit_i),
      .ctx_valid_i     (ctx_valid_i && !ctx_busy && init_done_o),
      .ctx_ready_o     (ctx_accept),
      .ctx_i           (ctx_i),
      .job_free_valid_i(job_free_valid),
      .job_free_id_i   (job_free_id),
      .job_free_count_i(job_free_count),
      .jobs_i          (jobs),
      .create_valid_o  (create_valid),
      .create_o        (create_job),
      .commit_valid_o  (commit_valid),
      .commit_job_o    (commit_job),
      .cancel_valid_o  (cancel_valid),
      .cancel_conn_o   (cancel_conn),
      .kill_valid_o    (kill_valid),
      .kill_conn_o     (kill_conn),
      .kill_stale_o    (kill_stale),
      .issue_valid_o   (issue_valid),
      .issue_o         (issue_job),
      .issue_count_i   (issue_count),
      .msg_valid_o     (msg_valid),
      .msg_o           (msg),
      .msg_ack_o       (msg_ack),
      .other_valid_o   (front_other_valid),
      .other_o         (front_other),
      .other_room_i    (other_room),
      .release_valid_o (release_valid),
      .release_o       (frame_release),
      .walk_valid_o    (walk_valid),
      .walk_o          (walk),
      .stale_o         (front_stale)
  );

  assign ctx_ready_o = ctx_accept;

  // DRAIN WALKER
  logic          piece_valid;
  logic          piece_ready;
  piece_t        piece;
  logic          walk_free_valid;
  logic          walk_free_ready;
  buf_desc_req_t walk_free;
  logic          broken_valid;
  logic          broken_ready;
  conn_ref_t     broken_conn;

  flt_place_drain u_drain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_valid_i    (walk_valid),
      .walk_i          (walk),
      .room_o          (drain_room_o),
      .retired_i       (desc_retired_i),
      .desc_valid_o    (desc_valid_o),
      .desc_ready_i    (desc_ready_i),
      .desc_o          (desc_o),
      .desc_rsp_valid_i(desc_rsp_valid_i),
      .desc_rsp_i      (desc_rsp_i),
      .piece_valid_o   (piece_valid),
      .piece_ready_i   (piece_ready),
      .piece_o         (piece),
      .free_valid_o    (walk_free_valid),
      .free_ready_i    (walk_free_ready),
      .free_o          (walk_free),
      .broken_valid_o  (broken_valid),
      .broken_ready_i  (broken_ready),
      .broken_o        (broken_conn)
  );

  // ISSUER
  logic                         burst_valid;
  logic                         burst_ready;
  place_burst_t                 burst;
  logic          [AddrBits-1:0] point_addr;
  digest_point_t                point;
  logic                         burst_rsp_valid;
  logic                         chain_free_valid;
  logic                         chain_free_ready;
  buf_desc_req_t                chain_free;

  flt_place_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .issue_valid_i     (issue_valid),
      .issue_i           (issue_job),
      .issue_count_o     (issue_count),
      .progress_valid_i  (progress_valid_i),
      .progress_i        (progress_i),
      .piece_valid_i     (piece_valid),
      .piece_ready_o     (piece_ready),
      .piece_i           (piece),
      .jobs_i            (jobs),
      .issued_valid_o    (issued_valid),
      .issued_job_o      (issued_job),
      .entry_free_valid_i(entry_free_valid),
      .entry_free_id_i   (entry_free_id),
      .alloc_valid_o     (alloc_valid),
      .alloc_o           (alloc_entry),
      .cancel_valid_i    (cancel_valid),
      .cancel_conn_i     (cancel_conn),
      .kill_valid_i      (kill_valid),
      .kill_conn_i       (kill_conn),
      .fail_valid_i      (fail_valid),
      .fail_conn_i       (fail_conn),
      .point_addr_o      (point_addr),
      .point_i           (point),
      .burst_valid_o     (burst_valid),
      .burst_ready_i     (burst_ready),
      .burst_o           (burst),
      .answer_i          (burst_rsp_valid),
      .free_valid_o      (chain_free_valid),
      .free_ready_i      (chain_free_ready),
      .free_o            (chain_free)
  );

  // DATA MOVER
  place_burst_rsp_t burst_rsp;
  logic             move_rd_valid;
  logic             move_rd_ready;
  buf_read_req_t    move_rd;
  logic             move_rsp_valid;
  logic             move_rsp_ready;

  flt_place_move #(
      .CFG(CFG)
  ) u_move (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .progress_valid_i(progress_valid_i),
      .progress_i      (progress_i),
      .burst_valid_i   (burst_valid),
      .burst_ready_o   (burst_ready),
      .burst_i         (burst),
      .rsp_valid_o     (burst_rsp_valid),
      .rsp_o           (burst_rsp),
      .rd_req_valid_o  (move_rd_valid),
      .rd_req_ready_i  (move_rd_ready),
      .rd_req_o        (move_rd),
      .rd_rsp_valid_i  (move_rsp_valid),
      .rd_rsp_ready_o  (move_rsp_ready),
      .rd_rsp_i        (rd_rsp_i),
      .wr_req_valid_o  (wr_req_valid_o[0]),
      .wr_req_ready_i  (wr_req_ready_i[0]),
      .wr_req_o        (wr_req_o[0]),
      .wr_beat_valid_o (wr_beat_valid_o[0]),
      .wr_beat_ready_i (wr_beat_ready_i[0]),
      .wr_beat_o       (wr_beat_o[0]),
      .wr_rsp_valid_i  (wr_rsp_valid_i[0]),
      .wr_rsp_i        (wr_rsp_i)
  );

  // CONFIRM
  logic     cmpl_valid;
  logic     cmpl_ready;
  rx_cmpl_t cmpl;
  logic     ctx_confirm_done;
  seq_t     ctx_confirmed;
  logic     confirm_stale;

  flt_place_confirm #(
      .CFG     (CFG),
      .ack_t   (ack_t),
      .answer_t(ack_answer_t),
      .sent_t  (ack_sent_t)
  ) u_confirm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (confirm_init_done),
      .rsp_valid_i     (burst_rsp_valid),
      .rsp_i           (burst_rsp),
      .msg_valid_i     (msg_valid),
      .msg_i           (msg),
      .msg_ack_i       (msg_ack),
      .entries_i       (entries),
      .record_job_o    (record_job),
      .record_index_i  (record_index),
      .release_valid_o (release_entry_valid),
      .release_id_o    (release_entry_id),
      .record_valid_o  (record_valid),
      .record_id_o     (record_id),
      .record_o        (record_entry),
      .sync_valid_o    (sync_valid),
      .sync_job_o      (sync_job),
      .fail_valid_o    (fail_valid),
      .fail_conn_o     (fail_conn),
      .answered_valid_o(answered_valid),
      .answered_job_o  (answered_job),
      .broken_valid_i  (broken_valid),
      .broken_ready_o  (broken_ready),
      .broken_i        (broken_conn),
      .notice_valid_o  (notice_valid),
      .notice_ready_i  (notice_ready),
      .notice_o        (notice),
      .ack_valid_o     (ack_valid_o),
      .ack_ready_i     (ack_ready_i),
      .ack_o           (ack_o),
      .cmpl_valid_o    (cmpl_valid),
      .cmpl_ready_i    (cmpl_ready),
      .cmpl_o          (cmpl),
      .lookup_valid_i  (ack_lookup_valid_i),
      .lookup_i        (ack_lookup_i),
      .lookup_valid_o  (ack_lookup_valid_o),
      .lookup_o        (ack_lookup_o),
      .sent_valid_i    (ack_sent_valid_i),
      .sent_i          (ack_sent_i),
      .dack_fire_valid_i(dack_fire_valid_i),
      .dack_fire_i     (dack_fire_i),
      .ctx_done_o      (ctx_confirm_done),
      .ctx_confirmed_o (ctx_confirmed),
      .point_addr_i    (point_addr),
      .point_o         (point),
      .stale_o         (confirm_stale)
  );

  // TRANSMIT ERRORS
  // A read error record goes to the completion writer ahead of the confirm stage, which only waits.
  logic     host_cmpl_valid;
  logic     host_cmpl_ready;
  rx_cmpl_t host_cmpl;
  rx_cmpl_t tx_error_cmpl;

  always_comb begin
    tx_error_cmpl                    = '0;
    tx_error_cmpl.conn               = tx_error_i.conn;
    tx_error_cmpl.flags[FlagTxError] = 1'b1;
    tx_error_cmpl.confirmed          = tx_error_i.seq;
    tx_error_cmpl.digest0            = 32'(tx_error_i.resp);
  end

  assign host_cmpl_valid = tx_error_valid_i || cmpl_valid;
  assign host_cmpl = tx_error_valid_i ? tx_error_cmpl : cmpl;
  assign tx_error_ready_o = host_cmpl_ready;
  assign cmpl_ready = host_cmpl_ready && !tx_error_valid_i;

  // HOST QUEUES
  logic          host_rd_valid;
  logic          host_rd_ready;
  buf_read_req_t host_rd;
  logic          host_rsp_valid;
  logic          host_rsp_ready;
  buf_read_rsp_t host_rsp;
  logic          host_free_valid;
  logic          host_free_ready;
  buf_desc_req_t host_free;

  assign host_rsp = '{
          data: rd_rsp_i.data,
          corrected: rd_rsp_i.corrected,
          uncorrectable: rd_rsp_i.uncorrectable,
          tag: rd_rsp_i.tag & ~(BufReadTagBits'(1) << HostTagBit)
      };

  flt_place_host #(
      .CFG  (CFG),
      .exc_t(exc_t)
  ) u_host (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tick_i            (tick_i),
      .rc_ring_i         (rc_ring_i),
      .ex_ring_i         (ex_ring_i),
      .pr_ring_i         (pr_ring_i),
      .rc_cons_i         (rc_cons_i),
      .ex_prod_i         (ex_prod_i),
      .pr_prod_i         (pr_prod_i),
      .rc_prod_o         (rc_prod_o),
      .ex_cons_o         (ex_cons_o),
      .pr_cons_o         (pr_cons_o),
      .irq_mod_count_i   (irq_mod_count_i),
      .irq_mod_time_i    (irq_mod_time_i),
      .exc_valid_i       (exc_valid_i),
      .exc_i             (exc_i),
      .exc_credit_o      (exc_credit_o),
      .pass_valid_i      (pass_valid_i),
      .pass_ready_o      (pass_ready_o),
      .pass_i            (pass_i),
      .cmpl_valid_i      (host_cmpl_valid),
      .cmpl_ready_o      (host_cmpl_ready),
      .cmpl_i            (host_cmpl),
      .rd_req_valid_o    (host_rd_valid),
      .rd_req_ready_i    (host_rd_ready),
      .rd_req_o          (host_rd),
      .rd_rsp_valid_i    (host_rsp_valid),
      .rd_rsp_ready_o    (host_rsp_ready),
      .rd_rsp_i          (host_rsp),
      .free_valid_o      (host_free_valid),
      .free_ready_i      (host_free_ready),
      .free_o            (host_free),
      .wr_req_valid_o    (wr_req_valid_o[1]),
      .wr_req_ready_i    (wr_req_ready_i[1]),
      .wr_req_o          (wr_req_o[1]),
      .wr_beat_valid_o   (wr_beat_valid_o[1]),
      .wr_beat_ready_i   (wr_beat_ready_i[1]),
      .wr_beat_o         (wr_beat_o[1]),
      .wr_rsp_valid_i    (wr_rsp_valid_i[1]),
      .wr_rsp_i          (wr_rsp_i),
      .rd_axi_valid_o    (rd_axi_valid_o),
      .rd_axi_ready_i    (rd_axi_ready_i),
      .rd_axi_o          (rd_axi_o),
      .rd_axi_rsp_valid_i(rd_axi_rsp_valid_i),
      .rd_axi_rsp_i      (rd_axi_rsp_i),
      .irq_event_o       (irq_event_o),
      .err_event_o       (err_event_o)
  );

  // BUFFER PORTS
  flt_place_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .move_rd_valid_i (move_rd_valid),
      .move_rd_ready_o (move_rd_ready),
      .move_rd_i       (move_rd),
      .move_rsp_valid_o(move_rsp_valid),
      .move_rsp_ready_i(move_rsp_ready),
      .host_rd_valid_i (host_rd_valid),
      .host_rd_ready_o (host_rd_ready),
      .host_rd_i       (host_rd),
      .host_rsp_valid_o(host_rsp_valid),
      .host_rsp_ready_i(host_rsp_ready),
      .rd_req_valid_o  (rd_req_valid_o),
      .rd_req_ready_i  (rd_req_ready_i),
      .rd_req_o        (rd_req_o),
      .rd_rsp_valid_i  (rd_rsp_valid_i),
      .rd_rsp_ready_o  (rd_rsp_ready_o),
      .rd_rsp_tag_i    (rd_rsp_i.tag),
      .release_valid_i (release_valid),
      .release_i       (frame_release),
      .busy_release_o  (busy_release),
      .busy_i          (busy),
      .chain_valid_i   (chain_free_valid),
      .chain_ready_o   (chain_free_ready),
      .chain_i         (chain_free),
      .walk_valid_i    (walk_free_valid),
      .walk_ready_o    (walk_free_ready),
      .walk_i          (walk_free),
      .host_valid_i    (host_free_valid),
      .host_ready_o    (host_free_ready),
      .host_i          (host_free),
      .free_valid_o    (free_valid_o),
      .free_ready_i    (free_ready_i),
      .free_o          (free_o)
  );

  // EVENTS TOWARDS THE CONNECTION PIPELINE
  logic [$clog2(OtherDepth+1)-1:0] other_count;
  logic                            other_in_ready;

  flt_fifo #(
      .T    (conn_other_t),
      .DEPTH(OtherDepth)
  ) u_other_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (front_other_valid),
      .in_ready_o (other_in_ready),
      .in_data_i  (front_other),
      .out_valid_o(other_valid_o),
      .out_ready_i(other_ready_i),
      .out_data_o (other_o),
      .count_o    (other_count)
  );

  assign other_room = 32'(other_count) + 2 <= OtherDepth;

  // CONTEXT COMMANDS
  // A remove completes once every write of the old generation has answered and every completion
  // already handed to the host queues is in the ring.
  typedef enum logic [1:0] {
    CTX_IDLE    = 2'd0,
    CTX_CONFIRM = 2'd1,
    CTX_DRAIN   = 2'd2
  } ctx_state_e;

  ctx_state_e  ctx_state;
  ctx_rsp_t    ctx_rsp;
  logic [31:0] cmpl_handed;

  // Completions handed to the host queues, compared with the records written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmpl_handed <= '0;
    else if (host_cmpl_valid && host_cmpl_ready) cmpl_handed <= cmpl_handed + 1'b1;
  end

  assign ctx_busy = ctx_state != CTX_IDLE;
  assign ticket_take = ctx_confirm_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_state  <= CTX_IDLE;
      ctx_done_o <= 1'b0;
    end else begin
      ctx_done_o <= 1'b0;
      unique case (ctx_state)
        CTX_IDLE: if (ctx_accept) ctx_state <= CTX_CONFIRM;
        CTX_CONFIRM: begin
          if (ctx_confirm_done) begin
            if (ctx_rsp.op == PCTX_REMOVE) begin
              ctx_state <= CTX_DRAIN;
            end else begin
              ctx_state  <= CTX_IDLE;
              ctx_done_o <= 1'b1;
            end
          end
        end
        default: begin
          if (drained && !host_cmpl_valid && cmpl_handed == rc_prod_o) begin
            ctx_state  <= CTX_IDLE;
            ctx_done_o <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_accept) begin
      ctx_rsp.op <= ctx_i.op;
      ctx_rsp.id <= ctx_i.conn.id;
    end
    if (ctx_confirm_done) ctx_rsp.confirmed <= ctx_confirmed;
  end

  assign ctx_rsp_o = ctx_rsp;

  // STALE WORK
  // Both stages may drop stale work in one cycle, so the pulses are counted out one a cycle.
  logic [1:0] stale_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count <= '0;
    end else begin
      stale_count <= stale_count + 2'(front_stale) + 2'(confirm_stale) - 2'(stale_count != '0);
    end
  end

  assign stale_o = stale_count != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_other_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_other_valid |-> other_in_ready);

  a_other_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      other_valid_o && !other_ready_i |=> other_valid_o && $stable(
      other_o
  ));

  a_cmpl_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(cmpl_valid && cmpl_ready && tx_error_valid_i && tx_error_ready_o))
  else $error("flt_place: two completions taken in one cycle");

  a_tx_error_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_error_valid_i && !tx_error_ready_o |=> tx_error_valid_i && $stable(
      tx_error_i
  ));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ));

  a_no_ready_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_o |-> !ctx_ready_o && !credit_ready_o);
`endif

endmodule
