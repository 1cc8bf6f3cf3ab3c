// Event arbiter of the connection pipeline, commits first with a bounded wait for the rest.
module flt_conn_arb (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             slot_i,
    input  logic                      [31:0] tick_i,
    input  logic                             announce_check_i,   // slot after a steal operation
    input  logic                             announced_valid_i,
    input  flt_pkg::conn_id_t                announced_id_i,
    input  logic                             commit_valid_i,
    output logic                             commit_ready_o,
    input  flt_pkg::commit_event_t           commit_i,
    input  logic                             other_valid_i,
    output logic                             other_ready_o,
    input  flt_pkg::conn_other_t             other_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  flt_pkg::conn_id_t                cmd_id_i,
    input  logic                             grant_valid_i,
    output logic                             grant_ready_o,
    input  flt_sched_pkg::grant_req_t        grant_i,
    input  logic                             timer_valid_i,
    output logic                             timer_ready_o,
    input  flt_rtx_pkg::rtx_event_t          timer_i,
    input  logic                             tx_error_valid_i,
    output logic                             tx_error_ready_o,
    input  flt_pkg::conn_tx_error_t          tx_error_i,
    input  logic                             sent_valid_i,
    output logic                             sent_ready_o,
    // The retransmit flag of a sent segment is not used
    // verilator lint_off UNUSEDSIGNAL
    input  flt_tso_pkg::tso_sent_t           sent_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             issue_o,
    output logic                             commit_issue_o,
    output flt_conn_pkg::conn_event_t        event_o
);

  import flt_pkg::*;

  localparam int unsigned LowerPorts = 6;
  localparam int unsigned OtherPort = 0;
  localparam int unsigned CmdPort = 1;
  localparam int unsigned GrantPort = 2;
  localparam int unsigned TimerPort = 3;
  localparam int unsigned ErrorPort = 4;
  localparam int unsigned SentPort = 5;
  localparam int unsigned CommitRun = 2;  // commit grants before a waiting lower port goes first
  localparam int unsigned RunBits = $clog2(CommitRun + 1);

  flt_conn_pkg::conn_event_t commit_event;
  flt_conn_pkg::conn_event_t lower_event[LowerPorts];

  logic [LowerPorts-1:0] lower_valid;
  logic [LowerPorts-1:0] lower_before[LowerPorts];  // rivals earlier in the rotation
  logic [LowerPorts-1:0] lower_ahead;  // a valid port comes earlier in the rotation
  logic [LowerPorts-1:0] lower_pick;  // one-hot while any lower port is valid
  logic [LowerPorts-1:0] lower_ready;
  logic [LowerPorts-1:0] lower_grant;
  logic [LowerPorts-1:0] lower_mask;  // ports after the last lower grant
  logic [LowerPorts-1:0] next_mask;
  logic [LowerPorts-1:0] lower_match;
  logic [LowerPorts-1:0] lower_hit;  // no steal announcement to miss, or the port's own matches it
  logic commit_match;
  logic commit_hit;
  logic lower_any;
  logic lower_select;  // the event is a lower port's
  logic lower_open;
  logic lower_turn;
  logic [RunBits-1:0] commit_run;
  logic commit_grant;

  // ROTATION AMONG THE LOWER PORTS
  // Ports above the last grant come first, in index order, then the rest in index order.
  assign lower_valid[OtherPort] = other_valid_i;
  assign lower_valid[CmdPort]   = cmd_valid_i;
  assign lower_valid[GrantPort] = grant_valid_i;
  assign lower_valid[TimerPort] = timer_valid_i;
  assign lower_valid[ErrorPort] = tx_error_valid_i;
  assign lower_valid[SentPort]  = sent_valid_i;

  always_comb begin
    for (int port = 0; port < LowerPorts; port++) begin
      for (int rival = 0; rival < LowerPorts; rival++) begin
        if (rival == port) lower_before[port][rival] = 1'b0;
        else if (lower_mask[port]) lower_before[port][rival] = lower_mask[rival] && rival < port;
        else lower_before[port][rival] = lower_mask[rival] || rival < port;
      end
      lower_ahead[port] = |(lower_valid & lower_before[port]);
    end
  end

  assign lower_pick = lower_valid & ~lower_ahead;

  always_comb begin
    for (int port = 0; port < LowerPorts; port++) begin
      next_mask[port] = 1'b0;
      for (int below = 0; below < port; below++) next_mask[port] |= lower_grant[below];
    end
  end

  // STEAL ANNOUNCEMENT
  // In the slot after a steal operation only the announced connection may issue. Each port gates
  // its own ready with the compare of its own connection, so the pick and the event mux stay off
  // the path from the valids to the readies. Only the picked port can be granted anyway.
  always_comb begin
    for (int port = 0; port < LowerPorts; port++) begin
      lower_match[port] = announced_id_i == lower_event[port].conn.id;
    end
  end

  assign commit_match = announced_id_i == commit_i.conn.id;
  assign commit_hit = !announce_check_i || (announced_valid_i && commit_match);
  assign lower_hit = {LowerPorts{!announce_check_i}} |
      ({LowerPorts{announced_valid_i}} & lower_match);

  // GRANTS
  // A waiting lower port takes the slot after CommitRun commit grants, so commits keep two slots in
  // three under any load.
  assign lower_any = |lower_valid;
  assign lower_turn = commit_run == RunBits'(CommitRun);
  assign lower_select = lower_any && (!commit_valid_i || lower_turn);
  assign commit_ready_o = slot_i && commit_hit && !(lower_turn && lower_any);
  assign lower_open = slot_i && (!commit_valid_i || lower_turn);
  assign lower_ready = {LowerPorts{lower_open}} & ~lower_ahead & lower_hit;
  assign lower_grant = lower_ready & lower_valid;
  assign commit_grant = commit_valid_i && commit_ready_o;

  assign other_ready_o = lower_ready[OtherPort];
  assign cmd_ready_o = lower_ready[CmdPort];
  assign grant_ready_o = lower_ready[GrantPort];
  assign timer_ready_o = lower_ready[TimerPort];
  assign tx_error_ready_o = lower_ready[ErrorPort];
  assign sent_ready_o = lower_ready[SentPort];
  assign issue_o = commit_grant || |lower_grant;
  assign commit_issue_o = commit_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_run <= '0;
      lower_mask <= '1;
    end else if (|lower_grant) begin
      commit_run <= '0;
      lower_mask <= next_mask;
    end else if (commit_grant && lower_any && !lower_turn) begin
      commit_run <= commit_run + 1'b1;
    end
  end

  // COMMIT EVENT
  always_comb begin
    commit_event = '0;
    commit_event.kind = EV_COMMIT;
    commit_event.conn = commit_i.conn;
    commit_event.seq = commit_i.hdr.tcp.seq;
    commit_event.ack = commit_i.hdr.tcp.ack;
    commit_event.word4 = commit_i.hdr.tcp.word4;
    commit_event.ts_valid = commit_i.hdr.tcp.ts_valid;
    commit_event.ts_val = commit_i.hdr.tcp.ts_val;
    commit_event.payload_len = commit_i.hdr.payload_len;
    commit_event.payload_offset = commit_i.hdr.payload_offset;
    commit_event.verdict_ok     = commit_i.verdict.fcs_ok && commit_i.verdict.ip_csum_ok &&
        commit_i.verdict.l4_csum_ok && commit_i.verdict.len_ok && !commit_i.verdict.truncated &&
        !commit_i.verdict.mac_error;
    commit_event.ip_csum_ok = commit_i.verdict.ip_csum_ok;
    commit_event.l4_csum_ok = commit_i.verdict.l4_csum_ok;
    commit_event.len_ok = commit_i.verdict.len_ok;
    commit_event.frame_len = commit_i.verdict.frame_len;
    commit_event.port = commit_i.hdr.port;
    commit_event.buffer = commit_i.buffer;
    commit_event.tick = tick_i;
    commit_event.ts_ecr = commit_i.hdr.tcp.ts_ecr;
    commit_event.sack_count = commit_i.hdr.tcp.sack_count;
    commit_event.sack = commit_i.hdr.tcp.sack;
    commit_event.datagram = commit_i.hdr.cls == CLS_IPV4_FRAG;
  end

  // LOWER PORT EVENTS
  // The command itself is held by the pipeline until its response. Grants carry no generation. A
  // read error and a sent record travel as timer events with a flag of their own.
  always_comb begin
    for (int port = 0; port < LowerPorts; port++) begin
      lower_event[port]      = '0;
      lower_event[port].tick = tick_i;
    end

    lower_event[OtherPort].kind = other_i.kind;
    lower_event[OtherPort].conn = other_i.conn;
    lower_event[OtherPort].seq = other_i.seq;

    lower_event[CmdPort].kind = EV_COMMAND;
    lower_event[CmdPort].conn.id = cmd_id_i;

    lower_event[GrantPort].kind = EV_TX_GRANT;
    lower_event[GrantPort].conn.id = grant_i.conn;
    lower_event[GrantPort].retx = grant_i.kind == flt_sched_pkg::GRANT_RETX;
    lower_event[GrantPort].budget = grant_i.budget;

    lower_event[TimerPort].kind = EV_TIMER;
    lower_event[TimerPort].conn = timer_i.conn;
    lower_event[TimerPort].expired = timer_i.expired;

    lower_event[ErrorPort].kind = EV_TIMER;
    lower_event[ErrorPort].conn = tx_error_i.conn;
    lower_event[ErrorPort].seq = tx_error_i.seq;
    lower_event[ErrorPort].tx_error = 1'b1;

    lower_event[SentPort].kind = EV_TIMER;
    lower_event[SentPort].conn = sent_i.conn;
    lower_event[SentPort].seq = sent_i.seq_end;
    lower_event[SentPort].ack = sent_i.seq;
    lower_event[SentPort].sent = 1'b1;
  end

  // EVENT SELECT
  always_comb begin
    logic [$bits(flt_conn_pkg::conn_event_t)-1:0] picked;
    picked = '0;
    for (int port = 0; port < LowerPorts; port++) begin
      picked |= lower_event[port] & {$bits(flt_conn_pkg::conn_event_t) {lower_pick[port]}};
    end
    event_o = lower_select ? flt_conn_pkg::conn_event_t'(picked) : commit_event;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int unsigned LowerWaitLimit = LowerPorts * (CommitRun + 1) - 1;

  logic announced_ok;  // the picked event may issue
  logic slot;  // open slot, for the wait bounds
  int unsigned commit_wait;
  int unsigned lower_wait[LowerPorts];

  assign announced_ok = lower_select ? |(lower_pick & lower_hit) : commit_hit;
  assign slot = slot_i && announced_ok;

  // Slots spent waiting, for the bound checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_wait <= 0;
      for (int port = 0; port < LowerPorts; port++) lower_wait[port] <= 0;
    end else if (slot) begin
      commit_wait <= commit_valid_i && !commit_grant ? commit_wait + 1 : 0;
      for (int port = 0; port < LowerPorts; port++) begin
        lower_wait[port] <= lower_valid[port] && !lower_grant[port] ? lower_wait[port] + 1 : 0;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> $onehot(
      {commit_grant, lower_grant}
  ))
  else $error("flt_conn_arb: %b granted in one slot", {commit_grant, lower_grant});

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot && (commit_valid_i || lower_any) |-> issue_o)
  else $error("flt_conn_arb: slot left empty with a port valid");

  a_no_ready_off_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !slot_i |-> !commit_ready_o && lower_ready == '0)
  else $error("flt_conn_arb: ready outside a slot");

  a_no_grant_off_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot |-> !issue_o)
  else $error("flt_conn_arb: grant in a slot lost to the steal announcement");

  a_announced_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    announce_check_i && issue_o |-> announced_valid_i && event_o.conn.id == announced_id_i)
  else $error("flt_conn_arb: connection %0d issued after a steal", event_o.conn.id);

  a_ready_announced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    announce_check_i |-> (!commit_ready_o || (announced_valid_i && commit_match)) &&
        (lower_ready & ~({LowerPorts{announced_valid_i}} & lower_match)) == '0)
  else $error("flt_conn_arb: ready after a steal for a connection not announced");

  a_commit_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(commit_run) <= CommitRun)
  else $error("flt_conn_arb: commit run %0d", commit_run);

  a_commit_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_wait <= 1)
  else $error("flt_conn_arb: commit waited %0d slots", commit_wait);

  for (genvar port = 0; port < LowerPorts; port++) begin : g_wait
    a_lower_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lower_wait[port] <= LowerWaitLimit)
    else $error("flt_conn_arb: lower port %0d waited %0d slots", port, lower_wait[port]);
  end
`endif

endmodule
