// Send side of the connection pipeline: send rules, timer requests, grant answers and wakes.
module flt_conn_tx (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // CHECK STAGE
    // Each half uses only some fields of the wide event, command and ACK structs
    // verilator lint_off UNUSEDSIGNAL
    input  flt_conn_pkg::conn_event_t         check_event_i,
    input  flt_pkg::conn_state_t              check_state_i,    // merged state
    input  logic                       [15:0] check_window_i,   // window field the send rules take
    // UPDATE STAGE
    input  logic                              valid_i,
    input  flt_conn_pkg::conn_event_t         event_i,
    input  flt_pkg::conn_state_t              state_i,          // as the event found it
    output flt_sched_pkg::send_state_t        send_o,           // send fields if the event is taken
    input  flt_pkg::conn_state_t              decided_i,        // new state of the update stage
    input  logic                              take_i,           // send fields follow the event
    input  logic                              cmd_ok_i,
    input  flt_pkg::conn_cmd_t                cmd_i,
    input  logic                              ack_valid_i,
    input  flt_pkg::ack_req_t                 ack_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                       [31:0] dack_ticks_i,
    input  logic                       [31:0] persist_ticks_i,
    output flt_pkg::conn_state_t              state_o,
    output logic                              rtx_valid_o,
    output flt_rtx_pkg::rtx_req_t             rtx_o,
    output logic                              wake_valid_o,
    output flt_sched_pkg::sched_wake_t        wake_o,
    output logic                              rsp_valid_o,
    output flt_sched_pkg::grant_rsp_t         rsp_o,
    output logic                              dack_fire_o,      // release the delayed ACK
    output logic                              dupack_o,
    output logic                              fast_retx_o,
    output logic                              timeout_o
);

  import flt_pkg::*;
  import flt_rtx_pkg::*;
  import flt_sched_pkg::*;

  // CHECK STAGE
  send_op_e           op;
  send_state_t        check_send;
  logic               plain;
  logic        [31:0] echo;
  // Only the sign of these differences is used
  // verilator lint_off UNUSEDSIGNAL
  logic        [31:0] stop_above;  // stop sequence less snd_una
  logic        [31:0] stop_below;  // snd_nxt less the stop sequence
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  function automatic send_state_t send_fields(conn_state_t state);
    send_state_t fields;
    fields.snd_una     = state.snd_una;
    fields.snd_nxt     = state.snd_nxt;
    fields.snd_max     = state.snd_max;
    fields.snd_wnd     = state.snd_wnd;
    fields.send_tail   = state.send_tail;
    fields.recover     = state.recover;
    fields.cwnd        = state.cwnd;
    fields.ssthresh    = state.ssthresh;
    fields.bytes_acked = state.bytes_acked;
    fields.dupacks     = state.dupacks;
    fields.in_recovery = state.flags.in_recovery;
    fields.mss         = state.mss;
    fields.snd_wscale  = state.snd_wscale;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Grants and timer firings do nothing while a send-ring read error holds the connection. A sent
  // record still counts, because its segment is on the wire.
  always_comb begin
    op = SEND_NONE;
    unique case (check_event_i.kind)
      EV_COMMIT: if (check_event_i.word4[16+TcpAck]) op = SEND_ACK;
      EV_TX_GRANT: begin
        if (!check_state_i.flags.tx_paused) op = check_event_i.retx ? SEND_RETX : SEND_GRANT;
      end
      EV_TIMER: begin
        if (!check_event_i.tx_error && !check_state_i.flags.tx_paused) begin
          if (check_event_i.expired[TimerRto]) op = SEND_RTO;
          else if (check_event_i.expired[TimerPersist]) op = SEND_PERSIST;
        end
        if (check_event_i.sent) op = SEND_SENT;
      end
      EV_SEND_TAIL: op = SEND_TAIL;
      default: ;
    endcase
  end

  assign check_send = send_fields(check_state_i);
  assign plain = check_event_i.payload_len == '0 && !check_event_i.word4[16+TcpSyn] &&
      !check_event_i.word4[16+TcpFin];

  // UPDATE STAGE REGISTERS
  send_op_e op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= SEND_NONE;
    end else begin
      op_q <= op;
    end
  end

  always_ff @(posedge clk_i) begin
    echo       <= check_event_i.ts_ecr - check_state_i.ts_offset;
    stop_above <= check_event_i.seq - check_state_i.snd_una;
    stop_below <= check_state_i.snd_nxt - check_event_i.seq;
  end

  // SEND RULES
  send_state_t        send_next;
  logic               probe_new;
  logic        [16:0] grant_bytes;
  seq_t               grant_seq;
  logic               grant_more;
  logic               wake_new;
  logic               wake_retx;
  logic               send_rtx_valid;
  rtx_req_t           send_rtx;
  logic               dupack;
  logic               fast_retx;
  logic               timeout;

  flt_conn_send u_send (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_i         (op),
      .ack_i        (check_event_i.ack),
      .window_i     (check_window_i),
      .plain_i      (plain),
      .tail_i       (check_event_i.seq),
      .sent_start_i (check_event_i.ack),
      .sent_end_i   (check_event_i.seq),
      .budget_i     (check_event_i.budget),
      .state_i      (check_send),
      .probe_new_i  (check_state_i.flags.probe_new),
      .state_o      (send_next),
      .probe_new_o  (probe_new),
      .grant_bytes_o(grant_bytes),
      .grant_seq_o  (grant_seq),
      .grant_more_o (grant_more),
      .wake_new_o   (wake_new),
      .wake_retx_o  (wake_retx),
      .rtx_valid_o  (send_rtx_valid),
      .rtx_o        (send_rtx),
      .dupack_o     (dupack),
      .fast_retx_o  (fast_retx),
      .timeout_o    (timeout)
  );

  // A read error moves snd_nxt back to the first byte not sent, if it lies in the flight
  logic is_error;
  logic stop_inside;

  assign is_error = event_i.kind == EV_TIMER && event_i.tx_error;
  assign stop_inside = !stop_above[31] && !stop_below[31];

  always_comb begin
    send_o = send_next;
    if (is_error && stop_inside) send_o.snd_nxt = event_i.seq;
  end

  // FLAGS AND TIMER REQUESTS
  logic      is_cmd;
  logic      restart;  // install or modify, timers and wakes follow the new state
  logic      restart_persist;
  logic      restart_flight;
  logic      restart_tail;
  timer_op_e dack_op;
  logic      sack_part;
  logic      ts_part;

  assign is_cmd = event_i.kind == EV_COMMAND;
  assign restart = is_cmd && cmd_ok_i && cmd_i.op inside {CMD_INSTALL, CMD_MODIFY} &&
      !state_o.flags.tx_paused;
  assign restart_persist = decided_i.snd_wnd == '0 && decided_i.send_tail != decided_i.snd_una;
  assign restart_flight = decided_i.snd_nxt != decided_i.snd_una;
  assign restart_tail = decided_i.send_tail != decided_i.snd_nxt;

  // The delayed-ACK timer is never cancelled and only its firing clears dack_armed, so a connection
  // arms it at most once per interval. A cancel per immediate ACK would take one flt_rtx slot per
  // small segment, and flt_rtx takes one request of a connection every 16 cycles.
  logic dack_fired;

  assign dack_fired = valid_i && take_i && event_i.kind == EV_TIMER && !event_i.tx_error &&
      !event_i.sent && event_i.expired[TimerDack];

  // Only a delayed request leaves rcv_nxt ahead of the last immediate ACK number
  assign dack_fire_o = dack_fired && state_i.rcv_nxt != state_i.last_ack;

  always_comb begin
    state_o = decided_i;
    dack_op = TOP_KEEP;

    if (take_i) state_o.flags.probe_new = probe_new;
    if (take_i && is_error) state_o.flags.tx_paused = 1'b1;

    if (ack_valid_i && !ack_i.immediate && !decided_i.flags.dack_armed) begin
      dack_op = TOP_ARM;
      state_o.flags.dack_armed = 1'b1;
    end
    if (dack_fired) state_o.flags.dack_armed = 1'b0;
  end

  assign sack_part = take_i && op_q == SEND_ACK && state_i.flags.sack_ok &&
      event_i.sack_count != '0;
  assign ts_part = take_i && send_rtx.ack_valid && state_i.flags.ts_on && event_i.ts_valid;

  always_comb begin
    rtx_o = take_i ? send_rtx : '0;
    rtx_o.conn = '{gen: state_o.gen, id: event_i.conn.id};
    rtx_o.dack_interval = dack_ticks_i;
    rtx_o.persist_interval = persist_ticks_i;
    rtx_o.timer_op[TimerDack] = dack_op;
    if (sack_part) begin
      rtx_o.sack_count = event_i.sack_count;
      rtx_o.sack = event_i.sack;
    end
    if (ts_part) begin
      rtx_o.ts_valid = 1'b1;
      rtx_o.ts_echo  = echo;
    end
    if (restart && restart_persist) begin
      rtx_o.timer_op[TimerPersist] = TOP_ARM;
      rtx_o.timer_op[TimerRto] = TOP_CANCEL;
    end else if (restart && restart_flight) begin
      rtx_o.timer_op[TimerRto] = TOP_ARM;
    end
  end

  assign rtx_valid_o = valid_i && ((take_i && send_rtx_valid) || dack_op != TOP_KEEP || sack_part ||
      (restart && (restart_persist || restart_flight)));

  // WAKES AND GRANT ANSWERS
  // A grant never wakes, so a wake and an answer never leave together.
  assign wake_o.conn = event_i.conn.id;
  assign wake_o.new_data = !state_o.flags.tx_paused && ((take_i && wake_new) ||
      (restart && restart_tail));
  assign wake_o.retransmit = !state_o.flags.tx_paused && take_i && wake_retx;
  assign wake_valid_o = valid_i && (wake_o.new_data || wake_o.retransmit);

  assign rsp_valid_o = valid_i && event_i.kind == EV_TX_GRANT;
  always_comb begin
    rsp_o        = '0;
    rsp_o.conn   = '{gen: state_i.gen, id: event_i.conn.id};
    rsp_o.kind   = event_i.retx ? GRANT_RETX : GRANT_NEW;
    rsp_o.bytes  = take_i ? grant_bytes : '0;
    rsp_o.more   = take_i && grant_more;
    rsp_o.seq    = grant_seq;
    rsp_o.ack    = ack_i.ack;
    rsp_o.window = ack_i.window;
    rsp_o.ts_val = ack_i.ts_val;
    rsp_o.ts_ecr = ack_i.ts_ecr;
  end

  assign dupack_o    = valid_i && take_i && dupack;
  assign fast_retx_o = valid_i && take_i && fast_retx;
  assign timeout_o   = valid_i && take_i && timeout;

`ifndef SYNTHESIS
  // ASSERTIONS
  a_grant_no_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !wake_valid_o)
  else $error("flt_conn_tx: wake and grant answer for one event");

  a_grant_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid_o && !event_i.retx |-> rsp_o.bytes <= event_i.budget)
  else $error("flt_conn_tx: grant above its budget");

  a_error_pauses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && take_i && is_error |-> state_o.flags.tx_paused && rtx_o.timer_op[TimerRto] == TOP_KEEP)
  else $error("flt_conn_tx: read error left the connection sending");
`endif

endmodule
