// Transmit segmentation: grants of new data to frames for the egress.
module flt_tso #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type rd_req_t = flt_pkg::axi_rd_req_t,
    parameter type rd_rsp_t = flt_pkg::axi_rd_rsp_t,
    parameter type ack_answer_t = flt_tso_pkg::tso_ack_answer_t,
    parameter type ack_sent_t = flt_tso_pkg::tso_ack_sent_t,
    parameter int unsigned BUF_BEATS = CFG.tx_buf_bytes / flt_pkg::BeatBytes,  // 512 or 1,024
    localparam int unsigned ConnAddrBits = $clog2(CFG.conn_count)
) (
    input logic clk_i,
    input logic rst_ni,

    // GRANTS
    input  logic                    grant_valid_i,
    output logic                    grant_ready_o,
    input  flt_tso_pkg::tso_grant_t grant_i,

    // SEND CONTEXT WRITE
    input  logic                  ctx_wr_valid_i,
    output logic                  ctx_wr_ready_o,
    input  flt_pkg::conn_id_t     ctx_wr_conn_i,
    input  flt_tso_pkg::tso_ctx_t ctx_wr_data_i,
    output logic                  ctx_done_o,      // frames decided before the write have left
    output flt_pkg::conn_id_t     ctx_done_conn_o,

    // TRANSMIT RESUME FROM THE COMMAND PATH
    input logic              resume_valid_i,
    input flt_pkg::conn_id_t resume_conn_i,
    input flt_pkg::seq_t     resume_seq_i,    // snd_nxt of the resumed connection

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
    input  logic               ack_lookup_ready_i,  // tie high unless the port is shared
    output logic               ack_lookup_valid_o,
    output flt_pkg::conn_ref_t ack_lookup_o,
    input  logic               ack_answer_valid_i,
    input  ack_answer_t        ack_answer_i,
    output logic               ack_sent_valid_o,
    output ack_sent_t          ack_sent_o,
    input  flt_tso_pkg::tso_ts_answer_t ts_answer_i,  // newest TSval sent, with the answer

    // ORDER WITH PURE ACKS
    input  logic                      order_query_valid_i,
    input  flt_pkg::conn_ref_t        order_conn_i,
    input  flt_pkg::seq_t             order_ack_i,
    input  logic               [15:0] order_window_i,
    output logic                      order_busy_o,
    output logic                      order_hold_o,
    output logic                      departed_valid_o,
    output flt_pkg::conn_ref_t        departed_conn_o,
    output flt_pkg::seq_t             departed_ack_o,
    output logic               [15:0] departed_window_o,
    output logic               [15:0] departed_part_o,

    // FRAMES OF THE OTHER PATH WHOSE FIRST BEAT WAS TAKEN
    input logic                      passed_valid_i,
    input flt_pkg::conn_ref_t        passed_conn_i,
    input flt_pkg::seq_t             passed_ack_i,
    input logic               [15:0] passed_window_i,
    input logic               [15:0] passed_part_i,

    // TSVAL OF FRAMES WHOSE FIRST BEAT WAS TAKEN
    input  logic                      passed_ts_valid_i,    // other path and pure ACKs
    input  flt_tso_pkg::tso_ts_sent_t passed_ts_i,
    output logic                      departed_ts_valid_o,  // this path
    output flt_tso_pkg::tso_ts_sent_t departed_ts_o,

    // HOST READS
    output logic    rd_req_valid_o,
    input  logic    rd_req_ready_i,
    output rd_req_t rd_req_o,
    input  logic    rd_rsp_valid_i,
    input  rd_rsp_t rd_rsp_i,

    // FRAMES FOR EGRESS CLASS EG_NEW
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output flt_pkg::beat_t out_beat_o,
    input  logic [CFG.num_ports-1:0] port_left_i,  // last beat of a frame taken by each MAC port

    // SEGMENTS STARTED, IN THE CYCLE THEIR FIRST BEAT IS TAKEN
    output logic                   seg_sent_valid_o,
    output flt_tso_pkg::tso_sent_t seg_sent_o,
    input  logic                   seg_sent_hold_i,   // start no frame not yet offered

    // READ ERRORS
    output logic                    err_valid_o,
    input  logic                    err_ready_i,
    output flt_tso_pkg::tso_error_t err_o,

    // EVENTS
    output logic              sent_o,       // frame started
    output flt_pkg::conn_id_t sent_conn_o,
    output logic              stale_o,      // grant dropped for its generation
    output logic              refused_o     // grant dropped, connection paused
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned GrantCountBits = GrantSlotBits + 1;
  localparam int unsigned HdrPipe = 4;
  localparam int unsigned EpochBits = AxiTagBits - SegSlotBits - BufBeatBits;
  localparam int unsigned StartDepth = 8;  // frames decided and not yet started

  typedef logic [SegSlotBits-1:0] slot_t;
  typedef logic [GrantSlotBits-1:0] grant_slot_t;
  typedef logic [BufBeatBits-1:0] buf_index_t;

  // Buffer positions count modulo 1,024 beats. A smaller buffer takes their
  // low bits, which is safe because the walker never holds more beats than
  // the buffer has.
  localparam int unsigned BufAddrBits = $clog2(BUF_BEATS);

  // GRANT QUEUE
  logic       head_valid;
  logic       head_ready;
  tso_grant_t head;

  flt_fifo #(
      .T    (tso_grant_t),
      .DEPTH(4)
  ) u_grants (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (grant_valid_i),
      .in_ready_o (grant_ready_o),
      .in_data_i  (grant_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_ready),
      .out_data_o (head),
      .count_o    ()
  );

  // SEND CONTEXTS AND PAUSED CONNECTIONS
  logic                          ctx_write;
  logic                          ctx_read;
  tso_ctx_t                      ctx_data;
  logic     [CFG.conn_count-1:0] paused_q;
  logic     [CFG.conn_count-1:0] armed_q;  // paused, and resumed by the command path
  logic                          pause_set;
  conn_id_t                      pause_conn;
  seq_t                          resume_data;
  logic                          release_pause;

  assign ctx_write = ctx_wr_valid_i && ctx_wr_ready_o;

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(tso_ctx_t))
  ) u_contexts (
      .clk_i    (clk_i),
      .rd_en_i  (ctx_read),
      .rd_addr_i(head.conn.id[ConnAddrBits-1:0]),
      .rd_data_o(ctx_data),
      .wr_en_i  (ctx_write),
      .wr_addr_i(ctx_wr_conn_i[ConnAddrBits-1:0]),
      .wr_data_i(ctx_wr_data_i)
  );

  // Sequence from which the command path resumed a paused connection
  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(seq_t))
  ) u_resumes (
      .clk_i    (clk_i),
      .rd_en_i  (ctx_read),
      .rd_addr_i(head.conn.id[ConnAddrBits-1:0]),
      .rd_data_o(resume_data),
      .wr_en_i  (resume_valid_i),
      .wr_addr_i(resume_conn_i[ConnAddrBits-1:0]),
      .wr_data_i(resume_seq_i)
  );

  // ACKNOWLEDGED SEQUENCE
  // The last snd_una reported for each connection, with its generation. A
  // context write forgets it, and a read that finds another generation does
  // not count.
  typedef struct packed {
    gen_t gen;
    seq_t una;
  } una_entry_t;

  logic       [CFG.conn_count-1:0] una_known_q;
  una_entry_t                      una_data;
  una_entry_t                      una_write;

  assign una_write = '{gen: una_conn_i.gen, una: una_i};

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(una_entry_t))
  ) u_unas (
      .clk_i    (clk_i),
      .rd_en_i  (ctx_read),
      .rd_addr_i(head.conn.id[ConnAddrBits-1:0]),
      .rd_data_o(una_data),
      .wr_en_i  (una_valid_i),
      .wr_addr_i(una_conn_i.id[ConnAddrBits-1:0]),
      .wr_data_i(una_write)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      una_known_q <= '0;
    end else begin
      if (ctx_write) una_known_q[ctx_wr_conn_i[ConnAddrBits-1:0]] <= 1'b0;
      if (una_valid_i) una_known_q[una_conn_i.id[ConnAddrBits-1:0]] <= 1'b1;
    end
  end

  // GRANT INTAKE
  // The template and the context are read together. The template answers
  // two cycles after its read is taken and the context one cycle after.
  typedef enum logic [1:0] {
    IN_IDLE,
    IN_CONTEXT,
    IN_TEMPLATE,
    IN_CHECK
  } intake_e;

  intake_e intake_q;
  tso_grant_t intake_grant_q;
  tso_ctx_t intake_ctx_q;
  ack_template_t intake_tpl_q;
  logic pending_q;  // grant checked, waiting for the walker
  tso_grant_t pending_grant_q;
  tso_ctx_t pending_ctx_q;
  grant_slot_t pending_slot_q;
  logic pending_take;
  grant_slot_t grant_alloc_q;
  logic [GrantCountBits-1:0] grants_used_q;
  logic check_stale;
  logic check_paused;
  logic check_resume;
  seq_t intake_resume_q;
  logic resume_behind;
  logic resume_behind_q;  // grant starts at or behind the resume sequence
  logic resume_forward_q;
  seq_t resume_forward_data_q;
  logic resume_hit;  // resume of the connection in intake
  logic accept;
  logic accept_cancel;
  logic ctx_hit;  // context write for the grant in intake
  logic ctx_forward_q;
  tso_ctx_t ctx_forward_data_q;
  logic una_hit;  // snd_una of the connection in intake
  logic una_forward_q;
  seq_t una_forward_data_q;
  logic una_read_known_q;
  logic intake_una_known_q;
  seq_t intake_una_q;
  logic accept_una_known;
  seq_t accept_una;
  seq_t trim_una_q;
  seq_t trim_gap_q;  // snd_una minus the first granted byte
  logic trim_known_q;
  logic trim;

  assign tpl_rd_valid_o = intake_q == IN_IDLE && head_valid && !pending_q
                          && grants_used_q < GrantCountBits'(GrantSlots);
  assign tpl_rd_conn_o = head.conn.id;
  assign head_ready = tpl_rd_valid_o && tpl_rd_ready_i;
  assign ctx_read = head_ready;

  assign check_stale  = intake_ctx_q.gen != intake_grant_q.conn.gen || intake_tpl_q.gen != intake_grant_q.conn.gen;
  // Grants queued before the pause start beyond the resume sequence and
  // stay refused. The first grant at or behind it releases the pause. Both
  // resume values are compared and the result is chosen, to keep the
  // forwarding select off the subtract.
  always_comb begin
    seq_t forward_gap;
    seq_t stored_gap;
    forward_gap   = intake_grant_q.seq - resume_seq_i;
    stored_gap    = intake_grant_q.seq - intake_resume_q;
    resume_behind = resume_hit ? forward_gap[31] || forward_gap == '0 : stored_gap[31] || stored_gap == '0;
  end

  assign check_resume = armed_q[intake_grant_q.conn.id[ConnAddrBits-1:0]] && resume_behind_q;
  assign check_paused = paused_q[intake_grant_q.conn.id[ConnAddrBits-1:0]] && !check_resume;
  assign accept = intake_q == IN_CHECK && !check_stale && !check_paused;
  assign release_pause = accept && paused_q[intake_grant_q.conn.id[ConnAddrBits-1:0]];

  // Resumes and context writes that meet a grant in intake are forwarded to
  // it, because the RAM reads have already been made.
  assign resume_hit = resume_valid_i
                      && resume_conn_i == (intake_q == IN_IDLE ? head.conn.id : intake_grant_q.conn.id);

  assign ctx_hit = ctx_write
                   && ctx_wr_conn_i == (intake_q == IN_IDLE ? head.conn.id : intake_grant_q.conn.id);

  assign una_hit = una_valid_i
                   && una_conn_i == (intake_q == IN_IDLE ? head.conn : intake_grant_q.conn);

  // A grant that snd_una has entered starts at snd_una. One that snd_una
  // has passed whole keeps its range, and the issue stage reads none of it.
  assign trim = trim_known_q && trim_gap_q != '0 && !trim_gap_q[31]
                && trim_gap_q < 32'(intake_grant_q.length);

  assign accept_una_known = una_hit || intake_una_known_q;
  assign accept_una = una_hit ? una_i : intake_una_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q <= IN_IDLE;
      pending_q <= 1'b0;
      stale_o <= 1'b0;
      refused_o <= 1'b0;
      ctx_forward_q <= 1'b0;
      resume_forward_q <= 1'b0;
    end else begin
      if (head_ready) ctx_forward_q <= ctx_hit;
      if (head_ready) resume_forward_q <= resume_hit;
      if (head_ready) una_forward_q <= una_hit;
      unique case (intake_q)
        IN_IDLE: if (head_ready) intake_q <= IN_CONTEXT;
        IN_CONTEXT: intake_q <= IN_TEMPLATE;
        IN_TEMPLATE: intake_q <= IN_CHECK;
        default: intake_q <= IN_IDLE;
      endcase
      if (accept) pending_q <= 1'b1;
      else if (pending_take) pending_q <= 1'b0;
      stale_o   <= intake_q == IN_CHECK && check_stale;
      refused_o <= intake_q == IN_CHECK && !check_stale && check_paused;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_ready) intake_grant_q <= head;
    if (head_ready) ctx_forward_data_q <= ctx_wr_data_i;
    if (intake_q == IN_CONTEXT) begin
      intake_ctx_q <= ctx_hit ? ctx_wr_data_i : ctx_forward_q ? ctx_forward_data_q : ctx_data;
    end
    if (intake_q == IN_TEMPLATE && ctx_hit) intake_ctx_q <= ctx_wr_data_i;
    if (head_ready) resume_forward_data_q <= resume_seq_i;
    if (intake_q == IN_CONTEXT) begin
      intake_resume_q <= resume_hit ? resume_seq_i
                         : resume_forward_q ? resume_forward_data_q : resume_data;
    end
    if (intake_q == IN_TEMPLATE) resume_behind_q <= resume_behind;
    if (head_ready) begin
      una_forward_data_q <= una_i;
      una_read_known_q   <= una_known_q[head.conn.id[ConnAddrBits-1:0]];
    end
    if (intake_q == IN_CONTEXT) begin
      intake_una_known_q <= una_hit || una_forward_q
                            || una_read_known_q && una_data.gen == intake_grant_q.conn.gen;
      intake_una_q <= una_hit ? una_i : una_forward_q ? una_forward_data_q : una_data.una;
    end else if (una_hit) begin
      intake_una_known_q <= 1'b1;
      intake_una_q       <= una_i;
    end
    if (tpl_rd_rsp_valid_i) intake_tpl_q <= tpl_rd_rsp_data_i;
    if (intake_q == IN_TEMPLATE) begin
      trim_known_q <= intake_una_known_q;
      trim_una_q   <= intake_una_q;
      trim_gap_q   <= intake_una_q - intake_grant_q.seq;
    end
    if (accept) begin
      pending_grant_q <= intake_grant_q;
      if (trim) begin
        pending_grant_q.seq    <= trim_una_q;
        pending_grant_q.length <= intake_grant_q.length - GrantLenBits'(trim_gap_q);
      end
      pending_ctx_q  <= ctx_hit ? ctx_wr_data_i : intake_ctx_q;
      pending_slot_q <= grant_alloc_q;
    end
  end

  // PAUSED CONNECTIONS
  // Only the command path can restart a paused connection, so a go-back
  // grant never resends from the failed address before the host has seen
  // the error. A context write (an install) clears the pause at once. A new
  // pause wins over both.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paused_q <= '0;
      armed_q  <= '0;
    end else begin
      if (resume_valid_i) armed_q[resume_conn_i[ConnAddrBits-1:0]] <= 1'b1;
      if (ctx_write) begin
        paused_q[ctx_wr_conn_i[ConnAddrBits-1:0]] <= 1'b0;
        armed_q[ctx_wr_conn_i[ConnAddrBits-1:0]]  <= 1'b0;
      end
      if (release_pause) begin
        paused_q[intake_grant_q.conn.id[ConnAddrBits-1:0]] <= 1'b0;
        armed_q[intake_grant_q.conn.id[ConnAddrBits-1:0]]  <= 1'b0;
      end
      if (pause_set) begin
        paused_q[pause_conn[ConnAddrBits-1:0]] <= 1'b1;
        armed_q[pause_conn[ConnAddrBits-1:0]]  <= 1'b0;
      end
    end
  end

  // HEADER TABLE
  logic                         hdr_valid;
  tso_hdr_t                     hdr;
  grant_slot_t                  hdr_slot_q  [HdrPipe];
  logic        [GrantSlots-1:0] hdr_ready_q;
  logic                         hdr_rd_en;
  grant_slot_t                  hdr_rd_addr;
  tso_hdr_t                     hdr_rd_data;

  flt_tso_hdr u_hdr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (accept),
      .in_tpl_i   (intake_tpl_q),
      .in_grant_i (intake_grant_q),
      .out_valid_o(hdr_valid),
      .out_hdr_o  (hdr)
  );

  always_ff @(posedge clk_i) begin
    hdr_slot_q[0] <= grant_alloc_q;
    for (int unsigned i = 1; i < HdrPipe; i++) hdr_slot_q[i] <= hdr_slot_q[i-1];
  end

  flt_ram_1r1w #(
      .DEPTH(GrantSlots),
      .WIDTH($bits(tso_hdr_t))
  ) u_headers (
      .clk_i    (clk_i),
      .rd_en_i  (hdr_rd_en),
      .rd_addr_i(hdr_rd_addr),
      .rd_data_o(hdr_rd_data),
      .wr_en_i  (hdr_valid),
      .wr_addr_i(hdr_slot_q[HdrPipe-1]),
      .wr_data_i(hdr)
  );

  // CANCELLED GRANTS
  // A read error cancels every grant of its connection that is in the unit,
  // and a context write with a new generation cancels those of the old one.
  // Their segments are dropped, so a resume never sends bytes beyond a hole.
  conn_ref_t                    grant_conn_q                              [GrantSlots];
  logic        [GrantSlots-1:0] cancel_q;
  logic        [GrantSlots-1:0] cancel_d;
  grant_slot_t                  check_grant;
  grant_slot_t                  issue_slot_q;  // grant in the issue stage
  grant_slot_t                  issue_slot_d;
  logic                         issue_cancel_q;

  assign accept_cancel = pause_set && pause_conn == intake_grant_q.conn.id
                         || ctx_write && ctx_wr_conn_i == intake_grant_q.conn.id
                            && ctx_wr_data_i.gen != intake_grant_q.conn.gen;

  always_comb begin
    for (int unsigned g = 0; g < GrantSlots; g++) begin
      cancel_d[g] = cancel_q[g];
      if (accept && grant_alloc_q == grant_slot_t'(g)) begin
        cancel_d[g] = accept_cancel;
      end else if (pause_set && grant_conn_q[g].id == pause_conn
                   || ctx_write && grant_conn_q[g].id == ctx_wr_conn_i
                      && grant_conn_q[g].gen != ctx_wr_data_i.gen) begin
        cancel_d[g] = 1'b1;
      end
    end
  end

  assign issue_slot_d = pending_take ? pending_slot_q : issue_slot_q;

  // The issue stage sees a cancel in the next cycle, so no read of the
  // grant is taken after the cycle of the context write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q       <= '0;
      issue_slot_q   <= '0;
      issue_cancel_q <= 1'b0;
    end else begin
      cancel_q       <= cancel_d;
      issue_slot_q   <= issue_slot_d;
      issue_cancel_q <= cancel_d[issue_slot_d];
    end
  end

  // SND_UNA OF EACH GRANT
  // Follows the reports for the grant's connection from intake on. The issue
  // stage trims or skips what it has passed, and emission drops a segment it
  // has passed whole.
  seq_t [GrantSlots-1:0] slot_una_q;
  logic [GrantSlots-1:0] slot_una_known_q;
  seq_t                  issue_una_q;
  logic                  issue_una_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_una_known_q  <= '0;
      issue_una_known_q <= 1'b0;
    end else begin
      for (int unsigned g = 0; g < GrantSlots; g++) begin
        if (accept && grant_alloc_q == grant_slot_t'(g)) begin
          slot_una_known_q[g] <= accept_una_known;
        end else if (una_valid_i && grant_conn_q[g] == una_conn_i) begin
          slot_una_known_q[g] <= 1'b1;
        end
      end
      issue_una_known_q <= slot_una_known_q[issue_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < GrantSlots; g++) begin
      if (accept && grant_alloc_q == grant_slot_t'(g)) slot_una_q[g] <= accept_una;
      else if (una_valid_i && grant_conn_q[g] == una_conn_i) slot_una_q[g] <= una_i;
    end
    issue_una_q <= slot_una_q[issue_slot_q];
  end

  always_ff @(posedge clk_i) begin
    if (accept) grant_conn_q[grant_alloc_q] <= intake_grant_q.conn;
  end

  // SEGMENT TABLE
  logic                      seg_write;
  slot_t                     seg_write_slot;
  tso_seg_t                  seg_write_data;
  tso_seg_t   [SegSlots-1:0] seg_q;
  logic       [SegSlots-1:0] seg_valid_q;
  logic       [SegSlots-1:0] seg_done_q;
  slot_t                     retire_slot_q;
  logic                      retire;
  buf_index_t                free_index_q;
  buf_index_t                retire_beats;
  logic                      grant_release;
  logic                      drop;
  slot_t                     drop_slot;
  logic                      sent_slot_valid;
  slot_t                     sent_slot;

  // A segment counts as acknowledged once snd_una is at or past its end.
  // The flag is cleared when the slot is written and valid from the next
  // cycle, long before the segment's beats have landed.
  seq_t       [SegSlots-1:0] seg_end_q;
  logic       [SegSlots-1:0] seg_acked_q;

  always_ff @(posedge clk_i) begin
    if (seg_write) seg_end_q[seg_write_slot] <= seg_write_data.seq + 32'(seg_write_data.length);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_acked_q <= '0;
    end else begin
      for (int unsigned s = 0; s < SegSlots; s++) begin
        if (seg_write && seg_write_slot == slot_t'(s)) seg_acked_q[s] <= 1'b0;
        else
          seg_acked_q[s] <= slot_una_known_q[seg_q[s].grant] && seq_reached(
              slot_una_q[seg_q[s].grant], seg_end_q[s]
          );
      end
    end
  end

  // FRONT TRIMS
  // A trim moves the start of a segment that snd_una has entered up to
  // snd_una, before the burst that reads the bytes there is issued. The
  // segment keeps its buffer beats, so the landing still counts them all.
  logic  front_request;
  slot_t front_request_slot;
  seq_t  front_request_seq;
  seq_t  front_gap;
  seq_t  front_left;
  logic  front_pending_q;
  slot_t front_slot_q;
  seq_t  front_seq_q;
  seq_t  front_gap_q;  // snd_una minus the segment's first byte sent
  seq_t  front_left_q;  // the segment's end minus snd_una
  logic  front_trim;

  assign front_gap  = front_request_seq - seg_q[front_request_slot].seq;
  assign front_left = seg_end_q[front_request_slot] - front_request_seq;
  assign front_trim = front_pending_q && $signed(front_gap_q) > 0 && $signed(front_left_q) > 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) front_pending_q <= 1'b0;
    else front_pending_q <= front_request && seg_valid_q[front_request_slot];
  end

  always_ff @(posedge clk_i) begin
    front_slot_q <= front_request_slot;
    front_seq_q  <= front_request_seq;
    front_gap_q  <= front_gap;
    front_left_q <= front_left;
  end

  always_ff @(posedge clk_i) begin
    if (seg_write) begin
      seg_q[seg_write_slot] <= seg_write_data;
    end else if (front_trim) begin
      seg_q[front_slot_q].seq <= front_seq_q;
      seg_q[front_slot_q].length <= SegLenBits'(front_left_q);
      {seg_q[front_slot_q].skip_beats, seg_q[front_slot_q].send_lane}
          <= {seg_q[front_slot_q].skip_beats, seg_q[front_slot_q].send_lane}
             + (SegBeatBits + 5)'(front_gap_q);
    end
  end

  // Segments retire in slot order and return their buffer beats and, for
  // the last of a grant, the grant slot.
  assign retire        = seg_done_q[retire_slot_q];
  assign retire_beats  = seg_q[retire_slot_q].buf_free - free_index_q;
  assign grant_release = retire && seg_q[retire_slot_q].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q   <= '0;
      seg_done_q    <= '0;
      retire_slot_q <= '0;
      free_index_q  <= '0;
      grant_alloc_q <= '0;
      grants_used_q <= '0;
      hdr_ready_q   <= '0;
    end else begin
      if (seg_write) seg_valid_q[seg_write_slot] <= 1'b1;
      if (drop) seg_done_q[drop_slot] <= 1'b1;
      if (sent_slot_valid) seg_done_q[sent_slot] <= 1'b1;
      if (retire) begin
        seg_valid_q[retire_slot_q] <= 1'b0;
        seg_done_q[retire_slot_q]  <= 1'b0;
        retire_slot_q              <= retire_slot_q + slot_t'(1);
        free_index_q               <= seg_q[retire_slot_q].buf_free;
      end

      if (accept) begin
        grant_alloc_q <= grant_alloc_q + grant_slot_t'(1);
        hdr_ready_q[grant_alloc_q] <= 1'b0;
      end
      if (hdr_valid) hdr_ready_q[hdr_slot_q[HdrPipe-1]] <= 1'b1;
      grants_used_q <= grants_used_q + GrantCountBits'(accept) - GrantCountBits'(grant_release);
    end
  end

  // ISSUE
  rd_req_t        issue_req;
  logic           void_valid;
  tso_tag_t       void_tag;
  logic     [3:0] void_beat;

  flt_tso_issue #(
      .rd_req_t (rd_req_t),
      .BUF_BEATS(BUF_BEATS)
  ) u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (pending_q),
      .in_ready_o    (pending_take),
      .in_grant_i    (pending_grant_q),
      .in_ctx_i      (pending_ctx_q),
      .in_slot_i     (pending_slot_q),
      .cancel_i      (issue_cancel_q),
      .una_known_i   (issue_una_known_q),
      .una_i         (issue_una_q),
      .seg_valid_o   (seg_write),
      .seg_slot_o    (seg_write_slot),
      .seg_o         (seg_write_data),
      .trim_valid_o  (front_request),
      .trim_slot_o   (front_request_slot),
      .trim_seq_o    (front_request_seq),
      .retire_i      (retire),
      .retire_beats_i(retire_beats),
      .rd_req_valid_o(rd_req_valid_o),
      .rd_req_ready_i(rd_req_ready_i),
      .rd_req_o      (issue_req),
      .void_valid_o  (void_valid),
      .void_ready_i  (!rd_rsp_valid_i),
      .void_tag_o    (void_tag),
      .void_beat_o   (void_beat)
  );

  // LANDING
  logic                           buf_wr_en;
  // The top bit goes unused with a 512-beat buffer
  // verilator lint_off UNUSEDSIGNAL
  buf_index_t                     buf_wr_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic            [BeatBits-1:0] buf_wr_data;
  tso_seg_status_t [SegSlots-1:0] land_status;
  tso_seg_status_t [SegSlots-1:0] emit_status;

  flt_tso_land #(
      .rd_rsp_t(rd_rsp_t)
  ) u_land (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .void_valid_i  (void_valid && !rd_rsp_valid_i),
      .void_tag_i    (void_tag),
      .void_beat_i   (void_beat),
      .seg_valid_i   (seg_valid_q),
      .seg_i         (seg_q),
      .alloc_i       (seg_write),
      .alloc_slot_i  (seg_write_slot),
      .trim_i        (front_trim),
      .trim_slot_i   (front_slot_q),
      .buf_wr_en_o   (buf_wr_en),
      .buf_wr_addr_o (buf_wr_addr),
      .buf_wr_data_o (buf_wr_data),
      .status_o      (land_status)
  );

  // A segment is ready to go once its grant's header is in the table as well,
  // and only once. When every slot in use has been decided, the emitter comes
  // round to the oldest one, which can still hold a frame waiting for its
  // port after cancelled segments behind it were dropped.
  logic [SegSlots-1:0] decided_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_slot_q <= '0;
    end else begin
      if (seg_write) decided_slot_q[seg_write_slot] <= 1'b0;
      if (drop || hdr_rd_en) decided_slot_q[drop_slot] <= 1'b1;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < SegSlots; s++) begin
      emit_status[s] = land_status[s];
      emit_status[s].ready = land_status[s].ready && hdr_ready_q[seg_q[s].grant]
                             && !decided_slot_q[s];
    end
  end

  // TRANSMIT BUFFER
  logic                      buf_rd_en;
  // verilator lint_off UNUSEDSIGNAL
  buf_index_t                buf_rd_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic       [BeatBits-1:0] buf_rd_data;

  flt_ram_1r1w #(
      .DEPTH(BUF_BEATS),
      .WIDTH(BeatBits)
  ) u_buffer (
      .clk_i    (clk_i),
      .rd_en_i  (buf_rd_en),
      .rd_addr_i(buf_rd_addr[BufAddrBits-1:0]),
      .rd_data_o(buf_rd_data),
      .wr_en_i  (buf_wr_en),
      .wr_addr_i(buf_wr_addr[BufAddrBits-1:0]),
      .wr_data_i(buf_wr_data)
  );

  // EMISSION
  logic emit_valid;
  logic emit_ready;
  seq_t start_seq;

  flt_tso_emit #(
      .ack_answer_t(ack_answer_t),
      .ack_sent_t  (ack_sent_t)
  ) u_emit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ack_lookup_ready_i (ack_lookup_ready_i),
      .ack_lookup_valid_o (ack_lookup_valid_o),
      .ack_lookup_o       (ack_lookup_o),
      .ack_answer_valid_i (ack_answer_valid_i),
      .ack_answer_i       (ack_answer_i),
      .ack_sent_valid_o   (ack_sent_valid_o),
      .ack_sent_o         (ack_sent_o),
      .ts_answer_i        (ts_answer_i),
      .order_query_valid_i(order_query_valid_i),
      .order_conn_i       (order_conn_i),
      .order_ack_i        (order_ack_i),
      .order_window_i     (order_window_i),
      .order_busy_o       (order_busy_o),
      .order_hold_o       (order_hold_o),
      .departed_valid_o   (departed_valid_o),
      .departed_conn_o    (departed_conn_o),
      .departed_ack_o     (departed_ack_o),
      .departed_window_o  (departed_window_o),
      .departed_part_o    (departed_part_o),
      .passed_valid_i     (passed_valid_i),
      .passed_conn_i      (passed_conn_i),
      .passed_ack_i       (passed_ack_i),
      .passed_window_i    (passed_window_i),
      .passed_part_i      (passed_part_i),
      .passed_ts_valid_i  (passed_ts_valid_i),
      .passed_ts_i        (passed_ts_i),
      .departed_ts_valid_o(departed_ts_valid_o),
      .departed_ts_o      (departed_ts_o),
      .seg_valid_i        (seg_valid_q),
      .seg_i              (seg_q),
      .status_i           (emit_status),
      .check_grant_o      (check_grant),
      .cancelled_i        (cancel_q[check_grant] || seg_acked_q[drop_slot]),
      .una_known_i        (slot_una_known_q[check_grant]),
      .una_i              (slot_una_q[check_grant]),
      .pause_conn_o       (pause_conn),
      .pause_o            (pause_set),
      .hdr_rd_en_o        (hdr_rd_en),
      .hdr_rd_seq_o       (start_seq),
      .hdr_rd_addr_o      (hdr_rd_addr),
      .hdr_rd_data_i      (hdr_rd_data),
      .buf_rd_en_o        (buf_rd_en),
      .buf_rd_addr_o      (buf_rd_addr),
      .buf_rd_data_i      (buf_rd_data),
      .drop_o             (drop),
      .drop_slot_o        (drop_slot),
      .sent_slot_valid_o  (sent_slot_valid),
      .sent_slot_o        (sent_slot),
      .err_valid_o        (err_valid_o),
      .err_ready_i        (err_ready_i),
      .err_o              (err_o),
      .out_valid_o        (emit_valid),
      .out_ready_i        (emit_ready),
      .out_beat_o         (out_beat_o),
      .sent_o             (sent_o),
      .sent_conn_o        (sent_conn_o)
  );

  // SEGMENTS STARTED
  // Frames start in decision order, so each decision queues its record and
  // the first beat taken pops it. While the hold is up, a first beat not yet
  // offered is kept back, and one already offered stays offered.
  tso_sent_t start_in;
  logic      start_room;
  logic      start_valid;
  logic      frame_first;
  logic      first_held;
  logic      offered_q;

  always_comb begin
    start_in            = '0;
    start_in.conn       = seg_q[drop_slot].conn;
    start_in.seq        = start_seq;
    start_in.seq_end    = seg_end_q[drop_slot];
    start_in.retransmit = 1'b0;
  end

  flt_fifo #(
      .T    (tso_sent_t),
      .DEPTH(StartDepth)
  ) u_starts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hdr_rd_en),
      .in_ready_o (start_room),
      .in_data_i  (start_in),
      .out_valid_o(start_valid),
      .out_ready_i(frame_first),
      .out_data_o (seg_sent_o),
      .count_o    ()
  );

  assign first_held       = out_beat_o.first && seg_sent_hold_i && !offered_q;
  assign out_valid_o      = emit_valid && !first_held;
  assign emit_ready       = out_ready_i && !first_held;
  assign frame_first      = out_valid_o && out_ready_i && out_beat_o.first;
  assign seg_sent_valid_o = frame_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) offered_q <= 1'b0;
    else offered_q <= out_valid_o && !out_ready_i;
  end

  // CONTEXT WRITE DRAIN
  // Segments decided after a write see its cancel and are dropped, and later
  // reads of its grants are not issued. The write is done once the frames
  // decided before it have left their MAC ports and the reads taken before it
  // have returned.
  logic     [EpochBits-1:0] epoch;
  tso_tag_t                 request_tag;
  // Only the number of the response tag is used here
  // verilator lint_off UNUSEDSIGNAL
  tso_tag_t                 response_tag;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    request_tag       = tso_tag_t'(issue_req.tag);
    request_tag.spare = epoch;
    rd_req_o          = issue_req;
    rd_req_o.tag      = request_tag;
  end

  assign response_tag = tso_tag_t'(rd_rsp_i.tag);

  flt_tso_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_ready_o (ctx_wr_ready_o),
      .write_i       (ctx_write),
      .write_conn_i  (ctx_wr_conn_i),
      .done_o        (ctx_done_o),
      .done_conn_o   (ctx_done_conn_o),
      .port_valid_i  (hdr_valid),
      .port_grant_i  (hdr_slot_q[HdrPipe-1]),
      .port_i        (hdr.port),
      .decide_i      (hdr_rd_en),
      .decide_grant_i(hdr_rd_addr),
      .port_left_i   (port_left_i),
      .epoch_o       (epoch),
      .read_taken_i  (rd_req_valid_o && rd_req_ready_i),
      .read_done_i   (rd_rsp_valid_i && rd_rsp_i.last),
      .read_epoch_i  (response_tag.spare)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  initial begin
    assert (CFG.conn_count >= 2 && CFG.conn_count == 2 ** ConnAddrBits && ConnAddrBits <= ConnBits)
    else $fatal(1, "flt_tso: conn_count must be a power of two up to 2^%0d", ConnBits);
    assert (BUF_BEATS == 2 ** BufAddrBits && BUF_BEATS >= 512 && BUF_BEATS <= BufBeats)
    else $fatal(1, "flt_tso: the transmit buffer must be 512 or %0d beats", BufBeats);
  end

  grant_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant_valid_i && !grant_ready_o |=> grant_valid_i && $stable(
      grant_i
  ));

  template_read_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tpl_rd_valid_o && !tpl_rd_ready_i |=> tpl_rd_valid_o && $stable(
      tpl_rd_conn_o
  ));

  template_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    intake_q == IN_TEMPLATE |-> tpl_rd_rsp_valid_i);

  trim_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(front_trim && seg_write));

  retire_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> seg_valid_q[retire_slot_q]);

  done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(drop && sent_slot_valid && drop_slot == sent_slot)
    && (!drop || seg_valid_q[drop_slot] && !seg_done_q[drop_slot])
    && (!sent_slot_valid || seg_valid_q[sent_slot] && !seg_done_q[sent_slot]));

  grant_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grants_used_q <= GrantCountBits'(GrantSlots));

  connection_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_valid_i |-> 32'(grant_i.conn.id) < CFG.conn_count)
    and (ctx_wr_valid_i |-> 32'(ctx_wr_conn_i) < CFG.conn_count));

  start_record_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (hdr_rd_en |-> start_room) and (frame_first |-> start_valid));

  first_offer_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o);

  resume_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resume_valid_i |-> 32'(resume_conn_i) < CFG.conn_count);

  idle_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !grant_ready_o && !ctx_wr_ready_o && !tpl_rd_valid_o && !rd_req_valid_o
                && !out_valid_o && !err_valid_o && !ctx_done_o && !ack_lookup_valid_o && !seg_sent_valid_o
                && !ack_sent_valid_o && !order_busy_o && !order_hold_o && !departed_valid_o);
`endif

endmodule
