// Completion of send context writes once the frames and reads before them are gone.
module flt_tso_drain #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    localparam int unsigned EpochBits = flt_pkg::AxiTagBits - flt_tso_pkg::SegSlotBits
                                        - flt_tso_pkg::BufBeatBits
) (
    input logic clk_i,
    input logic rst_ni,

    // CONTEXT WRITES
    output logic              write_ready_o,
    input  logic              write_i,        // taken in this cycle
    input  flt_pkg::conn_id_t write_conn_i,
    output logic              done_o,
    output flt_pkg::conn_id_t done_conn_o,

    // PORT OF EACH GRANT, WITH ITS HEADER
    input logic                                            port_valid_i,
    input logic           [flt_tso_pkg::GrantSlotBits-1:0] port_grant_i,
    input flt_pkg::port_t                                  port_i,

    // FRAMES DECIDED AND LEFT
    input logic decide_i,
    input logic [flt_tso_pkg::GrantSlotBits-1:0] decide_grant_i,
    input logic [CFG.num_ports-1:0] port_left_i,  // last beat taken by each MAC port

    // READS
    output logic [EpochBits-1:0] epoch_o,       // number of the next write, for reads taken now
    input  logic                 read_taken_i,
    input  logic                 read_done_i,
    input  logic [EpochBits-1:0] read_epoch_i   // of the read whose last beat arrived
);

  import flt_pkg::*;
  import flt_tso_pkg::*;

  // Frame counts are compared by sign. A port can send many frames past the
  // mark of a write that waits for its reads, so they are far wider than the
  // frames open at one port.
  localparam int unsigned FrameCountBits = 16;
  // Reads carry the number of the write they precede, modulo four, in the
  // spare bits of their tag. Three waiting writes and the reads after them
  // use four numbers at most.
  localparam int unsigned DrainDepth = 4;
  localparam int unsigned DrainWrites = 3;
  localparam int unsigned BurstCountBits = 6;  // up to 32 reads in flight
  localparam int unsigned Ports = CFG.num_ports;

  typedef logic [Ports-1:0][FrameCountBits-1:0] frame_counts_t;

  typedef struct packed {
    conn_id_t             conn;
    frame_counts_t        mark;
    logic [EpochBits-1:0] epoch;
  } drain_t;

  // READS IN FLIGHT BY WRITE NUMBER
  logic [EpochBits-1:0] epoch_q;
  logic [(1<<EpochBits)-1:0][BurstCountBits-1:0] bursts_q;

  assign epoch_o = epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q  <= '0;
      bursts_q <= '0;
    end else begin
      if (write_i) epoch_q <= epoch_q + 1'b1;
      for (int unsigned e = 0; e < (1 << EpochBits); e++) begin
        bursts_q[e] <= bursts_q[e] + BurstCountBits'(read_taken_i && epoch_q == EpochBits'(e))
                       - BurstCountBits'(read_done_i && read_epoch_i == EpochBits'(e));
      end
    end
  end

  // FRAMES DECIDED AND LEFT PER PORT
  // The frames of one MAC port leave it in decision order, so a write is done
  // once every port has sent as many frames as had been decided for it up to
  // the write's cycle. Ports drain at their own rates, so each has its own
  // count.
  port_t                     grant_port_q [GrantSlots];
  port_t                     decided_port;
  frame_counts_t             decided_q;
  frame_counts_t             decided_next;
  frame_counts_t             left_q;
  logic          [Ports-1:0] port_reached;
  logic                      reads_done;
  logic                      drain_ready;
  logic          [      2:0] drain_count;
  logic                      drain_valid;
  logic                      drain_pop;
  drain_t                    drain_in;
  drain_t                    drain_head;

  always_ff @(posedge clk_i) begin
    if (port_valid_i) grant_port_q[port_grant_i] <= port_i;
  end

  assign decided_port = Ports == 1 ? '0 : grant_port_q[decide_grant_i];

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      logic [FrameCountBits-1:0] ahead;
      decided_next[p] = decided_q[p] + FrameCountBits'(decide_i && decided_port == port_t'(p));
      ahead = left_q[p] - drain_head.mark[p];
      port_reached[p] = !ahead[FrameCountBits-1];
    end
  end

  // WAITING WRITES
  assign write_ready_o = drain_ready && drain_count < 3'(DrainWrites);
  assign reads_done    = bursts_q[drain_head.epoch] == '0;
  assign drain_in      = '{conn: write_conn_i, mark: decided_next, epoch: epoch_q};
  assign drain_pop     = drain_valid && &port_reached && reads_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
      left_q    <= '0;
      done_o    <= 1'b0;
    end else begin
      decided_q <= decided_next;
      for (int unsigned p = 0; p < Ports; p++) begin
        left_q[p] <= left_q[p] + FrameCountBits'(port_left_i[p]);
      end
      done_o <= drain_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (drain_pop) done_conn_o <= drain_head.conn;
  end

  flt_fifo #(
      .T    (drain_t),
      .DEPTH(DrainDepth)
  ) u_drains (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_i),
      .in_ready_o (drain_ready),
      .in_data_i  (drain_in),
      .out_valid_o(drain_valid),
      .out_ready_i(drain_pop),
      .out_data_o (drain_head),
      .count_o    (drain_count)
  );

`ifndef SYNTHESIS
  // ASSERTIONS
  write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> write_ready_o);

  burst_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(read_done_i && bursts_q[read_epoch_i] == '0)
    && !(read_taken_i && bursts_q[epoch_q] == '1));

  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    frames_open_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      FrameCountBits'(decided_q[p] - left_q[p]) < FrameCountBits'(1 << (FrameCountBits - 1)));
  end

  idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !write_ready_o && !done_o);
`endif

endmodule
