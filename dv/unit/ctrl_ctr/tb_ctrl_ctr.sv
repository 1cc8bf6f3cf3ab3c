module tb_ctrl_ctr;

  import flt_pkg::*;

  timeunit 1ns / 1ps;

  parameter int unsigned BUILD = 0;
  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned Counters = 8;
  localparam int unsigned History = 4;
  localparam int unsigned HotConns = 4;
  localparam longint WatchdogCycles = 600_000;

  // Counter indices
  localparam int unsigned CtrSegments = 0;
  localparam int unsigned CtrBytes = 1;
  localparam int unsigned CtrDropped = 2;
  localparam int unsigned CtrSent = 3;
  localparam int unsigned CtrRetransmits = 4;
  localparam int unsigned CtrDupAcks = 5;
  localparam int unsigned CtrPlaceErrors = 6;
  localparam int unsigned CtrHeld = 7;

  // Banks: events of the connection pipeline, and segments sent
  localparam int unsigned Banks = 2;
  localparam int unsigned BankPipe = 0;
  localparam int unsigned BankSeg = 1;

  // CLOCK AND DUT
  logic                  clk;
  logic                  rst_n;
  logic                  init_done;
  logic                  dec_valid;
  conn_decision_t        dec;
  logic                  freed;
  logic                  dupack;
  logic                  timeout;
  conn_id_t              send_conn;
  logic                  seg_sent;
  conn_id_t              seg_conn;
  logic                  retx_sent;
  conn_id_t              retx_conn;
  logic                  clear_valid;
  conn_id_t              clear_id;
  logic           [15:0] sel;
  logic           [31:0] data;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  flt_ctrl_ctr #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .dec_valid_i     (dec_valid),
      .dec_i           (dec),
      .dec_freed_i     (freed),
      .send_dupack_i   (dupack),
      .send_timeout_i  (timeout),
      .send_conn_i     (send_conn),
      .seg_sent_i      (seg_sent),
      .seg_sent_conn_i (seg_conn),
      .retx_sent_i     (retx_sent),
      .retx_sent_conn_i(retx_conn),
      .clear_valid_i   (clear_valid),
      .clear_id_i      (clear_id),
      .conn_ctr_sel_i  (sel),
      .conn_ctr_data_o (data)
  );

  // MODEL
  // Each bank counts its own events. An event takes effect in the cycle after
  // it is presented, a clear in the cycle after it is presented or one later
  // when an event of that bank came with it. A bank's window in cycle x shows
  // the counter selected in x-1 with the effects up to x-2, or, when an event
  // of the bank was presented in x-2, the value it showed in x-1. The port in
  // cycle x carries the sum of the two bank windows of x-1.
  logic           [31:0] model            [  Banks] [Depth] [Counters];
  logic                  hist_dec         [History];
  conn_decision_t        hist_dec_data    [History];
  logic                  hist_freed       [History];
  logic                  hist_dupack      [History];
  logic                  hist_timeout     [History];
  conn_id_t              hist_send_conn   [History];
  logic                  hist_seg         [History];
  logic                  hist_retx        [History];
  conn_id_t              hist_seg_conn    [History];
  logic                  hist_op          [History] [Banks];
  logic                  hist_clear       [History];
  conn_id_t              hist_clear_id    [History];
  logic           [15:0] hist_sel         [History];
  logic           [31:0] window_prev      [  Banks];
  logic           [31:0] port_next;
  longint                send_pulses_seen;
  longint                segments_seen;
  longint                transmit_checks;
  int                    since_reset;
  longint                cycle;
  int                    errors;
  longint                checks;
  longint                decisions_seen;
  longint                clears_seen;
  longint                nonzero_checks;
  int                    outcome_seen     [     16];

  function automatic logic [31:0] model_read(int unsigned bank, logic [15:0] selection);
    int unsigned index = selection[15:12];
    int unsigned conn = selection[11:0];
    if (conn >= Depth || index >= Counters) return '0;
    return model[bank][conn][index];
  endfunction

  function automatic void model_clear_all();
    foreach (model[bank, conn, index]) model[bank][conn][index] = '0;
  endfunction

  // A segment above rcv_nxt that comes back with its buffer freed was a duplicate or refused
  function automatic void model_decision(conn_decision_t d, logic buffer_freed);
    int unsigned conn = d.conn.id;
    if (d.kind == EV_COMMIT) begin
      if (!(d.outcome inside {DEC_STALE, DEC_QUARANTINE})) model[BankPipe][conn][CtrSegments]++;
      if (d.outcome == DEC_COMPLETE && d.payload_len == '0) begin
        model[BankPipe][conn][CtrBytes] += d.rcv_nxt - d.seq;
      end else if (d.outcome == DEC_COMPLETE) begin
        model[BankPipe][conn][CtrBytes] += d.end_seq - d.seq;
      end
      if (d.outcome inside {DEC_REJECT, DEC_PAWS, DEC_EXC_DROP, DEC_STOPPED, DEC_OLD})
        model[BankPipe][conn][CtrDropped]++;
      if (d.outcome == DEC_ISLAND && buffer_freed) model[BankPipe][conn][CtrDropped]++;
      if (d.outcome == DEC_ISLAND && !buffer_freed) model[BankPipe][conn][CtrHeld]++;
    end
    if (d.kind == EV_PLACE_FAIL && d.outcome == DEC_ROLLBACK)
      model[BankPipe][conn][CtrPlaceErrors]++;
  endfunction

  // A retransmission timeout and a retransmitted segment both count as a retransmission
  function automatic void model_send(logic was_dupack, logic was_timeout, conn_id_t conn);
    if (was_dupack) model[BankPipe][conn][CtrDupAcks]++;
    if (was_timeout) model[BankPipe][conn][CtrRetransmits]++;
  endfunction

  function automatic void model_segment(logic was_retx, conn_id_t conn);
    model[BankSeg][conn][CtrSent]++;
    if (was_retx) model[BankSeg][conn][CtrRetransmits]++;
  endfunction

  function automatic void model_clear(int unsigned bank, conn_id_t id);
    for (int unsigned index = 0; index < Counters; index++) model[bank][id][index] = '0;
  endfunction

  task automatic reset_history();
    for (int unsigned age = 0; age < History; age++) begin
      hist_dec[age] = 1'b0;
      hist_clear[age] = 1'b0;
      hist_sel[age] = '0;
      hist_dupack[age] = 1'b0;
      hist_timeout[age] = 1'b0;
      hist_seg[age] = 1'b0;
      hist_retx[age] = 1'b0;
      foreach (hist_op[age][bank]) hist_op[age][bank] = 1'b0;
    end
    foreach (window_prev[bank]) window_prev[bank] = '0;
    port_next = '0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    logic [31:0] expected;
    logic [31:0] window_now;
    logic [31:0] bank_window;
    cycle++;
    if (!rst_n) begin
      model_clear_all();
      reset_history();
      since_reset = 0;
      if (data !== '0) begin
        errors++;
        $display("ERROR cycle %0d: window 0x%08h in reset", cycle, data);
      end
    end else begin
      if (init_done !== (since_reset >= int'(Depth))) begin
        errors++;
        $display("ERROR cycle %0d: init_done_o %b at cycle %0d after reset", cycle, init_done,
                 since_reset);
      end
      since_reset++;

      for (int age = History - 1; age > 0; age--) begin
        hist_dec[age]       = hist_dec[age-1];
        hist_dec_data[age]  = hist_dec_data[age-1];
        hist_freed[age]     = hist_freed[age-1];
        hist_dupack[age]    = hist_dupack[age-1];
        hist_timeout[age]   = hist_timeout[age-1];
        hist_send_conn[age] = hist_send_conn[age-1];
        hist_seg[age]       = hist_seg[age-1];
        hist_retx[age]      = hist_retx[age-1];
        hist_seg_conn[age]  = hist_seg_conn[age-1];
        hist_op[age]        = hist_op[age-1];
        hist_clear[age]     = hist_clear[age-1];
        hist_clear_id[age]  = hist_clear_id[age-1];
        hist_sel[age]       = hist_sel[age-1];
      end
      hist_dec[0]          = dec_valid;
      hist_dec_data[0]     = dec;
      hist_freed[0]        = freed;
      hist_dupack[0]       = dupack;
      hist_timeout[0]      = timeout;
      hist_send_conn[0]    = send_conn;
      hist_seg[0]          = seg_sent;
      hist_retx[0]         = retx_sent;
      hist_seg_conn[0]     = retx_sent ? retx_conn : seg_conn;
      hist_op[0][BankPipe] = dec_valid || dupack || timeout;
      hist_op[0][BankSeg]  = seg_sent || retx_sent;
      hist_clear[0]        = clear_valid;
      hist_clear_id[0]     = clear_id;
      hist_sel[0]          = sel;
      if (dec_valid) begin
        decisions_seen++;
        outcome_seen[dec.outcome]++;
      end
      if (clear_valid) clears_seen++;
      if (dupack || timeout) send_pulses_seen++;
      if (seg_sent || retx_sent) segments_seen++;

      // Port in the cycle just ended, the bank windows of the cycle before
      expected = port_next;
      checks++;
      if (data !== expected) begin
        errors++;
        $display("ERROR cycle %0d: window 0x%08h, expected 0x%08h (selection 0x%04h)", cycle, data,
                 expected, hist_sel[2]);
      end else if (expected != '0) begin
        nonzero_checks++;
        if (hist_sel[2][15:12] inside {CtrSent, CtrRetransmits, CtrDupAcks}) transmit_checks++;
      end

      // Bank windows in the cycle just ended
      port_next = '0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        window_now = model_read(bank, hist_sel[1]);
        bank_window = hist_op[2][bank] ? window_prev[bank] : window_now;
        window_prev[bank] = window_now;
        port_next += bank_window;
      end

      // Effects of the previous cycle
      if (hist_dec[2]) model_decision(hist_dec_data[2], hist_freed[2]);
      if (hist_op[2][BankPipe]) model_send(hist_dupack[2], hist_timeout[2], hist_send_conn[2]);
      if (hist_op[2][BankSeg]) model_segment(hist_retx[2], hist_seg_conn[2]);
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (hist_clear[2] && !hist_op[2][bank]) model_clear(bank, hist_clear_id[2]);
        if (hist_clear[3] && hist_op[3][bank]) model_clear(bank, hist_clear_id[3]);
      end
    end
  end

  // STIMULUS
  conn_id_t hot                                                          [HotConns];
  int       dec_gap;  // cycles since the last event of the pipeline bank
  int       seg_gap;  // cycles since the last segment
  int       clear_gap;

  // Transmit pulses of the next driven cycle, cleared once driven
  logic     next_dupack;
  logic     next_timeout;
  conn_id_t next_send_conn;
  logic     next_seg;
  logic     next_retx;
  conn_id_t next_seg_conn;

  // Knobs of the random traffic, in percent
  int       dec_rate;
  int       clear_rate;
  int       sel_rate;
  int       hot_share;
  int       send_rate;
  int       seg_rate;

  function automatic conn_id_t pick_conn();
    if ($urandom_range(99) < hot_share) return hot[$urandom_range(HotConns-1)];
    return conn_id_t'($urandom_range(Depth - 1));
  endfunction

  function automatic conn_decision_t make_decision(conn_id_t id, event_kind_e kind,
                                                   conn_outcome_e outcome);
    conn_decision_t d;
    logic [31:0] length;
    d.kind = kind;
    d.conn.id = id;
    d.conn.gen = gen_t'($urandom);
    d.outcome = outcome;
    d.seq = $urandom;
    case ($urandom_range(
        9
    ))
      0: length = $urandom;  // any distance, so the byte counter wraps
      1: length = 0;
      default: length = $urandom_range(MaxFrameBytes);
    endcase
    d.end_seq = d.seq + length;
    d.rcv_nxt = $urandom;
    d.snd_una = $urandom;
    d.payload_offset = 8'($urandom);
    d.payload_len = frame_len_t'(length);
    d.buffer = alloc_result_t'({$urandom, $urandom});
    return d;
  endfunction

  function automatic conn_decision_t random_decision(conn_id_t id);
    event_kind_e kind;
    int unsigned roll = $urandom_range(99);
    if (roll < 65) kind = EV_COMMIT;
    else if (roll < 85) kind = EV_PLACE_FAIL;
    else if (roll < 90) kind = EV_READ_FAIL;
    else if (roll < 95) kind = EV_CREDIT;
    else kind = event_kind_e'($urandom_range(2, 4));
    return make_decision(id, kind, conn_outcome_e'($urandom_range(DEC_OLD)));
  endfunction

  function automatic logic [15:0] random_selection();
    logic [ 3:0] index = 4'($urandom_range(Counters - 1));
    logic [11:0] conn = pick_conn();
    if ($urandom_range(19) == 0) index = 4'($urandom);
    if ($urandom_range(19) == 0) conn = 12'($urandom);
    return {index, conn};
  endfunction

  task automatic idle_inputs();
    dec_valid   = 1'b0;
    freed       = 1'b0;
    clear_valid = 1'b0;
    dupack      = 1'b0;
    timeout     = 1'b0;
    seg_sent    = 1'b0;
    retx_sent   = 1'b0;
  endtask

  task automatic clear_next();
    next_dupack  = 1'b0;
    next_timeout = 1'b0;
    next_seg     = 1'b0;
    next_retx    = 1'b0;
  endtask

  // One cycle of inputs, driven after the falling edge
  task automatic drive(input logic dv, input conn_decision_t d, input logic cv, input conn_id_t cid,
                       input logic [15:0] selection);
    logic pipe_event;
    logic segment;
    @(negedge clk);
    pipe_event = dv || next_dupack || next_timeout;
    segment = next_seg || next_retx;
    if ((pipe_event && (dec_gap < 2 || !init_done)) || (segment && (seg_gap < 2 || !init_done)) ||
        (next_dupack && next_timeout) || (next_seg && next_retx) ||
        (dv && (next_dupack || next_timeout) && next_send_conn != d.conn.id)) begin
      errors++;
      $display("ERROR cycle %0d: testbench drove an event against the port rules", cycle);
    end
    dec_valid   = dv;
    dec         = d;
    freed       = dv && $urandom_range(1) == 1;
    dupack      = next_dupack;
    timeout     = next_timeout;
    send_conn   = next_dupack || next_timeout ? next_send_conn : conn_id_t'($urandom);
    seg_sent    = next_seg;
    retx_sent   = next_retx;
    seg_conn    = next_seg ? next_seg_conn : conn_id_t'($urandom);
    retx_conn   = next_retx ? next_seg_conn : conn_id_t'($urandom);
    clear_valid = cv;
    clear_id    = cid;
    sel         = selection;
    dec_gap     = pipe_event ? 1 : dec_gap + 1;
    seg_gap     = segment ? 1 : seg_gap + 1;
    clear_gap   = cv ? 1 : clear_gap + 1;
    clear_next();
  endtask

  task automatic hold(int cycles);
    repeat (cycles) drive(1'b0, dec, 1'b0, clear_id, sel);
  endtask

  task automatic random_cycle();
    logic                  dv;
    logic                  cv;
    conn_decision_t        d;
    conn_id_t              cid;
    logic           [15:0] selection;
    dv = rst_n && init_done && dec_gap >= 2 && $urandom_range(99) < dec_rate;
    d  = random_decision(pick_conn());
    // Send-side pulses ride on a decision of their connection or take a slot alone
    if (rst_n && init_done && dec_gap >= 2 && $urandom_range(99) < send_rate) begin
      next_send_conn = dv ? d.conn.id : pick_conn();
      if ($urandom_range(3) == 0) next_timeout = 1'b1;
      else next_dupack = 1'b1;
    end
    if (rst_n && init_done && seg_gap >= 2 && $urandom_range(99) < seg_rate) begin
      next_seg_conn = pick_conn();
      if ($urandom_range(2) == 0) next_retx = 1'b1;
      else next_seg = 1'b1;
    end
    cv = rst_n && clear_gap >= 2 && $urandom_range(999) < clear_rate;
    cid = $urandom_range(3) == 0 && dv ? d.conn.id : pick_conn();
    selection = $urandom_range(99) < sel_rate ? random_selection() : sel;
    drive(dv, d, cv, cid, selection);
  endtask

  task automatic random_traffic(int cycles);
    repeat (cycles) random_cycle();
  endtask

  task automatic wait_init();
    while (!(rst_n && init_done)) hold(1);
  endtask

  // Reads every counter of the hot connections with the inputs idle
  task automatic sweep();
    for (int unsigned c = 0; c < HotConns; c++) begin
      for (int unsigned index = 0; index < 16; index++) begin
        drive(1'b0, dec, 1'b0, clear_id, {4'(index), 12'(hot[c])});
        hold(2);
      end
    end
  endtask

  // DIRECTED CASES
  task automatic directed();
    conn_decision_t d;
    conn_id_t       a;
    conn_id_t       b;
    a = hot[0];
    b = hot[1];

    // Every kind and outcome back to back on one connection, each counter watched in turn
    for (int unsigned index = 0; index < Counters; index++) begin
      for (int kind = 0; kind < 8; kind++) begin
        for (int outcome = 0; outcome <= DEC_OLD; outcome++) begin
          d = make_decision(a, event_kind_e'(kind), conn_outcome_e'(outcome));
          drive(1'b1, d, 1'b0, clear_id, {4'(index), 12'(a)});
          hold(1);
        end
      end
    end
    sweep();

    // Clear with a decision of the same connection in its cycle, and just before and after it
    d = make_decision(a, EV_COMMIT, DEC_COMPLETE);
    drive(1'b1, d, 1'b1, a, {4'(CtrSegments), 12'(a)});
    drive(1'b0, d, 1'b0, a, sel);
    drive(1'b1, d, 1'b0, a, sel);
    drive(1'b0, d, 1'b1, a, sel);
    drive(1'b1, d, 1'b0, a, sel);
    hold(1);
    drive(1'b1, d, 1'b1, a, {4'(CtrBytes), 12'(a)});
    hold(1);
    drive(1'b1, d, 1'b0, a, sel);
    hold(4);

    // Clear of another connection with a decision, then decisions of the cleared one
    drive(1'b1, d, 1'b1, b, {4'(CtrSegments), 12'(b)});
    hold(1);
    drive(1'b1, make_decision(b, EV_COMMIT, DEC_REJECT), 1'b0, a, sel);
    hold(1);
    drive(1'b1, make_decision(b, EV_COMMIT, DEC_PAWS), 1'b1, b, sel);
    hold(6);

    // Reassembled datagram of 2,000 bytes, its decision with an empty payload
    d = make_decision(a, EV_COMMIT, DEC_COMPLETE);
    d.end_seq = d.seq;
    d.payload_len = '0;
    d.rcv_nxt = d.seq + 32'd2000;
    drive(1'b0, d, 1'b1, a, {4'(CtrBytes), 12'(a)});
    hold(2);
    drive(1'b1, d, 1'b0, a, sel);
    hold(4);

    // Selection moving in every cycle, with decisions on and off the selected connection
    for (int i = 0; i < 200; i++) begin
      logic dv = dec_gap >= 2 && i % 3 != 0;
      d = make_decision(hot[i%HotConns], EV_COMMIT, i % 2 ? DEC_COMPLETE : DEC_STOPPED);
      drive(dv, d, 1'b0, a, {4'(i % Counters), 12'(hot[(i/2)%HotConns])});
    end
    hold(4);

    // Selection changed in the cycle of a decision and in the one after
    for (int i = 0; i < 40; i++) begin
      d = make_decision(hot[i%2], EV_PLACE_FAIL, DEC_ROLLBACK);
      drive(1'b1, d, 1'b0, a, {4'(CtrPlaceErrors), 12'(hot[i%2])});
      drive(1'b0, d, 1'b0, a, {4'(CtrPlaceErrors), 12'(hot[(i+1)%2])});
    end
    hold(4);

    // Transmit counters: each pulse alone and beside a decision, watched on 3, 4 and 5
    for (int unsigned index = CtrSent; index <= CtrDupAcks; index++) begin
      for (int i = 0; i < 12; i++) begin
        d = make_decision(a, EV_COMMIT, i % 2 ? DEC_ACK : DEC_COMPLETE);
        next_send_conn = a;
        next_dupack = i % 3 == 0;
        next_timeout = i % 3 == 1;
        next_seg_conn = i % 4 == 3 ? b : a;
        next_seg = i % 2 == 0;
        next_retx = i % 2 == 1;
        drive(i % 3 != 2, d, 1'b0, a, {4'(index), 12'(a)});
        hold(1 + i % 2);
        next_seg_conn = a;
        next_retx = 1'b1;
        drive(1'b0, d, 1'b0, a, sel);
        hold(1);
      end
    end

    // Clears of both banks with a segment, a timeout or both in their cycle
    next_seg_conn = a;
    next_seg = 1'b1;
    drive(1'b0, d, 1'b1, a, {4'(CtrSent), 12'(a)});
    hold(2);
    next_send_conn = a;
    next_timeout = 1'b1;
    next_seg_conn = a;
    next_retx = 1'b1;
    drive(1'b0, d, 1'b1, a, {4'(CtrRetransmits), 12'(a)});
    hold(1);
    next_send_conn = a;
    next_timeout   = 1'b1;
    drive(1'b0, d, 1'b0, a, sel);
    next_seg_conn = a;
    next_retx = 1'b1;
    drive(1'b0, d, 1'b0, a, sel);
    hold(4);

    // Connections and indices outside the record
    drive(1'b0, d, 1'b0, a, {4'd8, 12'(a)});
    hold(3);
    drive(1'b0, d, 1'b0, a, {4'd15, 12'(b)});
    hold(3);
    drive(1'b0, d, 1'b0, a, {4'(CtrSegments), 12'(Depth + 1)});
    hold(3);
    drive(1'b0, d, 1'b0, a, {4'(CtrSegments), 12'hFFF});
    hold(3);
    sweep();
  endtask

  // RESETS
  // Reset falls at a random point of a cycle, holds for one to four edges and
  // rises at a random point. The selection moves and a clear is presented in
  // the first cycle after, and a decision in the first cycle the port takes one.
  task automatic reset_pulse();
    @(negedge clk);
    #($urandom_range(1, 9) * 0.1ns);
    rst_n = 1'b0;
    idle_inputs();
    clear_next();
    repeat ($urandom_range(1, 4)) @(posedge clk);
    #($urandom_range(1, 9) * 0.1ns);
    rst_n = 1'b1;
    drive(1'b0, dec, 1'b1, hot[$urandom_range(HotConns-1)], {4'(CtrSegments), 12'(hot[0])});
    hold(3);
    while (!init_done) random_cycle();
    drive(1'b1, make_decision(hot[0], EV_COMMIT, DEC_COMPLETE), 1'b0, clear_id, {
          4'(CtrBytes), 12'(hot[0])});
    hold(1);
  endtask

  // MAIN
  initial begin
    string  test;
    int     seed;
    longint run_cycles;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    checks = 0;
    cycle = 0;
    decisions_seen = 0;
    clears_seen = 0;
    nonzero_checks = 0;
    foreach (outcome_seen[i]) outcome_seen[i] = 0;
    dec_gap = 2;
    seg_gap = 2;
    send_rate = 30;
    seg_rate = 40;
    send_pulses_seen = 0;
    segments_seen = 0;
    transmit_checks = 0;
    clear_next();
    clear_gap  = 2;
    dec_rate   = 80;
    clear_rate = 10;
    sel_rate   = 30;
    hot_share  = 75;
    for (int c = 0; c < HotConns; c++) hot[c] = conn_id_t'($urandom_range(Depth - 1));
    dec = '0;
    clear_id = '0;
    sel = '0;
    idle_inputs();
    rst_n = 1'b1;
    #0.2ns rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3ns rst_n = 1'b1;

    fork
      begin
        process::self().srandom(seed + 1);
        // Clears and selection changes go on during the state clear
        while (!init_done) random_cycle();
        case (test)
          "directed": begin
            directed();
          end
          "random": begin
            random_traffic(20_000);
            dec_rate  = 100;
            seg_rate  = 100;
            hot_share = 100;
            random_traffic(10_000);
            sweep();
          end
          "reset": begin
            for (int i = 0; i < 10; i++) begin
              random_traffic($urandom_range(200, 3000));
              reset_pulse();
            end
            random_traffic(2000);
            sweep();
          end
          default: begin
            errors++;
            $display("ERROR: unknown test %s", test);
          end
        endcase
        hold(4);
      end
      begin
        run_cycles = 0;
        while (run_cycles < WatchdogCycles) begin
          @(posedge clk);
          run_cycles++;
        end
        errors++;
        $display("ERROR: watchdog expired after %0d cycles", WatchdogCycles);
      end
    join_any
    disable fork;

    $display("%0d cycles, %0d decisions, %0d send pulses, %0d segments, %0d clears", cycle,
             decisions_seen, send_pulses_seen, segments_seen, clears_seen);
    $display("%0d window checks (%0d nonzero, %0d of them on counters 3 to 5)", checks,
             nonzero_checks, transmit_checks);
    for (int outcome = 0; outcome <= DEC_OLD; outcome++) begin
      if (outcome_seen[outcome] == 0) begin
        errors++;
        $display("ERROR: outcome %0d never presented", outcome);
      end
    end
    if (errors == 0 && nonzero_checks > 100 && transmit_checks > 20) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
