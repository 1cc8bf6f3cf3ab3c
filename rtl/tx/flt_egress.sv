// Egress arbiter: whole frames by class priority, padding and FCS, MAC ports.
module flt_egress #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter int unsigned PORT_FIFO_DEPTH = CFG.port_fifo_bytes / flt_pkg::BeatBytes,
    localparam int unsigned N = CFG.num_ports,
    localparam int unsigned W = CFG.port_bytes,
    localparam int unsigned Classes = flt_pkg::EgressClasses
) (
    input logic clk_i,
    input logic rst_ni,

    // CLASS STREAMS
    input  logic           [Classes-1:0] in_valid_i,
    output logic           [Classes-1:0] in_ready_o,
    input  flt_pkg::beat_t               in_beat_i [Classes],

    // MAC STREAMS
    output logic [W*8-1:0]              m_tdata      [N],
    output logic [  W-1:0]              m_tkeep      [N],
    output logic [  N-1:0]              m_tlast,
    output logic [  N-1:0]              m_tuser,
    output logic [  N-1:0]              m_tvalid,
    input  logic [  N-1:0]              m_tready,
    output logic [  N-1:0]              port_credit_o,
    output logic [  N-1:0][Classes-1:0] port_left_o        // last beat of a frame taken by the MAC
);

  import flt_pkg::*;

  localparam int unsigned ClassBits = $clog2(Classes);
  localparam int unsigned DataDepth = 8;
  localparam int unsigned StartBeats = 4;  // covers the FCS latency behind the last beat
  localparam int unsigned MinBytes = 60;  // before the FCS
  localparam int unsigned SecondBeatMin = MinBytes - BeatBytes;
  // Reduced four-port builds cut the longest frame to three quarters of
  // the port FIFO, so that credit can still return.
  localparam bit FullFrames = N == 1 || PORT_FIFO_DEPTH > EgressMaxBeats;
  localparam int unsigned FrameBeats = FullFrames ? EgressMaxBeats : PORT_FIFO_DEPTH * 3 / 4;
  localparam int unsigned LastMaxBytes = FullFrames ? EgressMaxBytes - (EgressMaxBeats - 1) * BeatBytes
                                                    : BeatBytes - 4;
  localparam logic [31:0] FcsPoly = 32'h04C11DB7;

  typedef logic [ClassBits-1:0] class_t;
  typedef logic [5:0] count_t;
  typedef logic [$clog2(EgressMaxBeats+1)-1:0] beat_count_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    count_t              bytes;
    logic                last;
    port_t               port;
    class_t              source;
  } out_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    count_t              bytes;
    logic                last;
    class_t              source;
  } mac_t;

  typedef struct packed {
    logic [BeatBits-1:0] data;
    count_t              bytes;
    logic                first;
    logic                last;
    port_t               port;
    class_t              source;
  } stage_t;

  // The single-port build ignores the port field
  function automatic int unsigned port_index(port_t port);
    return N == 1 ? 0 : int'(port);
  endfunction

  function automatic logic [BeatBits-1:0] byte_mask(count_t bytes);
    logic [BeatBits-1:0] mask;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      mask[8*i+:8] = (i < bytes) ? 8'hff : 8'h00;
    end
    return mask;
  endfunction

  // RUN FLAG
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // CLASS SELECTION
  // Priority is decided only between frames. Inside a frame the chosen
  // class is held, and a frame that fits one beat gets a second, padding
  // beat with no input taken.
  logic        [Classes-1:0] eligible;
  logic                      selected_valid;
  class_t                    selected;
  class_t                    class_q;
  port_t                     port_q;
  beat_count_t               frame_beats_q;  // beats taken of the current frame
  logic                      opening;  // no frame in progress
  logic                      short_last;
  logic                      pad_q;
  stage_t                    arb_q;
  logic                      arb_valid_q;
  logic                      arb_advance;
  logic                      data_in_ready;
  logic                      take;
  beat_t                     taken;
  stage_t                    arb_d;
  logic        [      N-1:0] credit;

  always_comb begin
    for (int unsigned k = 0; k < Classes; k++) begin
      eligible[k] = in_valid_i[k] && credit[port_index(in_beat_i[k].port)];
    end
  end

  always_comb begin
    selected_valid = 1'b0;
    selected = class_q;
    if (!opening) begin
      selected_valid = in_valid_i[class_q];
    end else begin
      for (int k = Classes - 1; k >= 0; k--) begin
        if (eligible[k]) begin
          selected_valid = 1'b1;
          selected = class_t'(k);
        end
      end
    end
  end

  assign arb_advance = !arb_valid_q || data_in_ready;
  assign take = run_q && arb_advance && !pad_q && selected_valid;
  assign taken = in_beat_i[selected];

  always_comb begin
    in_ready_o = '0;
    if (take) in_ready_o[selected] = 1'b1;
  end

  // Padding and byte masking
  always_comb begin
    arb_d.bytes  = taken.bytes;
    arb_d.last   = taken.last;
    arb_d.first  = opening;
    arb_d.port   = opening ? taken.port : port_q;
    arb_d.source = selected;
    arb_d.data   = taken.data & byte_mask(taken.bytes);
    if (taken.last && opening) begin
      arb_d.bytes = count_t'(BeatBytes);
      arb_d.last  = 1'b0;
    end else if (short_last) begin
      arb_d.bytes = count_t'(SecondBeatMin);
    end

    if (pad_q) begin
      arb_d = '0;
      arb_d.bytes = count_t'(SecondBeatMin);
      arb_d.last = 1'b1;
      arb_d.port = port_q;
      arb_d.source = class_q;
    end
  end

  assign opening = frame_beats_q == '0;
  assign short_last = taken.last && frame_beats_q == beat_count_t'(1)
                      && taken.bytes < count_t'(SecondBeatMin);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q <= '0;
      port_q <= '0;
      frame_beats_q <= '0;
      pad_q <= 1'b0;
      arb_valid_q <= 1'b0;
    end else begin
      if (arb_advance) arb_valid_q <= take || (pad_q && run_q);

      if (arb_advance && pad_q) pad_q <= 1'b0;

      if (take) begin
        class_q <= selected;
        if (opening) port_q <= taken.port;
        if (taken.last) begin
          frame_beats_q <= '0;
          pad_q <= opening;
        end else begin
          frame_beats_q <= frame_beats_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_advance) arb_q <= arb_d;
  end

  // FCS
  logic        push;
  logic        crc_valid;
  logic [31:0] crc_raw;
  logic        fcs_in_ready;
  logic        fcs_valid;
  logic [31:0] fcs_raw;
  logic        fcs_pop;

  assign push = arb_valid_q && data_in_ready;

  flt_crc #(
      .POLY      (FcsPoly),
      .DATA_BYTES(BeatBytes)
  ) u_crc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_first_i (arb_q.first),
      .in_last_i  (arb_q.last),
      .in_data_i  (arb_q.data),
      .in_bytes_i (arb_q.bytes),
      .out_valid_o(crc_valid),
      .out_crc_o  (crc_raw)
  );

  // Each entry belongs to a last beat that is still in the data queue, so
  // this queue cannot overflow and needs no ready.
  flt_fifo #(
      .T    (logic [31:0]),
      .DEPTH(DataDepth)
  ) u_fcs_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (crc_valid),
      .in_ready_o (fcs_in_ready),
      .in_data_i  (crc_raw),
      .out_valid_o(fcs_valid),
      .out_ready_i(fcs_pop),
      .out_data_o (fcs_raw),
      .count_o    ()
  );

  // DATA QUEUE
  out_t queued;
  out_t head;
  logic [$clog2(DataDepth+1)-1:0] data_count;
  logic head_valid;
  logic head_pop;

  assign queued.data   = arb_q.data;
  assign queued.bytes  = arb_q.bytes;
  assign queued.last   = arb_q.last;
  assign queued.port   = arb_q.port;
  assign queued.source = arb_q.source;

  flt_fifo #(
      .T    (out_t),
      .DEPTH(DataDepth)
  ) u_data_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      .in_ready_o (data_in_ready),
      .in_data_i  (queued),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (data_count)
  );

  // FCS INSERTION
  // The last beat waits at the head of the data queue until its FCS
  // arrives. When fewer than four bytes are free the rest spills into one
  // more beat.
  logic   [31:0] fcs;
  logic          spill_q;
  count_t        spill_bytes_q;
  logic   [31:0] spill_data_q;
  port_t         spill_port_q;
  class_t        spill_source_q;
  // The single-port build leaves the port field of the output beat unused
  // verilator lint_off UNUSEDSIGNAL
  out_t          out_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic          out_valid;
  logic          out_ready;
  logic          fits;

  assign fcs  = ~fcs_raw;
  assign fits = head.bytes <= count_t'(BeatBytes - 4);

  // A frame starts only once its FCS is ready or StartBeats beats are queued. Input beats of a frame
  // come without gaps, so the last beat then reaches the head after its FCS and valid never drops
  // inside a frame.
  logic in_frame_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (fcs_pop) begin
      in_frame_q <= 1'b0;
    end else if (head_pop) begin
      in_frame_q <= 1'b1;
    end
  end

  always_comb begin
    out_beat  = head;
    out_valid = 1'b0;
    if (spill_q) begin
      out_beat = '0;
      out_beat.data[31:0] = spill_data_q;
      out_beat.bytes = spill_bytes_q;
      out_beat.last = 1'b1;
      out_beat.port = spill_port_q;
      out_beat.source = spill_source_q;
      out_valid = 1'b1;
    end else if (head_valid && !head.last) begin
      out_valid = in_frame_q || fcs_valid || 32'(data_count) >= StartBeats;
    end else if (head_valid) begin
      out_valid = fcs_valid;
      out_beat.data = head.data | (BeatBits'(fcs) << (8 * head.bytes));
      if (fits) begin
        out_beat.bytes = head.bytes + count_t'(4);
      end else begin
        out_beat.bytes = count_t'(BeatBytes);
        out_beat.last  = 1'b0;
      end
    end
  end

  assign head_pop = !spill_q && out_valid && out_ready;
  assign fcs_pop  = head_pop && head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spill_q <= 1'b0;
    end else if (spill_q) begin
      if (out_ready) spill_q <= 1'b0;
    end else if (fcs_pop && !fits) begin
      spill_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fcs_pop && !fits) begin
      spill_bytes_q  <= head.bytes + count_t'(4) - count_t'(BeatBytes);
      spill_data_q   <= fcs >> (8 * (count_t'(BeatBytes) - head.bytes));
      spill_port_q   <= head.port;
      spill_source_q <= head.source;
    end
  end

  // PORTS
  if (N == 1 && W == BeatBytes) begin : g_single
    mac_t in_mac;
    mac_t mac_beat;

    assign credit = '1;
    assign in_mac.data = out_beat.data;
    assign in_mac.bytes = out_beat.bytes;
    assign in_mac.last = out_beat.last;
    assign in_mac.source = out_beat.source;
    assign port_credit_o = '1;

    flt_skid #(
        .T(mac_t)
    ) u_out_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (out_valid),
        .in_ready_o (out_ready),
        .in_data_i  (in_mac),
        .out_valid_o(m_tvalid[0]),
        .out_ready_i(m_tready[0]),
        .out_data_o (mac_beat)
    );

    always_comb begin
      m_tdata[0] = mac_beat.data;
      m_tlast[0] = mac_beat.last;
      m_tuser[0] = 1'b0;
      for (int unsigned i = 0; i < BeatBytes; i++) begin
        m_tkeep[0][i] = i < mac_beat.bytes;
      end
      port_left_o = '0;
      port_left_o[0][mac_beat.source] = m_tvalid[0] && m_tready[0] && mac_beat.last;
    end
  end else begin : g_ports
    logic        [N-1:0] port_ready;
    logic        [N-1:0] frame_start;
    logic        [N-1:0] frame_end;
    logic        [N-1:0] frame_end_q;
    beat_count_t         frame_total;  // beats on the port, FCS included
    beat_count_t         frame_total_q;

    // A single-beat frame gains the padding beat, and a last beat with more
    // than 28 bytes pushes part of the FCS into one more beat.
    always_comb begin
      frame_total = frame_beats_q + 1'b1;
      if (opening) frame_total = frame_total + 1'b1;
      else if (arb_d.bytes > count_t'(BeatBytes - 4)) frame_total = frame_total + 1'b1;
    end

    always_comb begin
      frame_start = '0;
      frame_end   = '0;
      if (take && opening) frame_start[port_index(taken.port)] = 1'b1;
      if (take && taken.last) frame_end[port_index(arb_d.port)] = 1'b1;
    end

    // The unused part of a reservation goes back one cycle late, which only
    // delays a credit.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) frame_end_q <= '0;
      else frame_end_q <= frame_end;
    end

    always_ff @(posedge clk_i) begin
      frame_total_q <= frame_total;
    end

    assign out_ready = port_ready[out_beat.port];
    assign port_credit_o = credit;

    for (genvar p = 0; p < N; p++) begin : g_port
      flt_egress_port #(
          .CFG            (CFG),
          .FIFO_DEPTH     (PORT_FIFO_DEPTH),
          .MAX_FRAME_BEATS(FrameBeats)
      ) u_port (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .start_i    (frame_start[p]),
          .end_i      (frame_end_q[p]),
          .end_beats_i(frame_total_q),
          .credit_o   (credit[p]),
          .in_valid_i (out_valid && out_beat.port == port_t'(p)),
          .in_ready_o (port_ready[p]),
          .in_data_i  (out_beat.data),
          .in_bytes_i (out_beat.bytes),
          .in_last_i  (out_beat.last),
          .in_source_i(out_beat.source),
          .left_o     (port_left_o[p]),
          .m_tdata    (m_tdata[p]),
          .m_tkeep    (m_tkeep[p]),
          .m_tlast    (m_tlast[p]),
          .m_tuser    (m_tuser[p]),
          .m_tvalid   (m_tvalid[p]),
          .m_tready   (m_tready[p])
      );
    end
  end

  // ASSERTIONS
  // Stability is checked against a flopped copy, because $stable on an
  // element of an unpacked port array misfires in Verilator 5.052.
  for (genvar k = 0; k < Classes; k++) begin : g_input_checks
    beat_t beat;
    beat_t held_beat_q;
    logic  held_q;

    assign beat = in_beat_i[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_q <= 1'b0;
      else held_q <= in_valid_i[k] && !in_ready_o[k];
    end

    always_ff @(posedge clk_i) held_beat_q <= beat;

    input_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> in_valid_i[k] && beat == held_beat_q);

    input_contiguous :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i[k] && in_ready_o[k] && !beat.last |=> in_valid_i[k]);

    input_bytes_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i[k] |-> beat.bytes != 0 && beat.bytes <= count_t'(BeatBytes)
                        && (beat.last || beat.bytes == count_t'(BeatBytes)));
  end

  input_first_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> taken.first == opening);

  input_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !taken.error);

  start_needs_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && opening |-> eligible[selected]);

  fcs_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_valid |-> fcs_in_ready);

  for (genvar p = 0; p < N; p++) begin : g_output_checks
    logic [W*9:0] word;
    logic [W*9:0] held_word_q;
    logic         held_q;

    assign word = {m_tdata[p], m_tkeep[p], m_tlast[p]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_q <= 1'b0;
      else held_q <= m_tvalid[p] && !m_tready[p];
    end

    always_ff @(posedge clk_i) held_word_q <= word;

    output_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> m_tvalid[p] && word == held_word_q);
  end

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> in_ready_o == '0 && m_tvalid == '0);

  frame_length_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take |-> frame_beats_q < beat_count_t'(FrameBeats - 1)
             || (frame_beats_q == beat_count_t'(FrameBeats - 1) && taken.last
                 && taken.bytes <= count_t'(LastMaxBytes)))
  else $error("flt_egress: frame longer than %0d beats with its FCS", FrameBeats);

endmodule
