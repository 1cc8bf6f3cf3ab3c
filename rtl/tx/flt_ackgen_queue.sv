// Waiting ACK requests, one per connection, newest fields kept.
module flt_ackgen_queue #(
    parameter flt_pkg::cfg_t CFG   = flt_pkg::CFG_100G,
    parameter int unsigned   DEPTH = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  flt_pkg::ack_req_t in_req_i,

    output logic              out_valid_o,
    input  logic              out_ready_i,
    output flt_pkg::ack_req_t out_req_o,
    output logic              out_superseded_o, // drop the head instead of sending it

    // DEPARTURE RECORDS AS THEY ARRIVE, REGISTERED INTO THE INPUTS BELOW
    input logic [1:0] coming_valid_i,
    input flt_pkg::conn_ref_t [1:0] coming_conn_i,

    // DATA SEGMENTS WHOSE FIRST BEAT WAS TAKEN
    input logic [1:0] departed_valid_i,
    input flt_pkg::conn_ref_t [1:0] departed_conn_i,
    input flt_pkg::seq_t [1:0] departed_ack_i,
    input logic [1:0][15:0] departed_window_i,
    input logic [1:0] departed_ts_valid_i,
    input logic [1:0][31:0] departed_ts_i,

    // TEMPLATE WRITES
    input logic              clear_valid_i,
    input flt_pkg::conn_id_t clear_conn_i,

    output logic coalesced_o  // a waiting request was replaced
);

  import flt_pkg::*;

  localparam int unsigned PtrBits = $clog2(DEPTH);
  localparam int unsigned CountBits = $clog2(DEPTH + 1);

  // PASSED BY DATA SEGMENTS
  function automatic flt_ackgen_pkg::passed_t passed(ack_req_t request);
    return flt_ackgen_pkg::passed(
        flt_ackgen_pkg::fields_of(
            request
        ),
        departed_valid_i,
        departed_conn_i,
        departed_ack_i,
        departed_window_i
    );
  endfunction

  function automatic ack_req_t ts_follow(ack_req_t request);
    // verilator lint_off UNUSEDSIGNAL
    flt_ackgen_pkg::ts_passed_t result;
    // verilator lint_on UNUSEDSIGNAL
    result = flt_ackgen_pkg::ts_passed(flt_ackgen_pkg::fields_of(request), departed_ts_valid_i,
                                       departed_conn_i, departed_ts_i);
    request.ts_val = result.ts_val;
    return request;
  endfunction

  // VALUES ALREADY SENT
  // A request may have waited in front of this unit while a data segment of
  // its connection left, so the table of the newest values sent is read as
  // the request is taken.
  logic                  in_take;
  logic      [1:0]       newest_valid;
  conn_ref_t [1:0]       newest_conn;
  seq_t      [1:0]       newest_ack;
  logic      [1:0][15:0] newest_window;
  logic      [1:0]       newest_ts_valid;
  logic      [1:0][31:0] newest_ts;

  assign in_take = in_valid_i && in_ready_o;

  flt_ackgen_sent #(
      .CFG(CFG)
  ) u_sent (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .departed_valid_i (departed_valid_i),
      .departed_conn_i  (departed_conn_i),
      .departed_ack_i   (departed_ack_i),
      .departed_window_i(departed_window_i),
      .departed_ts_valid_i(departed_ts_valid_i),
      .departed_ts_i    (departed_ts_i),
      .clear_valid_i    (clear_valid_i),
      .clear_conn_i     (clear_conn_i),
      .coming_valid_i   (coming_valid_i),
      .coming_conn_i    (coming_conn_i),
      .rd_valid_i       (in_take),
      .rd_conn_i        (in_req_i.conn.id),
      .newest_valid_o   (newest_valid),
      .newest_conn_o    (newest_conn),
      .newest_ack_o     (newest_ack),
      .newest_window_o  (newest_window),
      .newest_ts_valid_o(newest_ts_valid),
      .newest_ts_o      (newest_ts)
  );

  // INPUT REGISTER
  // The newest entry merges the table's answer in the cycle after it was
  // taken and can go on to the queue one cycle later. Three entries keep one
  // request a cycle behind the registered ready.
  localparam int unsigned InDepth = 3;
  localparam int unsigned InCountBits = 2;

  ack_req_t                          waiting_q                                            [InDepth];
  logic      [    InDepth-1:0]       waiting_drop_q;
  logic      [InCountBits-1:0]       waiting_count_q;
  logic                              fresh_q;  // newest entry taken in the previous cycle
  ack_req_t                          waiting_next                                         [InDepth];
  logic      [    InDepth-1:0]       waiting_drop_next;
  logic      [InCountBits-1:0]       waiting_count_next;
  logic                              arrival_valid;
  logic                              arrival_ready;
  logic                              arrival_leave;
  ack_req_t                          arrival;

  assign arrival_valid = waiting_count_q > InCountBits'(fresh_q);
  assign arrival       = waiting_q[0];
  assign arrival_leave = arrival_valid && arrival_ready;

  always_comb begin
    ack_req_t                                  updated      [InDepth];
    logic                    [    InDepth-1:0] updated_drop;
    // verilator lint_off UNUSEDSIGNAL
    flt_ackgen_pkg::passed_t                   result;
    // verilator lint_on UNUSEDSIGNAL
    logic                    [InCountBits-1:0] slot;

    // Follow the departures, or the table's answer for the newest entry
    for (int unsigned i = 0; i < InDepth; i++) begin
      updated[i] = waiting_q[i];
      if (fresh_q && InCountBits'(i) == waiting_count_q - 1'b1) begin
        result = flt_ackgen_pkg::passed(flt_ackgen_pkg::fields_of(waiting_q[i]), newest_valid,
                                        newest_conn, newest_ack, newest_window);
        updated[i].ts_val = flt_ackgen_pkg::ts_passed(
            flt_ackgen_pkg::fields_of(waiting_q[i]), newest_valid & newest_ts_valid, newest_conn,
            newest_ts
        ).ts_val;
      end else begin
        result = passed(waiting_q[i]);
        updated[i] = ts_follow(waiting_q[i]);
      end
      updated[i].ack    = result.ack;
      updated[i].window = result.window;
      updated_drop[i]   = waiting_drop_q[i] || result.drop;
    end

    // Shift out the arrival, then append
    for (int unsigned i = 0; i < InDepth; i++) begin
      if (arrival_leave && i + 1 < InDepth) begin
        waiting_next[i]      = updated[i+1];
        waiting_drop_next[i] = updated_drop[i+1];
      end else begin
        waiting_next[i]      = updated[i];
        waiting_drop_next[i] = updated_drop[i];
      end
    end
    slot = waiting_count_q - InCountBits'(arrival_leave);
    if (in_take) begin
      waiting_next[slot]      = in_req_i;
      waiting_drop_next[slot] = 1'b0;
    end
    waiting_count_next = slot + InCountBits'(in_take);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_drop_q  <= '0;
      waiting_count_q <= '0;
      fresh_q         <= 1'b0;
      in_ready_o      <= 1'b0;
    end else begin
      waiting_drop_q  <= waiting_drop_next;
      waiting_count_q <= waiting_count_next;
      fresh_q         <= in_take;
      in_ready_o      <= waiting_count_next != InCountBits'(InDepth);
    end
  end

  always_ff @(posedge clk_i) begin
    waiting_q <= waiting_next;
  end

  // ENTRIES
  // The head and tail are one-hot. A binary head drove every bit of the
  // 16-way head select and the per-entry terms from a few flops, and its
  // buffer chains alone took more than a period.
  ack_req_t                 slot_q       [DEPTH];
  logic     [    DEPTH-1:0] used_q;
  logic     [    DEPTH-1:0] superseded_q;
  logic     [    DEPTH-1:0] head_q;
  logic     [    DEPTH-1:0] tail_q;
  logic     [CountBits-1:0] count_q;
  logic     [    DEPTH-1:0] match;  // the arrival's connection, head included
  logic                     head_match;
  logic                     merge;
  logic                     append;
  logic                     pop;

  always_comb begin
    out_valid_o      = 1'b0;
    out_req_o        = '0;
    out_superseded_o = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      out_valid_o      |= head_q[i] && used_q[i];
      out_req_o        |= head_q[i] ? slot_q[i] : '0;
      out_superseded_o |= head_q[i] && superseded_q[i];
    end
  end

  assign pop           = out_valid_o && out_ready_i;
  assign arrival_ready = count_q != CountBits'(DEPTH);

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      match[i] = used_q[i] && slot_q[i].conn.id == arrival.conn.id;
    end
  end

  // The head entry leaving in this cycle is not merged into, because its
  // fields are already on their way to the template read. The arrival is
  // appended behind it instead.
  assign head_match = (match & head_q) != '0;
  assign merge      = arrival_leave && match != '0 && !(head_match && pop);
  assign append     = arrival_leave && (match == '0 || head_match && pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      head_q      <= DEPTH'(1);
      tail_q      <= DEPTH'(1);
      count_q     <= '0;
      coalesced_o <= 1'b0;
    end else begin
      used_q <= used_q & ~(pop ? head_q : '0) | (append ? tail_q : '0);
      if (pop) head_q <= {head_q[DEPTH-2:0], head_q[DEPTH-1]};
      if (append) tail_q <= {tail_q[DEPTH-2:0], tail_q[DEPTH-1]};
      count_q     <= count_q + CountBits'(append) - CountBits'(pop);
      coalesced_o <= merge;
    end
  end

  // An arrival's raise is the same as writing its passed values
  // verilator lint_off UNUSEDSIGNAL
  flt_ackgen_pkg::passed_t             arrival_passed;
  flt_ackgen_pkg::passed_t             slot_passed    [DEPTH];
  // verilator lint_on UNUSEDSIGNAL
  logic                                arrival_drop;
  logic                    [DEPTH-1:0] written;

  // A dropped arrival carries nothing that the waiting request of its
  // connection lacks, so it counts as merged and leaves that request as it is.
  // Each entry's write enable takes the late pop in its last gate.
  always_comb begin
    arrival_passed = passed(arrival);
    arrival_drop   = waiting_drop_q[0] || arrival_passed.drop;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      slot_passed[i] = passed(slot_q[i]);
      written[i] = arrival_leave && (match[i] && !arrival_drop && !(head_q[i] && pop)
                                     || tail_q[i] && (match == '0 || head_match && pop));
    end
  end

  // An entry that leaves in this cycle still follows the departures, which
  // is harmless because it is free from the next cycle on.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (written[i]) begin
        slot_q[i]        <= ts_follow(arrival);
        slot_q[i].ack    <= arrival_passed.ack;
        slot_q[i].window <= arrival_passed.window;
      end else if (used_q[i]) begin
        slot_q[i].ts_val <= ts_follow(slot_q[i]).ts_val;
        if (slot_passed[i].raise) begin
          slot_q[i].ack    <= slot_passed[i].ack;
          slot_q[i].window <= slot_passed[i].window;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      superseded_q <= '0;
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (written[i]) superseded_q[i] <= arrival_drop;
        else if (used_q[i] && slot_passed[i].drop) superseded_q[i] <= 1'b1;
      end
    end
  end

  // ASSERTIONS
  initial begin
    assert (DEPTH >= 2 && DEPTH == 2 ** PtrBits)
    else $fatal(1, "flt_ackgen_queue: DEPTH must be a power of two");
  end

  one_entry_per_connection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_leave |-> $onehot0(match));

  pointers_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(head_q) && $onehot(tail_q));

  count_matches_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == CountBits'($countones(
      used_q
  )));

  input_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_take |-> waiting_count_q - InCountBits'(arrival_leave) < InCountBits'(InDepth));

  entries_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != '0 |-> (used_q & head_q) != '0);

endmodule
