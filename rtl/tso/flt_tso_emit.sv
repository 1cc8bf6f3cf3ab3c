// Segment headers by incremental update, and frames out of the transmit buffer.
module flt_tso_emit #(
    parameter type ack_answer_t = flt_tso_pkg::tso_ack_answer_t,
    parameter type ack_sent_t   = flt_tso_pkg::tso_ack_sent_t
) (
    input logic clk_i,
    input logic rst_ni,

    // SEGMENT TABLE AND STATUS
    input logic                         [flt_tso_pkg::SegSlots-1:0] seg_valid_i,
    input flt_tso_pkg::tso_seg_t        [flt_tso_pkg::SegSlots-1:0] seg_i,
    input flt_tso_pkg::tso_seg_status_t [flt_tso_pkg::SegSlots-1:0] status_i,

    // CANCELLED GRANTS
    output logic [flt_tso_pkg::GrantSlotBits-1:0] check_grant_o,  // grant of the segment being decided
    input logic cancelled_i,  // that grant is cancelled
    output flt_pkg::conn_id_t pause_conn_o,
    output logic pause_o,  // pause the connection

    // SND_UNA OF THAT GRANT
    input logic          una_known_i,
    input flt_pkg::seq_t una_i,

    // ACK NUMBER AND WINDOW FROM PLACEMENT
    input  logic               ack_lookup_ready_i,  // the lookup port is free in this cycle
    output logic               ack_lookup_valid_o,
    output flt_pkg::conn_ref_t ack_lookup_o,
    input  logic               ack_answer_valid_i,  // three cycles after the lookup
    input  ack_answer_t        ack_answer_i,
    output logic               ack_sent_valid_o,
    output ack_sent_t          ack_sent_o,

    // NEWEST TSVAL SENT ON THE CONNECTION, WITH THE ANSWER
    input flt_tso_pkg::tso_ts_answer_t ts_answer_i,

    // ORDER WITH PURE ACKS
    input  logic                      order_query_valid_i,  // head of the ACK generator queue
    input  flt_pkg::conn_ref_t        order_conn_i,
    input  flt_pkg::seq_t             order_ack_i,
    input  logic               [15:0] order_window_i,
    output logic                      order_busy_o,         // a decided frame has not started
    output logic                      order_hold_o,         // one of them is older than the query
    output logic                      departed_valid_o,     // a frame's first beat was taken
    output flt_pkg::conn_ref_t        departed_conn_o,
    output flt_pkg::seq_t             departed_ack_o,
    output logic               [15:0] departed_window_o,
    output logic               [15:0] departed_part_o,      // ACK number and window summed

    // FRAMES OF THE OTHER PATH WHOSE FIRST BEAT WAS TAKEN
    input logic                      passed_valid_i,
    input flt_pkg::conn_ref_t        passed_conn_i,
    input flt_pkg::seq_t             passed_ack_i,
    input logic               [15:0] passed_window_i,
    input logic               [15:0] passed_part_i,

    // TSVAL OF FRAMES OF THE OTHER PATH AND OF PURE ACKS WHOSE FIRST BEAT WAS TAKEN
    input  logic                      passed_ts_valid_i,
    input  flt_tso_pkg::tso_ts_sent_t passed_ts_i,
    output logic                      departed_ts_valid_o,
    output flt_tso_pkg::tso_ts_sent_t departed_ts_o,

    // HEADER TABLE READ
    output logic                                                   hdr_rd_en_o,    // segment sent
    output flt_pkg::seq_t                                          hdr_rd_seq_o,   // its first byte
    output logic                  [flt_tso_pkg::GrantSlotBits-1:0] hdr_rd_addr_o,
    input  flt_tso_pkg::tso_hdr_t                                  hdr_rd_data_i,

    // BUFFER READ
    output logic                                buf_rd_en_o,
    output logic [flt_tso_pkg::BufBeatBits-1:0] buf_rd_addr_o,
    input  logic [       flt_pkg::BeatBits-1:0] buf_rd_data_i,

    // SEGMENTS FINISHED, IN SLOT ORDER FOR EACH OUTPUT
    output logic                                drop_o,
    output logic [flt_tso_pkg::SegSlotBits-1:0] drop_slot_o,
    output logic                                sent_slot_valid_o,
    output logic [flt_tso_pkg::SegSlotBits-1:0] sent_slot_o,

    // READ ERRORS
    output logic                    err_valid_o,
    input  logic                    err_ready_i,
    output flt_tso_pkg::tso_error_t err_o,

    // FRAMES
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output flt_pkg::beat_t    out_beat_o,
    output logic              sent_o,
    output flt_pkg::conn_id_t sent_conn_o   // connection of the frame started
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  localparam int unsigned HdrBits = HdrBytes * 8;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned AccBits = 20;  // up to nine 16-bit terms
  localparam int unsigned SentDepth = 8;  // frames between preparation and their first beat

  typedef logic [SegSlotBits-1:0] slot_t;
  typedef logic [BufBeatBits-1:0] buf_index_t;

  function automatic logic [15:0] fold(logic [AccBits-1:0] sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, sum[15:0]} + 17'(sum[AccBits-1:16]);
    plus_one = sum[15:0] + 16'(sum[AccBits-1:16]) + 16'd1;
    return plain[16] ? plus_one : plain[15:0];
  endfunction

  function automatic logic [15:0] fold_invert(logic [AccBits-1:0] sum);
    return ~fold(sum);
  endfunction

  function automatic logic [15:0] checksum(logic [15:0] base, logic [15:0] part, logic [15:0] ts_sum);
    return ~fold(AccBits'(base) + AccBits'(part) + AccBits'(ts_sum));
  endfunction

  // DEPARTURE REPORTS
  // Reports of the other path and of pure ACKs are registered on entry,
  // because the compares and sums behind them do not fit after the input
  // delay. Every stage and record takes in the report of the cycle before.
  logic                 passed_valid_q;
  conn_ref_t            passed_conn_q;
  seq_t                 passed_ack_q;
  logic          [15:0] passed_window_q;
  logic          [15:0] passed_part_q;
  logic                 passed_ts_valid_q;
  tso_ts_sent_t         passed_ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_valid_q    <= 1'b0;
      passed_ts_valid_q <= 1'b0;
    end else begin
      passed_valid_q    <= passed_valid_i;
      passed_ts_valid_q <= passed_ts_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    passed_conn_q   <= passed_conn_i;
    passed_ack_q    <= passed_ack_i;
    passed_window_q <= passed_window_i;
    passed_part_q   <= passed_part_i;
    passed_ts_q     <= passed_ts_i;
  end

  function automatic logic ts_passes(conn_ref_t conn, logic ts_on, logic [31:0] ts_val);
    return passed_ts_valid_q && ts_on && passed_ts_q.conn == conn && ts_later(passed_ts_q.ts_val, ts_val);
  endfunction

  // Stores a network-order field at a byte offset of a wire-order header
  function automatic logic [HdrBits-1:0] put16(logic [HdrBits-1:0] bytes, int unsigned offset,
                                               logic [15:0] value);
    bytes[8*offset+:8]     = value[15:8];
    bytes[8*(offset+1)+:8] = value[7:0];
    return bytes;
  endfunction

  // DECISION
  // One segment at a time is decided and prepared, which takes six cycles
  // against at least 18 beats of the frame before it.
  slot_t           prep_slot_q;
  tso_seg_t        head;
  tso_seg_status_t head_status;
  logic            prep_busy;
  logic            prepared_q;
  logic            decide;
  logic            drop;
  logic            launch;
  logic            err_push;
  logic            err_in_ready;
  logic            sent_room;

  assign head = seg_i[prep_slot_q];
  assign head_status = status_i[prep_slot_q];
  assign check_grant_o = head.grant;
  assign pause_conn_o = head.conn.id;

  // A segment that snd_una has entered waits for the sum of the bytes below
  // it, and a drop waits for nothing.
  logic            front_checked;
  logic            front_trim;
  logic            front_ready;
  tso_seg_t        front_seg;
  logic     [15:0] front_sum;
  logic            head_drop;
  logic            head_wait;

  assign head_drop = head_status.error || cancelled_i;
  assign head_wait = !front_checked || front_trim && !front_ready;

  assign decide   = seg_valid_i[prep_slot_q] && head_status.ready && !prep_busy && !prepared_q
                    && ack_lookup_ready_i && sent_room
                    && (err_in_ready || !head_status.error || cancelled_i)
                    && (head_drop || !head_wait);
  assign drop = decide && head_drop;
  assign launch = decide && !drop;
  assign err_push = drop && head_status.error && !cancelled_i;
  assign pause_o = err_push;

  assign drop_o = drop;
  assign drop_slot_o = prep_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prep_slot_q <= '0;
    else if (decide) prep_slot_q <= prep_slot_q + slot_t'(1);
  end

  tso_error_t err_in;

  always_comb begin
    err_in      = '0;
    err_in.conn = head.conn;
    err_in.seq  = head.seq;
    err_in.resp = head_status.resp;
  end

  flt_fifo #(
      .T    (tso_error_t),
      .DEPTH(2)
  ) u_errors (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (err_push),
      .in_ready_o (err_in_ready),
      .in_data_i  (err_in),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_ready_i),
      .out_data_o (err_o),
      .count_o    ()
  );

  assign hdr_rd_en_o   = launch;
  assign hdr_rd_addr_o = head.grant;
  assign hdr_rd_seq_o  = front_trim ? front_seg.seq : head.seq;

  // FRONT TRIM
  logic       front_rd_en;
  buf_index_t front_rd_addr;
  logic       read_now;

  flt_tso_front u_front (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_slot_i  (prep_slot_q),
      .head_i       (head),
      .head_ready_i (seg_valid_i[prep_slot_q] && head_status.ready && !head_drop),
      .head_sum_i   (head_status.sum),
      .una_known_i  (una_known_i),
      .una_i        (una_i),
      .port_free_i  (!read_now),
      .buf_rd_en_o  (front_rd_en),
      .buf_rd_addr_o(front_rd_addr),
      .buf_rd_data_i(buf_rd_data_i),
      .checked_o    (front_checked),
      .trim_o       (front_trim),
      .trim_ready_o (front_ready),
      .trimmed_o    (front_seg),
      .trimmed_sum_o(front_sum)
  );

  // LOOKUP CONNECTION
  // The lookup's connection is selected by a one-hot copy of the decision
  // slot. The binary slot drives every field of the head, and its buffer tree
  // would otherwise lie on the path to the lookup port.
  logic [SegSlots-1:0] lookup_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lookup_slot_q <= SegSlots'(1);
    else if (decide) lookup_slot_q <= {lookup_slot_q[SegSlots-2:0], lookup_slot_q[SegSlots-1]};
  end

  always_comb begin
    logic [$bits(conn_ref_t)-1:0] conn;
    conn = '0;
    for (int unsigned s = 0; s < SegSlots; s++) begin
      conn |= seg_i[s].conn & {$bits(conn_ref_t){lookup_slot_q[s]}};
    end
    ack_lookup_o = conn_ref_t'(conn);
  end

  assign ack_lookup_valid_o = launch;

  // P1: LENGTHS, IP ID, PAYLOAD SUM
  logic            p1_valid_q;
  tso_seg_t        p1_seg_q;
  slot_t           p1_slot_q;
  logic     [15:0] p1_payload_q;
  logic            p1_swap_q;

  always_ff @(posedge clk_i) begin
    if (launch) begin
      p1_seg_q     <= front_trim ? front_seg : head;
      p1_slot_q    <= prep_slot_q;
      p1_payload_q <= front_trim ? front_sum : head_status.sum;
      // An odd first lane puts every payload byte in the other half of its word
      p1_swap_q    <= front_trim ? front_seg.send_lane[0] : head.send_lane[0];
    end
  end

  logic            p2_valid_q;
  tso_hdr_t        p2_hdr_q;
  tso_seg_t        p2_seg_q;
  slot_t           p2_slot_q;
  logic     [15:0] p2_tcp_len_q;
  logic     [15:0] p2_ip_id_q;
  logic     [15:0] p2_payload_q;
  logic     [13:0] p2_total_q;

  always_ff @(posedge clk_i) begin
    if (p1_valid_q) begin
      p2_hdr_q     <= hdr_rd_data_i;
      p2_seg_q     <= p1_seg_q;
      p2_slot_q    <= p1_slot_q;
      p2_tcp_len_q <= 16'(hdr_rd_data_i.tcp_bytes) + 16'(p1_seg_q.length);
      p2_ip_id_q   <= hdr_rd_data_i.ip_id + p1_seg_q.index;
      p2_payload_q <= p1_swap_q ? {p1_payload_q[7:0], p1_payload_q[15:8]} : p1_payload_q;
      p2_total_q   <= 14'(hdr_rd_data_i.length) + 14'(p1_seg_q.length);
    end
  end

  // P2: RFC 1624 UPDATES
  // The template sum was taken with these fields zero, so each update adds
  // the new value alone (the complement of zero is negative zero).
  logic [AccBits-1:0] tcp_terms_sum;
  logic [AccBits-1:0] tcp_terms_carry;

  always_comb begin
    logic [AccBits-1:0] terms[6];
    logic [AccBits-1:0] a;
    logic [AccBits-1:0] b;
    logic [AccBits-1:0] c;
    logic [AccBits-1:0] d;
    logic [AccBits-1:0] e;
    logic [AccBits-1:0] f;
    terms[0] = AccBits'(p2_hdr_q.tcp_sum);
    terms[1] = AccBits'(p2_seg_q.seq[31:16]);
    terms[2] = AccBits'(p2_seg_q.seq[15:0]);
    terms[3] = AccBits'(p2_tcp_len_q);
    terms[4] = AccBits'(p2_payload_q);
    terms[5] = p2_seg_q.last ? AccBits'(16'h0008) : '0;  // PSH on top of ACK
    a = terms[0] ^ terms[1] ^ terms[2];
    b = ((terms[0] & terms[1]) | (terms[0] & terms[2]) | (terms[1] & terms[2])) << 1;
    c = terms[3] ^ terms[4] ^ terms[5];
    d = ((terms[3] & terms[4]) | (terms[3] & terms[5]) | (terms[4] & terms[5])) << 1;
    e = a ^ b ^ c;
    f = ((a & b) | (a & c) | (b & c)) << 1;
    tcp_terms_sum = e ^ f ^ d;
    tcp_terms_carry = ((e & f) | (e & d) | (f & d)) << 1;
  end

  logic                   p3_valid_q;
  tso_hdr_t               p3_hdr_q;
  tso_seg_t               p3_seg_q;
  slot_t                  p3_slot_q;
  logic     [AccBits-1:0] p3_tcp_acc_q;
  logic     [       17:0] p3_ip_acc_q;
  logic     [       15:0] p3_ip_len_q;
  logic     [       15:0] p3_ip_id_q;
  logic     [       13:0] p3_total_q;

  always_ff @(posedge clk_i) begin
    if (p2_valid_q) begin
      p3_hdr_q     <= p2_hdr_q;
      p3_seg_q     <= p2_seg_q;
      p3_slot_q    <= p2_slot_q;
      p3_tcp_acc_q <= tcp_terms_sum + tcp_terms_carry;
      p3_ip_acc_q  <= 18'(p2_hdr_q.ip_sum) + 18'(p2_ip_id_q);
      p3_ip_len_q  <= p2_hdr_q.ipv6 ? p2_tcp_len_q : p2_tcp_len_q + 16'd20;
      p3_ip_id_q   <= p2_ip_id_q;
      p3_total_q   <= p2_total_q;
    end
  end

  // P3: ACK NUMBER AND WINDOW
  // Placement answers three cycles after the decision. Its values are
  // patched like the other fields, and the grant's are kept when it does
  // not answer for the generation, or has no window for it yet.
  logic        answer_used;
  seq_t        answer_ack;
  logic [15:0] answer_window;

  assign answer_used   = ack_answer_valid_i && ack_answer_i.match;
  assign answer_ack    = answer_used ? ack_answer_i.ack : p3_hdr_q.ack;
  assign answer_window = answer_used && ack_answer_i.known ? ack_answer_i.window : p3_hdr_q.window;

  // The TSval of the grant is raised to the newest one sent on the
  // connection, by the table's answer and by the reported first beats of
  // frames of the other path and of pure ACKs. The answer is registered and
  // compared in the next stage.
  logic        p3_ts_on;
  logic        p3_passed;
  logic [31:0] p3_ts_out;  // the grant's TSval taken out of the sum (RFC 1624)

  assign p3_ts_out = ~p3_hdr_q.ts_val;

  assign p3_ts_on = p3_hdr_q.tcp_bytes == 6'd32;
  assign p3_passed = ts_passes(p3_seg_q.conn, p3_ts_on, p3_hdr_q.ts_val);

  logic                   p3a_valid_q;
  tso_hdr_t               p3a_hdr_q;
  tso_seg_t               p3a_seg_q;
  slot_t                  p3a_slot_q;
  logic     [       17:0] p3a_ip_acc_q;
  logic     [       15:0] p3a_ip_len_q;
  logic     [       15:0] p3a_ip_id_q;
  logic     [       13:0] p3a_total_q;
  seq_t                   p3a_ack_q;
  logic     [       15:0] p3a_window_q;
  logic                   p3a_report_q;  // return the ACK sent to placement
  logic     [        3:0] p3a_tag_q;
  logic     [       15:0] p3a_base_q;  // TCP sum without the ACK number, window and TSval
  logic                   p3a_ts_on_q;
  logic     [       31:0] p3a_ts_q;
  logic                   p3a_answer_known_q;  // the table's TSval applies
  logic     [       31:0] p3a_answer_ts_q;

  always_ff @(posedge clk_i) begin
    if (p3_valid_q) begin
      p3a_hdr_q     <= p3_hdr_q;
      p3a_seg_q     <= p3_seg_q;
      p3a_slot_q    <= p3_slot_q;
      p3a_ip_acc_q  <= p3_ip_acc_q;
      p3a_ip_len_q  <= p3_ip_len_q;
      p3a_ip_id_q   <= p3_ip_id_q;
      p3a_total_q   <= p3_total_q;
      p3a_ack_q     <= answer_ack;
      p3a_window_q  <= answer_window;
      p3a_report_q  <= answer_used;
      p3a_tag_q     <= ack_answer_i.tag;
      p3a_base_q    <= fold(p3_tcp_acc_q + (p3_ts_on ? AccBits'(p3_ts_out[31:16])
                                                       + AccBits'(p3_ts_out[15:0]) : '0));
      p3a_ts_on_q   <= p3_ts_on;
      p3a_ts_q      <= p3_passed ? passed_ts_q.ts_val : p3_hdr_q.ts_val;
      p3a_answer_known_q <= p3_ts_on && ts_answer_i.known;
      p3a_answer_ts_q    <= ts_answer_i.ts_val;
    end
  end

  // P4: TSVAL, SUMS AND IP LENGTH
  logic                   p4_valid_q;
  // The last stage needs only part of the header and segment records
  // verilator lint_off UNUSEDSIGNAL
  tso_hdr_t               p4_hdr_q;
  tso_seg_t               p4_seg_q;
  // verilator lint_on UNUSEDSIGNAL
  slot_t                  p4_slot_q;
  logic     [AccBits-1:0] p4_ip_acc_q;
  logic     [       15:0] p4_ip_len_q;
  logic     [       15:0] p4_ip_id_q;
  logic     [       13:0] p4_total_q;
  seq_t                   p4_ack_q;
  logic     [       15:0] p4_window_q;
  logic                   p4_report_q;
  logic     [        3:0] p4_tag_q;
  logic     [       15:0] p4_base_q;
  logic     [       15:0] p4_part_q;
  logic                   p4_ts_on_q;
  logic     [       31:0] p4_ts_q;
  logic     [       15:0] p4_ts_sum_q;
  logic                   p3a_take_passed;
  logic                   p3a_take_answer;

  // The three TSvals are compared pairwise at once
  always_comb begin
    logic answer_over;
    logic passed_over;
    answer_over = p3a_answer_known_q && ts_later(p3a_answer_ts_q, p3a_ts_q);
    passed_over = ts_passes(p3a_seg_q.conn, p3a_ts_on_q, p3a_ts_q);
    p3a_take_passed = passed_over && (!answer_over || ts_later(passed_ts_q.ts_val, p3a_answer_ts_q));
    p3a_take_answer = answer_over && !p3a_take_passed;
  end

  always_ff @(posedge clk_i) begin
    if (p3a_valid_q) begin
      p4_ts_on_q    <= p3a_ts_on_q;
      p4_ts_q       <= p3a_take_passed ? passed_ts_q.ts_val : p3a_take_answer ? p3a_answer_ts_q : p3a_ts_q;
      p4_ts_sum_q   <= !p3a_ts_on_q ? '0 : p3a_take_passed ? passed_ts_q.ts_sum
                       : p3a_take_answer ? fold(AccBits'(p3a_answer_ts_q[31:16]) + AccBits'(p3a_answer_ts_q[15:0]))
                       : fold(AccBits'(p3a_ts_q[31:16]) + AccBits'(p3a_ts_q[15:0]));
      p4_hdr_q      <= p3a_hdr_q;
      p4_seg_q      <= p3a_seg_q;
      p4_slot_q     <= p3a_slot_q;
      p4_ip_acc_q   <= AccBits'(p3a_ip_acc_q) + AccBits'(p3a_ip_len_q);
      p4_ip_len_q   <= p3a_ip_len_q;
      p4_ip_id_q    <= p3a_ip_id_q;
      p4_total_q    <= p3a_total_q;
      p4_ack_q      <= p3a_ack_q;
      p4_window_q   <= p3a_window_q;
      p4_report_q   <= p3a_report_q;
      p4_tag_q      <= p3a_tag_q;
      p4_base_q     <= p3a_base_q;
      p4_part_q     <= fold(AccBits'(p3a_ack_q[31:16]) + AccBits'(p3a_ack_q[15:0]) + AccBits'(p3a_window_q));
    end
  end

  // P5: FIELDS INTO THE HEADER
  logic [HdrBits-1:0] patched;

  always_comb begin
    int unsigned l3;
    int unsigned tcp;
    l3 = 0;
    tcp = 0;
    patched = p4_hdr_q.bytes;
    for (int unsigned tags = 0; tags < 3; tags++) begin
      l3 = 14 + 4 * tags;
      if (p4_hdr_q.l3_offset == 5'(l3)) begin
        if (p4_hdr_q.ipv6) begin
          tcp = l3 + 40;
          patched = put16(patched, l3 + 4, p4_ip_len_q);
        end else begin
          tcp = l3 + 20;
          patched = put16(patched, l3 + 2, p4_ip_len_q);
          patched = put16(patched, l3 + 4, p4_ip_id_q);
          patched = put16(patched, l3 + 10, fold_invert(p4_ip_acc_q));
        end
        patched = put16(patched, tcp + 4, p4_seg_q.seq[31:16]);
        patched = put16(patched, tcp + 6, p4_seg_q.seq[15:0]);
        patched = put16(patched, tcp + 8, p4_ack_q[31:16]);
        patched = put16(patched, tcp + 10, p4_ack_q[15:0]);
        patched = put16(patched, tcp + 14, p4_window_q);
        patched[8*(tcp+13)+:8] = p4_seg_q.last ? 8'h18 : 8'h10;
      end
    end
  end

  // Frame shape: out beat k takes payload from buffer beats k - shift - 1
  // and k - shift, with the second moved up by lane_shift lanes.
  typedef struct packed {
    logic [HdrBits-1:0]     bytes;
    logic [6:0]             hdr_length;
    logic [8:0]             beats_m1;      // frame beats minus one
    logic [5:0]             last_bytes;
    logic [1:0]             shift;         // whole beats of header ahead of the payload
    logic [4:0]             lane_shift;
    buf_index_t             buf_start;
    logic [SegBeatBits-1:0] buf_beats_m1;
    port_t                  port;
    slot_t                  slot;
  } frame_t;

  frame_t prepared_d;
  frame_t prepared_q_data;
  logic [6:0] delta;

  assign delta = p4_hdr_q.length - 7'(p4_seg_q.send_lane);

  always_comb begin
    prepared_d              = '0;
    prepared_d.bytes        = patched;
    prepared_d.hdr_length   = p4_hdr_q.length;
    prepared_d.beats_m1     = 9'((p4_total_q - 14'd1) >> 5);
    prepared_d.last_bytes   = p4_total_q[4:0] == 5'd0 ? 6'd32 : 6'(p4_total_q[4:0]);
    prepared_d.shift        = delta[6:5];
    prepared_d.lane_shift   = delta[4:0];
    prepared_d.buf_start    = p4_seg_q.buf_start + buf_index_t'(p4_seg_q.skip_beats);
    prepared_d.buf_beats_m1 = p4_seg_q.beats_m1 - p4_seg_q.skip_beats;
    prepared_d.port         = p4_hdr_q.port;
    prepared_d.slot         = p4_slot_q;
  end

  // PREPARATION VALIDS
  logic release_prepared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      p3_valid_q  <= 1'b0;
      p3a_valid_q <= 1'b0;
      p4_valid_q  <= 1'b0;
      prepared_q  <= 1'b0;
    end else begin
      p1_valid_q  <= launch;
      p2_valid_q  <= p1_valid_q;
      p3_valid_q  <= p2_valid_q;
      p3a_valid_q <= p3_valid_q;
      p4_valid_q  <= p3a_valid_q;
      if (p4_valid_q) prepared_q <= 1'b1;
      else if (release_prepared) prepared_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p4_valid_q) prepared_q_data <= prepared_d;
  end

  assign prep_busy = p1_valid_q || p2_valid_q || p3_valid_q || p3a_valid_q || p4_valid_q;

  // ACK SENT
  // Each prepared frame keeps its ACK number and window here until its first
  // beat is taken, and the record then goes back to placement.
  typedef struct packed {
    logic        report;
    conn_ref_t   conn;
    seq_t        answer;  // placement's ACK number, returned with its tag
    seq_t        ack;     // ACK number and window for the wire
    logic [15:0] window;
    logic [3:0]  tag;
    logic [15:0] base;     // TCP sum without the ACK number, window and TSval
    logic [15:0] part;     // ACK number and window summed
    logic        ts_on;
    logic [31:0] ts_val;
    logic [15:0] ts_sum;   // TSval summed
    logic [15:0] base_ts;  // base and TSval summed
    logic [5:0]  tcp;      // TCP header offset
  } sent_ack_t;

  localparam int unsigned SentPtrBits = $clog2(SentDepth);

  sent_ack_t                   sent_q      [SentDepth];
  logic      [  SentDepth-1:0] sent_used_q;
  logic      [SentPtrBits-1:0] sent_head_q;
  logic      [SentPtrBits-1:0] sent_tail_q;
  logic                        sent_valid;
  logic                        first_taken;

  assign sent_valid  = sent_used_q[sent_head_q];
  assign sent_room   = !sent_used_q[sent_tail_q];
  assign first_taken = out_valid_o && out_ready_i && out_beat_o.first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_used_q <= '0;
      sent_head_q <= '0;
      sent_tail_q <= '0;
    end else begin
      if (first_taken) begin
        sent_used_q[sent_head_q] <= 1'b0;
        sent_head_q <= sent_head_q + 1'b1;
      end
      if (p4_valid_q) begin
        sent_used_q[sent_tail_q] <= 1'b1;
        sent_tail_q <= sent_tail_q + 1'b1;
      end
    end
  end

  // OVERTAKEN BY THE OTHER PATH
  // The egress sends retransmissions first, so a frame of the other path
  // decided later, with newer values, can leave first. A waiting record of
  // the connection then takes those values, and the header is patched on its
  // way out with the checksum updated by RFC 1624. The report is registered
  // here two cycles after the other frame's first beat, which is when this
  // frame's first beat can follow it, so that beat takes the report's ACK
  // fields directly.
  // A frame of the other path or a pure ACK with a later TSval raises the
  // record's TSval in the same way. Such a frame has at least three beats,
  // so its report reaches the record before the next first beat.
  logic [SentDepth-1:0] overtaken;
  logic [SentDepth-1:0] ts_overtaken;
  logic [5:0] p4_tcp;
  logic p4_passed;
  logic [15:0] p4_ts_sum;

  assign p4_tcp = 6'(p4_hdr_q.l3_offset) + (p4_hdr_q.ipv6 ? 6'd40 : 6'd20);
  assign p4_passed = ts_passes(p4_seg_q.conn, p4_ts_on_q, p4_ts_q);
  assign p4_ts_sum = p4_passed ? passed_ts_q.ts_sum : p4_ts_sum_q;

  always_comb begin
    for (int unsigned i = 0; i < SentDepth; i++) begin
      overtaken[i] = sent_used_q[i] && passed_valid_q && passed_conn_q == sent_q[i].conn
                     && ack_fields_ahead(passed_ack_q, passed_window_q, sent_q[i].ack,
                                         sent_q[i].window);
      ts_overtaken[i] = sent_used_q[i] && ts_passes(sent_q[i].conn, sent_q[i].ts_on, sent_q[i].ts_val);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < SentDepth; i++) begin
      if (p4_valid_q && sent_tail_q == SentPtrBits'(i)) begin
        sent_q[i] <= '{
            report: p4_report_q,
            conn: p4_seg_q.conn,
            answer: p4_ack_q,
            ack: p4_ack_q,
            window: p4_window_q,
            tag: p4_tag_q,
            base: p4_base_q,
            part: p4_part_q,
            ts_on: p4_ts_on_q,
            ts_val: p4_passed ? passed_ts_q.ts_val : p4_ts_q,
            ts_sum: p4_ts_sum,
            base_ts: fold(AccBits'(p4_base_q) + AccBits'(p4_ts_sum)),
            tcp: p4_tcp
        };
      end else begin
        if (overtaken[i]) begin
          sent_q[i].ack    <= passed_ack_q;
          sent_q[i].window <= passed_window_q;
          sent_q[i].part   <= passed_part_q;
        end
        if (ts_overtaken[i]) begin
          sent_q[i].ts_val  <= passed_ts_q.ts_val;
          sent_q[i].ts_sum  <= passed_ts_q.ts_sum;
          sent_q[i].base_ts <= fold(AccBits'(sent_q[i].base) + AccBits'(passed_ts_q.ts_sum));
        end
      end
    end
  end

  // FIELDS OF THE FRAME STARTING
  // Both checksums are formed ahead of the select, to keep the compare of the
  // report off the adder.
  // verilator lint_off UNUSEDSIGNAL
  sent_ack_t   head_record;  // its TCP sum is used only with the TSval in it
  // verilator lint_on UNUSEDSIGNAL
  logic        head_overtaken;
  seq_t        head_ack;
  logic [15:0] head_window;
  logic [15:0] head_part;
  logic [15:0] head_csum;

  assign head_record    = sent_q[sent_head_q];
  assign head_overtaken = overtaken[sent_head_q];
  assign head_ack       = head_overtaken ? passed_ack_q : head_record.ack;
  assign head_window    = head_overtaken ? passed_window_q : head_record.window;
  assign head_part      = head_overtaken ? passed_part_q : head_record.part;
  assign head_csum      = head_overtaken ? checksum(head_record.base_ts, passed_part_q, '0)
                                         : checksum(head_record.base_ts, head_record.part, '0);

  // HEADER PATCH
  // The ACK number, window, checksum and TSval of the record are written over
  // beats 1 and 2 as they leave, which covers every header layout.
  logic  [            1:0] out_index_q;  // beat of the frame at the output, 3 past the patch
  logic  [ 2*BeatBits-1:0] patch_data_q;
  logic  [2*BeatBytes-1:0] patch_lanes_q;
  beat_t                   queued_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_index_q <= '0;
    else if (out_valid_o && out_ready_i) begin
      if (out_beat_o.last) out_index_q <= '0;
      else if (out_index_q != 2'd3) out_index_q <= out_index_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_taken) begin
      logic [159:0] field;  // bytes 8 to 27 of the TCP header, byte 8 in bits [7:0]
      logic [  6:0] shift;
      logic [ 19:0] lanes;
      field = {
        head_record.ts_val[7:0],
        head_record.ts_val[15:8],
        head_record.ts_val[23:16],
        head_record.ts_val[31:24],
        48'h0,
        head_csum[7:0],
        head_csum[15:8],
        head_window[7:0],
        head_window[15:8],
        16'h0,
        head_ack[7:0],
        head_ack[15:8],
        head_ack[23:16],
        head_ack[31:24]
      };
      lanes = {head_record.ts_on ? 4'hf : 4'h0, 6'h0, 10'b11_1100_1111};
      shift = 7'(head_record.tcp) + 7'd8 - 7'(BeatBytes);
      patch_data_q  <= (2 * BeatBits)'(field) << (8 * shift);
      patch_lanes_q <= (2 * BeatBytes)'(lanes) << shift;
    end
  end

  always_comb begin
    logic [ BeatBits-1:0] patch_beat;
    logic [BeatBytes-1:0] patch_lanes;
    patch_beat  = out_index_q == 2'd2 ? patch_data_q[BeatBits+:BeatBits] : patch_data_q[BeatBits-1:0];
    patch_lanes = out_index_q == 2'd2 ? patch_lanes_q[BeatBytes+:BeatBytes] : patch_lanes_q[BeatBytes-1:0];
    if (out_index_q != 2'd1 && out_index_q != 2'd2) patch_lanes = '0;
    out_beat_o = queued_beat;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (patch_lanes[i]) out_beat_o.data[8*i+:8] = patch_beat[8*i+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ack_sent_valid_o <= 1'b0;
    else ack_sent_valid_o <= first_taken && head_record.report;
  end

  always_ff @(posedge clk_i) begin
    if (first_taken) begin
      ack_sent_o      <= '0;
      ack_sent_o.conn <= head_record.conn;
      ack_sent_o.ack  <= head_record.answer;
      ack_sent_o.tag  <= head_record.tag;
      sent_conn_o     <= head_record.conn.id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departed_valid_o    <= 1'b0;
      departed_ts_valid_o <= 1'b0;
    end else begin
      departed_valid_o    <= first_taken;
      departed_ts_valid_o <= first_taken && head_record.ts_on;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_taken) begin
      departed_ts_o <= '{conn: head_record.conn, ts_val: head_record.ts_val, ts_sum: head_record.ts_sum};
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_taken) begin
      departed_conn_o   <= head_record.conn;
      departed_ack_o    <= head_ack;
      departed_window_o <= head_window;
      departed_part_o   <= head_part;
    end
  end

  // ORDER WITH PURE ACKS
  // A frame carries the ACK number and window read when it was decided, and
  // pure ACKs overtake it at the egress. flt_ackgen therefore holds a pure
  // ACK of the same connection with a newer ACK number, or the same number
  // and a larger window, until every such frame has started. Frames still
  // waiting for their answer are left out because they were decided after
  // any pure ACK at the queue head was released.
  // The order of flt_pkg::ack_fields_ahead, with the equality taken from the
  // operands rather than from the difference, which keeps a zero test off the
  // subtract on this input path.
  function automatic logic query_ahead(seq_t ack, logic [15:0] window);
    // verilator lint_off UNUSEDSIGNAL
    seq_t ahead;  // only its sign is used
    // verilator lint_on UNUSEDSIGNAL
    ahead = order_ack_i - ack;
    return order_ack_i == ack ? order_window_i > window : !ahead[31];
  endfunction

  function automatic logic newer(conn_ref_t conn, seq_t ack, logic [15:0] window);
    return order_conn_i == conn && query_ahead(ack, window);
  endfunction

  // The answer stage is compared with the answer's values and with the
  // grant's, and the result is chosen afterwards, to keep the answer's select
  // off the compare.
  logic answer_newer;
  logic hold;

  always_comb begin
    logic answer_ahead;
    logic mixed_ahead;
    logic grant_ahead;
    answer_ahead = query_ahead(ack_answer_i.ack, ack_answer_i.window);
    mixed_ahead  = query_ahead(ack_answer_i.ack, p3_hdr_q.window);
    grant_ahead  = query_ahead(p3_hdr_q.ack, p3_hdr_q.window);
    answer_newer = order_conn_i == p3_seg_q.conn
                   && (!answer_used ? grant_ahead : ack_answer_i.known ? answer_ahead : mixed_ahead);
  end

  always_comb begin
    hold = p3_valid_q && answer_newer ||
        p3a_valid_q && newer(p3a_seg_q.conn, p3a_ack_q, p3a_window_q) ||
        p4_valid_q && newer(p4_seg_q.conn, p4_ack_q, p4_window_q);
    for (int unsigned i = 0; i < SentDepth; i++) begin
      hold |= sent_used_q[i] && newer(sent_q[i].conn, sent_q[i].ack, sent_q[i].window);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_busy_o <= 1'b0;
      order_hold_o <= 1'b0;
    end else begin
      order_busy_o <= p3_valid_q || p3a_valid_q || p4_valid_q || sent_used_q != '0;
      order_hold_o <= order_query_valid_i && hold;
    end
  end

  // STREAM
  logic                           active_q;
  logic                           started_q;  // this prepared frame is being streamed
  logic        [             8:0] beat_q;  // out beat
  logic signed [            10:0] source_q;  // buffer beat of the segment, may be negative
  logic        [             8:0] frame_beats_m1_q;
  logic        [             5:0] last_bytes_q;
  logic        [             4:0] lane_shift_q;
  buf_index_t                     buf_start_q;
  logic        [ SegBeatBits-1:0] buf_beats_m1_q;
  port_t                          port_q;
  slot_t                          slot_q;
  logic        [OutCountBits-1:0] out_count;
  logic                           s1_valid_q;
  logic                           credit;
  logic                           issue;
  logic                           issue_last;
  logic                           start;

  assign credit           = 32'(out_count) + 32'(s1_valid_q) < OutDepth;
  assign start            = !active_q && prepared_q && !started_q;
  assign issue            = active_q && credit;
  assign issue_last       = issue && beat_q == frame_beats_m1_q;
  assign read_now         = issue && source_q >= 0 && source_q <= $signed({2'b0, buf_beats_m1_q});

  // The header stays in the prepared register until its last beat has been issued.
  assign release_prepared = started_q && (issue && (beat_q == 9'd2 || issue_last) || !active_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      started_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (start) begin
        active_q  <= 1'b1;
        started_q <= 1'b1;
        beat_q    <= '0;
      end else if (issue) begin
        beat_q <= beat_q + 9'd1;
        if (issue_last) active_q <= 1'b0;
      end
      if (release_prepared) started_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      source_q         <= -11'(prepared_q_data.shift);
      frame_beats_m1_q <= prepared_q_data.beats_m1;
      last_bytes_q     <= prepared_q_data.last_bytes;
      lane_shift_q     <= prepared_q_data.lane_shift;
      buf_start_q      <= prepared_q_data.buf_start;
      buf_beats_m1_q   <= prepared_q_data.buf_beats_m1;
      port_q           <= prepared_q_data.port;
      slot_q           <= prepared_q_data.slot;
    end else if (issue) begin
      source_q <= source_q + 11'sd1;
    end
  end

  assign buf_rd_en_o       = read_now || front_rd_en;
  assign buf_rd_addr_o     = read_now ? buf_start_q + buf_index_t'(source_q) : front_rd_addr;

  assign sent_slot_valid_o = issue_last;
  assign sent_slot_o       = slot_q;

  // Header lanes of the beat, taken while the prepared register still holds them
  logic [ BeatBits-1:0] header_beat;
  logic [BeatBytes-1:0] header_lanes;

  always_comb begin
    logic [9:0] header_left;
    header_beat  = '0;
    header_lanes = '0;
    header_left  = 10'(prepared_q_data.hdr_length) - {beat_q[4:0], 5'd0};
    if (beat_q < 9'd3) begin
      header_beat = prepared_q_data.bytes[BeatBits*beat_q[1:0]+:BeatBits];
      if (!header_left[9]) begin
        header_lanes = header_left >= 10'd32 ? '1 : ~({BeatBytes{1'b1}} << header_left[4:0]);
      end
    end
  end

  // S1: ALIGN AND MERGE
  logic                  s1_read_q;
  logic                  s1_first_q;
  logic                  s1_last_q;
  logic  [          5:0] s1_bytes_q;
  logic  [          4:0] s1_shift_q;
  logic  [ BeatBits-1:0] s1_header_q;
  logic  [BeatBytes-1:0] s1_header_lanes_q;
  port_t                 s1_port_q;
  logic  [ BeatBits-1:0] previous_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= issue;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      s1_read_q         <= read_now;
      s1_first_q        <= beat_q == '0;
      s1_last_q         <= issue_last;
      s1_bytes_q        <= issue_last ? last_bytes_q : 6'(BeatBytes);
      s1_shift_q        <= lane_shift_q;
      s1_header_q       <= header_beat;
      s1_header_lanes_q <= header_lanes;
      s1_port_q         <= port_q;
    end
    if (s1_valid_q && s1_read_q) previous_q <= buf_rd_data_i;
  end

  logic  [BeatBits-1:0] current;
  logic  [BeatBits-1:0] aligned;
  beat_t                out_in;

  assign current = s1_read_q ? buf_rd_data_i : '0;

  always_comb begin
    aligned = BeatBits'({current, previous_q} >> (8 * (6'd32 - 6'(s1_shift_q))));
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (s1_header_lanes_q[i]) aligned[8*i+:8] = s1_header_q[8*i+:8];
    end
    out_in       = '0;
    out_in.data  = aligned;
    out_in.bytes = s1_bytes_q;
    out_in.first = s1_first_q;
    out_in.last  = s1_last_q;
    out_in.port  = s1_port_q;
  end

  // OUTPUT QUEUE
  // Reads are issued only with room for their beat, so a frame that has
  // started never waits for the buffer and leaves without a gap.
  logic out_in_ready;

  flt_fifo #(
      .T    (beat_t),
      .DEPTH(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (s1_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (queued_beat),
      .count_o    (out_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sent_o <= 1'b0;
    else sent_o <= out_valid_o && out_ready_i && out_beat_o.first;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_frame_q <= 1'b0;
    else if (out_valid_o && out_ready_i) in_frame_q <= !out_beat_o.last;
  end

  output_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat_o
  ));

  output_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_ready_i && !out_beat_o.last |=> out_valid_o);

  output_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o |-> out_beat_o.first == !in_frame_q
                    && (out_beat_o.last || out_beat_o.bytes == 6'(BeatBytes)));

  out_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid_q |-> out_in_ready);

  error_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_push |-> err_in_ready);

  ack_answer_on_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    p3_valid_q |-> ack_answer_valid_i && ack_answer_i.conn == p3_seg_q.conn);

  lookup_slot_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_slot_q == SegSlots'(1) << prep_slot_q);

  ack_answer_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_answer_valid_i |-> p3_valid_q);

  sent_record_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (p4_valid_q |-> sent_room) and (first_taken |-> sent_valid));

  sent_records_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_used_q != '0 |-> sent_used_q[sent_head_q]);

  ts_report_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_taken |-> !ts_overtaken[sent_head_q]);

  prepared_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p4_valid_q |-> !prepared_q);

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid_o && !err_valid_o && !drop_o);
`endif

endmodule
