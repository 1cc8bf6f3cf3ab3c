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
  // A firing marks its connection until an ACK of it is released. A marked connection is called
  // for a sweep at the firing and again at every gate write that finds written at its threshold,
  // so the delayed ACK leaves at the later of the firing and its confirmation. The mark is kept
  // when the firing finds nothing pending, because the request may still be on its way to the gate.
  // Calls are bits, so none is lost to a collision or a burst of firings.
  logic  [Depth-1:0] fired;
  logic  [Depth-1:0] called;  // sweep wanted
  addr_t             fire_addr;
  addr_t             push_addr;
  logic              view_due;
  logic              due_wr_q;
  addr_t             due_addr_q;
  logic              due_call;

  assign fire_addr = addr_t'(fire_conn_i);
  assign push_addr = addr_t'(push_data_i.conn.id);
  assign view_due  = view_i.pending && $signed(view_i.written - view_i.threshold) >= 0;

  // The due write is registered to keep the compare off the mark lookup. A release of the
  // connection in the next cycle has answered that write, so it cancels the call.
  assign due_call  = due_wr_q && fired[due_addr_q] && !(push_i && push_addr == due_addr_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_wr_q   <= 1'b0;
      due_addr_q <= '0;
    end else begin
      due_wr_q   <= view_wr_i && view_due;
      due_addr_q <= view_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired  <= '0;
      called <= '0;
    end else begin
      if (sweep_take_i) called[addr_t'(sweep_conn_o)] <= 1'b0;
      if (push_i) begin
        fired[push_addr]  <= 1'b0;
        called[push_addr] <= 1'b0;
      end
      if (due_call) called[due_addr_q] <= 1'b1;
      if (fire_valid_i) begin
        fired[fire_addr]  <= 1'b1;
        called[fire_addr] <= 1'b1;
      end
    end
  end

  // CALL PICKER
  // Calls are taken in connection order from a cursor, one word of WordBits connections at a
  // time, so every call is served within one round of the others. A word with no call ahead of
  // the cursor moves it to the next word that holds one.
  localparam int unsigned WordBits = Depth < 64 ? Depth : 64;
  localparam int unsigned Words = Depth / WordBits;
  localparam int unsigned WordAddrBits = Words > 1 ? $clog2(Words) : 1;
  localparam int unsigned BitAddrBits = $clog2(WordBits);

  logic     [WordAddrBits-1:0] call_word;
  logic     [ BitAddrBits : 0] call_bit;  // WordBits once the word is done
  logic     [    WordBits-1:0] word_calls;
  logic     [    WordBits-1:0] ahead_calls;
  logic     [       Words-1:0] busy_words;
  logic     [       Words-1:0] later_words;
  logic     [ BitAddrBits-1:0] ahead_first;
  logic     [WordAddrBits-1:0] next_word;
  logic                        call_take;
  conn_id_t                    call_conn;

  always_comb begin
    for (int word = 0; word < Words; word++) begin
      busy_words[word]  = |called[word*WordBits+:WordBits];
      later_words[word] = busy_words[word] && word > int'(call_word);
    end
    if (|later_words) next_word = WordAddrBits'(first_set(WordBits'(later_words)));
    else next_word = WordAddrBits'(first_set(WordBits'(busy_words)));
  end

  assign word_calls  = called[int'(call_word)*WordBits+:WordBits];
  assign ahead_calls = word_calls & ({WordBits{1'b1}} << call_bit);
  assign ahead_first = BitAddrBits'(first_set(ahead_calls));
  assign call_conn   = conn_id_t'(int'(call_word) * WordBits + int'(ahead_first));
  assign call_take   = !sweep_due_o && |ahead_calls && room_o && !init_busy_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      call_word <= '0;
      call_bit  <= '0;
    end else if (call_take) begin
      call_bit <= (BitAddrBits + 1)'(ahead_first) + 1'b1;
    end else if (!(|ahead_calls) && |busy_words) begin
      call_word <= next_word;
      call_bit  <= '0;
    end
  end

  // Index of the lowest set bit
  function automatic int unsigned first_set(logic [WordBits-1:0] bits);
    first_set = 0;
    for (int index = WordBits - 1; index >= 0; index--) if (bits[index]) first_set = index;
  endfunction

  // SWEEP
  // A copy of every gate is scanned, one connection every ScanPace cycles. A pending ACK that
  // written has reached gets a sweep operation, which releases it even when its requests were
  // delayed. The scan holds while the release queue is full, because a visit then releases nothing.
  // A call takes the sweep ahead of the scan, which then visits its find again.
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
      end else if (call_take) begin
        sweep_due_o  <= 1'b1;
        sweep_conn_o <= call_conn;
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

  // A firing, and a marked connection made due, are called until their sweep
  a_fire_called :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire_valid_i |=> called[$past(
      fire_addr
  )]);

  a_due_called :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_call |=> called[$past(due_addr_q)]);

  a_call_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_take |-> called[addr_t'(call_conn)]);

  a_call_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      called[addr_t'(call_conn)] && !(sweep_take_i && sweep_conn_o == call_conn)
      && !(push_i && push_addr == addr_t'(call_conn))
      |=> called[$past(
      addr_t'(call_conn)
  )]);

  if (Words > WordBits) begin : g_words_check
    $error("flt_place_gate: more call words than one priority encoder covers");
  end
`endif

endmodule
