// ACK gate storage of the confirm stage: request bodies, the sweep scan and the release queue.
module flt_place_gate
  import flt_pkg::*;
  import flt_place_pkg::*;
#(
    parameter cfg_t CFG = CFG_100G,
    parameter type ack_t = flt_pkg::ack_req_t,
    localparam int unsigned AddrBits = $clog2(CFG.conn_count)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      init_busy_i,
    // operation slots of the confirm stage
    input  logic                      select_valid_i,
    input  conn_id_t                  select_conn_i,
    input  logic                      sweep_take_i,
    input  conn_id_t                  op_conn_i,
    // newest request body of the connection in the operation
    input  logic                      body_wr_i,
    input  ack_t                      body_i,
    output ack_t                      body_o,
    // gate copy for the sweep, written with the confirm context
    input  logic                      view_wr_i,
    input  logic       [AddrBits-1:0] view_addr_i,
    input  gate_view_t                view_i,
    // delayed-ACK timer firings
    input  logic                      fire_valid_i,
    input  conn_id_t                  fire_conn_i,
    output logic                      sweep_due_o,
    output logic                      sweep_starved_o,
    output conn_id_t                  sweep_conn_o,
    // released ACKs
    input  logic                      push_i,
    input  ack_t                      push_data_i,
    output logic                      room_o,
    output logic                      ack_valid_o,
    input  logic                      ack_ready_i,
    output ack_t                      ack_o
);

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned SweepWait = 64;  // cycles a due sweep visit yields to responses
  localparam int unsigned ScanPace = 4;  // cycles per connection scanned
  localparam int unsigned FireDepth = 4;
  localparam logic [15:0] WindowMax = '1;

  typedef logic [AddrBits-1:0] addr_t;

  // REQUEST BODIES
  ack_t body_rd_data;
  logic last_body_wr_q;
  conn_id_t last_conn_q;
  ack_t last_body_q;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(ack_t))
  ) u_body_ram (
      .clk_i    (clk_i),
      .rd_en_i  (select_valid_i),
      .rd_addr_i(addr_t'(select_conn_i)),
      .rd_data_o(body_rd_data),
      .wr_en_i  (body_wr_i),
      .wr_addr_i(addr_t'(op_conn_i)),
      .wr_data_i(body_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_body_wr_q <= 1'b0;
    else last_body_wr_q <= body_wr_i;
  end

  always_ff @(posedge clk_i) begin
    last_conn_q <= op_conn_i;
    last_body_q <= body_i;
  end

  assign body_o = last_body_wr_q && last_conn_q == op_conn_i ? last_body_q : body_rd_data;

  // FIRED CONNECTIONS
  // A firing marks its connection until an ACK of it is released. A marked connection gets a sweep at
  // the firing and again at every gate write that finds written at its threshold, so the delayed
  // ACK leaves at the later of the firing and its confirmation. The mark is kept when the firing
  // finds nothing pending, because the request may still be on its way to the gate.
  logic     [Depth-1:0] fired;
  logic                 fire_push;
  conn_id_t             fire_push_conn;
  logic                 fire_valid;
  logic                 fire_take;
  conn_id_t             fire_conn;
  logic                 view_due;

  assign view_due = view_i.pending && $signed(view_i.written - view_i.threshold) >= 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired <= '0;
    end else begin
      if (push_i) fired[addr_t'(push_data_i.conn.id)] <= 1'b0;
      if (fire_valid_i) fired[addr_t'(fire_conn_i)] <= 1'b1;
    end
  end

  // A firing goes first, and a write that makes a marked connection due takes the place otherwise
  always_comb begin
    fire_push      = fire_valid_i;
    fire_push_conn = fire_conn_i;
    if (!fire_valid_i && view_wr_i && fired[view_addr_i] && view_due) begin
      fire_push      = 1'b1;
      fire_push_conn = conn_id_t'(view_addr_i);
    end
  end

  // A push into a full queue is lost, and the scan releases that ACK instead
  flt_fifo #(
      .T    (conn_id_t),
      .DEPTH(FireDepth)
  ) u_fire_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fire_push),
      .in_ready_o (),
      .in_data_i  (fire_push_conn),
      .out_valid_o(fire_valid),
      .out_ready_i(fire_take),
      .out_data_o (fire_conn),
      .count_o    ()
  );

  // SWEEP
  // A copy of every gate is scanned, one connection every ScanPace cycles. A pending ACK that
  // written has reached gets a sweep operation, which releases it even when its requests were
  // delayed. The scan holds while the release queue is full, because a visit then releases nothing.
  // A fired connection takes the sweep ahead of the scan, which then visits its find again.
  gate_view_t                           view;
  addr_t                                scan_addr;
  addr_t                                scan_addr_q;
  logic                                 scan_valid_q;
  logic                                 scan_due;
  logic                                 scan_step;
  logic       [   $clog2(ScanPace)-1:0] scan_phase;
  logic       [$clog2(SweepWait+1)-1:0] sweep_wait;
  logic       [ $clog2(OutDepth+1)-1:0] ack_count;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(gate_view_t))
  ) u_view_ram (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(scan_addr),
      .rd_data_o(view),
      .wr_en_i  (view_wr_i),
      .wr_addr_i(view_addr_i),
      .wr_data_i(view_i)
  );

  assign scan_due = view.pending && $signed(view.written - view.threshold) >= 0;
  assign scan_step = scan_phase == '0 && 32'(ack_count) < OutDepth;
  assign sweep_starved_o = 32'(sweep_wait) == SweepWait;
  assign fire_take = !sweep_due_o && fire_valid && !init_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_due_o  <= 1'b0;
      sweep_wait   <= '0;
      scan_phase   <= '0;
      sweep_conn_o <= '0;
      scan_addr    <= '0;
      scan_addr_q  <= '0;
      scan_valid_q <= 1'b0;
    end else begin
      scan_addr_q  <= scan_addr;
      scan_valid_q <= !sweep_due_o && !init_busy_i && scan_step;
      scan_phase   <= scan_phase + 1'b1;
      if (!sweep_due_o && scan_step) scan_addr <= scan_addr + 1'b1;
      if (sweep_due_o && !sweep_starved_o) sweep_wait <= sweep_wait + 1'b1;
      if (sweep_take_i) begin
        sweep_due_o <= 1'b0;
        sweep_wait  <= '0;
      end else if (fire_take) begin
        sweep_due_o  <= 1'b1;
        sweep_conn_o <= fire_conn;
        if (scan_valid_q && scan_due) scan_addr <= scan_addr_q;
      end else if (!sweep_due_o && scan_valid_q && scan_due) begin
        sweep_due_o  <= 1'b1;
        sweep_conn_o <= conn_id_t'(scan_addr_q);
        scan_addr    <= scan_addr_q + 1'b1;
      end
    end
  end

  // RELEASE QUEUE
  logic queue_valid;
  logic queue_ready;
  logic queue_in_ready;
  ack_t queue_data;

  flt_fifo #(
      .T    (ack_t),
      .DEPTH(OutDepth)
  ) u_ack_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (queue_in_ready),
      .in_data_i  (push_data_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_ready),
      .out_data_o (queue_data),
      .count_o    (ack_count)
  );

  assign room_o = 32'(ack_count) < OutDepth;

  // WINDOW
  // The window is formed here, for the ACK number the released ACK carries, in two stages behind
  // the queue: the room below the limit, then the scale shift and the 16-bit saturation.
  logic room_valid;
  ack_t room_req;
  seq_t room;
  logic room_ready;
  seq_t scaled;

  assign room_ready = !room_valid || !ack_valid_o || ack_ready_i;
  assign queue_ready = room_ready;
  assign scaled = room >> room_req.wscale;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_valid  <= 1'b0;
      ack_valid_o <= 1'b0;
    end else begin
      if (room_ready) room_valid <= queue_valid;
      if (!ack_valid_o || ack_ready_i) ack_valid_o <= room_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (room_ready && queue_valid) begin
      room_req <= queue_data;
      room     <= queue_data.rcv_limit - queue_data.ack;
    end
    if (room_valid && (!ack_valid_o || ack_ready_i)) begin
      ack_o <= room_req;
      if (room[31]) ack_o.window <= '0;
      else if (scaled[31:16] != '0) ack_o.window <= WindowMax;
      else ack_o.window <= scaled[15:0];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> queue_in_ready);

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
      ack_o
  ));

  a_sweep_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_take_i |-> sweep_due_o);
`endif

endmodule
