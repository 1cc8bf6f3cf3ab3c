// Departures against ACK requests in every stage of flt_ackgen, checked by a reference model of each frame.
module tb_ackgen_seam #(
    parameter int BUILD = 0
);

  timeunit 1ns; timeprecision 1ps;

  import flt_pkg::*;

  typedef logic [15:0] window_t;
  typedef byte unsigned bytes_t[$];

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int Ports = CFG.num_ports;
  localparam int Conns = 24;  // connections under test
  localparam int Active = 8;  // those of the sweeps and random traffic, the rest fill the queue
  localparam int QueueDepth = 16;  // waiting requests of the unit
  localparam int History = 64;  // cycles of placement values kept for sampling
  localparam int ShortestFrame = 54;  // bytes of a pure ACK without options

  // A departure counts for a frame when it is reported at least this many cycles before the frame's first
  // beat is valid on out_valid_o. The note follows a request up to the cycle in which its first beat goes
  // into the output register, and that beat is valid from the next cycle on.
  localparam int DepartLead = 1;

  // With +bound_taken a departure counts when reported at least TakenLead cycles before the frame's first beat
  // is taken, so a record that arrives while the first beat waits at the output must still reach beats 1 and 2.
  // Such a departure can only come from a segment taken in the cycle the first beat entered the output register.
  localparam int TakenLead = 1;

  // Stages of a request's life as seen from the ports
  typedef enum int {
    ST_TABLE,    // reported before the request was taken
    ST_TAKE,     // in the cycle it was taken
    ST_ANSWER,   // the cycle after
    ST_QUEUE,    // waiting, up to the cycle before its issue
    ST_ISSUE,    // the last cycle it was the queue head
    ST_BUILD,    // up to four cycles after the issue
    ST_FRAMEQ,   // from then until its first beat enters the output register
    ST_OUTPUT,   // while its first beat waits at the output
    ST_COUNT
  } stage_e;

  function automatic string stage_name(int stage);
    case (stage)
      ST_TABLE: return "table";
      ST_TAKE: return "take";
      ST_ANSWER: return "answer";
      ST_QUEUE: return "queue";
      ST_ISSUE: return "issue";
      ST_BUILD: return "build";
      ST_FRAMEQ: return "frame queue";
      default: return "output";
    endcase
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.1 rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                          req_valid = 1'b0;
  logic                          req_ready;
  ack_req_t                      req;
  logic                          wr_valid = 1'b0;
  logic                          wr_ready;
  conn_id_t                      wr_conn;
  ack_template_t                 wr_data;
  logic                          rd_ready;
  logic                          rsp_valid;
  ack_template_t                 rsp_data;
  logic                          out_valid;
  logic                          out_ready = 1'b0;
  beat_t                         out_beat;
  logic                          query_valid;
  conn_ref_t                     query_conn;
  seq_t                          query_ack;
  window_t                       query_window;
  logic                          order_busy = 1'b0;
  logic                          order_hold = 1'b0;
  logic          [          1:0] departed_valid = '0;
  conn_ref_t     [          1:0] departed_conn;
  seq_t          [          1:0] departed_ack;
  window_t       [          1:0] departed_window;
  logic          [     1:0][15:0] departed_part;
  logic          [          1:0] departed_ts_valid = '0;
  logic          [     1:0][31:0] departed_ts;
  logic                          ts_sent_valid;
  conn_ref_t                     ts_sent_conn;
  logic          [         31:0] ts_sent_val;
  logic          [         15:0] ts_sent_sum;
  logic                          drained;
  logic          [    Ports-1:0] left = '0;
  logic                          sent;
  logic                          stale;
  logic                          coalesced;
  logic                          superseded;

  flt_ackgen #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .req_valid_i        (req_valid),
      .req_ready_o        (req_ready),
      .req_i              (req),
      .tpl_wr_valid_i     (wr_valid),
      .tpl_wr_ready_o     (wr_ready),
      .tpl_wr_conn_i      (wr_conn),
      .tpl_wr_data_i      (wr_data),
      .tpl_rd_valid_i     (1'b0),
      .tpl_rd_ready_o     (rd_ready),
      .tpl_rd_conn_i      ('0),
      .tpl_rd_rsp_valid_o (rsp_valid),
      .tpl_rd_rsp_data_o  (rsp_data),
      .order_query_valid_o(query_valid),
      .order_conn_o       (query_conn),
      .order_ack_o        (query_ack),
      .order_window_o     (query_window),
      .order_busy_i       (order_busy),
      .order_hold_i       (order_hold),
      .departed_valid_i   (departed_valid),
      .departed_conn_i    (departed_conn),
      .departed_ack_i     (departed_ack),
      .departed_window_i  (departed_window),
      .departed_part_i    (departed_part),
      .departed_ts_valid_i(departed_ts_valid),
      .departed_ts_i      (departed_ts),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready),
      .out_beat_o         (out_beat),
      .ts_sent_valid_o    (ts_sent_valid),
      .ts_sent_conn_o     (ts_sent_conn),
      .ts_sent_val_o      (ts_sent_val),
      .ts_sent_sum_o      (ts_sent_sum),
      .left_i             (left),
      .drained_o          (drained),
      .sent_o             (sent),
      .stale_o            (stale),
      .coalesced_o        (coalesced),
      .superseded_o       (superseded)
  );

  // ORDER RULES
  // Written from the notes: ACK fields a are ahead of b when the ACK number is later modulo 2^32, or equal
  // with a larger window field. TSval a is later than b by the signed difference.
  function automatic bit seq_before(seq_t a, seq_t b);
    return $signed(a - b) < 0;
  endfunction

  function automatic bit fields_ahead(seq_t ack_a, window_t window_a, seq_t ack_b, window_t window_b);
    return seq_before(ack_b, ack_a) || (ack_a == ack_b && window_a > window_b);
  endfunction

  function automatic bit ts_later(logic [31:0] a, logic [31:0] b);
    return $signed(a - b) > 0;
  endfunction

  function automatic logic [15:0] fold(longint unsigned sum);
    while (sum >> 16 != 0) sum = (sum & 64'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  // TEST STATE
  conn_id_t      conn_ids  [Conns];
  ack_template_t templates [Conns];

  typedef struct {
    ack_req_t req;
    int       conn;     // index into conn_ids
    longint   taken;
    bit       framed;
  } request_t;

  typedef struct {
    seq_t       ack;
    window_t    window;
    bit         ts_valid;
    logic [31:0] ts;
    longint     reported;  // cycle departed_valid_i was high
    int         path;
    gen_t       gen;
  } departure_t;

  typedef struct {
    int          conn;
    seq_t        ack;
    window_t     window;
    logic [31:0] ts;
    longint      decided;
    longint      due;  // earliest cycle of its first beat
    int          path;  // 0, 1, or 2 for either
    int          pair;  // departs in the same cycle as the next segment of its connection
    gen_t        gen;
  } segment_t;

  typedef struct {
    longint    offer;  // earliest cycle on req_valid_i
    ack_req_t  req;
  } planned_t;

  request_t    requests       [int];  // by tag, carried in the seq field
  departure_t  departures     [Conns][$];
  segment_t    segments       [Conns][$];  // decided and not departed, in decision order
  planned_t    plan           [$];
  longint      head_runs      [Conns][$];  // last cycle of each run as queue head
  longint      last_taken_beat[Conns];  // frames' first beats taken, for the order of later departures
  seq_t        sent_ack       [Conns];
  window_t     sent_window    [Conns];
  logic [31:0] sent_ts        [Conns];
  bit          sent_any       [Conns];

  int          errors = 0;
  bit          event_log = 0;  // +event_log prints every port event
  bit          bound_taken = 0;  // +bound_taken: departures count up to the cycle before the first beat is taken
  bit          split_pairs = 0;  // +split_pairs: the TSval order of a pair is free of its ACK order
  int          show_errors = 40;  // errors printed, +show_errors=N
  int          trace_conn = -1;  // +trace_conn, +trace_from and +trace_to print one connection's events
  longint      trace_from = 0;
  longint      trace_to = 0;
  longint      cycle = 0;
  longint      watchdog = 2_000_000;
  int          seed;
  int unsigned next_tag = 1;
  int          taken_count = 0;
  int          frame_count = 0;
  int          coalesced_count = 0;
  int          superseded_count = 0;
  int          sent_count = 0;
  int          stale_count = 0;
  int          departure_count = 0;
  int          late_ahead = 0;  // departures ahead of a frame reported after the bound
  longint      reset_end = 0;  // first cycle after the last reset
  int          ready_low_cycles = 0;  // cycles a request waited at req_i
  int          deferred = 0;  // cycles a due departure waited for the egress
  int          changed_at [ST_COUNT];
  int          dropped_at [ST_COUNT];
  int          ts_raised_at[ST_COUNT];

  bit          ready_random = 0;
  int          ready_pct = 100;
  longint      ready_low_until = -1;
  longint      data_busy_until = -1;
  int          data_beats_max = 2;

  function automatic void fail(string message);
    if (errors < show_errors) $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // TEMPLATES
  function automatic ack_template_t make_template(int index);
    ack_template_t t;
    t.gen           = gen_t'($urandom);
    t.port          = Ports == 1 ? port_t'(0) : port_t'(index % Ports);
    t.peer_mac      = {$urandom, $urandom};
    t.local_mac     = {$urandom, $urandom};
    t.vlan_count    = 2'(index % 3);
    t.outer_tpid    = 16'h8100;
    t.outer_tci     = 16'($urandom);
    t.inner_tpid    = 16'h88A8;
    t.inner_tci     = 16'($urandom);
    t.ipv6          = 1'(index / 4);
    t.hop_limit     = 8'($urandom);
    t.traffic_class = 8'($urandom);
    t.flow_label    = 20'($urandom);
    t.remote_addr   = {$urandom, $urandom, $urandom, $urandom};
    t.local_addr    = {$urandom, $urandom, $urandom, $urandom};
    t.remote_port   = 16'($urandom);
    t.local_port    = 16'h5000 + 16'(index);
    t.ts_on         = 1'(index % 2);
    t.sack_ok       = 1'((index / 2) % 2);
    return t;
  endfunction

  function automatic int port_index(port_t port);
    return Ports == 1 ? 0 : int'(port);
  endfunction

  // FRAME DECODER
  function automatic logic [15:0] word16(const ref bytes_t b, input int at);
    return {b[at], b[at+1]};
  endfunction

  function automatic logic [31:0] word32(const ref bytes_t b, input int at);
    return {word16(b, at), word16(b, at + 2)};
  endfunction

  function automatic longint unsigned byte_sum(const ref bytes_t b, input int from, input int count);
    longint unsigned sum = 0;
    for (int i = 0; i < count; i += 2) sum += {b[from+i], i + 1 < count ? b[from+i+1] : 8'h00};
    return sum;
  endfunction

  typedef struct {
    int          conn;
    seq_t        seq;
    seq_t        ack;
    window_t     window;
    bit          ts_seen;
    logic [31:0] ts_val;
    logic [31:0] ts_ecr;
    int          blocks;
    sack_block_t sack[3];
  } decoded_t;

  function automatic bit decode(const ref bytes_t b, input port_t port, output decoded_t d);
    int l3;
    int tcp;
    int tcp_len;
    int at;
    int index;
    ack_template_t t;
    longint unsigned pseudo;
    logic [127:0] source;
    logic [127:0] destination;

    d = '{default: 0};
    if (b.size() < ShortestFrame || b.size() > 122) begin
      fail($sformatf("frame of %0d bytes", b.size()));
      return 0;
    end

    // Ethernet and tags
    at = 12;
    while (word16(b, at) inside {16'h8100, 16'h88A8} && at < 20) at += 4;
    l3 = at + 2;
    if (!(word16(b, at) inside {16'h0800, 16'h86DD})) begin
      fail($sformatf("ether type %h", word16(b, at)));
      return 0;
    end
    tcp = l3 + (word16(b, at) == 16'h86DD ? 40 : 20);
    index = int'(word16(b, tcp)) - 'h5000;
    if (index < 0 || index >= Conns) begin
      fail($sformatf("frame of unknown source port %h", word16(b, tcp)));
      return 0;
    end
    t = templates[index];
    d.conn = index;
    tcp_len = b.size() - tcp;
    if (port != t.port) fail($sformatf("conn %0d: port %0d", index, port));
    if ({word16(b, 0), word32(b, 2)} != t.peer_mac || {word16(b, 6), word32(b, 8)} != t.local_mac)
      fail($sformatf("conn %0d: MAC addresses", index));
    if ((at - 12) / 4 != int'(t.vlan_count)) fail($sformatf("conn %0d: tag count", index));
    if (t.vlan_count >= 1 && word32(b, 12) != {t.outer_tpid, t.outer_tci}) fail("outer tag");
    if (t.vlan_count == 2 && word32(b, 16) != {t.inner_tpid, t.inner_tci}) fail("inner tag");
    if ((word16(b, at) == 16'h86DD) != t.ipv6) fail($sformatf("conn %0d: IP version", index));

    // IP header
    if (!t.ipv6) begin
      if (word32(b, l3) != {8'h45, t.traffic_class, 16'(b.size() - l3)}) fail("IPv4 first word");
      if (word32(b, l3 + 4) != 32'h0000_4000) fail("IPv4 ID, flags and offset");
      if (b[l3+8] != t.hop_limit || b[l3+9] != 8'd6) fail("IPv4 TTL or protocol");
      if (fold(byte_sum(b, l3, 20)) != 16'hFFFF) fail($sformatf("conn %0d: IPv4 header checksum", index));
      source = 128'(word32(b, l3 + 12));
      destination = 128'(word32(b, l3 + 16));
      if (source != 128'(t.local_addr[31:0]) || destination != 128'(t.remote_addr[31:0]))
        fail("IPv4 addresses");
    end else begin
      if (word32(b, l3) != {4'h6, t.traffic_class, t.flow_label}) fail("IPv6 first word");
      if (word16(b, l3 + 4) != 16'(tcp_len) || b[l3+6] != 8'd6 || b[l3+7] != t.hop_limit)
        fail("IPv6 length, next header or hop limit");
      for (int k = 0; k < 4; k++) begin
        source[127-32*k-:32] = word32(b, l3 + 8 + 4 * k);
        destination[127-32*k-:32] = word32(b, l3 + 24 + 4 * k);
      end
      if (source != t.local_addr || destination != t.remote_addr) fail("IPv6 addresses");
    end

    // TCP header, checksum over the pseudo-header
    if (word16(b, tcp + 2) != t.remote_port) fail("destination port");
    d.seq = word32(b, tcp + 4);
    d.ack = word32(b, tcp + 8);
    d.window = word16(b, tcp + 14);
    if (int'(b[tcp+12] >> 4) * 4 != tcp_len || b[tcp+12][3:0] != 0 || b[tcp+13] != 8'h10)
      fail($sformatf("conn %0d: data offset or flags", index));
    if (word16(b, tcp + 18) != 16'h0) fail("urgent pointer");
    pseudo = 6 + tcp_len;
    for (int w = 0; w < (t.ipv6 ? 8 : 2); w++) pseudo += source[16*w+:16] + destination[16*w+:16];
    if (fold(pseudo + byte_sum(b, tcp, tcp_len)) != 16'hFFFF)
      fail($sformatf("conn %0d: TCP checksum (seq %h ack %h)", index, d.seq, d.ack));

    // Options in the order the note gives
    at = tcp + 20;
    if (t.ts_on) begin
      if (at + 12 > b.size() || word32(b, at) != 32'h0101_080A) begin
        fail($sformatf("conn %0d: timestamps option", index));
        return 0;
      end
      d.ts_seen = 1;
      d.ts_val = word32(b, at + 4);
      d.ts_ecr = word32(b, at + 8);
      at += 12;
    end
    if (at < b.size()) begin
      if (at + 4 > b.size() || word16(b, at) != 16'h0101 || b[at+2] != 8'd5 ||
          !(b[at+3] inside {8'd10, 8'd18, 8'd26}) || at + 2 + b[at+3] != b.size()) begin
        fail($sformatf("conn %0d: SACK option or length", index));
        return 0;
      end
      d.blocks = (b[at+3] - 2) / 8;
      for (int k = 0; k < d.blocks; k++) d.sack[k] = {word32(b, at + 4 + 8 * k), word32(b, at + 8 + 8 * k)};
    end
    return 1;
  endfunction

  // REFERENCE MODEL
  // The newest departure of the request's connection and generation reported by the bound, applied by the
  // rule for requests passed by data segments. The bench's departures of one connection never go back, apart
  // from the two of one cycle, so applying the newest is the same as applying each in turn.
  typedef struct {
    bit          drop;
    seq_t        ack;
    window_t     window;
    logic [31:0] ts;
    int          cause;  // departure that changed or dropped the request, -1 for none
    int          ts_cause;
  } outcome_t;

  // Index of the last departure of conn reported by the bound, -1 for none
  function automatic int last_by(int conn, longint bound);
    int low = 0;
    int high = departures[conn].size() - 1;
    int found = -1;
    while (low <= high) begin
      int middle = (low + high) / 2;
      if (departures[conn][middle].reported <= bound) begin
        found = middle;
        low = middle + 1;
      end else begin
        high = middle - 1;
      end
    end
    return found;
  endfunction

  function automatic bit passes(departure_t d, ack_req_t r);
    return fields_ahead(d.ack, d.window, r.ack, r.window);
  endfunction

  function automatic bit drops(departure_t d, ack_req_t r);
    bit drop = passes(d, r) && !r.immediate && seq_before(r.ack, d.ack);
    for (int k = 0; k < int'(r.sack_count); k++) begin
      if (passes(d, r) && !seq_before(d.ack, r.sack[k].left)) drop = 1;
    end
    return drop;
  endfunction

  // Departures before this cycle were forgotten by the reset the request came after
  function automatic longint reset_floor(request_t r);
    return r.taken >= reset_end ? reset_end : 0;
  endfunction

  function automatic outcome_t expect_outcome(request_t r, longint bound);
    outcome_t o;
    int last = last_by(r.conn, bound);
    int newest = -1;
    int ts_newest = -1;
    o.drop = 0;
    o.ack = r.req.ack;
    o.window = r.req.window;
    o.ts = r.req.ts_val;
    o.cause = -1;
    o.ts_cause = -1;

    // A departure of another generation, or one before the last reset, never changes the request
    while (last >= 0 && (departures[r.conn][last].gen != r.req.conn.gen ||
                         departures[r.conn][last].reported < reset_floor(r))) last--;
    for (int i = last; i >= 0 && departures[r.conn][i].reported >= departures[r.conn][last].reported - 1; i--) begin
      departure_t d = departures[r.conn][i];
      if (d.gen != r.req.conn.gen || d.reported < reset_floor(r)) continue;
      if (newest < 0 || fields_ahead(d.ack, d.window, departures[r.conn][newest].ack,
                                     departures[r.conn][newest].window))
        newest = i;
      if (d.ts_valid && (ts_newest < 0 || ts_later(d.ts, departures[r.conn][ts_newest].ts))) ts_newest = i;
    end
    if (newest >= 0 && passes(departures[r.conn][newest], r.req)) begin
      o.cause = newest;
      o.drop = drops(departures[r.conn][newest], r.req);
      o.ack = departures[r.conn][newest].ack;
      o.window = departures[r.conn][newest].window;
    end
    if (ts_newest >= 0 && r.req.ts_valid && ts_later(departures[r.conn][ts_newest].ts, r.req.ts_val)) begin
      o.ts = departures[r.conn][ts_newest].ts;
      o.ts_cause = ts_newest;
    end
    return o;
  endfunction

  // First departure of the connection that passed the request, for the stage counts
  function automatic int first_passing(request_t r, longint bound, bit dropping);
    int found = -1;
    for (int i = last_by(r.conn, bound); i >= 0; i--) begin
      if (departures[r.conn][i].gen != r.req.conn.gen || departures[r.conn][i].reported < reset_floor(r)) continue;
      if (dropping ? drops(departures[r.conn][i], r.req) : passes(departures[r.conn][i], r.req)) found = i;
      else if (departures[r.conn][i].reported < r.taken - History) break;
    end
    return found;
  endfunction

  // The departures of the cycle of departure i, for a failure report
  function automatic string describe(int conn, int i);
    string text = "";
    if (i < 0) return text;
    foreach (departures[conn][k]) begin
      departure_t d = departures[conn][k];
      if (d.reported == departures[conn][i].reported)
        text = {text, $sformatf(", path %0d ack %h win %h TSval %h", d.path, d.ack, d.window, d.ts)};
    end
    return text;
  endfunction

  // Issue cycle as seen at the order outputs: the end of the last run of the connection at the queue head
  // that could have produced a frame valid in cycle first.
  function automatic longint issue_cycle(int conn, longint taken, longint first);
    for (int i = head_runs[conn].size() - 1; i >= 0 && head_runs[conn][i] > taken; i--) begin
      if (head_runs[conn][i] <= first - 7) return head_runs[conn][i];
    end
    return -1;
  endfunction

  function automatic longint first_run_after(int conn, longint taken);
    longint found = -1;
    for (int i = head_runs[conn].size() - 1; i >= 0 && head_runs[conn][i] > taken; i--) found = head_runs[conn][i];
    return found;
  endfunction

  function automatic stage_e stage_of(longint reported, longint taken, longint issue, longint first);
    if (reported < taken) return ST_TABLE;
    if (reported == taken) return ST_TAKE;
    if (reported == taken + 1) return ST_ANSWER;
    if (issue < 0) return ST_QUEUE;
    if (reported < issue) return ST_QUEUE;
    if (reported == issue) return ST_ISSUE;
    if (reported <= issue + 4) return ST_BUILD;
    if (reported >= first) return ST_OUTPUT;
    return ST_FRAMEQ;
  endfunction

  function automatic void check_frame(const ref bytes_t b, input port_t port, input longint first,
                                      input longint first_taken);
    decoded_t d;
    request_t r;
    outcome_t o;
    int tag;
    longint issue;
    ack_template_t t;
    int want_blocks;
    longint bound;  // last cycle of a departure that counts

    if (!decode(b, port, d)) return;
    t = templates[d.conn];
    tag = int'(d.seq);
    if (!requests.exists(tag) || requests[tag].conn != d.conn) begin
      fail($sformatf("conn %0d: frame with seq %h answers no request", d.conn, d.seq));
      return;
    end
    r = requests[tag];
    check_reports(d, first_taken);
    if (r.framed) fail($sformatf("conn %0d: request %0d sent twice", d.conn, tag));
    requests[tag].framed = 1;
    if (event_log) $display("E frame %0d %0d %0d", first, d.conn, tag);
    frame_count++;

    // Fields the departures never touch
    want_blocks = t.sack_ok ? int'(r.req.sack_count) : 0;
    if (d.blocks != want_blocks)
      fail($sformatf("conn %0d tag %0d: %0d SACK blocks, want %0d", d.conn, tag, d.blocks, want_blocks));
    for (int k = 0; k < d.blocks && k < want_blocks; k++) begin
      if (d.sack[k] != r.req.sack[k]) fail($sformatf("conn %0d tag %0d: SACK block %0d", d.conn, tag, k));
    end
    if (t.ts_on && d.ts_ecr != r.req.ts_ecr) fail($sformatf("conn %0d tag %0d: TSecr", d.conn, tag));

    // ACK fields and TSval against every departure reported by the bound
    bound = bound_taken ? first_taken - TakenLead : first - DepartLead;
    o = expect_outcome(r, bound);
    if (o.drop) begin
      departure_t c = departures[d.conn][o.cause];
      fail($sformatf(
           "conn %0d tag %0d: sent (first beat valid %0d) though passed by departure at %0d (ack %h win %h), request %s ack %h win %h sack %0d",
           d.conn, tag, first, c.reported, c.ack, c.window, r.req.immediate ? "immediate" : "delayed",
           r.req.ack, r.req.window, r.req.sack_count));
    end else if (d.ack != o.ack || d.window != o.window) begin
      fail($sformatf(
           "conn %0d tag %0d: ack %h win %h, want ack %h win %h (request ack %h win %h taken %0d, first beat valid %0d, departure %0d at %0d)",
           d.conn, tag, d.ack, d.window, o.ack, o.window, r.req.ack, r.req.window, r.taken, first,
           o.cause, o.cause >= 0 ? departures[d.conn][o.cause].reported : -1));
    end
    if (t.ts_on && d.ts_val != o.ts) begin
      fail($sformatf(
           "conn %0d tag %0d: TSval %h, want %h (request %h taken %0d, first beat valid %0d, departure at %0d)%s",
           d.conn, tag, d.ts_val, o.ts, r.req.ts_val, r.taken, first,
           o.ts_cause >= 0 ? departures[d.conn][o.ts_cause].reported : -1, describe(d.conn, o.ts_cause)));
    end

    // Frames of one connection never take the ACK fields or TSval back
    if (sent_any[d.conn]) begin
      if (fields_ahead(sent_ack[d.conn], sent_window[d.conn], d.ack, d.window))
        fail($sformatf("conn %0d tag %0d: ack %h win %h behind the previous frame's ack %h win %h", d.conn,
                       tag, d.ack, d.window, sent_ack[d.conn], sent_window[d.conn]));
      if (t.ts_on && ts_later(sent_ts[d.conn], d.ts_val))
        fail($sformatf("conn %0d tag %0d: TSval %h behind the previous frame's %h", d.conn, tag, d.ts_val,
                       sent_ts[d.conn]));
    end
    sent_any[d.conn] = 1;
    sent_ack[d.conn] = d.ack;
    sent_window[d.conn] = d.window;
    sent_ts[d.conn] = d.ts_val;
    last_taken_beat[d.conn] = first_taken;

    // Departures after the bound whose segment left first with newer values
    for (int i = last_by(d.conn, first_taken); i >= 0 && departures[d.conn][i].reported > bound; i--) begin
      departure_t c = departures[d.conn][i];
      if (c.gen == r.req.conn.gen &&
          (fields_ahead(c.ack, c.window, d.ack, d.window) || (t.ts_on && c.ts_valid && ts_later(c.ts, d.ts_val)))) begin
        if (late_ahead < 5)
          $display("note: conn %0d tag %0d left after a segment taken in cycle %0d with ack %h win %h, its first beat valid in %0d",
                   d.conn, tag, c.reported - 1, c.ack, c.window, first);
        late_ahead++;
      end
    end

    // Stage counts
    issue = issue_cycle(d.conn, r.taken, first);
    if (o.cause >= 0) begin
      automatic int earliest = first_passing(r, bound, 0);
      changed_at[stage_of(departures[d.conn][earliest].reported, r.taken, issue, first)]++;
    end
    if (o.ts_cause >= 0 && t.ts_on)
      ts_raised_at[stage_of(departures[d.conn][o.ts_cause].reported, r.taken, issue, first)]++;
  endfunction

  // A request without a frame was replaced by one of its connection taken before it left the queue, or
  // passed by a departure that drops it
  int tags_of[Conns][$];  // requests of each connection in the order taken

  function automatic void check_unsent();
    for (int c = 0; c < Conns; c++) begin
      foreach (tags_of[c][i]) begin
        request_t r = requests[tags_of[c][i]];
        longint leave;
        bit replaced;
        int cause;
        if (r.framed) continue;
        // A request is at the head three cycles after it was taken at the earliest
        leave = first_run_after(c, r.taken + 2);
        replaced = i + 1 < tags_of[c].size() && (leave < 0 || requests[tags_of[c][i+1]].taken <= leave);
        cause = first_passing(r, cycle, 1);
        if (event_log)
          $display("E unsent %0d %0d %0d %0d %0d", r.taken, c, tags_of[c][i], cause >= 0 ? departures[c][cause].reported : -1,
                   replaced);
        if (cause >= 0 && (!replaced || departures[c][cause].reported <= requests[tags_of[c][i+1]].taken)) begin
          dropped_at[stage_of(departures[c][cause].reported, r.taken, leave, cycle + 1000)]++;
        end else if (cause < 0 && !replaced) begin
          fail($sformatf("conn %0d tag %0d: request taken in %0d (ack %h win %h) never sent", c,
                         tags_of[c][i], r.taken, r.req.ack, r.req.window));
        end
      end
    end
  endfunction

  // MONITORS
  typedef struct {
    int          conn;
    gen_t        gen;
    logic [31:0] value;
    logic [15:0] sum;
  } ts_sent_t;

  ts_sent_t ts_sent_at[longint];  // ts_sent_valid_o by cycle
  bit       sent_at[longint];  // sent_o by cycle

  // sent_o and the TSval report come the cycle after the first beat was taken
  function automatic void check_reports(decoded_t d, longint first_taken);
    longint at = first_taken + 1;
    if (!sent_at.exists(at)) fail($sformatf("conn %0d: no sent_o in %0d", d.conn, at));
    else sent_at.delete(at);
    if (!templates[d.conn].ts_on) begin
      if (ts_sent_at.exists(at)) fail($sformatf("conn %0d: ts_sent_valid_o for a frame without timestamps", d.conn));
      return;
    end
    if (!ts_sent_at.exists(at)) begin
      fail($sformatf("conn %0d: no ts_sent_valid_o in %0d", d.conn, at));
    end else begin
      ts_sent_t e = ts_sent_at[at];
      if (e.conn != d.conn || e.gen != templates[d.conn].gen || e.value != d.ts_val ||
          e.sum != fold(longint'(d.ts_val[31:16]) + d.ts_val[15:0]))
        fail($sformatf("conn %0d: ts_sent_o conn %0d TSval %h sum %h for a frame with TSval %h", d.conn, e.conn,
                       e.value, e.sum, d.ts_val));
      ts_sent_at.delete(at);
    end
  endfunction

  bit     in_frame = 0;
  longint first_valid = -1;
  longint first_taken = -1;
  port_t  frame_port;
  bytes_t collected;
  bit     head_was = 0;
  int     head_conn = 0;

  function automatic int conn_index(conn_id_t id);
    for (int i = 0; i < Conns; i++) if (conn_ids[i] == id) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d (%0d taken, %0d frames, %0d departures)", cycle,
               taken_count, frame_count, departure_count);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        automatic int index = conn_index(req.conn.id);
        requests[int'(req.seq)] = '{req: req, conn: index, taken: cycle, framed: 0};
        tags_of[index].push_back(int'(req.seq));
        taken_count++;
      end
      if (trace_conn >= 0 && cycle >= trace_from && cycle <= trace_to) begin
        if (req_valid && req_ready && conn_index(req.conn.id) == trace_conn)
          $display("trace %0d: taken tag %0d ack %h win %h %s sack %0d", cycle, req.seq, req.ack, req.window,
                   req.immediate ? "immediate" : "delayed", req.sack_count);
        if (query_valid && conn_index(query_conn.id) == trace_conn)
          $display("trace %0d: head ack %h win %h busy %0d hold %0d", cycle, query_ack, query_window, order_busy,
                   order_hold);
        for (int p = 0; p < 2; p++) begin
          if (departed_valid[p] && conn_index(departed_conn[p].id) == trace_conn)
            $display("trace %0d: departure path %0d ack %h win %h", cycle, p, departed_ack[p], departed_window[p]);
        end
        if (coalesced) $display("trace %0d: coalesced_o", cycle);
        if (superseded) $display("trace %0d: superseded_o", cycle);
        if (out_valid && out_ready && out_beat.first) $display("trace %0d: first beat taken", cycle);
      end
      if (event_log) begin
        if (req_valid && req_ready) $display("E taken %0d %0d %0d", cycle, conn_index(req.conn.id), req.seq);
        if (coalesced) $display("E coalesced %0d", cycle);
        if (superseded) $display("E superseded %0d", cycle);
        if (query_valid) $display("E head %0d %0d", cycle, conn_index(query_conn.id));
        for (int p = 0; p < 2; p++) begin
          if (departed_valid[p])
            $display("E departure %0d %0d %0d %h %h %h", cycle, conn_index(departed_conn[p].id), p, departed_ack[p],
                     departed_window[p], departed_ts[p]);
        end
      end
      if (stale) stale_count++;
      if (coalesced) coalesced_count++;
      if (superseded) superseded_count++;
      if (sent) sent_count++;

      for (int p = 0; p < 2; p++) begin
        if (departed_valid[p]) begin
          automatic int index = conn_index(departed_conn[p].id);
          // The bench's own departures of one connection never go back, apart from the two of one cycle
          if (departures[index].size() != 0 && departures[index][$].reported < cycle &&
              departures[index][$].gen == departed_conn[p].gen) begin
            if (fields_ahead(departures[index][$].ack, departures[index][$].window, departed_ack[p],
                             departed_window[p]) ||
                (departed_ts_valid[p] && ts_later(departures[index][$].ts, departed_ts[p])))
              fail($sformatf("bench: departure of conn %0d goes back", index));
          end
          departures[index].push_back('{ack: departed_ack[p], window: departed_window[p],
                                        ts_valid: departed_ts_valid[p], ts: departed_ts[p],
                                        reported: cycle, path: p, gen: departed_conn[p].gen});
          departure_count++;
          // A segment that left after a frame's first beat may not be behind it
          if (sent_any[index] && last_taken_beat[index] < cycle - 1 && departed_conn[p].gen == templates[index].gen &&
              fields_ahead(sent_ack[index], sent_window[index], departed_ack[p], departed_window[p]))
            fail($sformatf("conn %0d: segment taken in %0d with ack %h win %h left after a pure ACK with ack %h win %h",
                           index, cycle - 1, departed_ack[p], departed_window[p], sent_ack[index],
                           sent_window[index]));
        end
      end

      if (sent) sent_at[cycle] = 1;
      if (req_valid && !req_ready) ready_low_cycles++;
      if (ts_sent_valid) begin
        automatic int index = conn_index(ts_sent_conn.id);
        ts_sent_at[cycle] = '{conn: index, gen: ts_sent_conn.gen, value: ts_sent_val, sum: ts_sent_sum};
        if (index < 0 || !templates[index].ts_on) fail("ts_sent_valid_o for a connection without timestamps");
        else if (ts_later(ts_sent_val, ts_floor[index])) ts_floor[index] = ts_sent_val;
      end

      // Runs of one connection at the queue head
      if (head_was && (!query_valid || conn_index(query_conn.id) != head_conn))
        head_runs[head_conn].push_back(cycle - 1);
      head_was = query_valid;
      if (query_valid) head_conn = conn_index(query_conn.id);

      if (out_valid && out_beat.first && !in_frame && first_valid < 0) first_valid = cycle;
      if (out_valid && out_ready) begin
        if (out_beat.first == in_frame) fail("first flag");
        if (out_beat.error) fail("error flag");
        if (!out_beat.last && out_beat.bytes != 6'd32) fail("short beat inside a frame");
        if (out_beat.first) begin
          frame_port = out_beat.port;
          first_taken = cycle;
        end else if (out_beat.port != frame_port) fail("port changed inside a frame");
        for (int i = 0; i < int'(out_beat.bytes); i++) collected.push_back(out_beat.data[8*i+:8]);
        in_frame = !out_beat.last;
        if (out_beat.last) begin
          check_frame(collected, frame_port, first_valid, first_taken);
          collected.delete();
          first_valid = -1;
        end
      end
    end
  end

  // MAC PORTS
  // Each ACK frame's last word leaves its port 3 to 12 cycles after its last beat was taken, in order
  longint mac_due[Ports][$];

  always @(posedge clk) begin
    left <= '0;
    if (!rst_n) begin
      foreach (mac_due[q]) mac_due[q].delete();
    end else begin
      if (out_valid && out_ready && out_beat.last) begin
        automatic int q = port_index(out_beat.port);
        automatic longint due = cycle + longint'($urandom_range(12, 3));
        if (mac_due[q].size() != 0 && mac_due[q][$] >= due) due = mac_due[q][$] + 1;
        mac_due[q].push_back(due);
      end
      for (int q = 0; q < Ports; q++) begin
        if (mac_due[q].size() != 0 && mac_due[q][0] <= cycle) begin
          left[q] <= 1'b1;
          void'(mac_due[q].pop_front());
        end
      end
    end
  end

  // PLACEMENT VALUES
  // Each connection's confirmed pointer and window move forward, and a request or segment samples them.
  seq_t        place_ack   [Conns][History];
  window_t     place_window[Conns][History];
  logic [31:0] place_ts    [Conns][History];
  seq_t        now_ack     [Conns];
  window_t     now_window  [Conns];
  logic [31:0] ts_offset   [Conns];
  logic [31:0] ts_clock = 0;
  bit          place_running = 0;
  logic [31:0] ts_floor    [Conns];  // newest TSval sent, which segmentation puts on later segments

  always @(posedge clk) begin
    if (place_running) begin
      if (cycle % 4 == 0) ts_clock <= ts_clock + 1;
      for (int c = 0; c < Conns; c++) begin
        automatic int pick = $urandom_range(99);
        if (pick < 15) begin
          now_ack[c] = now_ack[c] + seq_t'($urandom_range(3000, 1));
          now_window[c] = window_t'($urandom);
        end else if (pick < 25 && now_window[c] < 16'hFF00) begin
          now_window[c] = now_window[c] + window_t'($urandom_range(200, 1));
        end
        place_ack[c][cycle%History] = now_ack[c];
        place_window[c][cycle%History] = now_window[c];
        place_ts[c][cycle%History] = ts_clock + ts_offset[c];
      end
    end
  end

  // DRIVERS
  // Requests go out in plan order. A segment departs once due, one connection a cycle, when the egress
  // could have taken its first beat: no ACK frame of its port at the output, no frame in progress.
  function automatic logic [15:0] part_of(seq_t ack, window_t window);
    return fold(longint'(ack[31:16]) + ack[15:0] + window);
  endfunction

  function automatic bit ahead_of_head(int c, segment_t s);
    return query_conn.id == conn_ids[c] && query_conn.gen == templates[c].gen &&
           fields_ahead(query_ack, query_window, s.ack, s.window);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      departed_valid <= '0;
      departed_ts_valid <= '0;
      order_busy <= 1'b0;
      order_hold <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      automatic int chosen = -1;
      automatic bit egress_free;
      automatic bit hold = 0;
      automatic bit busy = 0;
      automatic bit room;

      // Request port
      if (!req_valid || req_ready) begin
        req_valid <= 1'b0;
        if (plan.size() != 0 && plan[0].offer <= cycle + 1) begin
          req_valid <= 1'b1;
          req <= plan[0].req;
          void'(plan.pop_front());
        end
      end

      // Hold answers the head seen in this cycle against segments whose first beat was not taken before it
      for (int c = 0; c < Conns; c++) begin
        foreach (segments[c][i]) begin
          if (segments[c][i].decided <= cycle && query_valid && ahead_of_head(c, segments[c][i])) hold = 1;
        end
      end

      // Departures
      departed_valid <= '0;
      departed_ts_valid <= '0;
      egress_free = cycle > data_busy_until && !(out_valid && (!out_beat.first || out_ready));
      for (int c = 0; c < Conns && egress_free; c++) begin
        if (segments[c].size() != 0 && segments[c][0].due <= cycle && segments[c][0].decided < cycle) begin
          automatic bit port_clear = !out_valid ||
              (port_index(out_beat.port) != port_index(templates[c].port) && !out_ready);
          if (!port_clear) begin
            deferred++;
          end else if (chosen < 0 || segments[c][0].due < segments[chosen][0].due) begin
            chosen = c;
          end
        end
      end
      if (chosen >= 0) begin
        automatic segment_t s = segments[chosen].pop_front();
        automatic segment_t other;
        automatic int path = s.path == 2 ? $urandom_range(1) : s.path;
        automatic logic [31:0] floor = ts_floor[chosen];
        automatic bit pair = s.pair && segments[chosen].size() != 0;
        if (pair) other = segments[chosen].pop_front();
        departed_valid[path] <= 1'b1;
        departed_conn[path] <= '{gen: s.gen, id: conn_ids[chosen]};
        departed_ack[path] <= s.ack;
        departed_window[path] <= s.window;
        departed_part[path] <= part_of(s.ack, s.window);
        departed_ts_valid[path] <= templates[chosen].ts_on;
        departed_ts[path] <= ts_later(s.ts, floor) ? s.ts : floor;
        if (ts_later(s.ts, ts_floor[chosen])) ts_floor[chosen] = s.ts;
        if (pair) begin
          departed_valid[1-path] <= 1'b1;
          departed_conn[1-path] <= '{gen: other.gen, id: conn_ids[chosen]};
          departed_ack[1-path] <= other.ack;
          departed_window[1-path] <= other.window;
          departed_part[1-path] <= part_of(other.ack, other.window);
          departed_ts_valid[1-path] <= templates[chosen].ts_on;
          departed_ts[1-path] <= ts_later(other.ts, floor) ? other.ts : floor;
          if (ts_later(other.ts, ts_floor[chosen])) ts_floor[chosen] = other.ts;
        end
        data_busy_until = cycle + longint'($urandom_range(data_beats_max, 2)) - 1;
      end

      for (int c = 0; c < Conns; c++) begin
        foreach (segments[c][i]) if (segments[c][i].decided <= cycle + 1) busy = 1;
      end
      order_busy <= busy;
      order_hold <= hold;

      // The output is ready while its port has room and no data frame is on the egress
      room = ready_random ? $urandom_range(99) < ready_pct : 1'b1;
      out_ready <= room && cycle + 1 > ready_low_until && cycle + 1 > data_busy_until;
    end
  end

  // STIMULUS
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic ack_req_t base_request(int c);
    ack_req_t r;
    r.conn = '{gen: templates[c].gen, id: conn_ids[c]};
    r.ack = '0;
    r.immediate = 1'b1;
    r.window = '0;
    r.rcv_limit = $urandom;
    r.wscale = 4'($urandom);
    r.ts_valid = templates[c].ts_on;
    r.ts_val = '0;
    r.ts_ecr = $urandom;
    r.seq = seq_t'(next_tag);
    next_tag++;
    r.sack_count = '0;
    foreach (r.sack[k]) r.sack[k] = {$urandom, $urandom};
    return r;
  endfunction

  function automatic void add_segment(int c, seq_t ack, window_t window, logic [31:0] ts, longint decided,
                                      longint due, int path, bit pair);
    segments[c].push_back('{conn: c, ack: ack, window: window, ts: ts, decided: decided, due: due,
                            path: path, pair: pair, gen: templates[c].gen});
  endfunction

  function automatic bit all_departed();
    for (int c = 0; c < Conns; c++) if (segments[c].size() != 0) return 0;
    return 1;
  endfunction

  // Until requests, segments and frames are all gone
  // Until requests, segments and frames are all gone, when every request taken has had its frame or pulse
  int accounts_offset = 0;

  task automatic settle();
    int quiet = 0;
    int open;
    while (quiet < 16) begin
      @(posedge clk);
      quiet = (plan.size() != 0 || req_valid || out_valid || !all_departed()) ? 0 : quiet + 1;
    end
    open = taken_count - frame_count - coalesced_count - superseded_count - accounts_offset;
    if (open != 0) begin
      fail($sformatf("%0d request(s) taken since the last quiet point left neither a frame nor a pulse", open));
      accounts_offset += open;
    end
  endtask

  // Directed kinds of the departure sweep
  typedef enum int {
    K_IMMEDIATE,    // takes the segment's ACK number and window
    K_DELAYED,      // delayed, segment ACK number above, dropped
    K_WINDOW,       // delayed, same ACK number and larger window, takes the window
    K_SACK_ABOVE,   // blocks above the segment's ACK number, takes its fields
    K_SACK_AT,      // a block starting at the segment's ACK number, dropped
    K_EQUAL,        // segment equal to the request, unchanged
    K_COUNT
  } kind_e;

  typedef enum int {
    B_NONE,
    B_HOLD,   // another connection at the head is held by an older segment of its own
    B_STALL   // a frame of another connection waits at the output with the ready low
  } blocker_e;

  seq_t base_ack[Conns];

  // One request of conn taken in cycle start + 12 and a departure of its connection offset cycles later
  task automatic seam_case(int target, kind_e kind, int offset, blocker_e blocker, int release_after,
                           int path, int lead = 2);
    longint start = cycle + 1;
    longint take = start + 12;
    longint due = take + offset - 1;  // first beat of the segment
    ack_req_t r = base_request(target);
    seq_t dep_ack;
    window_t dep_window;
    logic [31:0] dep_ts;
    int other;

    base_ack[target] += 32'd1_000_000;
    r.ack = base_ack[target];
    r.window = window_t'($urandom_range(16'hF000, 16'h0100));
    r.ts_val = ts_clock + ts_offset[target];
    r.immediate = !(kind inside {K_DELAYED, K_WINDOW});
    dep_ack = r.ack + 32'd1460;
    dep_window = window_t'($urandom);
    if (kind == K_WINDOW) begin
      dep_ack = r.ack;
      dep_window = r.window + window_t'($urandom_range(300, 1));
    end else if (kind == K_EQUAL) begin
      dep_ack = r.ack;
      dep_window = r.window;
    end
    if (kind == K_SACK_ABOVE) begin
      r.sack_count = 2'($urandom_range(3, 1));
      for (int k = 0; k < int'(r.sack_count); k++) begin
        r.sack[k].left = dep_ack + 32'd1 + 32'($urandom_range(20000));
        r.sack[k].right = r.sack[k].left + 32'($urandom_range(3000, 1));
      end
    end else if (kind == K_SACK_AT) begin
      r.sack_count = 2'($urandom_range(3, 1));
      for (int k = 0; k < int'(r.sack_count); k++) begin
        r.sack[k].left = dep_ack + 32'd1 + 32'($urandom_range(20000));
        r.sack[k].right = r.sack[k].left + 32'($urandom_range(3000, 1));
      end
      r.sack[$urandom_range(int'(r.sack_count) - 1)].left = dep_ack;
    end
    dep_ts = r.ts_val + ($urandom_range(1) ? 32'd700 : -32'd700);

    // Blocker ahead of the request
    other = (target + 1 + 2 * $urandom_range(2)) % Active;
    if (Ports > 1) begin
      while (port_index(templates[other].port) == port_index(templates[target].port)) other = (other + 1) % Active;
    end
    if (blocker == B_HOLD) begin
      ack_req_t h = base_request(other);
      base_ack[other] += 32'd1_000_000;
      h.ack = base_ack[other];
      h.window = 16'h8000;
      h.ts_val = ts_clock + ts_offset[other];
      add_segment(other, h.ack - 32'd1460, 16'h8000, h.ts_val - 1, start, take + release_after - 1, 0, 0);
      plan.push_back('{offer: take - lead, req: h});
    end else if (blocker == B_STALL) begin
      ack_req_t h = base_request(other);
      base_ack[other] += 32'd1_000_000;
      h.ack = base_ack[other];
      h.window = 16'h8000;
      h.ts_val = ts_clock + ts_offset[other];
      ready_low_until = take + release_after;
      plan.push_back('{offer: take - lead, req: h});
    end

    // The passing segment, on one path or as a pair on both. By default the segment with the newer ACK
    // fields also carries the later TSval, as in wire order, and a pair with equal ACK fields carries one
    // TSval. With +split_pairs either segment may carry the later TSval, where the note still wants the newer
    // fields and the later TSval.
    if (path == 2) begin
      bit newer_first = 1'($urandom);
      bit later_first = split_pairs ? 1'($urandom) : newer_first;
      seq_t older_ack = kind == K_EQUAL ? dep_ack : dep_ack - 32'd700;
      logic [31:0] older_ts = kind == K_EQUAL && !split_pairs ? dep_ts : dep_ts - 32'd300;
      add_segment(target, newer_first ? dep_ack : older_ack, dep_window,
                  later_first ? dep_ts : older_ts, start, due, 2, 1);
      add_segment(target, newer_first ? older_ack : dep_ack, dep_window,
                  later_first ? older_ts : dep_ts, start, due, 2, 0);
    end else begin
      add_segment(target, dep_ack, dep_window, dep_ts, start, due, path, 0);
    end
    plan.push_back('{offer: take, req: r});
    settle();
    ready_low_until = -1;
  endtask

  // Two drops that may fall in one cycle: a held head of conn Y dropped as a frame by a departure gap
  // cycles after its release, and a delayed request of conn X behind it and n others, dropped while queued
  task automatic drop_pair_case(int n, int gap);
    longint start = cycle + 1;
    longint released = start + 24;
    ack_req_t b = base_request(0);
    ack_req_t a = base_request(1);
    int errors_before = errors;

    base_ack[0] += 32'd1_000_000;
    base_ack[1] += 32'd1_000_000;
    b.ack = base_ack[0];
    b.window = 16'h8000;
    b.immediate = 1'b0;
    b.ts_val = ts_clock + ts_offset[0];
    a.ack = base_ack[1];
    a.window = 16'h8000;
    a.immediate = 1'b0;
    a.ts_val = ts_clock + ts_offset[1];

    add_segment(0, b.ack - 32'd1460, 16'h8000, b.ts_val, start, released - 1, 0, 0);
    add_segment(0, b.ack + 32'd1460, 16'h8000, b.ts_val, start, released - 1 + gap, 1, 0);
    add_segment(1, a.ack + 32'd1460, 16'h8000, a.ts_val, start, start + longint'(n) + 7, 0, 0);
    plan.push_back('{offer: start + 2, req: b});
    for (int k = 0; k < n; k++) begin
      ack_req_t z = base_request(2 + k);
      base_ack[2+k] += 32'd1_000_000;
      z.ack = base_ack[2+k];
      z.window = 16'h8000;
      z.ts_val = ts_clock + ts_offset[2+k];
      plan.push_back('{offer: start + 3 + k, req: z});
    end
    plan.push_back('{offer: start + 3 + n, req: a});
    settle();
    if (errors != errors_before)
      $display("  drop pair case: %0d requests between, departure %0d cycles after the release, started in %0d", n, gap,
               start);
  endtask

  task automatic drop_pair_sweep();
    $display("two drops near one cycle: 0 to 5 requests between, frame dropped 1 to 12 cycles after its release");
    for (int n = 0; n <= 5; n++) begin
      for (int gap = 1; gap <= 12; gap++) drop_pair_case(n, gap);
    end
  endtask

  // Four-port build: a frame of another port waits at the output with the ready low while the request's
  // frame is built and queued behind it, and a departure of the request's connection comes meanwhile
  task automatic stall_sweep();
    int count = 0;
    int sack_conns[$];
    for (int c = 0; c < Active; c++) if (templates[c].sack_ok) sack_conns.push_back(c);
    $display("stalls behind another port: lead 1 to 6, release 4 to 26, departure 0 to 20 cycles after the take");
    for (int lead = 1; lead <= 6; lead++) begin
      for (int release_after = 4; release_after <= 26; release_after += 2) begin
        for (int offset = 0; offset <= 20; offset++) begin
          kind_e kind = count % 3 == 0 ? K_IMMEDIATE : count % 3 == 1 ? K_DELAYED : K_SACK_AT;
          int target = kind == K_SACK_AT ? sack_conns[(count / 3) % sack_conns.size()] : (count / 3) % Active;
          seam_case(target, kind, offset, B_STALL, release_after, (count / 9) % 3, lead);
          count++;
        end
      end
    end
    $display("%0d stall cases", count);
  endtask

  // A template write with the next generation in cycle written, a departure of the old generation offset
  // cycles from it, far ahead of the new generation's request taken taken_after cycles after the write, and
  // optionally a departure of the new generation new_offset cycles after the write
  task automatic generation_case(int c, int offset, int taken_after, int new_offset);
    longint start = cycle + 1;
    longint written = start + 8;
    ack_req_t r;
    ack_template_t t = templates[c];
    gen_t old_gen = t.gen;

    base_ack[c] += 32'd1_000_000;
    segments[c].push_back('{conn: c, ack: base_ack[c] + 32'd500_000, window: 16'hFFFF,
                            ts: ts_clock + ts_offset[c] + 32'd5000, decided: start, due: written + offset - 1,
                            path: 2, pair: 0, gen: old_gen});

    // Template write in cycle written
    while (cycle + 1 < written) @(posedge clk);
    t.gen = old_gen + gen_t'(1);
    wr_valid <= 1'b1;
    wr_conn  <= conn_ids[c];
    wr_data  <= t;
    templates[c] = t;
    sent_any[c] = 0;
    @(posedge clk);
    wr_valid <= 1'b0;

    r = base_request(c);
    r.ack = base_ack[c];
    r.window = 16'h4000;
    r.ts_val = ts_clock + ts_offset[c];
    r.immediate = 1'b1;
    if (new_offset > 0)
      add_segment(c, r.ack + 32'd1460, 16'h4100, r.ts_val + 32'd10, written, written + new_offset - 1, 2, 0);
    plan.push_back('{offer: written + taken_after, req: r});
    settle();
  endtask

  task automatic generation_sweep();
    int count = 0;
    $display("template writes: departures of the old generation from 3 before to 3 after the write");
    for (int offset = -3; offset <= 3; offset++) begin
      for (int taken_after = 1; taken_after <= 6; taken_after++) begin
        int new_offset = count % 3 == 0 ? 0 : 1 + count % 4;
        if (new_offset == offset) new_offset++;
        generation_case(count % Active, offset, taken_after, new_offset);
        count++;
      end
    end
    $display("%0d template write cases", count);
  endtask

  // A held head of conn 0 and connections 1 to 15 behind it fill the queue, connections Conns-4 to Conns-2
  // fill the input register and Conns-1 waits at req_i. The connection at position (0 to 3) of those four
  // gets a departure offset cycles after the last request was offered.
  task automatic full_queue_case(int position, kind_e kind, int offset);
    longint start = cycle + 1;
    longint offered = start + 2 + QueueDepth + 3;
    longint released = offered + 40;
    int target = Conns - 4 + position;

    for (int k = 0; k < QueueDepth + 4; k++) begin
      int c = k < QueueDepth ? k : Conns - 4 + (k - QueueDepth);
      ack_req_t r = base_request(c);
      base_ack[c] += 32'd1_000_000;
      r.ack = base_ack[c];
      r.window = 16'h8000;
      r.ts_val = ts_clock + ts_offset[c];
      r.immediate = !(c == target && kind == K_DELAYED);
      if (c == target && kind == K_SACK_AT && templates[c].sack_ok) begin
        r.sack_count = 2'd2;
        r.sack[0].left = r.ack + 32'd1460;
        r.sack[0].right = r.ack + 32'd2920;
        r.sack[1].left = r.ack + 32'd4380;
        r.sack[1].right = r.ack + 32'd5840;
      end
      if (k == 0) add_segment(0, r.ack - 32'd1460, 16'h8000, r.ts_val, start, released, 0, 0);
      if (c == target)
        add_segment(c, r.ack + 32'd1460, 16'h9000, r.ts_val + 32'd20, start, offered + offset - 1, 2, 0);
      plan.push_back('{offer: start + 2 + k, req: r});
    end
    settle();
  endtask

  task automatic full_queue_sweep();
    int count = 0;
    $display("full queue: departures for the input register and req_i, 0 to 24 cycles after the last offer");
    for (int position = 0; position < 4; position++) begin
      for (int offset = 0; offset <= 24; offset++) begin
        kind_e kind = count % 3 == 0 ? K_IMMEDIATE : count % 3 == 1 ? K_DELAYED : K_SACK_AT;
        full_queue_case(position, kind, offset);
        count++;
      end
    end
    $display("%0d full queue cases, %0d cycles with req_ready_o low", count, ready_low_cycles);
  endtask

  // Reset of a quiet unit: a departure before it must be forgotten, one in the second cycle after it counts
  task automatic reset_case(int x, int y);
    ack_req_t r;
    base_ack[x] += 32'd1_000_000;
    base_ack[y] += 32'd1_000_000;
    add_segment(x, base_ack[x] + 32'd1460, 16'hA000, ts_clock + ts_offset[x] + 32'd50, cycle + 1, cycle + 3, 0, 0);
    settle();

    @(posedge clk);
    rst_n <= 1'b0;
    wait_cycles(3);
    rst_n <= 1'b1;
    reset_end = cycle + 1;
    add_segment(y, base_ack[y] + 32'd1460, 16'hA000, ts_clock + ts_offset[y] + 32'd50, reset_end,
                reset_end, 1, 0);
    r = base_request(y);
    r.ack = base_ack[y];
    r.window = 16'h8000;
    r.ts_val = ts_clock + ts_offset[y];
    plan.push_back('{offer: reset_end + 3, req: r});
    r = base_request(x);
    r.ack = base_ack[x];
    r.window = 16'h8000;
    r.ts_val = ts_clock + ts_offset[x];
    plan.push_back('{offer: reset_end + 4, req: r});
    settle();
  endtask

  task automatic seam_sweep();
    int count = 0;
    int sack_conns[$];
    int plain_conns[$];
    for (int c = 0; c < Active; c++) begin
      if (templates[c].sack_ok) sack_conns.push_back(c);
      plain_conns.push_back(c);
    end
    $display("departure sweep: offsets -4 to 30 cycles from the request, three blockers, six kinds");
    for (int offset = -4; offset <= 30; offset++) begin
      for (int blocker = 0; blocker < 3; blocker++) begin
        for (int release_index = 0; release_index < (blocker == B_NONE ? 1 : 4); release_index++) begin
          int release_after = release_index == 0 ? 2 : release_index == 1 ? 6 : release_index == 2 ? 12 : 20;
          for (int kind = 0; kind < K_COUNT; kind++) begin
            int target;
            // Paths and connections turn more slowly than the kinds, so that every kind meets each of them
            int turn = count / K_COUNT;
            if (kind inside {K_SACK_ABOVE, K_SACK_AT}) target = sack_conns[(turn / 3 + kind) % sack_conns.size()];
            else target = plain_conns[(turn / 3 + kind) % plain_conns.size()];
            seam_case(target, kind_e'(kind), offset, blocker_e'(blocker), release_after, turn % 3);
            count++;
          end
        end
      end
    end
    $display("%0d sweep cases", count);
  endtask

  // Random traffic: requests sample the placement values up to 40 cycles back, segments sample them when
  // decided and leave 6 to 30 cycles later.
  task automatic random_phase(int cycles, int offer_pct, int segment_pct);
    longint last_sample[Conns];
    longint stop = cycle + cycles;
    foreach (last_sample[c]) begin
      last_sample[c] = cycle;
      base_ack[c] += 32'd1_000_000;
      now_ack[c] = base_ack[c];
    end
    wait_cycles(History);
    ready_random = 1;
    data_beats_max = 6;
    while (cycle < stop) begin
      @(posedge clk);
      ready_pct = (cycle / 200) % 3 == 0 ? 15 : (cycle / 200) % 3 == 1 ? 60 : 95;
      if (plan.size() < 2 && $urandom_range(99) < offer_pct) begin
        automatic int c = $urandom_range(Active - 1);
        automatic longint sample = cycle - 1 - longint'($urandom_range(39));
        automatic ack_req_t r = base_request(c);
        if (sample < last_sample[c]) sample = last_sample[c];
        last_sample[c] = sample;
        r.ack = place_ack[c][sample%History];
        r.window = place_window[c][sample%History];
        r.ts_val = place_ts[c][sample%History];
        r.immediate = 1'($urandom);
        if (templates[c].sack_ok) begin
          r.sack_count = 2'($urandom);
          for (int k = 0; k < int'(r.sack_count); k++) begin
            r.sack[k].left = r.ack + 32'd1 + 32'($urandom_range(12000));
            r.sack[k].right = r.sack[k].left + 32'($urandom_range(3000, 1));
          end
        end
        plan.push_back('{offer: cycle + 1, req: r});
      end
      if ($urandom_range(99) < segment_pct) begin
        automatic int c = $urandom_range(Active - 1);
        automatic bit pair = $urandom_range(7) == 0;
        automatic longint due = cycle + 6 + longint'($urandom_range(24));
        add_segment(c, now_ack[c], now_window[c], ts_clock + ts_offset[c], cycle + 1, due, pair ? 0 : 2,
                    pair);
        if (pair) add_segment(c, now_ack[c], now_window[c], ts_clock + ts_offset[c], cycle + 1, due, 1, 0);
      end
    end
    ready_random = 0;
    settle();
    data_beats_max = 2;
    foreach (base_ack[c]) base_ack[c] = now_ack[c];
  endtask

  task automatic install(int c);
    @(posedge clk);
    wr_valid <= 1'b1;
    wr_conn  <= conn_ids[c];
    wr_data  <= templates[c];
    do @(posedge clk); while (!wr_ready);
    wr_valid <= 1'b0;
  endtask

  // MAIN
  initial begin
    longint plusarg_watchdog;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", plusarg_watchdog)) watchdog = plusarg_watchdog;
    void'($value$plusargs("show_errors=%d", show_errors));
    split_pairs = $test$plusargs("split_pairs");
    bound_taken = $test$plusargs("bound_taken");
    event_log = $test$plusargs("event_log");
    void'($value$plusargs("trace_conn=%d", trace_conn));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($urandom(seed));
    $display("tb_ackgen_seam: build %0d, %0d ports, seed %0d, departures count %0d cycle(s) before the first beat is %s",
             BUILD, Ports, seed, bound_taken ? TakenLead : DepartLead, bound_taken ? "taken" : "valid");

    // Distinct connection numbers and every template shape
    for (int c = 0; c < Conns; c++) begin
      bit fresh;
      do begin
        conn_ids[c] = conn_id_t'($urandom_range(CFG.conn_count - 1));
        fresh = 1;
        for (int k = 0; k < c; k++) if (conn_ids[k] == conn_ids[c]) fresh = 0;
      end while (!fresh);
      templates[c] = make_template(c);
      now_ack[c] = c % 2 == 0 ? seq_t'(32'hFFFF_0000 + $urandom_range(4000)) : seq_t'($urandom);
      now_window[c] = window_t'($urandom);
      ts_offset[c] = $urandom;
      ts_floor[c] = ts_offset[c] - 32'd100000;
      base_ack[c] = $urandom;
      last_taken_beat[c] = -1;
      sent_any[c] = 0;
    end
    foreach (changed_at[s]) begin
      changed_at[s] = 0;
      dropped_at[s] = 0;
      ts_raised_at[s] = 0;
    end

    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    foreach (templates[c]) install(c);
    place_running = 1;
    wait_cycles(History + 1);

    seam_sweep();
    if ($test$plusargs("drop_pairs")) drop_pair_sweep();
    if (Ports > 1) stall_sweep();
    generation_sweep();
    full_queue_sweep();
    random_phase(20000, 50, 8);
    random_phase(10000, 90, 15);
    $display("reset of a quiet unit between a departure and the requests of its connection");
    reset_case(1, 2);
    reset_case(3, 6);

    // Accounts
    check_unsent();
    if (frame_count + coalesced_count + superseded_count != taken_count)
      fail($sformatf("%0d requests taken, %0d frames, %0d replaced, %0d superseded", taken_count, frame_count,
                     coalesced_count, superseded_count));
    if (ts_sent_at.size() != 0) fail($sformatf("%0d ts_sent_valid_o pulses without a frame", ts_sent_at.size()));
    if (sent_at.size() != 0) fail($sformatf("%0d sent_o pulses without a frame", sent_at.size()));
    if (sent_count != frame_count) fail($sformatf("%0d sent_o pulses for %0d frames", sent_count, frame_count));
    if (stale_count != 0) fail($sformatf("%0d stale_o pulses without a stale request", stale_count));

    $display("%0d requests, %0d frames, %0d replaced, %0d superseded, %0d departures (%0d cycles of departures waiting for the egress)",
             taken_count, frame_count, coalesced_count, superseded_count, departure_count, deferred);
    $display("departures that changed a request, by stage of the request when reported:");
    $display("  %-12s %8s %8s %8s", "stage", "fields", "dropped", "TSval");
    for (int s = 0; s < ST_COUNT; s++) begin
      $display("  %-12s %8d %8d %8d", stage_name(s), changed_at[s], dropped_at[s], ts_raised_at[s]);
    end
    $display("%0d frames left after a segment with newer values that was reported after the bound", late_ahead);

    // A stage no departure reached was not tested
    for (int s = 0; s < ST_COUNT; s++) begin
      if (changed_at[s] == 0 && (s != ST_OUTPUT || bound_taken)) fail($sformatf("no departure changed a request in stage %s", stage_name(s)));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
