// ACK generator with the per-connection header templates.
module flt_ackgen #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter int unsigned QUEUE_DEPTH = 16,  // waiting requests
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input logic clk_i,
    input logic rst_ni,

    // ACK REQUESTS
    input  logic              req_valid_i,
    output logic              req_ready_o,
    input  flt_pkg::ack_req_t req_i,

    // TEMPLATE WRITE
    input  logic                   tpl_wr_valid_i,
    output logic                   tpl_wr_ready_o,
    input  flt_pkg::conn_id_t      tpl_wr_conn_i,
    input  flt_pkg::ack_template_t tpl_wr_data_i,

    // TEMPLATE READ
    input  logic                   tpl_rd_valid_i,
    output logic                   tpl_rd_ready_o,
    input  flt_pkg::conn_id_t      tpl_rd_conn_i,
    output logic                   tpl_rd_rsp_valid_o,
    output flt_pkg::ack_template_t tpl_rd_rsp_data_o,

    // ORDER WITH DATA SEGMENTS
    output logic order_query_valid_o,  // queue head, to the segmentation paths
    output flt_pkg::conn_ref_t order_conn_o,
    output flt_pkg::seq_t order_ack_o,
    output logic [15:0] order_window_o,
    input logic order_busy_i,  // a decided data segment has not started
    input logic order_hold_i,  // hold the head seen in the previous cycle
    input logic [1:0] departed_valid_i,  // data segments whose first beat was taken
    input flt_pkg::conn_ref_t [1:0] departed_conn_i,
    input flt_pkg::seq_t [1:0] departed_ack_i,
    input logic [1:0][15:0] departed_window_i,
    input logic [1:0][15:0] departed_part_i,  // ACK number and window summed
    input logic [1:0] departed_ts_valid_i,  // those segments carry a TSval
    input logic [1:0][31:0] departed_ts_i,

    // ACK FRAMES
    output logic           out_valid_o,
    input  logic           out_ready_i,
    output flt_pkg::beat_t out_beat_o,

    // TSVAL OF THE FRAMES WHOSE FIRST BEAT WAS TAKEN
    output logic                      ts_sent_valid_o,
    output flt_pkg::conn_ref_t        ts_sent_conn_o,
    output logic               [31:0] ts_sent_val_o,
    output logic               [15:0] ts_sent_sum_o,    // the two halves summed

    // DRAIN
    input  logic [CFG.num_ports-1:0] left_i,    // last beat of an ACK frame taken by the MAC
    output logic                     drained_o, // frames issued up to the last template write have left

    // EVENTS
    output logic sent_o,       // frame started
    output logic stale_o,      // request dropped for a stale generation
    output logic coalesced_o,  // waiting request replaced by a newer one
    output logic superseded_o  // waiting request dropped behind a newer data segment
);

  import flt_pkg::*;

  localparam int unsigned FrameDepth = 4;
  localparam int unsigned FrameBeats = 4;
  localparam int unsigned FrameBits = FrameBeats * BeatBits;
  localparam int unsigned CreditBits = $clog2(FrameDepth + 1);

  typedef struct packed {
    logic [FrameBits-1:0] data;
    logic [2:0]           beats;
    logic [5:0]           last_bytes;
    port_t                port;
  } frame_t;

  // One's-complement add with the end-around carry. The carries come from a
  // prefix tree, because the flow maps a plain add and the increment after it
  // to two ripple chains.
  function automatic logic [15:0] add_fold(logic [15:0] a, logic [15:0] b);
    logic [15:0] generated;
    logic [15:0] propagated;
    logic [15:0] carry;
    generated  = a & b;
    propagated = a ^ b;
    for (int unsigned span = 1; span < 16; span *= 2) begin
      for (int unsigned i = 15; i >= span; i--) begin
        generated[i]  = generated[i] | propagated[i] & generated[i-span];
        propagated[i] = propagated[i] & propagated[i-span];
      end
    end
    carry[0] = generated[15];
    for (int unsigned i = 1; i < 16; i++) begin
      carry[i] = generated[i-1] | propagated[i-1] & generated[15];
    end
    return a ^ b ^ carry;
  endfunction

  // RUN FLAG
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // DEPARTURES
  // The records are registered before any compare, so every follow below sees
  // a departure one cycle after the port reports it. Only the first beat of a
  // queued frame looks at the records as they arrive (see the serializer).
  logic      [1:0]       departed_valid_q;
  conn_ref_t [1:0]       departed_conn_q;
  seq_t      [1:0]       departed_ack_q;
  logic      [1:0][15:0] departed_window_q;
  logic      [1:0][15:0] departed_part_q;
  logic      [1:0]       departed_ts_valid_q;
  logic      [1:0][31:0] departed_ts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departed_valid_q    <= '0;
      departed_ts_valid_q <= '0;
    end else begin
      departed_valid_q    <= departed_valid_i;
      departed_ts_valid_q <= departed_ts_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    departed_conn_q   <= departed_conn_i;
    departed_ack_q    <= departed_ack_i;
    departed_window_q <= departed_window_i;
    departed_part_q   <= departed_part_i;
    departed_ts_q     <= departed_ts_i;
  end

  // REQUEST QUEUE
  logic     head_valid;
  logic     head_ready;
  ack_req_t head;
  logic     head_superseded;
  logic     head_drop;
  logic     ram_write;  // template write, which also clears the connection's sent values

  flt_ackgen_queue #(
      .CFG  (CFG),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (req_valid_i),
      .in_ready_o       (req_ready_o),
      .in_req_i         (req_i),
      .out_valid_o      (head_valid),
      .out_ready_i      (head_ready),
      .out_req_o        (head),
      .out_superseded_o (head_superseded),
      .coming_valid_i   (departed_valid_i),
      .coming_conn_i    (departed_conn_i),
      .departed_valid_i (departed_valid_q),
      .departed_conn_i  (departed_conn_q),
      .departed_ack_i   (departed_ack_q),
      .departed_window_i(departed_window_q),
      .departed_ts_valid_i(departed_ts_valid_q),
      .departed_ts_i    (departed_ts_q),
      .clear_valid_i    (ram_write),
      .clear_conn_i     (tpl_wr_conn_i),
      .coalesced_o      (coalesced_o)
  );

  // ORDER WITH DATA SEGMENTS
  // A data segment may wait behind other frames with the ACK number and window
  // it was decided with, and a pure ACK released after that must not pass it.
  // The segmentation paths answer for the head one cycle late, so while they
  // hold any decided segment the head is issued only after it has stayed the
  // same for a cycle and was not held.
  logic             seen_valid_q;
  conn_ref_t        seen_conn_q;
  seq_t             seen_ack_q;
  logic      [15:0] seen_window_q;
  logic             settled;
  logic             ordered;

  assign order_query_valid_o = head_valid && !head_superseded;
  assign order_conn_o = head.conn;
  assign order_ack_o = head.ack;
  assign order_window_o = head.window;
  assign settled = seen_valid_q && head.conn == seen_conn_q && head.ack == seen_ack_q
                   && head.window == seen_window_q;
  assign ordered = !order_busy_i || settled && !order_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_valid_q <= 1'b0;
    else seen_valid_q <= head_valid;
  end

  always_ff @(posedge clk_i) begin
    seen_conn_q   <= head.conn;
    seen_ack_q    <= head.ack;
    seen_window_q <= head.window;
  end

  // READ ARBITRATION
  // Round robin between ACK issue and the template read port. A request is
  // issued only with a frame credit, so the pipeline never stalls.
  logic [CreditBits-1:0] inflight_q;
  logic                  ack_want;
  logic                  credit_free;
  logic                  ack_grant;
  logic                  read_grant;
  logic                  read_first_q;
  logic                  frame_done;
  logic                  frame_stale;

  assign credit_free    = inflight_q < CreditBits'(FrameDepth);
  assign head_drop      = run_q && head_valid && head_superseded;
  assign ack_want       = run_q && head_valid && !head_superseded && ordered && credit_free;
  assign tpl_rd_ready_o = run_q && (!ack_want || read_first_q);
  assign read_grant     = tpl_rd_valid_i && tpl_rd_ready_o;
  assign ack_grant      = ack_want && !read_grant;
  assign head_ready     = ack_grant || head_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q <= 1'b0;
      inflight_q   <= '0;
    end else begin
      if (ack_grant) read_first_q <= 1'b1;
      else if (read_grant) read_first_q <= 1'b0;
      inflight_q <= inflight_q + CreditBits'(ack_grant) - CreditBits'(frame_stale)
                    - CreditBits'(frame_done);
    end
  end

  // TEMPLATE RAM
  logic          ram_read;
  ack_template_t ram_data;

  assign tpl_wr_ready_o = run_q;
  assign ram_read       = ack_grant || read_grant;
  assign ram_write      = tpl_wr_valid_i && tpl_wr_ready_o;

  flt_ram_1r1w #(
      .DEPTH(CFG.conn_count),
      .WIDTH($bits(ack_template_t))
  ) u_templates (
      .clk_i    (clk_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(ack_grant ? head.conn.id[AddrBits-1:0] : tpl_rd_conn_i[AddrBits-1:0]),
      .rd_data_o(ram_data),
      .wr_en_i  (ram_write),
      .wr_addr_i(tpl_wr_conn_i[AddrBits-1:0]),
      .wr_data_i(tpl_wr_data_i)
  );

  // PASSED ON THE WAY OUT
  // A request issued into the pipeline can still be passed by a data segment
  // of its connection, for example while its frame waits behind a frame for
  // a port without credit. Its fields follow the departures up to the moment
  // its first beat goes to the output register. Before the frame is built the
  // request itself changes, and after that the frame is patched on its way
  // out (RFC 1624). A later TSval of such a segment is taken in the same way.
  typedef struct packed {
    flt_ackgen_pkg::ack_fields_t fields;
    logic                        drop;
    logic                        raised;    // fields changed after the frame was built
    logic [15:0]                 part;      // ACK number and window summed
    logic                        ts_on;     // from the template
  } track_t;

  typedef struct packed {
    logic        drop;
    logic        raise;
    logic        path;
    logic        ts_raise;
    logic [31:0] ts_val;
  } hit_t;

  function automatic hit_t hit_of(flt_ackgen_pkg::ack_fields_t fields);
    // Only the flags and the path are read
    // verilator lint_off UNUSEDSIGNAL
    flt_ackgen_pkg::passed_t    result;
    // verilator lint_on UNUSEDSIGNAL
    flt_ackgen_pkg::ts_passed_t ts_result;
    hit_t                       hit;
    result = flt_ackgen_pkg::passed(fields, departed_valid_q, departed_conn_q, departed_ack_q,
                                    departed_window_q);
    ts_result = flt_ackgen_pkg::ts_passed(fields, departed_ts_valid_q, departed_conn_q,
                                          departed_ts_q);
    hit.drop     = result.drop;
    hit.raise    = result.raise;
    hit.path     = result.path;
    hit.ts_raise = ts_result.raise;
    hit.ts_val   = ts_result.ts_val;
    return hit;
  endfunction

  // The ACK fields of a raise come from the records given, those of the
  // compare or, in the frame queue, the same records a cycle later
  function automatic track_t apply(track_t track, hit_t hit, seq_t [1:0] ack,
                                   logic [1:0][15:0] window, logic [1:0][15:0] part);
    if (hit.raise) begin
      track.fields.ack    = ack[hit.path];
      track.fields.window = window[hit.path];
      track.raised        = 1'b1;
      track.part          = part[hit.path];
    end
    if (hit.ts_raise) begin
      track.fields.ts_val = hit.ts_val;
      track.raised        = 1'b1;
    end
    if (hit.drop) track.drop = 1'b1;
    return track;
  endfunction

  function automatic track_t follow(track_t track);
    return apply(track, hit_of(track.fields), departed_ack_q, departed_window_q, departed_part_q);
  endfunction

  function automatic track_t track_of(ack_req_t request, logic drop);
    track_t track;
    track          = '0;
    track.fields   = flt_ackgen_pkg::fields_of(request);
    track.drop     = drop;
    track.part     = add_fold(add_fold(request.ack[31:16], request.ack[15:0]), request.window);
    return track;
  endfunction

  // TEMPLATE CAPTURE
  // One register holds the read word for both users, so a port response is
  // valid for its one cycle only.
  logic          issue_valid_q;
  logic          read_valid_q;
  ack_req_t      issue_req_q;
  logic          issue_drop_q;
  logic          build_valid_q;
  ack_req_t      build_req_q;
  logic          build_drop_q;
  ack_template_t template_q;
  // Only the ACK fields and the drop mark of these two are read
  // verilator lint_off UNUSEDSIGNAL
  track_t        head_track;
  track_t        issue_track;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q      <= 1'b0;
      read_valid_q       <= 1'b0;
      build_valid_q      <= 1'b0;
      tpl_rd_rsp_valid_o <= 1'b0;
    end else begin
      issue_valid_q      <= ack_grant;
      read_valid_q       <= read_grant;
      build_valid_q      <= issue_valid_q;
      tpl_rd_rsp_valid_o <= read_valid_q;
    end
  end

  assign head_track  = follow(track_of(head, 1'b0));
  assign issue_track = follow(track_of(issue_req_q, issue_drop_q));

  always_ff @(posedge clk_i) begin
    if (ack_grant) begin
      issue_req_q        <= head;
      issue_req_q.ack    <= head_track.fields.ack;
      issue_req_q.window <= head_track.fields.window;
      issue_req_q.ts_val <= head_track.fields.ts_val;
      issue_drop_q       <= head_track.drop;
    end
    if (issue_valid_q) begin
      build_req_q        <= issue_req_q;
      build_req_q.ack    <= issue_track.fields.ack;
      build_req_q.window <= issue_track.fields.window;
      build_req_q.ts_val <= issue_track.fields.ts_val;
      build_drop_q       <= issue_track.drop;
    end
    if (issue_valid_q || read_valid_q) template_q <= ram_data;
  end

  // Requests beside the three stages of the frame builder
  track_t build_track_q[3];

  always_ff @(posedge clk_i) begin
    build_track_q[0]       <= follow(track_of(build_req_q, build_drop_q));
    build_track_q[0].ts_on <= template_q.ts_on;
    build_track_q[1] <= follow(build_track_q[0]);
    build_track_q[2] <= follow(build_track_q[1]);
  end

  assign tpl_rd_rsp_data_o = template_q;

  // FRAME BUILD
  logic          built_valid;
  frame_t        built;
  logic   [15:0] built_base;
  logic   [ 5:0] built_tcp;

  flt_ackgen_frame u_frame (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (build_valid_q),
      .in_req_i        (build_req_q),
      .in_tpl_i        (template_q),
      .stale_o         (frame_stale),
      .out_valid_o     (built_valid),
      .out_data_o      (built.data),
      .out_beats_o     (built.beats),
      .out_last_bytes_o(built.last_bytes),
      .out_port_o      (built.port),
      .out_base_o      (built_base),
      .out_tcp_o       (built_tcp)
  );

  assign stale_o = frame_stale;

  // FRAME QUEUE
  logic frame_in_ready;
  logic frame_valid;
  logic frame_pop;
  logic [CreditBits-1:0] frame_count;
  frame_t frame;

  flt_fifo #(
      .T    (frame_t),
      .DEPTH(FrameDepth)
  ) u_frames (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (built_valid),
      .in_ready_o (frame_in_ready),
      .in_data_i  (built),
      .out_valid_o(frame_valid),
      .out_ready_i(frame_pop),
      .out_data_o (frame),
      .count_o    (frame_count)
  );

  // Serializer signals that the tracks below depend on
  logic [1:0] beat_q;
  logic       beat_ready;
  logic       beat_valid;
  logic       beat_push;
  logic       front_drop;
  logic       started;
  beat_t      beat;

  // TRACKS OF THE QUEUED FRAMES
  // Each queued frame has its request's fields beside it, in a shift queue
  // whose slot 0 belongs to the frame at the serializer. A registered
  // departure is compared with every slot in one cycle and applied in the
  // next, so no path holds both. The next compare already runs against the
  // slot as it was before that apply, which gives the same outcome because
  // the departures of one connection never go back.
  // The ACK fields of a raise are taken from the records a cycle later, so
  // the compare result does not fan out to them.
  seq_t [1:0]       applied_ack_q;
  logic [1:0][15:0] applied_window_q;
  logic [1:0][15:0] applied_part_q;

  always_ff @(posedge clk_i) begin
    applied_ack_q    <= departed_ack_q;
    applied_window_q <= departed_window_q;
    applied_part_q   <= departed_part_q;
  end

  // A raised frame gets its checksum in two steps, a plain sum of the sum
  // without the ACK fields and TSval, the ACK part and the TSval halves, then
  // the fold. Its first beat waits until both steps have seen the last change.
  function automatic logic [17:0] slot_sum(logic [15:0] base, logic [15:0] part, logic ts_on,
                                           logic [31:0] ts_val);
    logic [31:0] ts_taken;
    ts_taken = ts_on ? ts_val : '0;
    return 18'(base) + 18'(part) + 18'(ts_taken[31:16]) + 18'(ts_taken[15:0]);
  endfunction

  // End-around carry chosen, not added
  function automatic logic [15:0] fold_invert(logic [17:0] sum);
    logic [16:0] plain;
    logic [15:0] plus_one;
    plain    = {1'b0, sum[15:0]} + 17'(sum[17:16]);
    plus_one = sum[15:0] + 16'(sum[17:16]) + 16'd1;
    return ~(plain[16] ? plus_one : plain[15:0]);
  endfunction

  localparam int unsigned SlotBits = $clog2(FrameDepth + 1);

  typedef logic [SlotBits-1:0] slot_count_t;

  track_t                    queued_q      [FrameDepth];
  hit_t                      queued_hit_q  [FrameDepth];
  logic        [       15:0] queued_base_q [FrameDepth];
  logic        [        5:0] queued_tcp_q  [FrameDepth];
  logic        [       17:0] queued_sum_q  [FrameDepth];
  logic        [       15:0] queued_csum_q [FrameDepth];
  logic        [        1:0] queued_wait_q [FrameDepth];  // cycles until the checksum is current
  slot_count_t               queued_count_q;
  slot_count_t               write_slot;
  track_t                    next_track    [FrameDepth];
  hit_t                      next_hit      [FrameDepth];
  logic        [        1:0] next_wait     [FrameDepth];

  // Slot 0 is frozen once its first beat has gone
  always_comb begin
    for (int unsigned i = 0; i < FrameDepth; i++) begin
      if (i == 0 && started) begin
        next_track[i] = queued_q[i];
        next_hit[i]   = '0;
        next_wait[i]  = queued_wait_q[i];
      end else begin
        next_track[i] = apply(queued_q[i], queued_hit_q[i], applied_ack_q, applied_window_q,
                              applied_part_q);
        next_hit[i]   = hit_of(queued_q[i].fields);
        if (queued_hit_q[i].raise || queued_hit_q[i].ts_raise) next_wait[i] = 2'd2;
        else if (queued_wait_q[i] != '0) next_wait[i] = queued_wait_q[i] - 1'b1;
        else next_wait[i] = '0;
      end
    end
  end

  assign write_slot = queued_count_q - slot_count_t'(frame_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_count_q <= '0;
      for (int unsigned i = 0; i < FrameDepth; i++) queued_wait_q[i] <= '0;
    end else begin
      queued_count_q <= write_slot + slot_count_t'(built_valid);
      for (int unsigned i = 0; i < FrameDepth; i++) begin
        if (built_valid && write_slot == slot_count_t'(i)) begin
          queued_wait_q[i] <= build_track_q[2].raised ? 2'd2 : 2'd0;
        end else if (frame_pop && i + 1 < FrameDepth) begin
          queued_wait_q[i] <= next_wait[i+1];
        end else begin
          queued_wait_q[i] <= next_wait[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < FrameDepth; i++) begin
      if (built_valid && write_slot == slot_count_t'(i)) begin
        queued_q[i]      <= build_track_q[2];
        queued_hit_q[i]  <= hit_of(build_track_q[2].fields);
        queued_base_q[i] <= built_base;
        queued_tcp_q[i]  <= built_tcp;
      end else if (frame_pop && i + 1 < FrameDepth) begin
        queued_q[i]      <= next_track[i+1];
        queued_hit_q[i]  <= next_hit[i+1];
        queued_base_q[i] <= queued_base_q[i+1];
        queued_tcp_q[i]  <= queued_tcp_q[i+1];
      end else begin
        queued_q[i]     <= next_track[i];
        queued_hit_q[i] <= next_hit[i];
      end
      if (frame_pop && i + 1 < FrameDepth) begin
        queued_sum_q[i]  <= slot_sum(queued_base_q[i+1], queued_q[i+1].part, queued_q[i+1].ts_on,
                                     queued_q[i+1].fields.ts_val);
        queued_csum_q[i] <= fold_invert(queued_sum_q[i+1]);
      end else begin
        queued_sum_q[i]  <= slot_sum(queued_base_q[i], queued_q[i].part, queued_q[i].ts_on,
                                     queued_q[i].fields.ts_val);
        queued_csum_q[i] <= fold_invert(queued_sum_q[i]);
      end
    end
  end

  // BEAT SERIALIZER
  assign started    = beat_q != 2'd0;
  assign front_drop = frame_valid && !started && queued_q[0].drop;

  // A raised frame gets its ACK number, window and checksum written over
  // beats 1 and 2, which hold them in every header layout.
  always_comb begin
    logic [          159:0] field;  // bytes 8 to 27 of the TCP header, byte 8 in bits [7:0]
    logic [           19:0] field_lanes;
    logic [            6:0] shift;
    logic [ 2*BeatBits-1:0] patch;
    logic [2*BeatBytes-1:0] lanes;
    field = {
      queued_q[0].fields.ts_val[7:0],
      queued_q[0].fields.ts_val[15:8],
      queued_q[0].fields.ts_val[23:16],
      queued_q[0].fields.ts_val[31:24],
      48'h0,
      queued_csum_q[0][7:0],
      queued_csum_q[0][15:8],
      queued_q[0].fields.window[7:0],
      queued_q[0].fields.window[15:8],
      16'h0,
      queued_q[0].fields.ack[7:0],
      queued_q[0].fields.ack[15:8],
      queued_q[0].fields.ack[23:16],
      queued_q[0].fields.ack[31:24]
    };
    shift = 7'(queued_tcp_q[0]) + 7'd8 - 7'(BeatBytes);
    patch = (2 * BeatBits)'(field) << (8 * shift);
    field_lanes = {queued_q[0].ts_on ? 4'hf : 4'h0, 6'h0, 10'b11_1100_1111};
    lanes = (2 * BeatBytes)'(field_lanes) << shift;
    if (beat_q == 2'd2) begin
      patch = patch >> BeatBits;
      lanes = lanes >> BeatBytes;
    end
    if (!queued_q[0].raised || beat_q == 2'd0 || beat_q == 2'd3) lanes = '0;

    beat      = '0;
    beat.data = frame.data[BeatBits*beat_q+:BeatBits];
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (lanes[i]) beat.data[8*i+:8] = patch[8*i+:8];
    end
    beat.first = beat_q == 2'd0;
    beat.last  = 3'(beat_q) + 3'd1 == frame.beats;
    beat.bytes = beat.last ? frame.last_bytes : 6'(BeatBytes);
    beat.port  = frame.port;
  end

  // The first beat waits while a departure of its connection is at the port,
  // in the departure registers or in the slot's compare result, and while its
  // checksum is not current. Only connection numbers are compared in front
  // of the first beat, because the whole compare would put two carry chains
  // in front of the output and the queue.
  logic front_held;

  always_comb begin
    front_held = queued_hit_q[0].drop || queued_hit_q[0].raise || queued_hit_q[0].ts_raise
                 || queued_wait_q[0] != '0;
    for (int unsigned p = 0; p < 2; p++) begin
      front_held |= departed_valid_q[p] && departed_conn_q[p] == queued_q[0].fields.conn;
      front_held |= departed_valid_i[p] && departed_conn_i[p] == queued_q[0].fields.conn;
    end
  end

  assign beat_valid = frame_valid && !front_drop && (started || !front_held);
  assign beat_push  = beat_valid && beat_ready;
  assign frame_pop  = beat_push && beat.last || front_drop;
  assign frame_done = frame_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) beat_q <= '0;
    else if (frame_pop) beat_q <= '0;
    else if (beat_push) beat_q <= beat_q + 1'b1;
  end

  // A whole frame waits in the queue before its first beat goes, so the
  // skid stage never runs dry inside a frame. The connection and TSval go
  // beside the beats and are reported when the first beat is taken.
  typedef struct packed {
    beat_t       beat;
    conn_ref_t   conn;
    logic        ts_on;
    logic [31:0] ts_val;
  } out_t;

  out_t skid_in;
  out_t skid_out;

  assign skid_in = '{
      beat: beat,
      conn: queued_q[0].fields.conn,
      ts_on: queued_q[0].ts_on,
      ts_val: queued_q[0].fields.ts_val
  };
  assign out_beat_o = skid_out.beat;

  flt_skid #(
      .T(out_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_valid),
      .in_ready_o (beat_ready),
      .in_data_i  (skid_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (skid_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ts_sent_valid_o <= 1'b0;
    else ts_sent_valid_o <= out_valid_o && out_ready_i && out_beat_o.first && skid_out.ts_on;
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_o && out_ready_i && out_beat_o.first) begin
      ts_sent_conn_o <= skid_out.conn;
      ts_sent_val_o  <= skid_out.ts_val;
      ts_sent_sum_o  <= add_fold(skid_out.ts_val[31:16], skid_out.ts_val[15:0]);
    end
  end

  // DRAIN
  // A frame issued before a template write still carries the old template,
  // so the command that wrote it waits until every such frame has left.
  flt_ackgen_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .write_i  (ram_write),
      .issue_i  (ack_grant),
      .built_i  (built_valid),
      .stale_i  (frame_stale),
      .pop_i    (frame_pop),
      .dropped_i(front_drop),
      .queued_i (frame_count),
      .start_i  (beat_push && beat.first),
      .port_i   (beat.port),
      .left_i   (left_i),
      .drained_o(drained_o)
  );

  // EVENTS
  // A queue head and a queued frame can be dropped in one cycle, and the
  // second pulse then follows a cycle later. The count covers every request
  // the unit can hold.
  localparam int unsigned OwedBits = 5;

  logic [OwedBits-1:0] drops_owed_q;
  logic [OwedBits-1:0] drops_owed;

  assign drops_owed = drops_owed_q + OwedBits'(head_drop) + OwedBits'(front_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_o       <= 1'b0;
      superseded_o <= 1'b0;
      drops_owed_q <= '0;
    end else begin
      sent_o       <= out_valid_o && out_ready_i && out_beat_o.first;
      superseded_o <= drops_owed != '0;
      drops_owed_q <= drops_owed - OwedBits'(drops_owed != '0);
    end
  end

  // ASSERTIONS
  logic in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_frame_q <= 1'b0;
    else if (out_valid_o && out_ready_i) in_frame_q <= !out_beat_o.last;
  end

  initial begin
    assert (CFG.conn_count >= 2 && CFG.conn_count == 2 ** AddrBits && AddrBits <= ConnBits)
    else $fatal(1, "flt_ackgen: conn_count must be a power of two up to 2^%0d", ConnBits);
  end

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  read_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tpl_rd_valid_i && !tpl_rd_ready_o |=> tpl_rd_valid_i && $stable(
      tpl_rd_conn_i
  ));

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
    out_valid_o |-> out_beat_o.first == !in_frame_q && !out_beat_o.error
                    && (out_beat_o.last || out_beat_o.bytes == 6'(BeatBytes)))
  else
    $error(
        "flt_ackgen: beat first %0d last %0d bytes %0d in frame %0d",
        out_beat_o.first,
        out_beat_o.last,
        out_beat_o.bytes,
        in_frame_q
    );

  frame_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) built_valid |-> frame_in_ready);

  tracks_follow_frames :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    CreditBits'(queued_count_q) == frame_count && frame_count <= CreditBits'(FrameDepth));

  drops_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drops_owed_q < OwedBits'(2 ** OwedBits - 2));

  credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight_q <= CreditBits'(FrameDepth));

  one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack_grant && read_grant));

  connection_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_valid_i |-> 32'(req_i.conn.id) < CFG.conn_count)
    and (tpl_rd_valid_i |-> 32'(tpl_rd_conn_i) < CFG.conn_count)
    and (tpl_wr_valid_i |-> 32'(tpl_wr_conn_i) < CFG.conn_count));

  template_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tpl_wr_valid_i |-> tpl_wr_data_i.vlan_count <= 2'd2);

  idle_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !req_ready_o && !tpl_wr_ready_o && !tpl_rd_ready_o && !out_valid_o);

endmodule
