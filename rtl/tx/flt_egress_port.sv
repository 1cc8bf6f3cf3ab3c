// Output FIFO, credit and gearbox of one MAC port in the four-port build.
module flt_egress_port #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_4X25G,
    parameter int unsigned FIFO_DEPTH = 512,  // beats
    parameter int unsigned MAX_FRAME_BEATS = flt_pkg::EgressMaxBeats,
    localparam int unsigned W = CFG.port_bytes,
    localparam int unsigned Classes = flt_pkg::EgressClasses,
    localparam int unsigned ClassBits = $clog2(Classes)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                                         start_i,      // frame left the arbiter
    input  logic                                         end_i,        // its last beat left
    input  logic [$clog2(flt_pkg::EgressMaxBeats+1)-1:0] end_beats_i,  // its beats, FCS included
    output logic                                         credit_o,     // room for a maximum frame

    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  logic [flt_pkg::BeatBits-1:0] in_data_i,
    input  logic [                  5:0] in_bytes_i,
    input  logic                         in_last_i,
    input  logic [        ClassBits-1:0] in_source_i,  // egress class of the frame
    output logic [          Classes-1:0] left_o,       // last beat taken by the MAC, by class

    output logic [W*8-1:0] m_tdata,
    output logic [  W-1:0] m_tkeep,
    output logic           m_tlast,
    output logic           m_tuser,
    output logic           m_tvalid,
    input  logic           m_tready
);

  import flt_pkg::*;

  localparam int unsigned Words = BeatBytes / W;
  localparam int unsigned WordBits = $clog2(Words);
  localparam int unsigned CountBits = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned UsedBits = CountBits + 2;
  localparam int unsigned CreditLimit = FIFO_DEPTH - MAX_FRAME_BEATS;

  typedef struct packed {
    logic [BeatBits-1:0]  data;
    logic [5:0]           bytes;
    logic                 last;
    logic [ClassBits-1:0] source;
  } entry_t;

  typedef struct packed {
    logic [W*8-1:0]       data;
    logic [W-1:0]         keep;
    logic                 last;
    logic [ClassBits-1:0] source;
  } word_t;

  // BEAT FIFO
  entry_t                 in_entry;
  entry_t                 head;
  logic                   head_valid;
  logic                   head_pop;
  logic   [CountBits-1:0] count;

  assign in_entry.data   = in_data_i;
  assign in_entry.bytes  = in_bytes_i;
  assign in_entry.last   = in_last_i;
  assign in_entry.source = in_source_i;

  flt_fifo #(
      .T    (entry_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // CREDIT
  // A frame reserves a maximum frame when it starts, and gives back the
  // unused part when its last beat leaves the arbiter, so several short
  // frames can be on their way to one port. Pending beats are reserved but
  // not yet written.
  logic [UsedBits-1:0] pending_q;
  logic [UsedBits-1:0] used;
  logic                write;
  logic                credit_q;

  assign write = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + (start_i ? UsedBits'(MAX_FRAME_BEATS) : '0)
                   - (end_i ? UsedBits'(MAX_FRAME_BEATS) - UsedBits'(end_beats_i) : '0)
                   - UsedBits'(write);
    end
  end

  assign used = UsedBits'(count) + pending_q;

  // A frame holds the arbiter for at least two cycles, so a credit one
  // cycle old has already seen the reservation of the frame before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) credit_q <= 1'b0;
    else credit_q <= used <= UsedBits'(CreditLimit);
  end

  assign credit_o = credit_q;

  // GEARBOX
  logic  [WordBits-1:0] word_q;
  word_t                word;
  logic                 word_ready;
  logic                 word_last;
  logic  [         5:0] remaining;
  word_t                mac_word;

  always_comb begin
    remaining   = head.bytes - 6'(word_q * W);
    word_last   = remaining <= 6'(W);
    word.data   = head.data[word_q*W*8+:W*8];
    word.last   = head.last && word_last;
    word.source = head.source;
    for (int unsigned i = 0; i < W; i++) begin
      word.keep[i] = i < remaining;
    end
  end

  assign head_pop = head_valid && word_ready && word_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) word_q <= '0;
    else if (head_valid && word_ready) word_q <= word_last ? '0 : word_q + 1'b1;
  end

  flt_skid #(
      .T(word_t)
  ) u_out_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (head_valid),
      .in_ready_o (word_ready),
      .in_data_i  (word),
      .out_valid_o(m_tvalid),
      .out_ready_i(m_tready),
      .out_data_o (mac_word)
  );

  assign m_tdata = mac_word.data;
  assign m_tkeep = mac_word.keep;
  assign m_tlast = mac_word.last;
  assign m_tuser = 1'b0;

  always_comb begin
    left_o = '0;
    left_o[mac_word.source] = m_tvalid && m_tready && mac_word.last;
  end

  // ASSERTIONS
  fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_ready_o);

  reservation_covers_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> pending_q != '0);

  start_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> credit_q);

  initial begin
    assert (FIFO_DEPTH > MAX_FRAME_BEATS && MAX_FRAME_BEATS <= EgressMaxBeats && Words * W == BeatBytes)
    else $fatal(1, "flt_egress_port: FIFO must hold more than a maximum frame");
  end

endmodule
