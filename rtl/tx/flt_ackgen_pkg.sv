// Rule for ACK requests passed by a data segment of their connection.
package flt_ackgen_pkg;

  import flt_pkg::*;

  // Fields of a request that the rule reads
  typedef struct packed {
    conn_ref_t                conn;
    seq_t                     ack;
    logic [15:0]              window;
    logic                     immediate;
    logic [1:0]               sack_count;
    seq_t [AckSackBlocks-1:0] sack_left;
    logic                     ts_valid;
    logic [31:0]              ts_val;
  } ack_fields_t;

  // Outcome for one request. A raised request takes the ACK number and
  // window of the segment from the path in path.
  typedef struct packed {
    logic        drop;
    logic        raise;
    logic        path;
    seq_t        ack;
    logic [15:0] window;
  } passed_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic ack_fields_t fields_of(ack_req_t request);
    ack_fields_t fields;
    fields.conn       = request.conn;
    fields.ack        = request.ack;
    fields.window     = request.window;
    fields.immediate  = request.immediate;
    fields.sack_count = request.sack_count;
    for (int unsigned b = 0; b < AckSackBlocks; b++) fields.sack_left[b] = request.sack[b].left;
    fields.ts_valid   = request.ts_valid;
    fields.ts_val     = request.ts_val;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic after(seq_t first, seq_t second);
    seq_t ahead;
    ahead = first - second;
    return ahead != '0 && !ahead[31];
  endfunction

  // A data segment of the connection with a higher ACK number, or the same
  // number and a larger window, has had its first beat taken, so the request
  // would take the ACK number back. It takes the segment's ACK number and
  // window instead and keeps its SACK blocks, so a duplicate ACK still counts
  // at the peer. It is dropped when it was a delayed ACK and the segment
  // already acknowledged more, or when a SACK block would no longer lie above
  // the new ACK number. Of two segments the newer is used, and path 1 only
  // when it is strictly newer. Every compare is made against the request and
  // both segments at once, so the rule costs one compare in depth.
  // Each rule reads only its own fields of the request
  // verilator lint_off UNUSEDSIGNAL
  function automatic passed_t passed(ack_fields_t request, logic [1:0] departed_valid,
                                     conn_ref_t [1:0] departed_conn, seq_t [1:0] departed_ack,
                                     logic [1:0][15:0] departed_window);
    passed_t       result;
    logic    [1:0] same;
    logic    [1:0] over_request;
    logic    [1:0] stale_block;
    logic    [1:0] moved;
    logic    [1:0] pick;
    logic          second_newer;
    for (int unsigned p = 0; p < 2; p++) begin
      same[p] = departed_valid[p] && departed_conn[p] == request.conn;
      over_request[p] = same[p] &&
          ack_fields_ahead(departed_ack[p], departed_window[p], request.ack, request.window);
      stale_block[p] = 1'b0;
      for (int unsigned b = 0; b < AckSackBlocks; b++) begin
        stale_block[p] |= 2'(b) < request.sack_count &&
            !after(request.sack_left[b], departed_ack[p]);
      end
      moved[p] = departed_ack[p] != request.ack;
    end
    second_newer =
        ack_fields_ahead(departed_ack[1], departed_window[1], departed_ack[0], departed_window[0]);
    pick[1] = same[1] && (over_request[0] ? second_newer : over_request[1]);
    pick[0] = over_request[0] && !pick[1];

    result = '0;
    result.path = pick[1];
    result.ack = pick[1] ? departed_ack[1] : pick[0] ? departed_ack[0] : request.ack;
    result.window = pick[1] ? departed_window[1] : pick[0] ? departed_window[0] : request.window;
    result.drop   = pick[1] && (stale_block[1] || !request.immediate && moved[1])
                    || pick[0] && (stale_block[0] || !request.immediate && moved[0]);
    result.raise = pick != '0 && !result.drop;
    return result;
  endfunction

  // A data segment of the connection with a later TSval has had its first
  // beat taken, so the request takes that TSval and never goes back on the
  // wire (RFC 7323 section 5.3). Of two segments the later is used.
  typedef struct packed {
    logic        raise;
    logic [31:0] ts_val;
  } ts_passed_t;

  function automatic ts_passed_t ts_passed(ack_fields_t request, logic [1:0] ts_valid,
                                           conn_ref_t [1:0] departed_conn,
                                           logic [1:0][31:0] departed_ts);
    ts_passed_t       result;
    logic       [1:0] over;
    for (int unsigned p = 0; p < 2; p++) begin
      over[p] = ts_valid[p] && request.ts_valid && departed_conn[p] == request.conn
                && ts_later(departed_ts[p], request.ts_val);
    end
    result.raise  = over != '0;
    result.ts_val = over[1] && (!over[0] || ts_later(departed_ts[1], departed_ts[0])) ? departed_ts[1]
                    : over[0] ? departed_ts[0] : request.ts_val;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
