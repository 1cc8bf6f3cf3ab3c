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
  // the new ACK number.
  function automatic passed_t passed(ack_fields_t request, logic [1:0] departed_valid,
                                     conn_ref_t [1:0] departed_conn, seq_t [1:0] departed_ack,
                                     logic [1:0][15:0] departed_window);
    passed_t result;
    logic    hit;
    logic    stale_block;
    result        = '0;
    result.ack    = request.ack;
    result.window = request.window;
    hit           = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (departed_valid[p] && departed_conn[p] == request.conn && ack_fields_ahead(
              departed_ack[p], departed_window[p], result.ack, result.window
          )) begin
        hit           = 1'b1;
        result.path   = 1'(p);
        result.ack    = departed_ack[p];
        result.window = departed_window[p];
      end
    end
    stale_block = 1'b0;
    for (int unsigned b = 0; b < AckSackBlocks; b++) begin
      stale_block |= 2'(b) < request.sack_count && !after(request.sack_left[b], result.ack);
    end
    result.drop  = hit && (stale_block || !request.immediate && result.ack != request.ack);
    result.raise = hit && !result.drop;
    return result;
  endfunction

endpackage
