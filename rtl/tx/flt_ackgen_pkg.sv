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

  // SERIAL ORDER
  // The flow maps a subtract to a ripple carry chain, which takes about
  // 1.4 ns for 32 bits at the slow corner, and every follow of a departure
  // makes several such compares. The order is therefore taken from 4-bit
  // compares joined by a tree.
  function automatic logic below(logic [31:0] a, logic [31:0] b);  // unsigned a < b
    logic [7:0] less;
    logic [7:0] same;
    logic [3:0] less_pair;
    logic [3:0] same_pair;
    logic [1:0] less_quad;
    logic       same_high;
    for (int unsigned g = 0; g < 8; g++) begin
      less[g] = a[4*g+:4] < b[4*g+:4];
      same[g] = a[4*g+:4] == b[4*g+:4];
    end
    for (int unsigned g = 0; g < 4; g++) begin
      less_pair[g] = less[2*g+1] || same[2*g+1] && less[2*g];
      same_pair[g] = same[2*g+1] && same[2*g];
    end
    for (int unsigned g = 0; g < 2; g++) begin
      less_quad[g] = less_pair[2*g+1] || same_pair[2*g+1] && less_pair[2*g];
    end
    same_high = same_pair[3] && same_pair[2];
    return less_quad[1] || same_high && less_quad[0];
  endfunction

  // Sign bit of first - second
  function automatic logic behind(logic [31:0] first, logic [31:0] second);
    return first[31] ^ second[31] ^ below({1'b0, first[30:0]}, {1'b0, second[30:0]});
  endfunction

  // first is later than second modulo 2^32, as flt_pkg::ts_later
  function automatic logic after(logic [31:0] first, logic [31:0] second);
    return first != second && !behind(first, second);
  endfunction

  // As flt_pkg::ack_fields_ahead
  function automatic logic fields_ahead(seq_t ack_a, logic [15:0] window_a, seq_t ack_b,
                                        logic [15:0] window_b);
    return ack_a == ack_b ? below(32'(window_b), 32'(window_a)) : !behind(ack_a, ack_b);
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
          fields_ahead(departed_ack[p], departed_window[p], request.ack, request.window);
      stale_block[p] = 1'b0;
      for (int unsigned b = 0; b < AckSackBlocks; b++) begin
        stale_block[p] |= 2'(b) < request.sack_count &&
            !after(request.sack_left[b], departed_ack[p]);
      end
      moved[p] = departed_ack[p] != request.ack;
    end
    second_newer =
        fields_ahead(departed_ack[1], departed_window[1], departed_ack[0], departed_window[0]);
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
                && after(departed_ts[p], request.ts_val);
    end
    result.raise  = over != '0;
    result.ts_val = over[1] && (!over[0] || after(departed_ts[1], departed_ts[0])) ? departed_ts[1]
                    : over[0] ? departed_ts[0] : request.ts_val;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
