// One MAC port: input register, frame admission, gearbox and elastic FIFO.
module flt_rx_port_lane #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  enable_i,
    input  flt_pkg::port_t                        port_i,
    input  logic           [CFG.port_bytes*8-1:0] s_tdata_i,
    input  logic           [  CFG.port_bytes-1:0] s_tkeep_i,
    input  logic                                  s_tlast_i,
    input  logic                                  s_tuser_i,
    input  logic                                  s_tvalid_i,
    output logic                                  s_tready_o,
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output flt_pkg::beat_t                        out_beat_o,
    output logic                                  drop_o,
    output logic                                  oversize_o
);

  import flt_pkg::*;

  // SIZES
  localparam int unsigned WordBytes = CFG.port_bytes;
  localparam int unsigned WordBits = WordBytes * 8;
  localparam int unsigned Ratio = BeatBytes / WordBytes;
  localparam int unsigned LaneBits = (Ratio > 1) ? $clog2(Ratio) : 1;
  localparam int unsigned WordSizeBits = $clog2(WordBytes + 1);
  localparam int unsigned BeatSizeBits = $clog2(BeatBytes + 1);
  localparam int unsigned FifoDepth = CFG.port_fifo_bytes / BeatBytes;
  localparam int unsigned LevelBits = $clog2(FifoDepth + 1);

  // The longest frame kept whole is the largest buffer. A reduced build whose FIFO
  // cannot hold that lowers the limit to three quarters of the FIFO, so that
  // frames still stream through it.
  localparam int unsigned FullLimitBeats = PoolBytes[Pools-1] / BeatBytes;
  localparam int unsigned LimitBeats =
      (FullLimitBeats <= FifoDepth * 3 / 4) ? FullLimitBeats : FifoDepth * 3 / 4;
  localparam int unsigned AdmitBeats = LimitBeats + 1;
  localparam int unsigned LimitWords = LimitBeats * Ratio;
  localparam int unsigned WordCountBits = $clog2(LimitWords);

  typedef struct packed {
    logic [BeatBits-1:0]     data;
    logic [BeatSizeBits-1:0] bytes;
    logic                    first;
    logic                    last;
    logic                    error;
  } entry_t;

  // INPUT REGISTER
  logic                 ready_q;
  logic                 word_valid_q;
  logic [ WordBits-1:0] word_data_q;
  logic [WordBytes-1:0] word_keep_q;
  logic                 word_last_q;
  logic                 word_user_q;

  assign s_tready_o = ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      ready_q      <= enable_i;
      word_valid_q <= s_tvalid_i && ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_tvalid_i && ready_q) begin
      word_data_q <= s_tdata_i;
      word_keep_q <= s_tkeep_i;
      word_last_q <= s_tlast_i;
      word_user_q <= s_tuser_i;
    end
  end

  // ADMISSION AND LENGTH LIMIT
  logic                     in_frame_q;  // first word seen, last not yet
  logic                     discard_q;  // rest of the frame is thrown away
  logic [WordCountBits-1:0] word_count_q;  // words kept of this frame
  logic [    LevelBits-1:0] level_q;  // beats in the write register and FIFO
  logic                     drop_q;
  logic                     oversize_q;
  logic                     frame_start;
  logic                     room_ok;
  logic                     keep_word;
  logic                     limit_hit;
  logic                     word_end;
  logic                     word_error;
  logic [ WordSizeBits-1:0] word_size;

  assign frame_start = !in_frame_q;
  assign room_ok = level_q <= LevelBits'(FifoDepth - AdmitBeats);
  assign keep_word = word_valid_q && (frame_start ? room_ok : !discard_q);
  assign limit_hit = keep_word && !word_last_q && (word_count_q == WordCountBits'(LimitWords - 1));
  assign word_end = word_last_q || limit_hit;
  assign word_error = (word_last_q && word_user_q) || limit_hit;

  always_comb begin
    word_size = '0;
    for (int unsigned i = 0; i < WordBytes; i++) begin
      if (word_keep_q[i]) word_size = WordSizeBits'(i + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q   <= 1'b0;
      discard_q    <= 1'b0;
      word_count_q <= '0;
      drop_q       <= 1'b0;
      oversize_q   <= 1'b0;
    end else begin
      drop_q     <= word_valid_q && frame_start && !room_ok;
      oversize_q <= limit_hit;

      if (word_valid_q) begin
        if (word_last_q) begin
          in_frame_q   <= 1'b0;
          discard_q    <= 1'b0;
          word_count_q <= '0;
        end else if (!keep_word || limit_hit) begin
          in_frame_q   <= 1'b1;
          discard_q    <= 1'b1;
          word_count_q <= '0;
        end else begin
          in_frame_q   <= 1'b1;
          word_count_q <= word_count_q + 1'b1;
        end
      end
    end
  end

  assign drop_o     = drop_q;
  assign oversize_o = oversize_q;

  // GEARBOX
  // The gather register doubles as the FIFO write register. Lane 0 of the next
  // beat may be loaded in the same cycle as the FIFO takes the finished one.
  logic   [    LaneBits-1:0]               lane_q;
  logic   [       Ratio-1:0][WordBits-1:0] gather_q;
  logic                                    first_pending_q;  // lane 0 held a first word
  logic                                    write_q;
  logic   [BeatSizeBits-1:0]               write_bytes_q;
  logic                                    write_first_q;
  logic                                    write_last_q;
  logic                                    write_error_q;
  logic                                    beat_done;
  logic                                    fifo_ready;
  logic   [   LevelBits-1:0]               fifo_count;
  logic                                    fifo_pop;
  entry_t                                  write_entry;
  entry_t                                  read_entry;

  assign beat_done = word_end || (lane_q == LaneBits'(Ratio - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q          <= '0;
      first_pending_q <= 1'b0;
      write_q         <= 1'b0;
    end else begin
      write_q <= keep_word && beat_done;
      if (keep_word) begin
        lane_q <= beat_done ? '0 : lane_q + 1'b1;
        if (lane_q == '0) first_pending_q <= frame_start;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_word) begin
      gather_q[lane_q] <= word_data_q;
      if (beat_done) begin
        write_bytes_q <= BeatSizeBits'(lane_q) * BeatSizeBits'(WordBytes) + BeatSizeBits'(word_size);
        write_first_q <= (lane_q == '0) ? frame_start : first_pending_q;
        write_last_q <= word_end;
        write_error_q <= word_error;
      end
    end
  end

  // FIFO
  assign write_entry = '{
          data: gather_q,
          bytes: write_bytes_q,
          first: write_first_q,
          last: write_last_q,
          error: write_error_q
      };

  flt_fifo #(
      .T    (entry_t),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_q),
      .in_ready_o (fifo_ready),
      .in_data_i  (write_entry),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (read_entry),
      .count_o    (fifo_count)
  );

  assign fifo_pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if ((keep_word && beat_done) != fifo_pop) begin
      level_q <= fifo_pop ? level_q - 1'b1 : level_q + 1'b1;
    end
  end

  assign out_beat_o = '{
          data: read_entry.data,
          bytes: 6'(read_entry.bytes),
          first: read_entry.first,
          last: read_entry.last,
          error: read_entry.error,
          port: port_i
      };

  // ASSERTIONS
  logic out_open_q;  // a frame has left the FIFO without its last beat

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= 1'b0;
    end else if (fifo_pop) begin
      out_open_q <= !out_beat_o.last;
    end
  end

  initial begin
    assert (Ratio * WordBytes == BeatBytes)
    else $fatal(1, "flt_rx_port_lane: port width must divide the beat");
    assert (FifoDepth >= AdmitBeats)
    else $fatal(1, "flt_rx_port_lane: FIFO too small");
  end

  // Lint sees the disable iff term as a synchronous use of the reset, so SYNCASYNCNET is off here.
  // verilator lint_off SYNCASYNCNET
  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_tready_o)
  else $error("flt_rx_port_lane: ready during reset");

  a_keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_tvalid_i && s_tready_o |-> s_tkeep_i[0] && ((s_tkeep_i & (s_tkeep_i + 1'b1)) == '0))
  else $error("flt_rx_port_lane: tkeep not contiguous from byte 0");

  a_keep_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_tvalid_i && s_tready_o && !s_tlast_i |-> &s_tkeep_i)
  else $error("flt_rx_port_lane: partial word before the last");

  a_fifo_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q |-> fifo_ready)
  else $error("flt_rx_port_lane: FIFO overflow");

  a_level_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(level_q) < FifoDepth)
  else $error("flt_rx_port_lane: level %0d reached the FIFO depth", level_q);

  a_level_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_q == fifo_count + LevelBits'(write_q))
  else $error("flt_rx_port_lane: level %0d, FIFO count %0d", level_q, fifo_count);

  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_beat_o
  ))
  else $error("flt_rx_port_lane: output changed while stalled");

  a_out_framing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_beat_o.first == !out_open_q)
  else $error("flt_rx_port_lane: first flag out of place");

  a_out_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_beat_o.bytes != '0 && 32'(out_beat_o.bytes) <= BeatBytes &&
      (out_beat_o.last || 32'(out_beat_o.bytes) == BeatBytes))
  else $error("flt_rx_port_lane: bad byte count %0d", out_beat_o.bytes);

  a_out_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_beat_o.error |-> out_beat_o.last)
  else $error("flt_rx_port_lane: error flag before the last beat");
  // verilator lint_on SYNCASYNCNET

endmodule
