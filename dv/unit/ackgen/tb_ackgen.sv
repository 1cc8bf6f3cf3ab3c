// Random and directed test of flt_ackgen with an independent frame decoder.
module tb_ackgen #(
    parameter int BUILD = 0
);

  timeunit 1ns; timeprecision 1ps;

  import flt_pkg::*;

  typedef logic [15:0] window_t;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int Conns = CFG.conn_count;
  localparam int Active = 40;  // connections that get ACK requests
  localparam int Spare = 8;  // connections rewritten during traffic
  localparam int RequestLatency = 10;  // request taken to first beat, unloaded
  localparam int ReadLatency = 2;
  localparam int StaleLatency = 6;
  localparam int QueueDepth = 16;
  localparam longint Watchdog = 400_000;

  typedef byte unsigned bytes_t[$];

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.1 rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                 req_valid = 1'b0;
  logic                 req_ready;
  ack_req_t             req;
  logic                 wr_valid = 1'b0;
  logic                 wr_ready;
  conn_id_t             wr_conn;
  ack_template_t        wr_data;
  logic                 rd_valid = 1'b0;
  logic                 rd_ready;
  conn_id_t             rd_conn;
  logic                 rsp_valid;
  ack_template_t        rsp_data;
  logic                 out_valid;
  logic                 out_ready = 1'b0;
  beat_t                out_beat;
  logic                 sent;
  logic                 stale;
  logic                 coalesced;
  logic                 order_query_valid;
  conn_ref_t            order_conn;
  seq_t                 order_ack;
  logic          [15:0] order_window;
  logic                 order_busy = 1'b0;
  logic                 order_hold = 1'b0;
  logic                 superseded;

  logic          [ 1:0] departed_valid = '0;
  conn_ref_t     [ 1:0] departed_conn;
  seq_t          [ 1:0] departed_ack;
  window_t       [ 1:0] departed_window;
  logic [1:0][15:0] departed_part;
  logic [CFG.num_ports-1:0] left = '0;
  logic [1:0] departed_ts_valid = '0;
  logic [1:0][31:0] departed_ts;
  logic drained;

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
      .tpl_rd_valid_i     (rd_valid),
      .tpl_rd_ready_o     (rd_ready),
      .tpl_rd_conn_i      (rd_conn),
      .tpl_rd_rsp_valid_o (rsp_valid),
      .tpl_rd_rsp_data_o  (rsp_data),
      .order_query_valid_o(order_query_valid),
      .order_conn_o       (order_conn),
      .order_ack_o        (order_ack),
      .order_window_o     (order_window),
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
      .ts_sent_valid_o    (),
      .ts_sent_conn_o     (),
      .ts_sent_val_o      (),
      .ts_sent_sum_o      (),
      .left_i             (left),
      .drained_o          (drained),
      .sent_o             (sent),
      .stale_o            (stale),
      .coalesced_o        (coalesced),
      .superseded_o       (superseded)
  );

  // TEST STATE
  conn_id_t active[Active];
  conn_id_t spare[Spare];
  ack_template_t model[int];  // templates as written
  ack_req_t pending[int][$];  // requests taken and not yet answered
  int frames_for[int];
  bit departed_for[int];  // connections with a departure since their last template write

  int errors = 0;
  longint cycle = 0;
  int seed;
  int accepted = 0;
  int frames = 0;
  int stales = 0;
  int merges = 0;
  int supersedes = 0;
  int starts = 0;
  int frames_total = 0;
  longint first_beat_cycle;
  longint measure_start;
  bit measure_armed = 0;

  int ready_pct = 100;
  int offer_pct = 0;
  int read_pct = 0;
  int write_pct = 0;
  int stale_pct = 0;
  bit auto_req = 0;  // random request driver owns the request port
  bit auto_tpl = 0;  // random drivers own the template ports

  bit in_frame = 0;
  port_t frame_port;
  bytes_t collected;

  typedef struct {
    longint        due;
    ack_template_t data;
  } read_expect_t;
  read_expect_t read_expect[$];

  function automatic void fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // MODEL INPUTS
  function automatic logic [15:0] random_tpid();
    int pick = $urandom_range(2);
    return pick == 0 ? 16'h8100 : pick == 1 ? 16'h88A8 : 16'h9100;
  endfunction

  // A negative kind is fully random. Otherwise kind % 3 is the tag count and
  // bits of kind / 3 select IPv6, timestamps and SACK in turn.
  function automatic ack_template_t random_template(conn_id_t conn, int kind);
    ack_template_t t;
    t.gen           = gen_t'($urandom);
    t.port          = port_t'($urandom);
    t.peer_mac      = {$urandom, $urandom};
    t.local_mac     = {$urandom, $urandom};
    t.vlan_count    = kind < 0 ? 2'($urandom_range(2)) : 2'(kind % 3);
    t.outer_tpid    = random_tpid();
    t.outer_tci     = 16'($urandom);
    t.inner_tpid    = random_tpid();
    t.inner_tci     = 16'($urandom);
    t.ipv6          = kind < 0 ? 1'($urandom) : 1'((kind / 3) % 2);
    t.hop_limit     = 8'($urandom);
    t.traffic_class = 8'($urandom);
    t.flow_label    = 20'($urandom);
    t.remote_addr   = {$urandom, $urandom, $urandom, $urandom};
    t.local_addr    = {$urandom, $urandom, $urandom, $urandom};
    t.remote_port   = 16'($urandom);
    t.local_port    = 16'h4000 + 16'(conn);  // identifies the connection in a frame
    t.ts_on         = kind < 0 ? 1'($urandom) : 1'((kind / 6) % 2);
    t.sack_ok       = kind < 0 ? 1'($urandom_range(3) != 0) : 1'((kind / 12) % 2);
    return t;
  endfunction

  function automatic ack_req_t random_request(conn_id_t conn, bit make_stale);
    ack_req_t r;
    r.conn.id    = conn;
    r.conn.gen   = model[int'(conn)].gen + gen_t'(make_stale);
    r.ack        = $urandom;
    r.immediate  = 1'($urandom);
    r.window     = 16'($urandom);
    r.ts_valid   = 1'($urandom);
    r.ts_val     = $urandom;
    r.ts_ecr     = $urandom;
    r.seq        = $urandom;
    r.sack_count = 2'($urandom);
    foreach (r.sack[b]) r.sack[b] = {$urandom, $urandom};
    return r;
  endfunction

  // FRAME DECODER
  function automatic logic [15:0] get16(const ref bytes_t b, input int at);
    return {b[at], b[at+1]};
  endfunction

  function automatic logic [31:0] get32(const ref bytes_t b, input int at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  function automatic logic [47:0] get48(const ref bytes_t b, input int at);
    return {get16(b, at), get32(b, at + 2)};
  endfunction

  function automatic logic [127:0] get128(const ref bytes_t b, input int at);
    return {get32(b, at), get32(b, at + 4), get32(b, at + 8), get32(b, at + 12)};
  endfunction

  // RFC 1071 sum, not folded
  function automatic longint unsigned sum_bytes(const ref bytes_t b, input int from,
                                                input int count);
    longint unsigned sum = 0;
    for (int i = 0; i < count; i += 2) begin
      sum += {b[from+i], (i + 1 < count) ? b[from+i+1] : 8'h00};
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(longint unsigned sum);
    while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  // Frames and departure records of one watched connection
  int                watch_conn = -1;
  int                watch_frames;
  longint            watch_first;  // cycle the first beat of its last frame was taken
  seq_t              watch_ack;
  logic       [15:0] watch_window;
  logic       [31:0] watch_ts;
  longint            record_cycle;  // cycle its last departure record was at the unit

  function automatic void check_frame(bytes_t b, port_t port);
    int                   at;
    int                   tags;
    logic          [15:0] ether_type;
    bit                   v6;
    int                   l3_at;
    int                   tcp_at;
    int                   tcp_len;
    int                   conn;
    ack_template_t        t;
    logic [127:0] src, dst;
    longint unsigned pseudo;
    int              data_offset;
    logic [31:0] seq, ack, ts_val, ts_ecr;
    logic        [15:0] window;
    bit                 ts_seen;
    int                 sack_seen;
    sack_block_t        sack_got  [3];
    int                 opt_at;
    int                 match;

    if (b.size() < 54) begin
      fail($sformatf("frame of %0d bytes", b.size()));
      return;
    end

    // Ethernet and tags
    at   = 12;
    tags = 0;
    while (tags < 3 && get16(
        b, at
    ) inside {16'h8100, 16'h88A8, 16'h9100}) begin
      tags++;
      at += 4;
    end
    ether_type = get16(b, at);
    l3_at = at + 2;
    v6 = ether_type == 16'h86DD;
    if (!(ether_type inside {16'h0800, 16'h86DD})) begin
      fail($sformatf("ether type %h", ether_type));
      return;
    end
    tcp_at = l3_at + (v6 ? 40 : 20);
    conn   = int'(get16(b, tcp_at)) - 'h4000;
    if (!model.exists(conn)) begin
      fail($sformatf("frame for unknown local port %h", get16(b, tcp_at)));
      return;
    end
    t = model[conn];
    tcp_len = b.size() - tcp_at;

    if (port != t.port) fail("MAC port");
    if (get48(b, 0) != t.peer_mac) fail("destination MAC");
    if (get48(b, 6) != t.local_mac) fail("source MAC");
    if (tags != int'(t.vlan_count))
      fail($sformatf("conn %0d: %0d tags, want %0d", conn, tags, t.vlan_count));
    if (tags >= 1 && (get16(b, 12) != t.outer_tpid || get16(b, 14) != t.outer_tci))
      fail("outer tag");
    if (tags >= 2 && (get16(b, 16) != t.inner_tpid || get16(b, 18) != t.inner_tci))
      fail("inner tag");
    if (v6 != t.ipv6) fail("IP version");

    // IP header
    if (!v6) begin
      if (b[l3_at] != 8'h45) fail("IPv4 version and IHL");
      if (b[l3_at+1] != t.traffic_class) fail("IPv4 TOS");
      if (get16(b, l3_at + 2) != 16'(b.size() - l3_at)) fail("IPv4 total length");
      if (get16(b, l3_at + 4) != 16'h0) fail("IPv4 ID");
      if (get16(b, l3_at + 6) != 16'h4000) fail("IPv4 flags and offset");
      if (b[l3_at+8] != t.hop_limit) fail("IPv4 TTL");
      if (b[l3_at+9] != 8'd6) fail("IPv4 protocol");
      if (fold(sum_bytes(b, l3_at, 20)) != 16'hFFFF) fail("IPv4 header checksum");
      src = 128'(get32(b, l3_at + 12));
      dst = 128'(get32(b, l3_at + 16));
      if (src != 128'(t.local_addr[31:0]) || dst != 128'(t.remote_addr[31:0]))
        fail("IPv4 addresses");
    end else begin
      if (get32(b, l3_at) != {4'h6, t.traffic_class, t.flow_label}) fail("IPv6 first word");
      if (get16(b, l3_at + 4) != 16'(tcp_len)) fail("IPv6 payload length");
      if (b[l3_at+6] != 8'd6) fail("IPv6 next header");
      if (b[l3_at+7] != t.hop_limit) fail("IPv6 hop limit");
      src = get128(b, l3_at + 8);
      dst = get128(b, l3_at + 24);
      if (src != t.local_addr || dst != t.remote_addr) fail("IPv6 addresses");
    end

    // TCP header and checksum over the pseudo-header
    if (get16(b, tcp_at + 2) != t.remote_port) fail("destination port");
    seq = get32(b, tcp_at + 4);
    ack = get32(b, tcp_at + 8);
    data_offset = int'(b[tcp_at+12] >> 4) * 4;
    if (data_offset != tcp_len)
      fail($sformatf("data offset %0d, segment %0d bytes", data_offset, tcp_len));
    if ((b[tcp_at+12] & 8'h0F) != 0 || b[tcp_at+13] != 8'h10) fail("TCP flags");
    window = get16(b, tcp_at + 14);
    if (get16(b, tcp_at + 18) != 16'h0) fail("urgent pointer");
    pseudo = 0;
    for (int w = 0; w < 8; w++) pseudo += src[16*w+:16] + dst[16*w+:16];
    pseudo += 6 + tcp_len;
    if (fold(pseudo + sum_bytes(b, tcp_at, tcp_len)) != 16'hFFFF) fail("TCP checksum");

    // Options
    ts_seen = 0;
    sack_seen = 0;
    opt_at = tcp_at + 20;
    while (opt_at < b.size()) begin
      if (b[opt_at] == 8'd1) begin
        opt_at++;
      end else if (b[opt_at] == 8'd8 && b[opt_at+1] == 8'd10 && !ts_seen) begin
        ts_seen = 1;
        ts_val  = get32(b, opt_at + 2);
        ts_ecr  = get32(b, opt_at + 6);
        opt_at += 10;
      end else if (b[opt_at] == 8'd5 && sack_seen == 0 && b[opt_at+1] inside {8'd10, 8'd18, 8'd26}) begin
        sack_seen = (b[opt_at+1] - 2) / 8;
        for (int k = 0; k < sack_seen; k++) begin
          sack_got[k] = {get32(b, opt_at + 2 + 8 * k), get32(b, opt_at + 6 + 8 * k)};
        end
        opt_at += b[opt_at+1];
      end else begin
        fail($sformatf("option kind %0d at byte %0d", b[opt_at], opt_at - tcp_at));
        break;
      end
    end
    if (ts_seen != t.ts_on) fail("timestamps option presence");
    if (tcp_len != 20 + (t.ts_on ? 12 : 0) + (sack_seen != 0 ? 4 + 8 * sack_seen : 0)) begin
      fail("option padding");
    end

    // The frame must answer one waiting request, and earlier ones were replaced
    match = -1;
    foreach (pending[conn][i]) begin
      ack_req_t r = pending[conn][i];
      int want_sack = t.sack_ok ? int'(r.sack_count) : 0;
      bit same = r.conn.gen == t.gen && r.seq == seq && r.ack == ack && r.window == window
                 && want_sack == sack_seen;
      if (t.ts_on) same &= r.ts_val == ts_val && r.ts_ecr == ts_ecr;
      for (int k = 0; k < sack_seen; k++) same &= r.sack[k] == sack_got[k];
      if (same && match < 0) match = i;
    end
    if (match < 0) begin
      fail($sformatf("conn %0d: frame matches no waiting request (seq %h ack %h)", conn, seq, ack));
    end else begin
      for (int i = 0; i <= match; i++) void'(pending[conn].pop_front());
    end
    if (conn == watch_conn) begin
      watch_frames++;
      watch_first  = first_beat_cycle;
      watch_ack    = ack;
      watch_window = window;
      watch_ts     = ts_val;
    end
    frames_for[conn] = frames_for.exists(conn) ? frames_for[conn] + 1 : 1;
    frames++;
    frames_total++;
  endfunction

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display(
          "TEST FAILED: watchdog at cycle %0d (%0d accepted, %0d frames, %0d stale, %0d replaced)",
          cycle, accepted, frames, stales, merges);
      $finish;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready) begin
        pending[int'(req.conn.id)].push_back(req);
        accepted++;
      end

      // A read sees the template as it was before a write in the same cycle
      if (rd_valid && rd_ready) read_expect.push_back('{cycle + ReadLatency, model[int'(rd_conn)]});
      if (wr_valid && wr_ready) model[int'(wr_conn)] = wr_data;
      if (rsp_valid) begin
        if (read_expect.size() == 0) fail("template response without a read");
        else begin
          automatic read_expect_t e = read_expect.pop_front();
          if (e.due != cycle) fail($sformatf("template response at %0d, due %0d", cycle, e.due));
          if (rsp_data != e.data) fail("template response data");
        end
      end

      foreach (departed_valid[p]) begin
        if (departed_valid[p] && int'(departed_conn[p].id) == watch_conn) record_cycle = cycle;
      end

      if (stale) stales++;
      if (coalesced) merges++;
      if (superseded) supersedes++;
      if (sent) starts++;

      if (out_valid && out_ready) begin
        if (out_beat.first) first_beat_cycle = cycle;
        if (out_beat.first != !in_frame) fail("first flag");
        if (out_beat.error) fail("error flag");
        if (!out_beat.last && out_beat.bytes != 6'd32) fail("short beat inside a frame");
        if (out_beat.first) frame_port = out_beat.port;
        else if (out_beat.port != frame_port) fail("port changed inside a frame");
        for (int i = 0; i < int'(out_beat.bytes); i++) collected.push_back(out_beat.data[8*i+:8]);
        in_frame = !out_beat.last;
        if (out_beat.last) begin
          check_frame(collected, frame_port);
          collected.delete();
        end
      end
    end
  end

  // MAC PORTS
  // Each frame's last beat leaves its port 5 to 60 cycles after the bench
  // took it, in order per port. Frames that had come out when a template
  // was written are owed, and drained must stay low while any of them has
  // not left.
  typedef struct {
    longint due;
    bit     owed;
  } mac_frame_t;

  mac_frame_t mac_queue[CFG.num_ports][$];
  int owed_frames = 0;
  int mac_frames = 0;  // frames taken and not yet left

  function automatic int port_of(port_t port);
    return CFG.num_ports == 1 ? 0 : int'(port);
  endfunction

  // A reset empties the MAC ports as it does the egress
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (mac_queue[q]) mac_queue[q].delete();
      owed_frames = 0;
      mac_frames  = 0;
    end else begin
      if (drained && owed_frames != 0)
        fail($sformatf("drained with %0d frames of before the template write still queued", owed_frames));
      if (wr_valid && wr_ready) begin
        owed_frames = 0;
        foreach (mac_queue[q]) begin
          foreach (mac_queue[q][i]) mac_queue[q][i].owed = 1;
          owed_frames += mac_queue[q].size();
        end
      end
      if (out_valid && out_ready && out_beat.last) begin
        automatic int q = port_of(frame_port);
        automatic longint due = cycle + longint'($urandom_range(60, 5));
        if (mac_queue[q].size() != 0 && mac_queue[q][$].due >= due) due = mac_queue[q][$].due + 1;
        mac_queue[q].push_back('{due: due, owed: wr_valid && wr_ready});
        mac_frames++;
        if (wr_valid && wr_ready) owed_frames++;
      end
    end
  end

  always @(posedge clk) begin
    left <= '0;
    for (int q = 0; q < CFG.num_ports; q++) begin
      if (rst_n && mac_queue[q].size() != 0 && mac_queue[q][0].due <= cycle) begin
        left[q] <= 1'b1;
        if (mac_queue[q][0].owed) owed_frames--;
        void'(mac_queue[q].pop_front());
        mac_frames--;
      end
    end
  end

  // DRIVERS
  // Stimulus changes just after the clock edge, as from a flop.
  always @(posedge clk) begin
    out_ready <= $urandom_range(99) < ready_pct;
  end

  always @(posedge clk) begin
    if (auto_req && (!req_valid || req_ready)) begin
      req_valid <= 1'b0;
      if ($urandom_range(99) < offer_pct) begin
        req_valid <= 1'b1;
        req <= random_request(active[$urandom_range(Active-1)], $urandom_range(99) < stale_pct);
      end
    end
  end

  always @(posedge clk) begin
    if (auto_tpl && (!rd_valid || rd_ready)) begin
      rd_valid <= $urandom_range(99) < read_pct;
      if ($urandom_range(1) == 0) rd_conn <= active[$urandom_range(Active-1)];
      else rd_conn <= spare[$urandom_range(Spare-1)];
    end
    if (auto_tpl && (!wr_valid || wr_ready)) begin
      automatic conn_id_t conn = spare[$urandom_range(Spare-1)];
      wr_valid <= $urandom_range(99) < write_pct;
      wr_conn  <= conn;
      wr_data  <= random_template(conn, -1);
    end
  end

  // Template kind, read load and beats per frame of each throughput case
  typedef struct {
    string name;
    int    kind;
    int    reads;
    int    beats;
  } speed_case_t;

  speed_case_t speed_cases[4] = '{
      '{"IPv4 without options", 0, 0, 2},
      '{"IPv4 with timestamps", 6, 0, 3},
      '{"IPv6 with timestamps and three SACK blocks", 11, 0, 4},
      '{"IPv4 with timestamps, reads every cycle", 6, 100, 3}
  };

  // SEQUENCES
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Idle inputs, ready output, then wait until nothing moves
  task automatic drain();
    int quiet = 0;
    offer_pct = 0;
    read_pct  = 0;
    write_pct = 0;
    ready_pct = 100;
    do @(posedge clk); while (req_valid || rd_valid || wr_valid);
    auto_req = 0;
    auto_tpl = 0;
    while (quiet < 40) begin
      @(posedge clk);
      quiet = (out_valid || req_valid || rd_valid || wr_valid || read_expect.size() != 0) ? 0 : quiet + 1;
    end
  endtask

  task automatic install(conn_id_t conn, ack_template_t t);
    @(posedge clk);
    wr_valid <= 1'b1;
    wr_conn  <= conn;
    wr_data  <= t;
    do @(posedge clk); while (!wr_ready);
    wr_valid <= 1'b0;
    departed_for.delete(int'(conn));
  endtask

  // The unit keeps the newest values sent per connection until a template
  // write, so later phases with random ACK numbers start from a rewrite.
  task automatic forget_departures();
    int conns[$];
    foreach (departed_for[conn]) conns.push_back(conn);
    foreach (conns[i]) install(conn_id_t'(conns[i]), model[conns[i]]);
  endtask

  task automatic send(ack_req_t r);
    @(posedge clk);
    req_valid <= 1'b1;
    req <= r;
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
  endtask

  // Every request is answered, replaced or dropped as stale, and the newest
  // request of a connection is never lost unless it was stale.
  task automatic check_accounts(string phase);
    if (frames + stales + merges + supersedes != accepted) begin
      fail($sformatf(
           "%s: %0d accepted, %0d frames, %0d stale, %0d replaced, %0d superseded",
           phase,
           accepted,
           frames,
           stales,
           merges,
           supersedes
           ));
    end
    if (starts != frames)
      fail($sformatf("%s: %0d sent pulses for %0d frames", phase, starts, frames));
    foreach (pending[conn]) begin
      if (pending[conn].size() != 0 && pending[conn][$].conn.gen == model[conn].gen) begin
        fail($sformatf("%s: conn %0d newest request not sent", phase, conn));
      end
    end
  endtask

  task automatic clear_accounts();
    pending.delete();
    frames_for.delete();
    read_expect.delete();
    collected.delete();
    in_frame = 0;
    accepted = 0;
    frames = 0;
    stales = 0;
    merges = 0;
    supersedes = 0;
    starts = 0;
  endtask

  task automatic test_sweep();
    $display("sweep of every header shape and SACK count");
    for (int k = 0; k < 24; k++) begin
      install(active[k], random_template(active[k], k));
    end
    for (int k = 0; k < 24; k++) begin
      for (int s = 0; s < 4; s++) begin
        ack_req_t r = random_request(active[k], 0);
        r.sack_count = 2'(s);
        send(r);
      end
    end
    drain();
    check_accounts("sweep");
  endtask

  task automatic test_latency();
    longint   taken;
    longint   first;
    ack_req_t r = random_request(active[0], 0);
    $display("unloaded latency");
    drain();
    send(r);
    taken = cycle;
    do @(posedge clk); while (!out_valid);
    first = cycle;
    if (first - taken != RequestLatency) begin
      fail($sformatf("request to first beat %0d cycles, want %0d", first - taken, RequestLatency));
    end
    drain();
  endtask

  task automatic test_coalesce();
    ack_req_t r;
    int before_merges;
    int before_frames;
    conn_id_t target = active[Active-1];
    $display("coalescing behind a stalled output");
    drain();
    ready_pct = 0;
    for (int k = 0; k < 8; k++) send(random_request(active[k], 0));
    before_merges = merges;
    before_frames = frames_for.exists(int'(target)) ? frames_for[int'(target)] : 0;
    for (int k = 0; k < 5; k++) send(random_request(target, 0));
    wait_cycles(4);
    if (merges - before_merges != 4)
      fail($sformatf("%0d requests replaced, want 4", merges - before_merges));
    ready_pct = 100;
    drain();
    if (frames_for[int'(target)] - before_frames != 1)
      fail("coalesced requests gave more than one frame");
    if (pending[int'(target)].size() != 0) fail("newest coalesced request not sent");
    check_accounts("coalesce");
  endtask

  // Plain sums of the words the checksums cover, with the checksum field zero
  function automatic longint unsigned tcp_plain_sum(ack_template_t t, ack_req_t r);
    longint unsigned sum = 6;
    int length = 20;
    int blocks = t.sack_ok ? int'(r.sack_count) : 0;
    if (t.ts_on) begin
      length += 12;
      sum += 16'h0101 + 16'h080A + r.ts_val[31:16] + r.ts_val[15:0] + r.ts_ecr[31:16] + r.ts_ecr[15:0];
    end
    if (blocks != 0) begin
      length += 4 + 8 * blocks;
      sum += 16'h0101 + 16'h0500 + 2 + 8 * blocks;
      for (int k = 0; k < blocks; k++) begin
        for (int w = 0; w < 4; w++) sum += r.sack[k][16*w+:16];
      end
    end
    for (int w = 0; w < (t.ipv6 ? 8 : 2); w++)
    sum += t.local_addr[16*w+:16] + t.remote_addr[16*w+:16];
    sum += length + t.local_port + t.remote_port + r.seq[31:16] + r.seq[15:0] + r.ack[31:16] + r.ack[15:0];
    sum += {4'(length / 4), 12'h010} + r.window;
    return sum;
  endfunction

  function automatic longint unsigned ip_plain_sum(ack_template_t t, ack_req_t r);
    int length = 40 + (t.ts_on ? 12 : 0);
    if (t.sack_ok && r.sack_count != 0) length += 4 + 8 * int'(r.sack_count);
    return {8'h45, t.traffic_class} + length + 16'h4000 + {t.hop_limit, 8'd6} + t.local_addr[31:16]
           + t.local_addr[15:0] + t.remote_addr[31:16] + t.remote_addr[15:0];
  endfunction

  // Sums whose low half plus high half carries out of 16 bits, so the fold
  // needs its end-around carry
  task automatic test_carry();
    $display("checksums that need the end-around carry");
    drain();
    for (int k = 0; k < 24; k++) begin
      conn_id_t conn = active[k];
      ack_template_t t = random_template(conn, k);
      ack_req_t r;
      longint unsigned sum;
      int short_of_full;
      t.local_addr[15:0] = 16'h0;
      sum = ip_plain_sum(t, '0);
      if (!t.ipv6)
        t.local_addr[15:0] = 16'hFFFF - 16'(sum) - 16'($urandom_range(int'(sum >> 16) - 1));
      install(conn, t);
      wait_cycles(2);
      r = random_request(conn, 0);
      r.window = 16'h0;
      sum = tcp_plain_sum(t, r);
      short_of_full = $urandom_range(int'(sum >> 16) - 1);
      if (short_of_full > 'hFFFF - int'(16'(sum))) short_of_full = 'hFFFF - int'(16'(sum));
      r.window = 16'hFFFF - 16'(sum) - 16'(short_of_full);
      sum = tcp_plain_sum(t, r);
      if (16'(sum) + 17'(sum >> 16) <= 17'hFFFF) fail("carry case not reached");
      send(r);
    end
    drain();
    check_accounts("carry");
  endtask

  // The second request meets the first as it leaves the queue, and must not
  // be merged into it
  task automatic test_back_to_back();
    conn_id_t conn = active[5];
    $display("requests for one connection back to back");
    for (int gap = 0; gap < 4; gap++) begin
      drain();
      @(posedge clk);
      for (int k = 0; k < 2 + gap; k++) send_fast(random_request(conn, 0));
      req_valid <= 1'b0;
    end
    drain();
    if (pending[int'(conn)].size() != 0) fail("newest request lost");
    check_accounts("back to back");
  endtask

  task automatic test_stale();
    int base;
    longint taken;
    conn_id_t conn = active[1];
    ack_template_t t;
    $display("stale generation");
    drain();
    base = stales;
    send(random_request(conn, 1));
    taken = cycle;
    do @(posedge clk); while (!stale && cycle < taken + 20);
    if (cycle - taken != StaleLatency)
      fail($sformatf("request to stale pulse %0d cycles", cycle - taken));
    drain();
    if (stales - base != 1) fail("stale request not counted");

    // Reinstall with a new generation, then one old and one current request
    t = model[int'(conn)];
    t.gen = t.gen + 1'b1;
    install(conn, t);
    wait_cycles(2);
    base = stales;
    r_old_new(conn, t.gen);
    drain();
    if (stales - base != 1) fail("request of the old generation not dropped");
    check_accounts("stale");
  endtask

  // ORDER WITH DATA SEGMENTS
  // The bench stands in for the segmentation paths with one decided data
  // segment. It answers for the queue head one cycle late, as they do.
  bit               segment_on = 0;
  conn_ref_t        segment_conn;
  seq_t             segment_ack;
  logic      [15:0] segment_window;

  always @(posedge clk) begin
    seq_t ahead;
    ahead = order_ack - segment_ack;
    order_busy <= segment_on;
    order_hold <= segment_on && order_query_valid && order_conn == segment_conn &&
        (ahead == '0 ? order_window > segment_window : !ahead[31]);
  end

  task automatic test_order();
    ack_req_t newer;
    ack_req_t older;
    ack_req_t other;
    longint   taken;
    int       frames_before;
    $display("pure ACKs held behind an older data segment");
    drain();
    segment_conn   = '{gen: model[int'(active[2])].gen, id: active[2]};
    segment_ack    = $urandom;
    segment_window = 16'h4000;
    segment_on     = 1;
    newer          = random_request(active[2], 0);
    newer.ack      = segment_ack + 32'd1460;
    other          = random_request(active[3], 0);
    frames_before  = frames;
    send(newer);
    send(other);
    wait_cycles(100);
    if (frames != frames_before || out_valid) fail("pure ACK left ahead of an older data segment");
    segment_on = 0;
    drain();
    if (frames - frames_before != 2)
      fail($sformatf("%0d of 2 held ACKs sent", frames - frames_before));

    // The same ACK number with a larger window is newer too
    segment_on    = 1;
    newer         = random_request(active[2], 0);
    newer.ack     = segment_ack;
    newer.window  = segment_window + 16'd1;
    frames_before = frames;
    send(newer);
    wait_cycles(100);
    if (frames != frames_before || out_valid) fail("larger window left ahead of the data segment");
    segment_on = 0;
    drain();

    // An older ACK goes ahead, one cycle later than unloaded
    segment_on = 1;
    older      = random_request(active[2], 0);
    older.ack  = segment_ack - 32'd1;
    send(older);
    taken = cycle;
    do @(posedge clk); while (!out_valid && cycle < taken + 50);
    if (cycle - taken != RequestLatency + 1)
      fail($sformatf("older ACK took %0d cycles beside a data segment", cycle - taken));
    segment_on = 0;
    drain();

    // A data segment that leaves with newer values passes a waiting request.
    // A delayed ACK below it is dropped, a duplicate ACK takes its values and
    // keeps its SACK blocks, and one with a block at or below the new ACK
    // number is dropped.
    frames_before = frames;
    passed_case(segment_ack + 32'd3000, 0, 0, 32'd1460, 16'h0, 1);
    passed_case(segment_ack + 32'd6000, 1, 2, 32'd1000, 16'h0, 0);
    passed_case(segment_ack + 32'd9000, 1, 1, 32'd3000, 16'h0, 1);
    passed_case(segment_ack + 32'd12000, 0, 0, 32'd0, 16'd5, 0);
    if (frames - frames_before != 2 || supersedes != 2)
      fail($sformatf(
           "%0d frames and %0d dropped after data segments passed",
           frames - frames_before,
           supersedes
           ));

    // A departure equal to the request changes nothing
    newer = random_request(active[2], 0);
    newer.ack = segment_ack + 32'd15000;
    segment_on = 1;
    send(newer);
    wait_cycles(20);
    depart(0, segment_conn, newer.ack, newer.window);
    wait_cycles(20);
    segment_on = 0;
    drain();
    if (frames - frames_before != 3 || supersedes != 2)
      fail("a request equal to a segment that left was not sent");
    check_accounts("order");
    forget_departures();
  endtask

  // One request held behind the stand-in segment, then a departure ahead of it
  // by the given ACK number and window steps. A SACK block starts 3,000 bytes
  // above the request, so a step of 3,000 leaves it at the new ACK number.
  task automatic passed_case(seq_t ack, bit immediate, int blocks, seq_t step,
                             logic [15:0] window_step, bit dropped);
    ack_req_t request;
    int       dropped_before;
    request = random_request(active[2], 0);
    request.ack = ack;
    request.immediate = immediate;
    request.sack_count = 2'(blocks);
    request.window = 16'h2000;
    for (int b = 0; b < 3; b++) begin
      request.sack[b].left  = ack + 32'(3000 * (b + 1));
      request.sack[b].right = ack + 32'(3000 * (b + 1) + 1000);
    end
    dropped_before = supersedes;
    segment_on = 1;
    send(request);
    wait_cycles(20);
    depart(1, segment_conn, ack + step, request.window + window_step);
    if (!dropped) begin
      pending[int'(active[2])][$].ack = ack + step;
      pending[int'(active[2])][$].window = request.window + window_step;
    end
    wait_cycles(20);
    segment_on = 0;
    drain();
    if (dropped) pending[int'(active[2])].delete();
    if ((supersedes - dropped_before == 1) != dropped)
      fail($sformatf(
           "request at 0x%h, immediate %0d, %0d blocks, passed by %0d: dropped %0d, want %0d",
           ack,
           immediate,
           blocks,
           step,
           supersedes - dropped_before,
           dropped
           ));
  endtask

  task automatic depart(int path, conn_ref_t conn, seq_t ack, logic [15:0] window);
    @(posedge clk);
    departed_valid[path]  <= 1'b1;
    departed_conn[path]   <= conn;
    departed_ack[path]    <= ack;
    departed_window[path] <= window;
    departed_part[path]   <= fold(64'(ack[31:16]) + 64'(ack[15:0]) + 64'(window));
    departed_for[int'(conn.id)] = 1;
    @(posedge clk);
    departed_valid <= '0;
  endtask

  // Requests already issued when a data segment of their connection leaves,
  // from the pipeline to the frame queue behind a frame that the output does
  // not take. Each one leaves with the segment's values or is dropped, by the
  // rule for waiting requests: kind 0 is an immediate ACK that takes the
  // segment's values, kind 1 a delayed ACK below the segment, and kind 2 an
  // immediate ACK whose SACK block the segment reaches.
  task automatic test_in_flight();
    ack_req_t  request;
    conn_ref_t conn;
    int        dropped_before;
    int        frames_before;
    $display("requests passed after their issue");
    drain();
    clear_accounts();
    conn = '{gen: model[int'(active[2])].gen, id: active[2]};
    for (int delay = 1; delay <= 14; delay++) begin
      for (int kind = 0; kind < 3; kind++) begin
        forget_departures();
        ready_pct = 0;
        send(random_request(active[3], 0));
        wait_cycles(12);
        request = random_request(active[2], 0);
        request.immediate = kind != 1;
        request.sack_count = kind == 2 ? 2'd1 : 2'd0;
        request.sack[0].left = request.ack + 32'd2000;
        request.sack[0].right = request.ack + 32'd3000;
        dropped_before = supersedes;
        frames_before = frames;
        send(request);
        wait_cycles(delay - 1);
        depart(delay % 2, conn, request.ack + (kind == 2 ? 32'd2000 : 32'd1000), 16'h1000);
        if (kind == 0) begin
          pending[int'(active[2])][$].ack = request.ack + 32'd1000;
          pending[int'(active[2])][$].window = 16'h1000;
        end
        wait_cycles(10);
        drain();
        if (kind != 0) pending[int'(active[2])].delete();
        if (supersedes - dropped_before != int'(kind != 0) || frames - frames_before != 1 + int'(kind == 0))
          fail($sformatf(
               "passed %0d cycles after its request, kind %0d: %0d frames, %0d dropped",
               delay,
               kind,
               frames - frames_before,
               supersedes - dropped_before
               ));
      end
    end
    check_accounts("in flight");
    forget_departures();
  endtask

  // Requests that wait while the queue is full, and data segments of their
  // connections that leave with newer values meanwhile. One request waits in
  // the input register and one is held at the request port, where it stands
  // for a request in the requester's own queue. By the rule for waiting
  // requests both ACKs must leave with their segment's ACK number and window.
  task automatic test_full_queue();
    ack_req_t  registered;
    ack_req_t  offered;
    conn_ref_t registered_conn;
    conn_ref_t offered_conn;
    $display("requests waiting outside a full queue");
    drain();
    clear_accounts();
    ready_pct = 0;
    for (int k = 10; k < Active && dut.u_queue.count_q != 5'd16; k++) begin
      send(random_request(active[k], 0));
      wait_cycles(4);
    end
    if (dut.u_queue.count_q != 5'd16) fail("request queue not full");
    registered = random_request(active[2], 0);
    registered.immediate = 1;
    registered.sack_count = 2'd0;
    send(registered);
    send(random_request(active[5], 0));
    send(random_request(active[6], 0));
    wait_cycles(2);
    if (req_ready) fail("input register not full");

    offered = random_request(active[4], 0);
    offered.immediate = 1;
    offered.sack_count = 2'd0;
    req_valid <= 1'b1;
    req <= offered;
    wait_cycles(5);
    registered_conn  = '{gen: model[int'(active[2])].gen, id: active[2]};
    offered_conn = '{gen: model[int'(active[4])].gen, id: active[4]};
    depart(0, registered_conn, registered.ack + 32'd1000, 16'h1000);
    depart(1, offered_conn, offered.ack + 32'd2000, 16'h2000);
    pending[int'(active[2])][$].ack = registered.ack + 32'd1000;
    pending[int'(active[2])][$].window = 16'h1000;
    wait_cycles(10);

    ready_pct = 100;
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
    @(posedge clk);
    pending[int'(active[4])][$].ack = offered.ack + 32'd2000;
    pending[int'(active[4])][$].window = 16'h2000;
    drain();
    check_accounts("full queue");
    forget_departures();
  endtask

  // A data segment that leaves shortly before or after the cycle in which a
  // request of its connection is taken. Before, the request was still with
  // the requester and only the table of values sent knows the segment. Kind 0
  // is an immediate ACK that takes the segment's values, kind 1 a delayed ACK
  // below the segment and kind 2 an immediate ACK whose SACK block the
  // segment reaches, both dropped.
  task automatic test_sent_table();
    ack_req_t  request;
    conn_ref_t conn;
    int        dropped_before;
    int        frames_before;
    $display("requests taken around a departure of their connection");
    drain();
    clear_accounts();
    conn = '{gen: model[int'(active[7])].gen, id: active[7]};
    for (int offset = -40; offset <= 3; offset++) begin
      if (offset < -4 && offset != -40) continue;
      for (int kind = 0; kind < 3; kind++) begin
        forget_departures();
        request = random_request(active[7], 0);
        request.immediate = kind != 1;
        request.sack_count = kind == 2 ? 2'd1 : 2'd0;
        request.sack[0].left = request.ack + 32'd2000;
        request.sack[0].right = request.ack + 32'd3000;
        dropped_before = supersedes;
        frames_before = frames;
        fork
          begin
            wait_cycles(44);
            req_valid <= 1'b1;
            req <= request;
            @(posedge clk);
            if (!req_ready) fail("request not taken in its first cycle");
            req_valid <= 1'b0;
            @(posedge clk);
          end
          begin
            wait_cycles(43 + offset);
            depart(offset & 1, conn, request.ack + (kind == 2 ? 32'd2000 : 32'd1000), 16'h1000);
          end
        join
        if (kind == 0) begin
          pending[int'(active[7])][$].ack = request.ack + 32'd1000;
          pending[int'(active[7])][$].window = 16'h1000;
        end
        drain();
        if (kind != 0) pending[int'(active[7])].delete();
        if (supersedes - dropped_before != int'(kind != 0) || frames - frames_before != int'(kind == 0))
          fail($sformatf(
               "departure %0d cycles from the request, kind %0d: %0d frames, %0d dropped",
               offset,
               kind,
               frames - frames_before,
               supersedes - dropped_before
               ));
      end
    end

    // A departure equal to the request changes nothing
    forget_departures();
    request = random_request(active[7], 0);
    request.immediate = 0;
    depart(0, conn, request.ack, request.window);
    wait_cycles(5);
    frames_before = frames;
    send(request);
    drain();
    if (frames - frames_before != 1) fail("request equal to the values sent was not sent as it is");

    // A template write forgets the values sent, also with the same generation
    request = random_request(active[7], 0);
    request.immediate = 0;
    depart(1, conn, request.ack + 32'd5000, 16'h1000);
    wait_cycles(5);
    install(active[7], model[int'(active[7])]);
    wait_cycles(2);
    frames_before = frames;
    send(request);
    drain();
    if (frames - frames_before != 1) fail("values sent before a template write were used");

    // Values sent under the previous generation do not apply
    request = random_request(active[7], 0);
    request.immediate = 0;
    depart(0, conn, request.ack + 32'd5000, 16'h1000);
    wait_cycles(5);
    begin
      ack_template_t t = model[int'(active[7])];
      t.gen = t.gen + 1'b1;
      install(active[7], t);
      wait_cycles(2);
      depart(0, conn, request.ack + 32'd6000, 16'h1000);
      request.conn.gen = t.gen;
    end
    wait_cycles(5);
    frames_before = frames;
    send(request);
    drain();
    if (frames - frames_before != 1) fail("values sent under the previous generation were used");
    check_accounts("sent table");
    forget_departures();
  endtask

  task automatic r_old_new(conn_id_t conn, gen_t gen);
    ack_req_t r = random_request(conn, 0);
    r.conn.gen = gen - 1'b1;
    send(r);
    wait_cycles(20);
    send(random_request(conn, 0));
  endtask

  task automatic measure(string name, int kind, int reads, int want_cycles);
    int  base;
    int  count = 200;
    real per_ack;
    $display("throughput: %s", name);
    drain();
    for (int k = 0; k < Active; k++) begin
      ack_template_t t = random_template(active[k], kind);
      t.sack_ok = 1'b1;
      install(active[k], t);
    end
    drain();
    read_pct = reads;
    auto_tpl = reads != 0;
    base = frames;
    measure_armed = 1;
    @(posedge clk);
    for (int k = 0; k < count; k++) begin
      ack_req_t r = random_request(active[k%Active], 0);
      r.sack_count = kind == 11 ? 2'd3 : 2'd0;
      send_fast(r);
    end
    req_valid <= 1'b0;
    while (frames - base != count) @(posedge clk);
    per_ack = real'(first_beat_cycle - measure_start) / real'(count - 1);
    $display("  %0d frames, %.2f cycles per ACK", count, per_ack);
    if (per_ack > 7.0) fail($sformatf("%s: %.2f cycles per ACK", name, per_ack));
    if (per_ack > real'(want_cycles) + 0.05)
      fail($sformatf("%s: %.2f cycles per ACK, want %0d", name, per_ack, want_cycles));
    read_pct = 0;
    drain();
    check_accounts(name);
  endtask

  always @(posedge clk) begin
    if (measure_armed && out_valid && out_ready && out_beat.first) begin
      measure_start = cycle;
      measure_armed = 0;
    end
  end

  // Back-to-back requests, the caller lowers valid after the last one
  task automatic send_fast(ack_req_t r);
    req_valid <= 1'b1;
    req <= r;
    do @(posedge clk); while (!req_ready);
  endtask

  task automatic random_phase(string name, int requests);
    int target = accepted + requests;
    $display("random: %s", name);
    auto_req = 1;
    auto_tpl = 1;
    while (accepted < target) @(posedge clk);
    drain();
    check_accounts(name);
  endtask

  task automatic test_reset_mid_frame();
    bit req_open, rd_open, wr_open;
    $display("reset in mid-frame, then a request in the first cycle after it");
    offer_pct = 60;
    ready_pct = 50;
    read_pct  = 30;
    auto_req  = 1;
    auto_tpl  = 1;
    do @(posedge clk); while (!(out_valid && !out_beat.first && !out_beat.last));
    auto_req = 0;
    auto_tpl = 0;
    rst_n     <= 1'b0;
    req_valid <= 1'b0;
    rd_valid  <= 1'b0;
    wr_valid  <= 1'b0;
    wait_cycles(3);
    clear_accounts();

    // Request, read and write all offered in the first cycle after reset
    rst_n     <= 1'b1;
    req_valid <= 1'b1;
    req       <= random_request(active[2], 0);
    rd_valid  <= 1'b1;
    rd_conn   <= active[3];
    wr_valid  <= 1'b1;
    wr_conn   <= spare[0];
    wr_data   <= random_template(spare[0], -1);
    @(posedge clk);
    if (req_ready || rd_ready || wr_ready) fail("transfer taken in the first cycle after reset");
    req_open = 1;
    rd_open  = 1;
    wr_open  = 1;
    while (req_open || rd_open || wr_open) begin
      if (req_open && req_ready) begin
        req_open = 0;
        req_valid <= 1'b0;
      end
      if (rd_open && rd_ready) begin
        rd_open = 0;
        rd_valid <= 1'b0;
      end
      if (wr_open && wr_ready) begin
        wr_open = 0;
        wr_valid <= 1'b0;
      end
      @(posedge clk);
    end
    drain();
    if (frames != 1 || accepted != 1) fail($sformatf("after reset: %0d frames", frames));
    check_accounts("reset");
  endtask

  // A data segment with a later TSval leaves before a pure ACK of its
  // connection, from before the request arrives to while its frame waits at
  // the output. The ACK must leave with that TSval (RFC 7323 section 5.3).
  task automatic depart_ts(int path, conn_ref_t conn, seq_t ack, logic [15:0] window,
                           logic [31:0] ts);
    @(posedge clk);
    departed_valid[path]    <= 1'b1;
    departed_conn[path]     <= conn;
    departed_ack[path]      <= ack;
    departed_window[path]   <= window;
    departed_part[path]     <= fold(64'(ack[31:16]) + 64'(ack[15:0]) + 64'(window));
    departed_ts_valid[path] <= 1'b1;
    departed_ts[path]       <= ts;
    departed_for[int'(conn.id)] = 1;
    @(posedge clk);
    departed_valid    <= '0;
    departed_ts_valid <= '0;
  endtask

  task automatic test_ts_passed();
    ack_req_t  request;
    conn_ref_t conn;
    conn_id_t  id;
    int        frames_before;
    int        dropped_before;
    logic [31:0] later_ts;
    $display("pure ACKs passed by a data segment with a later TSval");
    drain();
    clear_accounts();
    id = active[5];
    foreach (active[k]) if (k != 3 && model[int'(active[k])].ts_on) id = active[k];
    if (!model[int'(id)].ts_on) begin
      fail("no connection with timestamps");
      return;
    end
    conn = '{gen: model[int'(id)].gen, id: id};
    for (int delay = -3; delay <= 14; delay++) begin
      forget_departures();
      ready_pct = 0;
      send(random_request(id == active[3] ? active[4] : active[3], 0));
      wait_cycles(12);
      request = random_request(id, 0);
      request.immediate = 1'b1;
      request.ts_valid = 1'b1;
      request.sack_count = 2'd0;
      later_ts = request.ts_val + 32'($urandom_range(1, 1000));
      frames_before = frames;
      dropped_before = supersedes;
      if (delay < 0) begin
        depart_ts(delay & 1, conn, request.ack, request.window, later_ts);
        wait_cycles(-delay);
        send(request);
      end else begin
        send(request);
        wait_cycles(delay);
        depart_ts(delay % 2, conn, request.ack, request.window, later_ts);
      end
      wait_cycles(1);
      pending[int'(id)][$].ts_val = later_ts;
      wait_cycles(9);
      drain();
      if (frames - frames_before != 2 || supersedes != dropped_before)
        fail($sformatf(
             "TSval passed %0d cycles after its request: %0d frames, %0d dropped",
             delay,
             frames - frames_before,
             supersedes - dropped_before
             ));
    end
    check_accounts("TSval passed");
    forget_departures();
  endtask

  // A departure record of a request's connection from 4 cycles before to 19
  // cycles after the request is taken, with the output always ready, so the
  // request meets it in every stage and in every move between stages. A frame
  // whose first beat is taken after the record's cycle must carry the record's
  // values, or is dropped where the rule drops it. A frame taken in or before
  // that cycle left ahead of the segment and keeps the request's values. Kinds
  // 0 to 2 are those of the in-flight case, and kind 3 is a record with the
  // request's ACK fields and a later TSval.
  task automatic test_handover();
    ack_req_t          request;
    ack_req_t          raised;
    conn_ref_t         conn;
    conn_id_t          id;
    int                dropped_before;
    int                outcomes      [4][2];  // left ahead, passed
    bit                after_record;
    logic       [31:0] later_ts;
    $display("departures in every stage of a request on an open output");
    drain();
    clear_accounts();
    for (int kind = 0; kind < 4; kind++) begin
      id = active[2];
      if (kind == 3) begin
        foreach (active[k]) if (model[int'(active[k])].ts_on) id = active[k];
        if (!model[int'(id)].ts_on) begin
          fail("no connection with timestamps");
          break;
        end
      end
      conn = '{gen: model[int'(id)].gen, id: id};
      outcomes[kind] = '{0, 0};
      for (int offset = -5; offset <= 18; offset++) begin
        forget_departures();
        request = random_request(id, 0);
        request.immediate = kind != 1;
        request.ts_valid = 1'b1;
        request.sack_count = kind == 2 ? 2'd1 : 2'd0;
        request.sack[0].left = request.ack + 32'd2000;
        request.sack[0].right = request.ack + 32'd3000;
        later_ts = request.ts_val + 32'($urandom_range(1, 1000));
        raised = request;
        if (kind == 3) raised.ts_val = later_ts;
        else begin
          raised.ack = request.ack + (kind == 2 ? 32'd2000 : 32'd1000);
          raised.window = 16'h1000;
        end
        watch_conn = int'(id);
        watch_frames = 0;
        record_cycle = -1;
        dropped_before = supersedes;
        fork
          begin
            wait_cycles(8);
            req_valid <= 1'b1;
            req <= request;
            @(posedge clk);
            if (!req_ready) fail("request not taken in its first cycle");
            req_valid <= 1'b0;
          end
          begin
            wait_cycles(8 + offset);
            if (kind == 3) depart_ts(offset & 1, conn, request.ack, request.window, later_ts);
            else depart(offset & 1, conn, raised.ack, raised.window);
          end
        join
        pending[int'(id)].push_back(raised);
        drain();
        pending[int'(id)].delete();

        after_record = watch_frames == 0 || watch_first > record_cycle;
        outcomes[kind][int'(after_record)]++;
        if (record_cycle < 0 || watch_frames > 1) begin
          fail($sformatf("kind %0d offset %0d: record seen %0d, %0d frames", kind, offset,
                         record_cycle >= 0, watch_frames));
        end else if (kind == 1 || kind == 2) begin
          if (after_record != (watch_frames == 0) || (supersedes - dropped_before == 1) != after_record)
            fail($sformatf(
                 "kind %0d offset %0d: first beat at %0d, record at %0d, %0d frames, %0d dropped",
                 kind,
                 offset,
                 watch_first,
                 record_cycle,
                 watch_frames,
                 supersedes - dropped_before
                 ));
        end else if (watch_frames != 1 || supersedes != dropped_before) begin
          fail($sformatf("kind %0d offset %0d: %0d frames, %0d dropped", kind, offset, watch_frames,
                         supersedes - dropped_before));
        end else if (after_record ? watch_ack != raised.ack || watch_window != raised.window
                                    || model[int'(id)].ts_on && watch_ts != raised.ts_val
                                  : watch_ack != request.ack || watch_window != request.window
                                    || model[int'(id)].ts_on && watch_ts != request.ts_val) begin
          fail($sformatf(
               "kind %0d offset %0d: first beat at %0d, record at %0d, ACK %h window %h TSval %h",
               kind,
               offset,
               watch_first,
               record_cycle,
               watch_ack,
               watch_window,
               watch_ts
               ));
        end
      end
      if (outcomes[kind][0] == 0 || outcomes[kind][1] == 0)
        fail($sformatf("kind %0d: %0d frames left ahead of the record, %0d after it", kind,
                       outcomes[kind][0], outcomes[kind][1]));
    end
    watch_conn = -1;
    check_accounts("hand-over");
    forget_departures();
  endtask

  // ACK frames issued before a template write, still in the unit or queued at
  // the MAC, keep drained low until they have left their ports.
  task automatic test_drain();
    longint written;
    longint last_left;
    $display("drain after a template write");
    drain();
    wait (mac_frames == 0);
    @(posedge clk);
    if (!drained) fail("not drained with no frame queued");
    for (int round = 0; round < 4; round++) begin
      ready_pct = 0;
      for (int k = 0; k < 3; k++) send(random_request(active[4+k], 0));
      wait_cycles(2 + 6 * round);
      install(spare[round % Spare], model[int'(spare[round%Spare])]);
      written = cycle;
      wait_cycles(2);
      if (drained) fail($sformatf("round %0d: drained right after the write", round));
      wait_cycles(20 * round);
      ready_pct = 100;
      drain();
      wait (mac_frames == 0);
      last_left = cycle;
      wait_cycles(3);
      if (!drained) fail($sformatf("round %0d: not drained 3 cycles after the last frame left", round));
      if (last_left - written < 20)
        fail($sformatf("round %0d: frames left %0d cycles after the write", round, last_left - written));
    end
    check_accounts("drain");
  endtask

  task automatic run_all();
    test_sweep();
    test_latency();
    test_coalesce();
    test_stale();
    test_carry();
    test_back_to_back();
    test_order();
    test_in_flight();
    test_sent_table();
    test_handover();
    test_ts_passed();
    test_drain();

    offer_pct = 70;
    ready_pct = 60;
    stale_pct = 5;
    random_phase("backpressure", 1500);

    offer_pct = 90;
    ready_pct = 30;
    read_pct  = 40;
    write_pct = 10;
    random_phase("template reads and writes during traffic", 1500);

    offer_pct = 100;
    ready_pct = 95;
    read_pct  = 50;
    stale_pct = 0;
    random_phase("heavy reads", 1000);

    test_reset_mid_frame();

    foreach (speed_cases[i]) begin
      measure(speed_cases[i].name, speed_cases[i].kind, speed_cases[i].reads, speed_cases[i].beats);
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_ackgen: %0d connections, seed %0d", Conns, seed);

    // Distinct connection numbers spread over the table
    for (int k = 0; k < Active + Spare; k++) begin
      conn_id_t conn;
      bit fresh;
      do begin
        conn  = conn_id_t'($urandom_range(Conns - 1));
        fresh = !model.exists(int'(conn));
      end while (!fresh);
      if (k < Active) active[k] = conn;
      else spare[k-Active] = conn;
      model[int'(conn)] = random_template(conn, -1);
    end

    @(posedge clk);
    rst_n <= 1'b1;
    wait_cycles(2);

    foreach (model[conn]) install(conn_id_t'(conn), model[conn]);
    if ($test$plusargs("full_queue")) test_full_queue();
    else run_all();

    $display("%0d frames decoded and checked", frames_total);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
