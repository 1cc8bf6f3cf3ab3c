// Retransmission timers on a hierarchical wheel, RTT and RTO, and the peer SACK scoreboard.
module flt_rtx #(
    parameter flt_pkg::cfg_t CFG = flt_pkg::CFG_100G,
    parameter type REQ_T = flt_rtx_pkg::rtx_req_t,
    parameter type EVENT_T = flt_rtx_pkg::rtx_event_t,
    parameter type QUERY_T = flt_rtx_pkg::rtx_query_t,
    parameter type ANSWER_T = flt_rtx_pkg::rtx_answer_t
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    output logic           init_done_o,
    // timebase
    input  logic           tick_i,
    input  logic    [31:0] ts_i,
    input  logic    [31:0] rto_initial_i,
    input  logic    [31:0] rto_min_i,
    input  logic    [31:0] rto_max_i,
    // requests from the connection pipeline
    input  logic           req_valid_i,
    output logic           req_ready_o,
    output logic           req_almost_full_o,
    input  REQ_T           req_i,
    // timer events towards the connection pipeline
    output logic           event_valid_o,
    input  logic           event_ready_i,
    output EVENT_T         event_o,
    // SACK query from the retransmit path
    input  logic           query_valid_i,
    output logic           query_ready_o,
    input  QUERY_T         query_i,
    output logic           answer_valid_o,
    output ANSWER_T        answer_o,
    // status
    output logic    [31:0] now_o,
    output logic    [31:0] wheel_time_o
);

  import flt_pkg::*;
  import flt_rtx_pkg::*;

  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned AddrBits = $clog2(Depth);
  localparam int unsigned ReqDepth = 8;
  localparam int unsigned EventDepth = 8;
  localparam int unsigned ReqHeadroom = 4;
  localparam int unsigned Stages = 15;
  localparam int unsigned StageRtt = 9;  // estimator result and record data
  localparam int unsigned StageDecide = 12;
  localparam int unsigned StageWrite = 13;  // record write, event push, link reads
  localparam int unsigned LinkBits = $bits(link_t);

  typedef logic [AddrBits-1:0] addr_t;

  typedef enum logic [1:0] {
    ACT_NONE   = 2'd0,
    ACT_INSERT = 2'd1,
    ACT_MOVE   = 2'd2
  } action_e;

  // A request keeps the tick count and timestamp clock of the cycle it was accepted in. The age is
  // taken at the queue head, so that no subtract sits behind the request input.
  typedef struct packed {
    time_t       now;
    logic [31:0] ts_seen;
    logic [31:0] ts_span;
    REQ_T        req;
  } queued_t;

  typedef struct packed {
    logic        valid;
    logic        pop;
    addr_t       conn;
    time_t       now;
    logic [31:0] ts_age;
    logic [31:0] ts_span;
    REQ_T        req;
  } op_t;

  // INIT AND ISSUE SLOT
  // The record, RTT and SACK tables are cleared after reset. Operations issue in alternate
  // cycles, and SACK queries take the others.
  logic  init_busy;
  addr_t init_addr;
  logic  slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy <= 1'b1;
      init_addr <= '0;
      slot      <= 1'b0;
    end else begin
      if (init_busy) begin
        init_addr <= init_addr + 1'b1;
        if (32'(init_addr) == Depth - 1) init_busy <= 1'b0;
      end
      slot <= !slot;
    end
  end

  assign init_done_o = !init_busy;

  // TIME
  time_t        now;
  time_t        wheel_time;
  logic  [31:0] ts_seen;
  logic         ts_primed;
  logic  [31:0] ts_span;
  logic         history_write;

  assign history_write = !ts_primed || ts_i != ts_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now       <= '0;
      ts_seen   <= '0;
      ts_primed <= 1'b0;
      ts_span   <= '0;
    end else begin
      if (tick_i) now <= now + 32'd1;
      ts_seen   <= ts_i;
      ts_primed <= 1'b1;
      if (ts_primed && ts_i != ts_seen && ts_span != 32'(HistoryDepth - 1)) begin
        ts_span <= ts_span + 32'd1;
      end
    end
  end

  assign now_o        = now;
  assign wheel_time_o = wheel_time;

  // REQUEST QUEUE
  logic                             queue_valid;
  logic                             queue_take;
  queued_t                          queue_in;
  queued_t                          queue_out;
  REQ_T                             queue_head;
  logic    [$clog2(ReqDepth+1)-1:0] queue_count;
  logic                             queue_in_ready;

  assign queue_in = '{now: now, ts_seen: ts_seen, ts_span: ts_span, req: req_i};

  flt_fifo #(
      .T    (queued_t),
      .DEPTH(ReqDepth)
  ) u_req_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i && !init_busy),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_take),
      .out_data_o (queue_out),
      .count_o    (queue_count)
  );

  assign queue_head = queue_out.req;

  assign req_ready_o = queue_in_ready && !init_busy;
  assign req_almost_full_o = init_busy || 32'(queue_count) > ReqDepth - ReqHeadroom;

  // SLOT HEADS
  // Each level reads its own due head with the wheel time bits as the select, and the highest
  // busy level picks among the five. A select of the 320 heads by the picked slot put one 320-way
  // mux behind the level compare.
  link_t                     heads     [ Slots];
  logic  [       Levels-1:0] due_level;
  logic  [       Levels-1:0] due_busy;
  logic  [$clog2(Slots)-1:0] due_slot  [Levels];
  link_t                     due_head  [Levels];
  logic  [       Levels-1:0] due_pick;  // one-hot, the highest busy level
  logic                      pop_ready;
  logic  [$clog2(Slots)-1:0] pop_slot;

  always_comb begin
    for (int level = 0; level < Levels; level++) begin
      due_level[level] = (wheel_time & ((time_t'(1) << (SlotBits * level)) - time_t'(1))) == '0;
      due_slot[level] = ($clog2(Slots))'(level * SlotsPerLevel) +
          ($clog2(Slots))'(wheel_time[SlotBits*level+:SlotBits]);
      due_head[level] = heads[due_slot[level]];
      due_busy[level] = due_level[level] && due_head[level].valid;
    end
    for (int level = 0; level < Levels; level++) begin
      due_pick[level] = due_busy[level];
      for (int above = level + 1; above < Levels; above++) begin
        if (due_busy[above]) due_pick[level] = 1'b0;
      end
    end
    pop_ready = |due_busy;
    pop_slot  = '0;
    for (int level = 0; level < Levels; level++) begin
      if (due_pick[level]) pop_slot |= due_slot[level];
    end
  end

  addr_t pop_conn;

  always_comb begin
    pop_conn = '0;
    for (int level = 0; level < Levels; level++) begin
      if (due_pick[level]) pop_conn |= addr_t'(due_head[level].id);
    end
  end

  // PIPELINE OCCUPANCY
  op_t pipe[1:Stages];
  logic busy;
  logic [$clog2(EventDepth+1)-1:0] event_count;
  logic [$clog2(Stages+1)-1:0] pops_in_flight;

  always_comb begin
    busy           = 1'b0;
    pops_in_flight = '0;
    for (int stage = 1; stage <= Stages; stage++) begin
      busy = busy || pipe[stage].valid;
      if (stage <= StageWrite && pipe[stage].valid && pipe[stage].pop) begin
        pops_in_flight = pops_in_flight + 1'b1;
      end
    end
  end

  // An operation waits while its connection is anywhere in the pipeline, so every record,
  // RTT and SACK word is read after the previous write of its connection. The due head of
  // every level is compared before the pick, which then selects one of the results.
  logic request_hazard;
  logic [Levels-1:0] level_hazard;
  logic pop_hazard;

  always_comb begin
    request_hazard = 1'b0;
    level_hazard   = '0;
    for (int stage = 1; stage <= Stages; stage++) begin
      if (pipe[stage].valid && pipe[stage].conn == addr_t'(queue_head.conn.id))
        request_hazard = 1'b1;
      for (int level = 0; level < Levels; level++) begin
        if (pipe[stage].valid && pipe[stage].conn == addr_t'(due_head[level].id))
          level_hazard[level] = 1'b1;
      end
    end
    pop_hazard = |(due_pick & level_hazard);
  end

  // ISSUE
  // Requests go first. A pop takes the slot when it has been passed over three times, so a
  // draining slot keeps moving under a full request load. The wheel steps only when the
  // pipeline is empty, because every operation places its entry against the wheel time.
  logic step_wanted;
  logic issue_slot;
  logic request_ok;
  logic pop_ok;
  logic issue_request;
  logic issue_pop;
  logic [1:0] pop_passed;
  assign step_wanted = !pop_ready && wheel_time != now;
  assign issue_slot = slot && !init_busy && !step_wanted;
  assign request_ok = issue_slot && queue_valid && !request_hazard;
  assign pop_ok = issue_slot && pop_ready && !pop_hazard
      && 32'(event_count) + 32'(pops_in_flight) < EventDepth;
  assign issue_pop = pop_ok && (!request_ok || pop_passed == 2'd3);
  assign issue_request = request_ok && !issue_pop;
  assign queue_take = issue_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_passed <= '0;
      wheel_time <= '0;
    end else begin
      if (issue_pop) begin
        pop_passed <= '0;
      end else if (issue_request && pop_ok && pop_passed != 2'd3) begin
        pop_passed <= pop_passed + 2'd1;
      end
      if (step_wanted && !busy) begin
        wheel_time <= wheel_time + 32'd1;
      end
    end
  end

  // TABLES
  logic                 rtt_write;
  rtt_entry_t           rtt_write_data;
  rtt_entry_t           rtt_read_data;
  logic          [31:0] history_data;
  logic                 record_read;
  timer_record_t        record_data;
  logic                 record_write;
  addr_t                record_write_addr;
  timer_record_t        record_write_data;
  logic                 rtt_out_valid;
  rtt_entry_t           rtt_out_entry;
  logic                 [31:0] rtt_out_persist;
  logic                 [31:0] persist_base;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(rtt_entry_t))
  ) u_rtt (
      .clk_i    (clk_i),
      .rd_en_i  (issue_request),
      .rd_addr_i(addr_t'(queue_head.conn.id)),
      .rd_data_o(rtt_read_data),
      .wr_en_i  (init_busy || rtt_write),
      .wr_addr_i(init_busy ? init_addr : pipe[StageRtt].conn),
      .wr_data_i(init_busy ? '0 : rtt_write_data)
  );

  flt_ram_1r1w #(
      .DEPTH(HistoryDepth),
      .WIDTH(32)
  ) u_history (
      .clk_i    (clk_i),
      .rd_en_i  (issue_request),
      .rd_addr_i(queue_head.ts_echo[HistoryBits-1:0]),
      .rd_data_o(history_data),
      .wr_en_i  (history_write),
      .wr_addr_i(ts_i[HistoryBits-1:0]),
      .wr_data_i(now)
  );

  assign record_read = pipe[StageRtt-1].valid;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(timer_record_t))
  ) u_record (
      .clk_i    (clk_i),
      .rd_en_i  (record_read),
      .rd_addr_i(pipe[StageRtt-1].conn),
      .rd_data_o(record_data),
      .wr_en_i  (init_busy || record_write),
      .wr_addr_i(init_busy ? init_addr : record_write_addr),
      .wr_data_i(init_busy ? '0 : record_write_data)
  );

  // RTT ESTIMATOR
  assign persist_base = pipe[1].req.persist_interval > MaxInterval ? MaxInterval :
      pipe[1].req.persist_interval == '0 ? 32'd1 : pipe[1].req.persist_interval;

  flt_rtx_rtt u_rtt_pipe (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (pipe[1].valid && !pipe[1].pop),
      .in_gen_i       (pipe[1].req.conn.gen),
      .in_entry_i     (rtt_read_data),
      .in_ts_valid_i  (pipe[1].req.ts_valid),
      .in_ts_age_i    (pipe[1].ts_age),
      .in_ts_span_i   (pipe[1].ts_span),
      .in_ts_start_i  (history_data),
      .in_ack_valid_i (pipe[1].req.ack_valid),
      .in_ack_i       (pipe[1].req.ack),
      .in_time_valid_i(pipe[1].req.time_valid),
      .in_time_end_i  (pipe[1].req.time_end),
      .in_retransmit_i(pipe[1].req.retransmit),
      .in_backoff_i   (pipe[1].req.backoff),
      .in_persist_arm_i(pipe[1].req.timer_op[TimerPersist] == TOP_ARM),
      .in_persist_backoff_i(pipe[1].req.persist_backoff),
      .in_persist_base_i(persist_base),
      .in_now_i       (pipe[1].now),
      .rto_initial_i  (rto_initial_i),
      .rto_min_i      (rto_min_i),
      .rto_max_i      (rto_max_i),
      .out_valid_o    (rtt_out_valid),
      .out_entry_o    (rtt_out_entry),
      .out_persist_o  (rtt_out_persist)
  );

  assign rtt_write = rtt_out_valid;
  assign rtt_write_data = rtt_out_entry;

  // SACK SCOREBOARD
  flt_rtx_sack #(
      .CFG     (CFG),
      .QUERY_T (QUERY_T),
      .ANSWER_T(ANSWER_T)
  ) u_sack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_i            (init_busy),
      .init_addr_i       (init_addr),
      .read_i            (issue_request),
      .read_addr_i       (addr_t'(queue_head.conn.id)),
      .update_i          (pipe[1].valid && !pipe[1].pop),
      .update_gen_i      (pipe[1].req.conn.gen),
      .update_ack_valid_i(pipe[1].req.ack_valid),
      .update_ack_i      (pipe[1].req.ack),
      .update_clear_i    (pipe[1].req.backoff),
      .update_count_i    (pipe[1].req.sack_count),
      .update_block_i    (pipe[1].req.sack),
      .query_valid_i     (query_valid_i),
      .query_ready_o     (query_ready_o),
      .query_i           (query_i),
      .query_slot_i      (!slot),
      .answer_valid_o    (answer_valid_o),
      .answer_o          (answer_o)
  );

  // LINK RAMS
  // A read that meets a write to its address returns the old word, so the written word is
  // taken instead.
  logic  next_read;
  addr_t next_read_addr;
  link_t next_ram_data;
  link_t next_data;
  logic  next_write;
  addr_t next_write_addr;
  link_t next_write_data;
  logic  next_bypass;
  link_t next_bypass_data;
  logic  prev_read;
  addr_t prev_read_addr;
  link_t prev_ram_data;
  link_t prev_data;
  logic  prev_write;
  addr_t prev_write_addr;
  link_t prev_write_data;
  logic  prev_bypass;
  link_t prev_bypass_data;

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(LinkBits)
  ) u_next (
      .clk_i    (clk_i),
      .rd_en_i  (next_read),
      .rd_addr_i(next_read_addr),
      .rd_data_o(next_ram_data),
      .wr_en_i  (next_write),
      .wr_addr_i(next_write_addr),
      .wr_data_i(next_write_data)
  );

  flt_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(LinkBits)
  ) u_prev (
      .clk_i    (clk_i),
      .rd_en_i  (prev_read),
      .rd_addr_i(prev_read_addr),
      .rd_data_o(prev_ram_data),
      .wr_en_i  (prev_write),
      .wr_addr_i(prev_write_addr),
      .wr_data_i(prev_write_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_bypass <= 1'b0;
      prev_bypass <= 1'b0;
    end else begin
      next_bypass <= next_read && next_write && next_read_addr == next_write_addr;
      prev_bypass <= prev_read && prev_write && prev_read_addr == prev_write_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    next_bypass_data <= next_write_data;
    prev_bypass_data <= prev_write_data;
  end

  assign next_data = next_bypass ? next_bypass_data : next_ram_data;
  assign prev_data = prev_bypass ? prev_bypass_data : prev_ram_data;

  // A pop reads its successor in the issue cycle, and the others read their links in the
  // write stage, which always falls in the other parity. The address follows the parity, so
  // the late pop decision drives only the read enable.
  assign next_read = issue_pop || pipe[StageWrite].valid;
  assign next_read_addr = slot ? pop_conn : pipe[StageWrite].conn;
  assign prev_read = pipe[StageWrite].valid;
  assign prev_read_addr = pipe[StageWrite].conn;

  // ISSUE REGISTER
  logic [$clog2(Slots)-1:0] pop_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= Stages; stage++) pipe[stage].valid <= 1'b0;
    end else begin
      pipe[1].valid  <= issue_request || issue_pop;
      pipe[1].pop    <= issue_pop;
      pipe[1].conn   <= issue_pop ? pop_conn : addr_t'(queue_head.conn.id);
      pipe[1].now    <= queue_out.now;
      pipe[1].ts_age <= queue_out.ts_seen - queue_head.ts_echo;
      pipe[1].ts_span <= queue_out.ts_span;
      pipe[1].req    <= queue_head;
      for (int stage = 2; stage <= Stages; stage++) pipe[stage] <= pipe[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    pop_slot_q <= pop_slot;
  end

  // INTERVALS
  // Delayed-ACK deadlines are formed early, the RTO and persist ones when the estimator is done.
  time_t [Timers-1:0] interval_clamped;
  time_t [Timers-1:0] early_deadline;

  always_ff @(posedge clk_i) begin
    interval_clamped[TimerRto] <= '0;
    interval_clamped[TimerDack] <= (pipe[1].req.dack_interval > MaxInterval) ? MaxInterval
        : (pipe[1].req.dack_interval == '0) ? 32'd1 : pipe[1].req.dack_interval;
    interval_clamped[TimerPersist] <= '0;
    for (int timer = 0; timer < Timers; timer++) begin
      early_deadline[timer] <= pipe[2].now + interval_clamped[timer];
    end
  end

  time_t [Timers-1:0] held_deadline[4:StageRtt];

  always_ff @(posedge clk_i) begin
    held_deadline[4] <= early_deadline;
    for (int stage = 5; stage <= StageRtt; stage++) held_deadline[stage] <= held_deadline[stage-1];
  end

  // TIMER STAGE 1: OPERATIONS ON THE RECORD
  timer_record_t t1_record;
  timer_record_t applied;

  always_comb begin
    applied = record_data;
    if (!pipe[StageRtt].pop) begin
      if (record_data.gen != pipe[StageRtt].req.conn.gen) begin
        applied.armed = '0;
        applied.gen   = pipe[StageRtt].req.conn.gen;
      end
      for (int timer = 0; timer < Timers; timer++) begin
        if (pipe[StageRtt].req.timer_op[timer] == TOP_ARM || (timer == TimerRto &&
            pipe[StageRtt].req.timer_op[timer] == TOP_START && !applied.armed[timer])) begin
          applied.armed[timer] = 1'b1;
          unique case (timer)
            TimerRto: applied.deadline[timer] = pipe[StageRtt].now + rtt_out_entry.rto;
            TimerPersist: applied.deadline[timer] = pipe[StageRtt].now + rtt_out_persist;
            default: applied.deadline[timer] = held_deadline[StageRtt][timer];
          endcase
        end else if (pipe[StageRtt].req.timer_op[timer] == TOP_CANCEL) begin
          applied.armed[timer] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    t1_record <= applied;
  end

  // TIMER STAGE 2: OFFSETS FROM THE WHEEL TIME
  timer_record_t t2_record;
  time_t [Timers-1:0] t2_offset;
  time_t t2_slot_offset;

  always_ff @(posedge clk_i) begin
    t2_record <= t1_record;
    for (int timer = 0; timer < Timers; timer++) begin
      t2_offset[timer] <= t1_record.deadline[timer] - wheel_time;
    end
    t2_slot_offset <= t1_record.slot_deadline - wheel_time;
  end

  // TIMER STAGE 3: DUE TIMERS, EARLIEST PLACE
  // Only a pop fires. A request leaves a due timer armed, and its pop fires it in this step.
  // A deadline counts from the tick of acceptance, so it may already lie at or behind the
  // wheel time when the request issues. Such a deadline is placed one step ahead, and the
  // record keeps the true value, which is due when that slot is popped.
  time_t                      wheel_next;
  timer_mask_t                due;
  timer_mask_t                remaining;
  timer_mask_t                earliest;
  timer_mask_t                behind;
  time_t         [Timers-1:0] place_offset;
  logic                       earlier;
  timer_record_t              t3_record;
  timer_mask_t                t3_due;
  timer_mask_t                t3_remaining;
  time_t                      t3_earliest;
  logic                       t3_earlier;

  always_ff @(posedge clk_i) begin
    wheel_next <= wheel_time + 32'd1;
  end

  always_comb begin
    for (int timer = 0; timer < Timers; timer++) begin
      behind[timer] = t2_offset[timer][31] || t2_offset[timer] == '0;
      due[timer] = pipe[StageDecide-1].pop && t2_record.armed[timer] && behind[timer];
      place_offset[timer] = behind[timer] ? 32'd1 : t2_offset[timer];
    end
    remaining = t2_record.armed & ~due;
    earlier   = 1'b0;
    for (int timer = 0; timer < Timers; timer++) begin
      earliest[timer] = remaining[timer];
      for (int other = 0; other < Timers; other++) begin
        if (other != timer && remaining[other]) begin
          if (place_offset[other] < place_offset[timer]
              || (place_offset[other] == place_offset[timer] && other < timer)) begin
            earliest[timer] = 1'b0;
          end
        end
      end
      if (remaining[timer] && $signed(place_offset[timer]) < $signed(t2_slot_offset))
        earlier = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    t3_record    <= t2_record;
    t3_due       <= due;
    t3_remaining <= remaining;
    t3_earlier   <= earlier;
    t3_earliest  <= '0;
    for (int timer = 0; timer < Timers; timer++) begin
      if (earliest[timer]) t3_earliest <= behind[timer] ? wheel_next : t2_record.deadline[timer];
    end
  end

  // TIMER STAGE 4: SLOT AND ACTION
  // The level is the highest six-bit group in which the deadline differs from the wheel time.
  logic          [LevelBits-1:0] level;
  slot_t                         new_slot;
  time_t                         new_slot_deadline;
  action_e                       action;
  timer_record_t                 decided;

  always_comb begin
    level = LevelBits'(Levels - 1);
    for (int candidate = Levels - 2; candidate >= 0; candidate--) begin
      if ((t3_earliest >> (SlotBits * (candidate + 1))) == (wheel_time >> (SlotBits * (candidate + 1)))) begin
        level = LevelBits'(candidate);
      end
    end
    new_slot.level    = level;
    new_slot.index    = t3_earliest[SlotBits*level+:SlotBits];
    new_slot_deadline = t3_earliest & ~((time_t'(1) << (SlotBits * level)) - time_t'(1));

    decided           = t3_record;
    decided.armed     = t3_remaining;
    action            = ACT_NONE;
    if (pipe[StageDecide].pop) begin
      decided.in_wheel = |t3_remaining;
      if (|t3_remaining) action = ACT_INSERT;
    end else if (|t3_remaining) begin
      if (!t3_record.in_wheel) begin
        action = ACT_INSERT;
      end else if (t3_earlier) begin
        action = ACT_MOVE;
      end
    end
    if (action != ACT_NONE) begin
      decided.in_wheel      = 1'b1;
      decided.slot          = new_slot;
      decided.slot_deadline = new_slot_deadline;
    end
  end

  action_e       t4_action;
  slot_t         t4_old_slot;
  timer_record_t t4_record;
  timer_mask_t   t4_fire;

  always_ff @(posedge clk_i) begin
    t4_action   <= action;
    t4_old_slot <= t3_record.slot;
    t4_record   <= decided;
    t4_fire     <= t3_due;
  end

  // RECORD WRITE AND EVENT
  logic   event_push;
  EVENT_T event_data;
  logic   event_in_ready;

  assign record_write      = pipe[StageWrite].valid;
  assign record_write_addr = pipe[StageWrite].conn;
  assign record_write_data = t4_record;
  assign event_push        = pipe[StageWrite].valid && pipe[StageWrite].pop && |t4_fire;

  always_comb begin
    event_data          = '0;
    event_data.conn.id  = conn_id_t'(pipe[StageWrite].conn);
    event_data.conn.gen = t4_record.gen;
    event_data.expired  = t4_fire;
  end

  flt_fifo #(
      .T    (EVENT_T),
      .DEPTH(EventDepth)
  ) u_event_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (event_push),
      .in_ready_o (event_in_ready),
      .in_data_i  (event_data),
      .out_valid_o(event_valid_o),
      .out_ready_i(event_ready_i),
      .out_data_o (event_o),
      .count_o    (event_count)
  );

  // LIST UPDATES
  // The insert at the head of the new slot is written first, the unlink from the old slot one
  // cycle later. Neither slot is ever due while the operation runs.
  action_e                     l1_action;
  slot_t                       l1_new_slot;
  addr_t                       l1_conn;
  link_t                       l1_next;
  link_t                       l1_prev;
  logic                        l1_was_head;
  logic    [$clog2(Slots)-1:0] old_head_index;
  logic    [$clog2(Slots)-1:0] l1_old_index;

  assign old_head_index = ($clog2(
      Slots
  ))'(t4_old_slot.level * SlotsPerLevel) + ($clog2(
      Slots
  ))'(t4_old_slot.index);

  always_ff @(posedge clk_i) begin
    l1_new_slot  <= t4_record.slot;
    l1_old_index <= old_head_index;
    l1_conn      <= pipe[StageWrite].conn;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_action <= ACT_NONE;
    end else begin
      l1_action <= pipe[StageWrite].valid ? t4_action : ACT_NONE;
    end
  end

  link_t                     l1_new_head;
  logic  [$clog2(Slots)-1:0] l1_new_index;

  assign l1_new_index = ($clog2(
      Slots
  ))'(l1_new_slot.level * SlotsPerLevel) + ($clog2(
      Slots
  ))'(l1_new_slot.index);
  assign l1_new_head = heads[l1_new_index];
  assign l1_next = next_data;
  assign l1_prev = prev_data;
  assign l1_was_head = heads[l1_old_index].valid && addr_t'(heads[l1_old_index].id) == l1_conn;

  action_e l2_action;
  logic    l2_was_head;
  link_t   l2_next;
  link_t   l2_prev;
  logic [$clog2(Slots)-1:0] l2_old_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_action <= ACT_NONE;
    end else begin
      l2_action <= l1_action;
    end
  end

  always_ff @(posedge clk_i) begin
    l2_was_head  <= l1_was_head;
    l2_next      <= l1_next;
    l2_prev      <= l1_prev;
    l2_old_index <= l1_old_index;
  end

  always_comb begin
    next_write      = 1'b0;
    next_write_addr = l1_conn;
    next_write_data = l1_new_head;
    prev_write      = 1'b0;
    prev_write_addr = addr_t'(l1_new_head.id);
    prev_write_data = '{valid: 1'b1, id: conn_id_t'(l1_conn)};
    if (l1_action != ACT_NONE) begin
      next_write = 1'b1;
      prev_write = l1_new_head.valid;
    end else if (l2_action == ACT_MOVE && !l2_was_head) begin
      next_write      = 1'b1;
      next_write_addr = addr_t'(l2_prev.id);
      next_write_data = l2_next;
      prev_write      = l2_next.valid;
      prev_write_addr = addr_t'(l2_next.id);
      prev_write_data = l2_prev;
    end
  end

  // HEAD FLOPS
  // A pop unlinks the due head one cycle after issue, from the successor read at issue.
  logic pop_unlink;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_unlink <= 1'b0;
    end else begin
      pop_unlink <= issue_pop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Slots; index++) heads[index] <= '0;
    end else begin
      if (pop_unlink) heads[pop_slot_q] <= next_data;
      if (l1_action != ACT_NONE) begin
        heads[l1_new_index] <= '{valid: 1'b1, id: conn_id_t'(l1_conn)};
      end
      if (l2_action == ACT_MOVE && l2_was_head) heads[l2_old_index] <= l2_next;
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_ready_o, event_valid_o, init_done_o, issue_request, issue_pop}
  ))
  else $error("flt_rtx: unknown control");

  a_event_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_push |-> event_in_ready)
  else $error("flt_rtx: timer event pushed into a full queue");

  a_issue_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_request || issue_pop) |-> slot)
  else $error("flt_rtx: issue outside the slot");

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_request && issue_pop))
  else $error("flt_rtx: two operations in one slot");

  a_next_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue_pop && pipe[StageWrite].valid))
  else $error("flt_rtx: link read port taken twice");

  a_step_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wheel_time != $past(
      wheel_time
  ) |-> !$past(
      busy
  ))
  else $error("flt_rtx: wheel stepped with operations in flight");

  a_wheel_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (now - wheel_time) < 32'h8000_0000)
  else $error("flt_rtx: wheel time ahead of the tick count");

  a_insert_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe[StageDecide].valid && action != ACT_NONE |-> t3_earliest != wheel_time
      && (t3_earliest - wheel_time) < 32'h4000_0000)
  else $error("flt_rtx: entry placed at or behind the wheel time");

  a_insert_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_action != ACT_NONE |-> !(due_level[l1_new_slot.level]
      && due_slot[l1_new_slot.level] == l1_new_index))
  else $error("flt_rtx: entry placed in a due slot");

  a_move_not_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      l2_action == ACT_MOVE |-> !(due_level[32'(l2_old_index) / SlotsPerLevel]
      && due_slot[32'(l2_old_index) / SlotsPerLevel] == l2_old_index))
  else $error("flt_rtx: entry moved out of a due slot");

  a_queue_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && req_ready_o |-> queue_in_ready)
  else $error("flt_rtx: request lost");

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && !req_ready_o |=> req_valid_i)
  else $error("flt_rtx: request withdrawn before it was taken");

  a_rto_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni || init_busy)
      rto_min_i != '0 && rto_min_i <= rto_max_i && rto_max_i <= MaxInterval
      && rto_initial_i >= rto_min_i && rto_initial_i <= rto_max_i)
  else $error("flt_rtx: RTO limits out of range");
`endif

endmodule
