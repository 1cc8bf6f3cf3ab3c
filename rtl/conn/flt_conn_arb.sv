// Fixed-priority event arbiter in front of the connection pipeline.
module flt_conn_arb (
    input  logic                             slot_i,
    input  logic                      [31:0] tick_i,
    input  logic                             commit_valid_i,
    output logic                             commit_ready_o,
    input  flt_pkg::commit_event_t           commit_i,
    input  logic                             other_valid_i,
    output logic                             other_ready_o,
    input  flt_pkg::conn_other_t             other_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  flt_pkg::conn_id_t                cmd_id_i,
    output logic                             issue_o,
    output flt_conn_pkg::conn_event_t        event_o
);

  import flt_pkg::*;

  flt_conn_pkg::conn_event_t commit_event;
  flt_conn_pkg::conn_event_t other_event;
  flt_conn_pkg::conn_event_t cmd_event;

  // GRANTS
  assign commit_ready_o = slot_i;
  assign other_ready_o  = slot_i && !commit_valid_i;
  assign cmd_ready_o    = slot_i && !commit_valid_i && !other_valid_i;

  assign issue_o = slot_i && (commit_valid_i || other_valid_i || cmd_valid_i);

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
  end

  // OTHER EVENTS
  always_comb begin
    other_event      = '0;
    other_event.kind = other_i.kind;
    other_event.conn = other_i.conn;
    other_event.seq  = other_i.seq;
    other_event.tick = tick_i;
  end

  // COMMANDS
  // The command itself is held by the pipeline until its response.
  always_comb begin
    cmd_event         = '0;
    cmd_event.kind    = EV_COMMAND;
    cmd_event.conn.id = cmd_id_i;
    cmd_event.tick    = tick_i;
  end

  always_comb begin
    if (commit_valid_i) event_o = commit_event;
    else if (other_valid_i) event_o = other_event;
    else event_o = cmd_event;
  end

endmodule
