module tb_conn #(
    parameter int unsigned BUILD = 2
);

  import flt_pkg::*;
  import flt_ooo_pkg::fence_t;
  import flt_ooo_pkg::FenceBits;
  import tb_conn_model_pkg::*;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Depth = CFG.conn_count;
  localparam int unsigned QuarWords = Depth / 32;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned Buffers = 1 << BufBits;
  localparam int unsigned DescLatency = 3;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;
  int unsigned seed;
  string test_name;
  int random_events;
  int errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // DUT
  logic                                    init_done;
  logic            [                 31:0] tick;
  logic                                    commit_valid;
  logic                                    commit_ready;
  commit_event_t                           commit_data;
  logic                                    other_valid;
  logic                                    other_ready;
  conn_other_t                             other_data;
  logic                                    cmd_valid;
  logic                                    cmd_ready;
  conn_cmd_t                               cmd_data;
  logic                                    rsp_valid;
  conn_cmd_rsp_t                           rsp_data;
  logic                                    dec_valid;
  conn_decision_t                          dec_data;
  logic                                    buf_valid;
  conn_buf_t                               buf_data;
  logic                                    ack_valid;
  ack_req_t                                ack_data;
  logic                                    exc_credit;
  logic                                    exc_valid;
  conn_exception_t                         exc_data;
  logic            [$clog2(QuarWords)-1:0] quar_index;
  logic            [                 31:0] quar_word;
  logic            [           ConnBits:0] quar_count;
  logic                                    stale_pulse;
  logic                                    quar_drop_pulse;
  logic                                    exc_drop_pulse;
  logic                                    challenge_pulse;
  logic                                    challenge_drop_pulse;
  logic                                    corrected_pulse;
  logic                                    error_pulse;
  logic                                    hold;
  logic                                    drain_hold;
  logic                                    ooo_enable;
  logic                                    drain_valid;
  place_job_t                              drain_data;
  fence_t                                  drain_fence;
  logic                                    steal_valid;
  logic                                    steal_ready;
  flt_ooo_pkg::ooo_steal_req_t             steal_data;
  logic                                    steal_done;
  flt_ooo_pkg::ooo_steal_rsp_t             steal_rsp;
  logic                                    desc_valid;
  logic                                    desc_ready;
  buf_desc_req_t                           desc_req;
  logic                                    desc_rsp_valid;
  buf_desc_rsp_t                           desc_rsp;
  fence_t                                  retired;
  logic                                    walk_valid;
  logic                                    walk_ready;
  buf_walk_req_t                           walk_req;
  logic                                    ooo_drop_pulse;
  logic                                    ooo_corrected;
  logic                                    ooo_error;
  logic                                    admit_req_valid;
  logic                                    admit_req_ready;
  flt_bufmgr_ext_pkg::admit_req_t          admit_req;
  logic                                    admit_rsp_valid;
  flt_bufmgr_ext_pkg::admit_rsp_t          admit_rsp;
  logic                                    grant_valid;
  logic                                    grant_ready;
  flt_sched_pkg::grant_req_t               grant_data;
  logic                                    grant_rsp_valid;
  flt_sched_pkg::grant_rsp_t               grant_rsp;
  logic                                    wake_valid;
  flt_sched_pkg::sched_wake_t              wake_data;
  logic                                    timer_valid;
  logic                                    timer_ready;
  flt_rtx_pkg::rtx_event_t                 timer_data;
  logic                                    rtx_valid;
  flt_rtx_pkg::rtx_req_t                   rtx_data;
  logic                                    rtx_almost_full;
  logic                                    tx_error_valid;
  logic                                    tx_error_ready;
  conn_tx_error_t                          tx_error_data;
  logic                                    sent_valid;
  logic                                    sent_ready;
  flt_tso_pkg::tso_sent_t                  sent_data;
  logic                                    dack_fire_valid;
  conn_id_t                                dack_fire_conn;
  logic                                    dupack_pulse;
  logic                                    fast_retx_pulse;
  logic                                    timeout_pulse;
  conn_id_t                                tx_conn;

  flt_conn #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .tick_i         (tick),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit_data),
      .other_valid_i  (other_valid),
      .other_ready_o  (other_ready),
      .other_i        (other_data),
      .cmd_valid_i    (cmd_valid),
      .cmd_ready_o    (cmd_ready),
      .cmd_i          (cmd_data),
      .cmd_rsp_valid_o(rsp_valid),
      .cmd_rsp_o      (rsp_data),
      .dec_valid_o    (dec_valid),
      .dec_o          (dec_data),
      .buf_valid_o    (buf_valid),
      .buf_o          (buf_data),
      .ack_valid_o    (ack_valid),
      .ack_o          (ack_data),
      .exc_credit_i   (exc_credit),
      .exc_valid_o    (exc_valid),
      .exc_o          (exc_data),
      .quar_index_i   (quar_index),
      .quar_word_o    (quar_word),
      .quar_count_o   (quar_count),
      .stale_o        (stale_pulse),
      .quar_drop_o    (quar_drop_pulse),
      .exc_drop_o     (exc_drop_pulse),
      .ecc_corrected_o(corrected_pulse),
      .error_o        (error_pulse),
      .hold_i          (hold),
      .drain_hold_i    (drain_hold),
      .ooo_enable_i    (ooo_enable),
      .drain_valid_o   (drain_valid),
      .drain_o         (drain_data),
      .drain_fence_o   (drain_fence),
      .steal_valid_i   (steal_valid),
      .steal_ready_o   (steal_ready),
      .steal_i         (steal_data),
      .steal_done_o    (steal_done),
      .steal_rsp_o     (steal_rsp),
      .desc_req_valid_o(desc_valid),
      .desc_req_ready_i(desc_ready),
      .desc_req_o      (desc_req),
      .desc_rsp_valid_i(desc_rsp_valid),
      .desc_rsp_i      (desc_rsp),
      .desc_retired_o  (retired),
      .walk_valid_o    (walk_valid),
      .walk_ready_i    (walk_ready),
      .walk_o          (walk_req),
      .admit_req_valid_o(admit_req_valid),
      .admit_req_ready_i(admit_req_ready),
      .admit_req_o      (admit_req),
      .admit_rsp_valid_i(admit_rsp_valid),
      .admit_rsp_i      (admit_rsp),
      .ooo_drop_o      (ooo_drop_pulse),
      .ooo_corrected_o (ooo_corrected),
      .ooo_error_o     (ooo_error),
      .grant_valid_i    (grant_valid),
      .grant_ready_o    (grant_ready),
      .grant_i          (grant_data),
      .grant_rsp_valid_o(grant_rsp_valid),
      .grant_rsp_o      (grant_rsp),
      .wake_valid_o     (wake_valid),
      .wake_o           (wake_data),
      .timer_valid_i    (timer_valid),
      .timer_ready_o    (timer_ready),
      .timer_i          (timer_data),
      .rtx_valid_o      (rtx_valid),
      .rtx_o            (rtx_data),
      .rtx_almost_full_i(rtx_loop ? timer_almost_full : rtx_almost_full),
      .dack_ticks_i     (tb_conn_model_pkg::dack_ticks),
      .persist_ticks_i  (tb_conn_model_pkg::persist_ticks),
      .tx_error_valid_i (tx_error_valid),
      .tx_error_ready_o (tx_error_ready),
      .tx_error_i       (tx_error_data),
      .seg_sent_valid_i (sent_valid),
      .seg_sent_ready_o (sent_ready),
      .seg_sent_i       (sent_data),
      .dack_fire_valid_o(dack_fire_valid),
      .dack_fire_o      (dack_fire_conn),
      .dupack_o         (dupack_pulse),
      .fast_retx_o      (fast_retx_pulse),
      .timeout_o        (timeout_pulse),
      .tx_conn_o        (tx_conn),
      .challenge_limit_i(tb_conn_model_pkg::challenge_limit),
      .challenge_o      (challenge_pulse),
      .challenge_drop_o (challenge_drop_pulse)
  );

  // TIMER UNIT
  // With rtx_loop set, the timer requests go to a real flt_rtx, which holds the pipeline through
  // its almost-full flag, and its firings come back through the timer queue.
  localparam int unsigned TimerTickCycles = 32;

  bit                      rtx_loop = 0;
  logic                    timer_init_done;
  logic                    timer_tick;
  logic                    timer_req_ready;
  logic                    timer_almost_full;
  logic                    timer_event_valid;
  flt_rtx_pkg::rtx_event_t timer_event;
  int unsigned             timer_tick_count = 0;
  int                      timer_held_cycles = 0;  // cycles with the almost-full flag high
  int                      timer_requests_taken = 0;
  int                      timer_firings = 0;

  assign timer_tick = timer_tick_count == 0;

  always @(posedge clk) begin
    timer_tick_count <= timer_tick_count == TimerTickCycles - 1 ? 0 : timer_tick_count + 1;
  end

  flt_rtx #(
      .CFG(CFG)
  ) u_rtx (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .init_done_o      (timer_init_done),
      .tick_i           (timer_tick),
      .ts_i             (tick),
      .rto_initial_i    (32'd300),
      .rto_min_i        (32'd10),
      .rto_max_i        (32'd4000),
      .req_valid_i      (rtx_loop && rtx_valid),
      .req_ready_o      (timer_req_ready),
      .req_almost_full_o(timer_almost_full),
      .req_i            (rtx_data),
      .event_valid_o    (timer_event_valid),
      .event_ready_i    (1'b1),
      .event_o          (timer_event),
      .query_valid_i    (1'b0),
      .query_ready_o    (),
      .query_i          ('0),
      .answer_valid_o   (),
      .answer_o         (),
      .now_o            (),
      .wheel_time_o     ()
  );

  // STIMULUS QUEUES
  commit_event_t commit_queue                                                            [$];
  conn_other_t   other_queue                                                             [$];
  conn_cmd_t     cmd_queue                                                               [$];
  flt_sched_pkg::grant_req_t grant_queue[$];
  flt_rtx_pkg::rtx_event_t   timer_queue[$];
  conn_tx_error_t            error_queue[$];
  flt_tso_pkg::tso_sent_t    sent_queue[$];
  int unsigned   almost_full_percent = 0;
  int unsigned   drain_hold_percent = 0;  // chance of placement's walk queue being short of room
  int unsigned   datagram_percent = 0;  // chance of a commit being a reassembled datagram

  // Send-side outputs of each event, due five cycles after its acceptance
  typedef struct {
    int unsigned due;
    expect_t     result;
  } tx_expect_t;

  tx_expect_t tx_expected[$];
  flt_sched_pkg::grant_rsp_t  seen_grants[$];
  flt_sched_pkg::sched_wake_t seen_wakes[$];
  flt_rtx_pkg::rtx_req_t      seen_rtx[$];
  int unsigned   gap_percent = 0;  // chance of holding back a ready item
  int unsigned   credit_percent = 0;
  int            credits_to_give = 0;
  bit            present_in_reset = 0;  // hold the first commit valid across the release

  // Every accepted item waits here until its check stage, when the model runs
  typedef struct {
    request_t    request;
    int unsigned accepted;
  } pending_t;

  pending_t        pending      [$];
  expect_t         expected     [$];
  int unsigned     last_accept  [int];  // per connection, for safe fault injection
  int              outstanding  [int];  // generated items the model has not run yet
  conn_outcome_e   seen_outcomes[$];
  ack_req_t        seen_acks    [$];
  conn_cmd_rsp_t   seen_rsps    [$];
  conn_exception_t seen_excs    [$];
  conn_decision_t  seen_decs    [$];
  int unsigned     accept_cycles[$];

  // counts from the DUT and from the model
  int dut_stale, dut_quar_drop, dut_exc_drop, dut_corrected, dut_error;
  int challenges_sent, challenges_dropped;
  int exp_stale, exp_quar_drop, exp_exc_drop, exp_corrected, exp_error;
  int outcome_count[16];
  int drain_hold_cycles;  // open slots in which a valid commit waited for walk queue room
  int datagram_drains;
  int near_pairs;  // same connection two cycles after its previous event
  int far_pairs;  // same connection four cycles after

  // Longest wait of each port in slots, against the bound of the fairness rules. With K lower
  // ports in use and a commit run of two the bound is 3K - 1 slots.
  localparam int CommitWaitBound = 1;
  localparam int LowerWaitBound = 5;
  localparam int AllLowerWaitBound = 17;
  int wait_bound[3] = '{CommitWaitBound, LowerWaitBound, LowerWaitBound};
  string source_name[3] = '{"commit", "other", "command"};
  bit waiting[3];
  int unsigned wait_start[3];
  int slots_waited[3];  // open slots: no hold, room in the island queues, no announcement miss
  int longest_wait[3];
  bit cmd_busy;  // a command is in the pipeline until its response appears
  bit saturated;  // all three ports kept full by the fairness test
  int window_updates;
  int saturated_accepts[3];
  int saturated_gaps;  // slots of the saturated window where no commit was valid
  int unsigned last_saturated_accept;

  function automatic int id_of(request_t r);
    case (r.source)
      SRC_COMMIT: return int'(r.commit.conn.id);
      SRC_OTHER: return int'(r.other.conn.id);
      SRC_GRANT: return int'(r.grant.conn);
      SRC_TIMER: return int'(r.timer.conn.id);
      SRC_ERROR: return int'(r.tx_error.conn.id);
      SRC_SENT: return int'(r.sent.conn.id);
      default: return int'(r.cmd.id);
    endcase
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // WAIT MEASUREMENT
  // A command waits only from the cycle its predecessor's response appears.
  always @(posedge clk) begin
    bit valid[3];
    bit accepted[3];
    if (!rst_ni) begin
      waiting  = '{default: 0};
      cmd_busy = 0;
    end else if (init_done) begin
      valid = '{commit_valid, other_valid, cmd_valid && (!cmd_busy || rsp_valid)};
      accepted = '{
          commit_valid && commit_ready,
          other_valid && other_ready,
          cmd_valid && cmd_ready
      };
      for (int source = 0; source < 3; source++) begin
        if (valid[source] && !waiting[source]) begin
          waiting[source] = 1;
          wait_start[source] = cycle;
          slots_waited[source] = 0;
        end
        if (accepted[source]) begin
          if (!waiting[source])
            fail($sformatf("%s accepted while not eligible", source_name[source]));
          else if (slots_waited[source] > longest_wait[source])
            longest_wait[source] = slots_waited[source];
          waiting[source] = 0;
          if (saturated) saturated_accepts[source]++;
        end else if (waiting[source] && dut.u_arb.slot && !(source == 0 && drain_hold)) begin
          slots_waited[source]++;
        end
      end
      if (rsp_valid) cmd_busy = 0;
      if (accepted[2]) cmd_busy = 1;

      if (saturated && (accepted[0] || accepted[1] || accepted[2])) begin
        if (!commit_valid) saturated_gaps++;
        if (last_saturated_accept != 0 && cycle - last_saturated_accept != 2) saturated_gaps++;
        last_saturated_accept = cycle;
      end
    end
  end

  // ADMISSION UNIT
  // Answers are drawn at random and handed to the model in request order. Every accepted commit
  // must ask exactly when the model says it does.
  int unsigned admit_percent = 100;  // chance of an admit
  int unsigned admit_gap_percent = 0;  // chance of a low ready
  bit          admit_forced[$];  // answers a directed test wants, used before random ones
  int unsigned provisional_percent = 0;  // chance of a commit taken from the reserve
  int unsigned overlap_percent = 0;  // chance of a resent segment reaching back below rcv_nxt
  int          admit_asked = 0;
  int          admit_refused = 0;
  logic                           admit_stage_valid;
  flt_bufmgr_ext_pkg::admit_rsp_t admit_stage;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_req_ready   <= 1'b0;
      admit_stage_valid <= 1'b0;
      admit_rsp_valid   <= 1'b0;
    end else begin
      bit answer;
      answer = admit_percent >= 100 || $urandom_range(99) < admit_percent;
      if (admit_req_valid && admit_req_ready && admit_forced.size() > 0) begin
        answer = admit_forced.pop_front();
      end
      admit_req_ready   <= admit_gap_percent == 0 || $urandom_range(99) >= admit_gap_percent;
      admit_stage_valid <= admit_req_valid && admit_req_ready;
      admit_stage       <= '{conn: admit_req.conn, pool: admit_req.pool, admit: answer, held: '0};
      admit_rsp_valid   <= admit_stage_valid;
      admit_rsp         <= admit_stage;
      if (admit_req_valid && admit_req_ready) begin
        tb_conn_model_pkg::admit_answers.push_back(answer);
        admit_asked++;
        if (!answer) admit_refused++;
      end
      if (admit_req_valid && !admit_req_ready) fail("admission request without ready");
    end
  end

  function automatic bit should_ask(request_t r);
    return ooo_enable && r.source == SRC_COMMIT && r.commit.hdr.payload_len != 0 &&
        !r.commit.buffer.dropped && r.commit.hdr.cls != CLS_IPV4_FRAG;
  endfunction

  // DRIVERS AND MODEL CLOCK
  always @(posedge clk) begin
    request_t r;
    if (!rst_ni) begin
      commit_valid <= present_in_reset && commit_queue.size() > 0;
      commit_data  <= commit_queue[0];
      other_valid  <= 1'b0;
      cmd_valid    <= 1'b0;
      exc_credit   <= 1'b0;
      grant_valid  <= 1'b0;
      timer_valid  <= 1'b0;
      tx_error_valid <= 1'b0;
      sent_valid <= 1'b0;
      rtx_almost_full <= 1'b0;
      drain_hold <= 1'b0;
    end else begin
      r.source = SRC_COMMIT;
      r.commit = '0;
      r.other = '0;
      r.cmd = '0;
      r.grant = '0;
      r.timer = '0;
      r.tx_error = '0;
      r.sent = '0;
      r.tick = tick;
      if (commit_valid && commit_ready) begin
        r.source = SRC_COMMIT;
        r.commit = commit_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(commit_queue.pop_front());
      end
      if (other_valid && other_ready) begin
        r.source = SRC_OTHER;
        r.other  = other_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(other_queue.pop_front());
      end
      if (cmd_valid && cmd_ready) begin
        r.source = SRC_CMD;
        r.cmd = cmd_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(cmd_queue.pop_front());
      end
      if (grant_valid && grant_ready) begin
        r.source = SRC_GRANT;
        r.grant = grant_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(grant_queue.pop_front());
      end
      if (timer_valid && timer_ready) begin
        r.source = SRC_TIMER;
        r.timer = timer_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(timer_queue.pop_front());
      end
      if (rtx_loop && timer_event_valid) begin
        timer_queue.push_back(timer_event);
        outstanding[int'(timer_event.conn.id)]++;
        timer_firings++;
      end
      if (rtx_loop && rtx_valid) begin
        if (!timer_req_ready) fail("timer request offered to a full flt_rtx queue");
        timer_requests_taken++;
      end
      timer_held_cycles += int'(rtx_loop && timer_almost_full);
      if (tx_error_valid && tx_error_ready) begin
        r.source = SRC_ERROR;
        r.tx_error = tx_error_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(error_queue.pop_front());
      end
      if (sent_valid && sent_ready) begin
        r.source = SRC_SENT;
        r.sent = sent_data;
        pending.push_back('{request: r, accepted: cycle});
        void'(sent_queue.pop_front());
      end
      if (pending.size() > 0 && pending[$].accepted == cycle) begin
        if (last_accept.exists(id_of(pending[$].request))) begin
          if (last_accept[id_of(pending[$].request)] + 2 == cycle) near_pairs++;
          if (last_accept[id_of(pending[$].request)] + 4 == cycle) far_pairs++;
        end
        last_accept[id_of(pending[$].request)] = cycle;
        accept_cycles.push_back(cycle);
        if (admit_req_valid != should_ask(pending[$].request)) begin
          fail($sformatf("admission request %0d for an item that should %sask", admit_req_valid,
                         should_ask(pending[$].request) ? "" : "not "));
        end else if (admit_req_valid && (32'(admit_req.conn) != id_of(pending[$].request) ||
                     admit_req.pool != pending[$].request.commit.buffer.buffer.pool)) begin
          fail("admission request names another connection or pool");
        end
      end else if (admit_req_valid) begin
        fail("admission request without an accepted commit");
      end

      // credits given in this cycle count for events accepted two cycles ago
      if (exc_credit) tb_conn_model_pkg::credits++;
      if (pending.size() > 0 && pending[0].accepted + 2 == cycle) begin
        expect_t result;
        result = process(pending[0].request);
        // Transmit events make no decision, so only the send-side checker sees them
        if (result.dec_valid || result.rsp_valid) begin
          expected.push_back(result);
        end else begin
          exp_stale += int'(result.stale);
          exp_quar_drop += int'(result.quar_drop);
          exp_corrected += int'(result.corrected);
          exp_error += int'(result.error);
        end
        tx_expected.push_back('{due: pending[0].accepted + 5, result: result});
        outstanding[id_of(pending[0].request)]--;
        void'(pending.pop_front());
      end

      // present the next items
      if (!(commit_valid && !commit_ready)) begin
        commit_valid <= commit_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        commit_data  <= commit_queue[0];
      end
      if (!(other_valid && !other_ready)) begin
        other_valid <= other_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        other_data  <= other_queue[0];
      end
      if (!(cmd_valid && !cmd_ready)) begin
        cmd_valid <= cmd_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        cmd_data  <= cmd_queue[0];
      end
      if (!(grant_valid && !grant_ready)) begin
        grant_valid <= grant_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        grant_data  <= grant_queue[0];
      end
      if (!(timer_valid && !timer_ready)) begin
        timer_valid <= timer_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        timer_data  <= timer_queue[0];
      end
      if (!(tx_error_valid && !tx_error_ready)) begin
        tx_error_valid <= error_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        tx_error_data  <= error_queue[0];
      end
      if (!(sent_valid && !sent_ready)) begin
        sent_valid <= sent_queue.size() > 0 && $urandom_range(99) >= gap_percent;
        sent_data  <= sent_queue[0];
      end
      rtx_almost_full <= almost_full_percent != 0 && $urandom_range(99) < almost_full_percent;
      drain_hold <= drain_hold_percent != 0 && $urandom_range(99) < drain_hold_percent;
      if (commit_valid && commit_ready && drain_hold) fail("commit taken while the walk queue is short of room");
      drain_hold_cycles += int'(drain_hold && commit_valid && dut.u_arb.slot);
      exc_credit <= credits_to_give > 0 || $urandom_range(99) < credit_percent;
      if (credits_to_give > 0) credits_to_give--;
    end
  end

  always @(posedge clk) tick <= tick + 32'd3;

  // CHECKER
  // Outputs of one event appear together, in event order.
  always @(posedge clk) begin
    expect_t e;
    if (rst_ni) begin
      dut_stale += int'(stale_pulse);
      dut_quar_drop += int'(quar_drop_pulse);
      dut_exc_drop += int'(exc_drop_pulse);
      dut_corrected += int'(corrected_pulse);
      dut_error += int'(error_pulse);
      dut_ooo_drop += int'(ooo_drop_pulse);
      if (dec_valid || rsp_valid) begin
        if (expected.size() == 0) begin
          fail("output without an expected event");
        end else begin
          e = expected.pop_front();
          exp_stale += int'(e.stale);
          exp_quar_drop += int'(e.quar_drop);
          exp_exc_drop += int'(e.exc_drop);
          exp_corrected += int'(e.corrected);
          exp_error += int'(e.error);
          exp_ooo_drop += int'(e.ooo_drop);
          ooo_drop_total += int'(e.ooo_drop);
          if (drain_valid !== e.drain_valid) begin
            fail($sformatf("drain valid %0d, expected %0d", drain_valid, e.drain_valid));
          end else if (drain_valid) begin
            if (drain_data !== e.drain) begin
              fail($sformatf("drain job %p, expected %p", drain_data, e.drain));
            end
            if (e.drain.datagram) begin
              fence_t ahead;
              // The chain was written before the event, so its fence must already be reached
              ahead = retired - drain_fence;
              if (ahead[FenceBits-1]) fail($sformatf("datagram fence %0d ahead of %0d", drain_fence, retired));
              datagram_drains++;
            end else if (chains.size() == 0) begin
              fail("drain without a chain in the model");
            end else begin
              drain_waits.push_back('{fence: drain_fence, chain: chains.pop_front()});
            end
          end
          if (dec_valid) settle_buffer(dec_data, buf_valid);
          if (challenge_pulse !== e.challenge || challenge_drop_pulse !== e.challenge_drop) begin
            fail($sformatf("challenge pulses %0d %0d, expected %0d %0d", challenge_pulse,
                           challenge_drop_pulse, e.challenge, e.challenge_drop));
          end
          challenges_sent += int'(challenge_pulse);
          challenges_dropped += int'(challenge_drop_pulse);
          if (dec_valid !== e.dec_valid || rsp_valid !== e.rsp_valid) fail("event type differs");
          if (dec_valid) begin
            seen_outcomes.push_back(dec_data.outcome);
            seen_decs.push_back(dec_data);
            if (dec_data.outcome == DEC_COMPLETE && dec_data.payload_len != '0 &&
                dec_data.seq != dec_data.end_seq - 32'(dec_data.payload_len)) begin
              fail("trimmed decision does not end at its segment end");
            end
            outcome_count[dec_data.outcome]++;
            if (dec_data !== e.dec) begin
              fail($sformatf(
                   "decision conn %0d: got outcome %s rcv_nxt %h snd_una %h, expected %s rcv_nxt %h snd_una %h",
                   dec_data.conn.id,
                   dec_data.outcome.name(),
                   dec_data.rcv_nxt,
                   dec_data.snd_una,
                   e.dec.outcome.name(),
                   e.dec.rcv_nxt,
                   e.dec.snd_una
                   ));
            end
          end
          if (buf_valid !== e.buf_valid || (buf_valid && buf_data !== e.buffer))
            fail("buffer output differs");
          if (ack_valid !== e.ack_valid || (ack_valid && ack_data !== e.ack)) begin
            fail($sformatf(
                 "ACK request differs: got %0d ack %h win %h imm %0d ecr %h val %h, expected %0d ack %h win %h imm %0d ecr %h val %h",
                 ack_valid,
                 ack_data.ack,
                 ack_data.window,
                 ack_data.immediate,
                 ack_data.ts_ecr,
                 ack_data.ts_val,
                 e.ack_valid,
                 e.ack.ack,
                 e.ack.window,
                 e.ack.immediate,
                 e.ack.ts_ecr,
                 e.ack.ts_val
                 ));
          end
          if (ack_valid && ack_data !== e.ack) begin
            $display("  got %0d %h %h %h %h %h / exp %0d %h %h %h %h %h", ack_data.sack_count,
                     ack_data.sack[0], ack_data.sack[1], ack_data.sack[2], ack_data.window,
                     ack_data.seq, e.ack.sack_count, e.ack.sack[0], e.ack.sack[1], e.ack.sack[2],
                     e.ack.window, e.ack.seq);
          end
          if (ack_valid) seen_acks.push_back(ack_data);
          if (ack_valid && dec_valid && dec_data.outcome == DEC_CREDIT) window_updates++;
          if (exc_valid !== e.exc_valid) fail("exception post differs");
          else if (exc_valid) begin
            seen_excs.push_back(exc_data);
            if (exc_data.reason == EXC_QUARANTINE) begin
              e.exc.state = exc_data.state;  // read with a double-bit error
            end
            if (exc_data !== e.exc)
              fail($sformatf("exception record differs, reason %s", exc_data.reason.name()));
          end
          if (rsp_valid) begin
            seen_rsps.push_back(rsp_data);
            if (rsp_data.quarantined) e.rsp.state = rsp_data.state;
            if (rsp_data !== e.rsp) begin
              fail($sformatf(
                   "command response differs: op %s status %s gen %0d, expected %s gen %0d",
                   rsp_data.op.name(),
                   rsp_data.status.name(),
                   rsp_data.gen,
                   e.rsp.status.name(),
                   e.rsp.gen
                   ));
            end
          end
        end
      end else if (buf_valid || ack_valid || exc_valid || drain_valid) begin
        fail("output without a decision");
      end
    end
  end

  // SEND-SIDE CHECKER
  // Every accepted event has its send-side outputs five cycles after its acceptance, or none.
  int tx_checked;
  int tx_grants;
  int tx_granted_bytes;
  int tx_wakes;
  int tx_requests;
  int tx_dupacks;
  int tx_fast_retx;
  int tx_timeouts;
  int dack_fires;

  always @(posedge clk) begin
    expect_t e;
    if (!rst_ni) begin
      tx_expected.delete();
    end else if (tx_expected.size() > 0 && tx_expected[0].due == cycle) begin
      e = tx_expected.pop_front().result;
      tx_checked++;
      if (rtx_valid !== e.rtx_valid) begin
        fail($sformatf("timer request valid %0d, expected %0d (conn %0d)", rtx_valid, e.rtx_valid,
                       e.rtx.conn.id));
      end else if (rtx_valid && rtx_data !== e.rtx) begin
        fail($sformatf("timer request %p, expected %p", rtx_data, e.rtx));
      end
      if (wake_valid !== e.wake_valid || (wake_valid && wake_data !== e.wake))
        fail($sformatf("wake %0d %p, expected %0d %p", wake_valid, wake_data, e.wake_valid, e.wake));
      if (grant_rsp_valid !== e.grant_valid) begin
        fail($sformatf("grant answer valid %0d, expected %0d", grant_rsp_valid, e.grant_valid));
      end else if (grant_rsp_valid) begin
        flt_sched_pkg::grant_rsp_t got;
        got = grant_rsp;
        // The sequence number has no meaning when nothing is granted
        if (e.grant.bytes == '0) got.seq = e.grant.seq;
        if (got !== e.grant) fail($sformatf("grant answer %p, expected %p", grant_rsp, e.grant));
      end
      if (dupack_pulse !== e.dupack || fast_retx_pulse !== e.fast_retx || timeout_pulse !== e.timeout)
        fail($sformatf("duplicate %0d fast retransmit %0d timeout %0d, expected %0d %0d %0d",
                       dupack_pulse, fast_retx_pulse, timeout_pulse, e.dupack, e.fast_retx, e.timeout));
      if (dack_fire_valid !== e.dack_fire || (e.dack_fire && dack_fire_conn !== e.wake.conn))
        fail($sformatf("delayed-ACK release %0d for %0d, expected %0d for %0d", dack_fire_valid,
                       dack_fire_conn, e.dack_fire, e.wake.conn));
      if ((e.dupack || e.fast_retx || e.timeout) && tx_conn !== e.wake.conn)
        fail($sformatf("counter pulses name connection %0d, expected %0d", tx_conn, e.wake.conn));
      if (grant_rsp_valid) seen_grants.push_back(grant_rsp);
      if (wake_valid) seen_wakes.push_back(wake_data);
      if (rtx_valid) seen_rtx.push_back(rtx_data);
      tx_grants += int'(grant_rsp_valid);
      if (grant_rsp_valid) tx_granted_bytes += int'(grant_rsp.bytes);
      tx_wakes += int'(wake_valid);
      tx_requests += int'(rtx_valid);
      tx_dupacks += int'(dupack_pulse);
      tx_fast_retx += int'(fast_retx_pulse);
      tx_timeouts += int'(timeout_pulse);
      dack_fires += int'(dack_fire_valid);
    end else if (rtx_valid || wake_valid || grant_rsp_valid || dupack_pulse || fast_retx_pulse ||
                 timeout_pulse || dack_fire_valid) begin
      fail("send-side output without an event");
    end
  end

  `include "tb_conn_islands.svh"

  // STIMULUS BUILDERS
  typedef struct {
    gen_t        gen;
    bit          ts_on;
    logic [15:0] window;
    seq_t        next_seq;
    seq_t        ack;
    logic [31:0] ts;
  } peer_t;

  peer_t peers[int];

  function automatic conn_block_t make_block(int id, bit ts_on);
    conn_block_t b;
    b = '0;
    b.ts_on = ts_on;
    b.sack_ok = 1'($urandom_range(1));
    b.rcv_nxt = $urandom;
    b.irs = b.rcv_nxt - 1;
    b.iss = $urandom;
    b.snd_una = b.iss + 1;
    b.snd_nxt = b.snd_una + 32'h0010_0000;
    b.snd_wscale = 4'($urandom_range(7));
    b.rcv_wscale = 4'($urandom_range(7));
    b.snd_wnd = 32'($urandom_range(1024, 65535)) << b.snd_wscale;
    b.mss = 16'($urandom_range(0, 3) == 0 ? $urandom_range(536, 8960) : 1460);
    b.ts_recent = $urandom;
    b.ts_offset = $urandom;
    b.cwnd = $urandom_range(3) == 0 ? $urandom : 32'd14600;
    b.ssthresh = 32'hffff_ffff;
    b.rcv_ring_log2 = 5'($urandom_range(20, 24));
    b.send_tail = b.snd_una;
    b.rcv_credit = b.rcv_nxt;
    return b;
  endfunction

  task automatic send_cmd(conn_cmd_op_e op, int id, conn_block_t block = '0, bit resume = 0,
                          bit tx_resume = 0);
    conn_cmd_t c;
    c = '{op: op, id: conn_id_t'(id), resume: resume, tx_resume: tx_resume, block: block};
    cmd_queue.push_back(c);
    outstanding[id]++;
  endtask

  // Installs a connection and its peer shadow
  task automatic install(int id, bit ts_on);
    conn_block_t b;
    b = make_block(id, ts_on);
    send_cmd(CMD_INSTALL, id, b);
    peers[id] = '{
        gen: read_state(id).gen + 1'b1,
        ts_on: ts_on,
        window: 16'(b.snd_wnd >> b.snd_wscale),
        next_seq: b.rcv_nxt,
        ack: b.snd_una,
        ts: b.ts_recent + 1
    };
  endtask

  function automatic commit_event_t make_commit(int id, seq_t seq, seq_t ack, int length,
                                                logic [7:0] flags, logic [31:0] ts);
    commit_event_t c;
    peer_t         p;
    p = peers[id];
    c = '0;
    c.conn = '{gen: p.gen, id: conn_id_t'(id)};
    c.hdr.port = port_t'($urandom_range(3));
    c.hdr.cls = CLS_TCP;
    c.hdr.payload_len = frame_len_t'(length);
    c.hdr.payload_offset = p.ts_on ? 8'd66 : 8'd54;
    c.hdr.tcp.seq = seq;
    c.hdr.tcp.ack = ack;
    c.hdr.tcp.word4 = {p.ts_on ? 4'd8 : 4'd5, 4'd0, flags, p.window};
    c.hdr.tcp.ts_valid = p.ts_on;
    c.hdr.tcp.ts_val = ts;
    c.verdict = '{
        frame_len: frame_len_t'(length + 70),
        fcs_ok: 1,
        ip_csum_ok: 1,
        l4_csum_ok: 1,
        len_ok: 1,
        truncated: 0,
        mac_error: 0,
        l4_sum: '0
    };
    c.buffer = '{
        dropped: 0,
        provisional: provisional_percent != 0 && $urandom_range(99) < provisional_percent,
        buffer: '{pool: pool_t'(length > 200 ? 1 : 0), num: take_buffer()},
        length: frame_len_t'(length + 70)
    };
    if (datagram_percent != 0 && $urandom_range(99) < datagram_percent) begin
      c.hdr.cls = CLS_IPV4_FRAG;
      c.buffer.provisional = 1'b0;
      c.buffer.length = frame_len_t'(length);
    end
    return c;
  endfunction

  // In-order data from the peer shadow
  task automatic send_data(int id, int length, bit psh = 0);
    commit_event_t c;
    c = make_commit(id, peers[id].next_seq, peers[id].ack, length, psh ? 8'h18 : 8'h10,
                    peers[id].ts);
    commit_queue.push_back(c);
    outstanding[id]++;
    peers[id].next_seq += seq_t'(length);
    peers[id].ts += 32'($urandom_range(2));
  endtask

  task automatic send_pure_ack(int id, int advance);
    commit_event_t c;
    peers[id].ack += seq_t'(advance);
    c = make_commit(id, peers[id].next_seq, peers[id].ack, 0, 8'h10, peers[id].ts);
    commit_queue.push_back(c);
    outstanding[id]++;
  endtask

  task automatic send_raw(commit_event_t c);
    commit_queue.push_back(c);
    outstanding[int'(c.conn.id)]++;
  endtask

  task automatic send_other(event_kind_e kind, int id, seq_t seq, int gen_delta = 0);
    conn_other_t o;
    o = '{
        kind: kind,
        conn: '{gen: gen_t'(read_state(id).gen + gen_delta), id: conn_id_t'(id)},
        seq: seq
    };
    other_queue.push_back(o);
    outstanding[id]++;
  endtask

  task automatic wait_idle();
    do
      @(posedge clk);
    while (commit_queue.size() + other_queue.size() + cmd_queue.size() + pending.size() +
           expected.size() + grant_queue.size() + timer_queue.size() + error_queue.size() +
           sent_queue.size() + tx_expected.size() > 0 || commit_valid || other_valid || cmd_valid ||
           grant_valid || timer_valid || tx_error_valid || sent_valid);
    repeat (8) @(posedge clk);
  endtask

  // Flips stored code bits of a connection away from its own write-backs
  task automatic inject(int id, bit double_error);
    int unsigned lane;
    int unsigned first;
    int unsigned second;
    // Only a clean lane is hit, so that no lane holds more than two flipped bits
    lane = double_error ? $urandom_range(1, ConnStateLanes - 1) :
        $urandom_range(ConnStateLanes - 1);
    if (flips.exists(id) && flips[id][lane] != '0) return;
    first  = $urandom_range(EccCodeBits - 1);
    second = (first + $urandom_range(1, EccCodeBits - 1)) % EccCodeBits;
    // At a falling edge every accept of the last rising edge is recorded
    do @(negedge clk); while (last_accept.exists(id) && last_accept[id] + 6 > cycle);
    dut.u_state.flip_bit(id, lane * EccCodeBits + first);
    flip(id, lane, first);
    if (double_error) begin
      dut.u_state.flip_bit(id, lane * EccCodeBits + second);
      flip(id, lane, second);
    end
  endtask

  task automatic expect_outcomes(string label, conn_outcome_e wanted[$]);
    if (seen_outcomes.size() != wanted.size()) begin
      fail($sformatf("%s: %0d decisions, expected %0d", label, seen_outcomes.size(), wanted.size()
           ));
    end else begin
      foreach (wanted[i]) begin
        if (seen_outcomes[i] != wanted[i]) begin
          fail($sformatf(
               "%s: decision %0d is %s, expected %s",
               label,
               i,
               seen_outcomes[i].name(),
               wanted[i].name()
               ));
        end
      end
    end
    seen_outcomes.delete();
  endtask

  function automatic conn_state_t last_retrieved();
    return seen_rsps[$].state;
  endfunction

  // Reset in traffic. With an event, a commit is valid in the first cycle after the release.
  task automatic do_reset(int unsigned cycles, bit with_event);
    commit_event_t c;
    rst_ni <= 1'b0;
    repeat (cycles) @(posedge clk);
    commit_queue.delete();
    other_queue.delete();
    cmd_queue.delete();
    grant_queue.delete();
    timer_queue.delete();
    error_queue.delete();
    pending.delete();
    expected.delete();
    last_accept.delete();
    outstanding.delete();
    peers.delete();
    seen_outcomes.delete();
    credits_to_give = 0;
    reset_model();
    tb_ooo_model_pkg::limit = CFG.islands;
    reset_buffers();
    drain_waits.delete();
    check_counts();
    if (with_event) begin
      c = '0;
      c.conn.id = conn_id_t'($urandom_range(Depth - 1));
      c.hdr.payload_len = frame_len_t'(100);
      c.hdr.tcp.word4 = 32'h5010_ffff;
      c.verdict = '{
          frame_len: frame_len_t'(170),
          fcs_ok: 1,
          ip_csum_ok: 1,
          l4_csum_ok: 1,
          len_ok: 1,
          truncated: 0,
          mac_error: 0,
          l4_sum: '0
      };
      c.buffer.buffer.num = take_buffer();
      send_raw(c);
      present_in_reset = 1;
    end
    @(negedge clk);
    rst_ni <= 1'b1;
    @(posedge clk);
    present_in_reset = 0;
  endtask

  function automatic void check_counts();
    if (dut_ooo_drop != exp_ooo_drop)
      fail($sformatf("OOO_DROP pulses %0d, expected %0d", dut_ooo_drop, exp_ooo_drop));
    dut_ooo_drop = 0;
    exp_ooo_drop = 0;
    if (dut_stale != exp_stale || dut_quar_drop != exp_quar_drop || dut_exc_drop != exp_exc_drop ||
        dut_corrected != exp_corrected || dut_error != exp_error) begin
      fail($sformatf(
           "counts stale %0d/%0d quarantine %0d/%0d exception %0d/%0d corrected %0d/%0d error %0d/%0d",
           dut_stale,
           exp_stale,
           dut_quar_drop,
           exp_quar_drop,
           dut_exc_drop,
           exp_exc_drop,
           dut_corrected,
           exp_corrected,
           dut_error,
           exp_error
           ));
    end
    dut_stale = 0;
    dut_quar_drop = 0;
    dut_exc_drop = 0;
    dut_corrected = 0;
    dut_error = 0;
    exp_stale = 0;
    exp_quar_drop = 0;
    exp_exc_drop = 0;
    exp_corrected = 0;
    exp_error = 0;
  endfunction

  task automatic check_quarantine();
    int count;
    count = 0;
    for (int word = 0; word < QuarWords; word++) begin
      quar_index <= word[$clog2(QuarWords)-1:0];
      repeat (2) @(posedge clk);
      @(negedge clk);
      for (int b = 0; b < 32; b++) begin
        if (quar_word[b] != is_quarantined(word * 32 + b)) begin
          fail($sformatf("quarantine bit of connection %0d is %0d", word * 32 + b, quar_word[b]));
        end
        count += int'(is_quarantined(word * 32 + b));
      end
    end
    if (int'(quar_count) != count)
      fail($sformatf("quarantine count %0d, expected %0d", quar_count, count));
  endtask

  task automatic start();
    rst_ni <= 1'b0;
    repeat (3) @(posedge clk);
    rst_ni <= 1'b1;
    @(posedge init_done);
    @(posedge clk);
  endtask

  `include "tb_conn_tests.svh"
  `include "tb_conn_tx_tests.svh"
  `include "tb_conn_slow_tests.svh"
  `include "tb_conn_datagram.svh"
  `include "tb_conn_rate.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($urandom(seed));
    tick = $urandom;
    quar_index = '0;
    commit_valid = 1'b0;
    other_valid = 1'b0;
    cmd_valid = 1'b0;
    exc_credit = 1'b0;
    grant_valid = 1'b0;
    timer_valid = 1'b0;
    tx_error_valid = 1'b0;
    sent_valid = 1'b0;
    rtx_almost_full = 1'b0;
    ooo_enable = $test$plusargs("ooo");
    tb_conn_model_pkg::ooo_enable = ooo_enable;
    reset_model();
    tb_ooo_model_pkg::limit = CFG.islands;
    reset_buffers();
    start();
    if (!$value$plusargs("events=%d", random_events)) random_events = 3000;
    if (!$value$plusargs("admit=%d", admit_percent)) admit_percent = 100;
    if (!$value$plusargs("admit_gap=%d", admit_gap_percent)) admit_gap_percent = 0;
    if (!$value$plusargs("provisional=%d", provisional_percent)) provisional_percent = 0;
    if (!$value$plusargs("overlap=%d", overlap_percent)) overlap_percent = 0;
    if (!$value$plusargs("drain_hold=%d", drain_hold_percent)) drain_hold_percent = 0;
    if (!$value$plusargs("datagram=%d", datagram_percent)) datagram_percent = 0;
    case (test_name)
      "directed": test_directed();
      "random": test_random(random_events);
      "reset": test_reset();
      "fairness": test_fairness(random_events);
      "islands": test_islands();
      "reorder": test_reorder(random_events);
      "stall": test_stall(random_events);
      "reserve": test_reserve();
      "transmit": test_transmit();
      "send": test_send(random_events);
      "slowpath": test_slowpath();
      "datagram": test_datagram();
      "linerate": test_linerate(random_events);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_idle();
    check_quarantine();
    check_counts();
    $display(
        "outcomes: complete %0d ack %0d reject %0d paws %0d exception %0d exc_drop %0d stale %0d quarantine %0d stopped %0d rollback %0d credit %0d island %0d old %0d",
        outcome_count[DEC_COMPLETE], outcome_count[DEC_ACK], outcome_count[DEC_REJECT],
        outcome_count[DEC_PAWS], outcome_count[DEC_EXCEPTION], outcome_count[DEC_EXC_DROP],
        outcome_count[DEC_STALE], outcome_count[DEC_QUARANTINE], outcome_count[DEC_STOPPED],
        outcome_count[DEC_ROLLBACK], outcome_count[DEC_CREDIT], outcome_count[DEC_ISLAND],
        outcome_count[DEC_OLD]);
    $display("slow path: unaccept %0d challenge %0d drop %0d, challenge ACKs %0d sent %0d suppressed, %0d trimmed at the left and %0d at the right",
             outcome_count[DEC_UNACCEPT], outcome_count[DEC_CHALLENGE], outcome_count[DEC_DROP],
             challenges_sent, challenges_dropped, tb_conn_model_pkg::trimmed,
             tb_conn_model_pkg::right_trimmed);
    $display("ACK requests: %0d window updates", window_updates);
    $display("datagram chains %0d, slots a commit waited for walk queue room %0d", datagram_drains,
             drain_hold_cycles);
    if (datagram_percent != 0 && datagram_drains == 0) fail("no datagram reached the pipeline");
    if (drain_hold_percent != 0 && drain_hold_cycles == 0) fail("no commit waited for walk queue room");
    $display("same connection at distance 2: %0d, at distance 4: %0d", near_pairs, far_pairs);
    $display("send side: %0d events checked, %0d grant answers with %0d bytes, %0d wakes, %0d timer requests, %0d duplicate ACKs, %0d fast retransmits, %0d timeouts",
             tx_checked, tx_grants, tx_granted_bytes, tx_wakes, tx_requests, tx_dupacks,
             tx_fast_retx, tx_timeouts);
    if (ooo_enable) begin
      $display("islands: %0d buffers kept, %0d walks, %0d drains, %0d OOO_DROP, receiver peak %0d",
               islands_kept, walks_done, drains_done, ooo_drop_total, receiver_peak);
      $display("slots lost to full island queues %0d, to receiver hold %0d", room_stalls,
               hold_stalls);
      $display("steals: %0d found, %0d empty, %0d slots lost to an announcement", steals_found,
               steals_empty, announce_losses);
      if (steal_per_mille != 0 && steals_found == 0) fail("no steal found a buffer");
      if (test_name == "stall" && (room_stalls == 0 || hold_stalls == 0))
        fail("stall run without full queues or a receiver hold");
      $display("admission: %0d asked, %0d refused; %0d trimmed in-order segments", admit_asked,
               admit_refused, tb_conn_model_pkg::trimmed);
      if (tb_conn_model_pkg::admit_missing != 0 || tb_conn_model_pkg::admit_answers.size() != 0)
        fail($sformatf("admission answers: %0d missing, %0d left over",
                       tb_conn_model_pkg::admit_missing, tb_conn_model_pkg::admit_answers.size()));
      if (admit_percent < 100 && admit_refused == 0) fail("no admission was refused");
      if (overlap_percent != 0 && tb_conn_model_pkg::trimmed == 0) fail("no overlapping segment was trimmed");
      for (int i = 0; i < 20_000 && tb_ooo_model_pkg::walks.size() + drain_waits.size() > 0; i++)
        @(posedge clk);
      check_ownership();
      if (tb_ooo_model_pkg::walks.size() != 0 || drain_waits.size() != 0)
        fail($sformatf("%0d walks and %0d drains never came", tb_ooo_model_pkg::walks.size(),
                       drain_waits.size()));
    end
    $display("longest wait in slots: commit %0d other %0d command %0d (bounds %0d, %0d, %0d)",
             longest_wait[0], longest_wait[1], longest_wait[2], wait_bound[0], wait_bound[1],
             wait_bound[2]);
    for (int source = 0; source < 3; source++) begin
      if (longest_wait[source] > wait_bound[source]) begin
        fail($sformatf(
             "%s waited %0d slots, bound %0d",
             source_name[source],
             longest_wait[source],
             wait_bound[source]
             ));
      end
    end
    if (near_pairs == 0 || far_pairs == 0) fail("no back-to-back events on one connection");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
