// Directed and random test of flt_tso with a host memory model and an independent frame checker.
module tb_tso #(
    parameter int BUILD = 0
);

  timeunit 1ns; timeprecision 1ps;

  import flt_pkg::*;
  import flt_tso_pkg::*;
  import flt_ref_pkg::byte_q_t;
  import flt_ref_pkg::csum_bytes;
  import flt_ref_pkg::csum_add;

  typedef logic [15:0] window_t;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int IdBits = CFG.axi_id_bits;
  localparam longint Watchdog = 2_000_000;
  localparam longint PhaseLimit = 600_000;
  localparam longint unsigned RingSpacing = 64'h0100_0000;
  localparam longint unsigned RingArea = 64'h0000_0010_0000_0000;
  localparam int PortBase = 1000;
  localparam real ClockGHz = 0.533;
  localparam int GrantToRead = 14;  // documented latencies, unloaded
  localparam int DataToFrame = 15;
  localparam int RetxToFrame = 1000;  // read latency of 533 plus the path, unloaded
  localparam int LineRateQuantum = 2920;  // two MSS, the smallest TX_QUANTUM stated for line rate

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  initial #0.1 rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT SIGNALS
  logic                         grant_valid = 1'b0;
  logic                         grant_ready;
  tso_grant_t                   grant;
  logic                         ctx_valid = 1'b0;
  logic                         ctx_ready;
  conn_id_t                     ctx_conn;
  tso_ctx_t                     ctx_data;
  logic                         ctx_done;
  conn_id_t                     ctx_done_conn;
  logic                         resume_valid = 1'b0;
  conn_id_t                     resume_conn;
  seq_t                         resume_seq;
  logic                         tpl_valid;
  logic                         tpl_ready = 1'b0;
  conn_id_t                     tpl_conn;
  logic                         tpl_rsp_valid = 1'b0;
  ack_template_t                tpl_rsp_data;
  logic                         rd_req_valid;
  logic                         rd_req_ready;
  axi_rd_req_t                  rd_req;
  logic                         rd_rsp_valid;
  axi_rd_rsp_t                  rd_rsp;
  logic                         out_valid;
  logic                         out_ready;
  beat_t                        out_beat;
  logic                         err_valid;
  logic                         err_ready = 1'b0;
  tso_error_t                   err;
  logic                         sent;
  conn_id_t                     sent_conn;
  logic                         stale;
  logic                         refused;
  logic                         retx_grant_valid = 1'b0;
  logic                         retx_grant_ready;
  tso_grant_t                   retx_grant;
  logic                         retx_rd_req_valid;
  logic                         retx_rd_req_ready;
  axi_rd_req_t                  retx_rd_req;
  logic                         retx_out_valid;
  logic                         retx_out_ready;
  logic                         retx_ready_draw = 1'b0;
  beat_t                        retx_out_beat;
  logic                         retx_sent;
  conn_id_t                     retx_sent_conn;
  logic                         retx_stale;
  logic                         retx_refused;
  logic            [       1:0] rsp_valid;
  logic                         ack_lookup_valid;
  conn_ref_t                    ack_lookup;
  logic                         ack_answer_valid = 1'b0;
  tso_ack_answer_t              ack_answer;
  logic                         order_valid = 1'b0;
  conn_ref_t                    order_conn;
  seq_t                         order_ack;
  logic            [      15:0] order_window;
  logic                         order_busy;
  logic                         order_hold;
  logic                         ack_sent_valid;
  tso_ack_sent_t                ack_sent;

  logic            [IdBits-1:0] arid;
  logic            [      63:0] araddr;
  logic            [       7:0] arlen;
  logic            [       2:0] arsize;
  logic            [       1:0] arburst;
  logic            [       3:0] arcache;
  logic            [       2:0] arprot;
  logic                         arvalid;
  logic                         arready;
  logic            [IdBits-1:0] rid;
  logic            [     255:0] rdata;
  logic            [       1:0] rresp;
  logic                         rlast;
  logic                         rvalid;
  logic                         rready;

  logic                         una_valid = 1'b0;
  conn_ref_t                    una_conn;
  seq_t                         una_seq;
  logic                         seg_sent_valid;
  logic                         seg_sent_ready = 1'b1;
  tso_sent_t                    seg_sent;

  logic            [       1:0] departed_valid;
  conn_ref_t       [       1:0] departed_conn;
  seq_t            [       1:0] departed_ack;
  window_t         [       1:0] departed_window;
  logic [CFG.num_ports-1:0][EgressClasses-1:0] port_left = '0;
  logic                         ack_drained = 1'b1;
  logic                         ack_ts_valid = 1'b0;
  flt_tso_pkg::tso_ts_sent_t    ack_ts = '0;

  flt_tso_pair #(
      .CFG(CFG)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .grant_valid_i      (grant_valid),
      .grant_ready_o      (grant_ready),
      .grant_i            (grant),
      .retx_grant_valid_i (retx_grant_valid),
      .retx_grant_ready_o (retx_grant_ready),
      .retx_grant_i       (retx_grant),
      .ctx_wr_valid_i     (ctx_valid),
      .ctx_wr_ready_o     (ctx_ready),
      .ctx_wr_conn_i      (ctx_conn),
      .ctx_wr_data_i      (ctx_data),
      .ctx_done_o         (ctx_done),
      .ctx_done_conn_o    (ctx_done_conn),
      .ack_drained_i      (ack_drained),
      .ack_ts_valid_i     (ack_ts_valid),
      .ack_ts_i           (ack_ts),
      .resume_valid_i     (resume_valid),
      .resume_conn_i      (resume_conn),
      .resume_seq_i       (resume_seq),
      .una_valid_i        (una_valid),
      .una_conn_i         (una_conn),
      .una_i              (una_seq),
      .ack_lookup_valid_o (ack_lookup_valid),
      .ack_lookup_o       (ack_lookup),
      .ack_answer_valid_i (ack_answer_valid),
      .ack_answer_i       (ack_answer),
      .ack_sent_valid_o   (ack_sent_valid),
      .ack_sent_o         (ack_sent),
      .order_query_valid_i(order_valid),
      .order_conn_i       (order_conn),
      .order_ack_i        (order_ack),
      .order_window_i     (order_window),
      .order_busy_o       (order_busy),
      .order_hold_o       (order_hold),
      .departed_valid_o   (departed_valid),
      .departed_conn_o    (departed_conn),
      .departed_ack_o     (departed_ack),
      .departed_window_o  (departed_window),
      .tpl_rd_valid_o     (tpl_valid),
      .tpl_rd_ready_i     (tpl_ready),
      .tpl_rd_conn_o      (tpl_conn),
      .tpl_rd_rsp_valid_i (tpl_rsp_valid),
      .tpl_rd_rsp_data_i  (tpl_rsp_data),
      .rd_req_valid_o     (rd_req_valid),
      .rd_req_ready_i     (rd_req_ready),
      .rd_req_o           (rd_req),
      .rd_rsp_valid_i     (rsp_valid[0]),
      .rd_rsp_i           (rd_rsp),
      .retx_rd_req_valid_o(retx_rd_req_valid),
      .retx_rd_req_ready_i(retx_rd_req_ready),
      .retx_rd_req_o      (retx_rd_req),
      .retx_rd_rsp_valid_i(rsp_valid[1]),
      .retx_rd_rsp_i      (rd_rsp),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready),
      .out_beat_o         (out_beat),
      .port_left_i        (port_left),
      .retx_out_valid_o   (retx_out_valid),
      .retx_out_ready_i   (retx_out_ready),
      .retx_out_beat_o    (retx_out_beat),
      .seg_sent_valid_o   (seg_sent_valid),
      .seg_sent_ready_i   (seg_sent_ready),
      .seg_sent_o         (seg_sent),
      .err_valid_o        (err_valid),
      .err_ready_i        (err_ready),
      .err_o              (err),
      .sent_o             (sent),
      .sent_conn_o        (sent_conn),
      .stale_o            (stale),
      .refused_o          (refused),
      .retx_sent_o        (retx_sent),
      .retx_sent_conn_o   (retx_sent_conn),
      .retx_stale_o       (retx_stale),
      .retx_refused_o     (retx_refused)
  );

  axi_rd_req_t rd_reqs[2];

  assign rd_reqs[0]   = rd_req;
  assign rd_reqs[1]   = retx_rd_req;
  assign rd_rsp_valid = |rsp_valid;

  flt_axi_rd #(
      .CFG (CFG),
      .N_RD(2)
  ) u_axi (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rd_req_valid_i({retx_rd_req_valid, rd_req_valid}),
      .rd_req_ready_o({retx_rd_req_ready, rd_req_ready}),
      .rd_req_i      (rd_reqs),
      .rd_rsp_valid_o(rsp_valid),
      .rd_rsp_o      (rd_rsp),
      .m_axi_arid    (arid),
      .m_axi_araddr  (araddr),
      .m_axi_arlen   (arlen),
      .m_axi_arsize  (arsize),
      .m_axi_arburst (arburst),
      .m_axi_arcache (arcache),
      .m_axi_arprot  (arprot),
      .m_axi_arvalid (arvalid),
      .m_axi_arready (arready),
      .m_axi_rid     (rid),
      .m_axi_rdata   (rdata),
      .m_axi_rresp   (rresp),
      .m_axi_rlast   (rlast),
      .m_axi_rvalid  (rvalid),
      .m_axi_rready  (rready)
  );

  tb_tso_mem #(
      .ID_BITS  (IdBits),
      .MAX_READS(CFG.max_reads)
  ) mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  // CONNECTION MODEL
  typedef struct {
    ack_template_t tpl;
    tso_ctx_t      ctx;
    int            fill;
    seq_t          next_seq;   // next byte the bench will grant
    seq_t          sent_next;  // next byte expected on the wire
    bit            paused;
    int unsigned   frames;
  } conn_t;

  typedef struct {
    seq_t          seq;
    int            length;
    bit            psh;
    logic [15:0]   ip_id;
    tso_grant_t    grant;
    bit            error;
    logic [1:0]    resp;
    ack_template_t tpl;
    tso_ctx_t      ctx;
    bit            optional;  // of an old generation, may have been cancelled
    bit            trimmed;   // starts at a snd_una reported inside it
  } expect_t;

  conn_t   conns   [int];
  expect_t expected[int] [$];

  // Placement's answer to one lookup, kept per connection in decision order
  typedef struct {
    bit          match;
    bit          known;
    seq_t        ack;
    logic [15:0] window;
    logic [3:0]  tag;
  } answer_t;

  answer_t answers[int][$];
  answer_t returns[int][$];

  // TEST STATE
  int errors = 0;
  longint cycle = 0;
  longint phase_start = 0;
  int seed;
  int ready_percent = 100;
  int tpl_percent = 100;
  int err_percent = 100;
  int grant_gap_percent = 0;
  bit overtake_on = 0;  // one connection on both paths behind a one-frame egress
  int overtake_pick_q = -1;  // path whose beats the egress takes in this cycle
  int frames_checked = 0;
  int payload_checked = 0;
  int sent_pulses = 0;
  int sent_conn_seen[2][$];  // per path, from the sent pulses
  int sent_conn_want[2][$];  // per path, from the frames parsed
  int stale_pulses = 0;
  int refused_pulses = 0;
  int errors_reported = 0;
  int frames_started = 0;
  int cancelled_seen = 0;
  longint first_frame_cycle = -1;
  longint new_first_cycle = 0;  // first beat of the frame being collected
  longint last_frame_cycle = 0;
  longint payload_bytes = 0;
  longint frame_bytes = 0;
  int frames_measured = 0;

  tso_grant_t grant_todo[$];
  tso_grant_t retx_todo[$];  // grants for the retransmission path
  bit retx_conn[int];  // connections granted on the retransmission path
  longint retx_taken_cycle = 0;
  longint retx_frame_cycle = 0;
  int ctx_written[$];  // context writes awaiting their done pulse
  longint ctx_written_cycle[$];
  longint unsigned ctx_written_at[$];  // memory model cycle of each of them
  bit watch_reads = 0;  // reads of a rewritten connection's ring fail until its done pulse
  longint read_watch[int];  // cycle of the write, by connection
  int ctx_done_pulses = 0;
  bit grant_expected[$];  // grant creates frames (not stale, not refused)

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("ERROR watchdog at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end
  end

  // TEMPLATE SOURCE
  // A read taken in cycle t is answered in cycle t+2, as the ACK generator does.
  logic     tpl_taken_q = 1'b0;
  conn_id_t tpl_taken_conn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_taken_q   <= 1'b0;
      tpl_rsp_valid <= 1'b0;
      tpl_ready     <= 1'b0;
    end else begin
      tpl_taken_q      <= tpl_valid && tpl_ready;
      tpl_taken_conn_q <= tpl_conn;
      tpl_rsp_valid    <= tpl_taken_q;
      if (tpl_taken_q)
        tpl_rsp_data <= conns.exists(
            int'(tpl_taken_conn_q)
        ) ? conns[int'(tpl_taken_conn_q)].tpl : '0;
      tpl_ready <= $urandom_range(99) < tpl_percent;
    end
  end

  // GRANT DRIVER
  int grants_taken = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid <= 1'b0;
    end else begin
      if (grant_valid && grant_ready) begin
        grant_valid <= 1'b0;
        grants_taken++;
        void'(grant_todo.pop_front());
      end
      if ((!grant_valid || grant_ready) && grant_todo.size() != 0 && $urandom_range(
              99
          ) >= grant_gap_percent) begin
        grant_valid <= 1'b1;
        grant       <= grant_todo[0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_grant_valid <= 1'b0;
    end else begin
      if (retx_grant_valid && retx_grant_ready) begin
        retx_grant_valid <= 1'b0;
        retx_taken_cycle = cycle;
        void'(retx_todo.pop_front());
      end
      if ((!retx_grant_valid || retx_grant_ready) && retx_todo.size() != 0) begin
        retx_grant_valid <= 1'b1;
        retx_grant       <= retx_todo[0];
      end
    end
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (sent) sent_pulses++;
      if (retx_sent) sent_pulses++;
      if (sent) sent_conn_seen[0].push_back(int'(sent_conn));
      if (retx_sent) sent_conn_seen[1].push_back(int'(retx_sent_conn));
      if (stale) stale_pulses++;
      if (retx_stale) stale_pulses++;
      if (refused) refused_pulses++;
      if (retx_refused) refused_pulses++;
      err_ready <= $urandom_range(99) < err_percent;
    end
  end

  // CONNECTION OF EACH FRAME STARTED
  // Compared at the falling edge, because the pulse and the last beat of a
  // short frame meet at one rising edge.
  always @(negedge clk) begin
    for (int p = 0; p < 2; p++) begin
      while (sent_conn_seen[p].size() != 0 && sent_conn_want[p].size() != 0) begin
        if (sent_conn_seen[p][0] != sent_conn_want[p][0])
          fail($sformatf(
               "path %0d: sent connection %0d for a frame of connection %0d",
               p,
               sent_conn_seen[p][0],
               sent_conn_want[p][0]
               ));
        void'(sent_conn_seen[p].pop_front());
        void'(sent_conn_want[p].pop_front());
      end
    end
  end

  // NOTHING OFFERED IN RESET
  // Readies and valids stay low during reset and in the first cycle after it
  bit reset_seen_q = 1'b1;

  always @(posedge clk) begin
    if (cycle > 1 && (!rst_n || reset_seen_q)
        && (grant_ready || retx_grant_ready || ctx_ready || tpl_valid || rd_req_valid
            || retx_rd_req_valid || out_valid || retx_out_valid || err_valid || ctx_done
            || ack_lookup_valid || ack_sent_valid))
      fail("ready or valid output during reset or in the first cycle after it");
    reset_seen_q = !rst_n;
  end

  // MAC PORTS
  // The frames of each path leave the MAC in order, up to mac_delay cycles
  // after their last beat was taken, and are reported one cycle later.
  typedef struct {
    longint due;
    int     conn;
    longint first;  // cycle of the first beat
  } mac_frame_t;

  int         mac_delay = 0;
  mac_frame_t mac_queue  [2][$];

  function automatic void mac_push(int path, int c, longint first);
    longint due;
    // No draw without a delay, so runs without one keep their random sequence
    due = mac_delay == 0 ? cycle : cycle + longint'($urandom_range(mac_delay));
    if (mac_queue[path].size() != 0 && mac_queue[path][$].due >= due)
      due = mac_queue[path][$].due + 1;
    mac_queue[path].push_back('{due, c, first});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mac_queue[0].delete();
      mac_queue[1].delete();
      port_left <= '0;
    end else begin
      logic [CFG.num_ports-1:0][EgressClasses-1:0] left;
      left = '0;
      for (int p = 0; p < 2; p++) begin
        if (mac_queue[p].size() != 0 && mac_queue[p][0].due <= cycle) begin
          left[0][p == 0 ? EG_NEW : EG_RTX] = 1'b1;
          void'(mac_queue[p].pop_front());
        end
      end
      port_left <= left;
    end
  end

  // CONTEXT WRITE DONE
  // One pulse per write, in write order. Frames of an older generation may
  // still leave before it, never after it.
  always @(posedge clk) begin
    if (rst_n && ctx_valid && ctx_ready) begin
      ctx_written.push_back(int'(ctx_conn));
      ctx_written_cycle.push_back(cycle);
      ctx_written_at.push_back(mem.cycle);
      if (watch_reads) read_watch[int'(ctx_conn)] = cycle;
    end
    if (rst_n && ctx_done) begin
      int c;
      longint written_cycle;
      expect_t kept[$];
      ctx_done_pulses++;
      if (ctx_written.size() == 0) begin
        fail($sformatf("context done for connection %0d without a write", ctx_done_conn));
      end else begin
        longint unsigned written_at;
        c = ctx_written.pop_front();
        written_cycle = ctx_written_cycle.pop_front();
        if (int'(ctx_done_conn) != c)
          fail($sformatf("context done for connection %0d, expected %0d", ctx_done_conn, c));
        for (int p = 0; p < 2; p++) begin
          foreach (mac_queue[p][i]) begin
            if (mac_queue[p][i].conn == c && mac_queue[p][i].first < written_cycle)
              fail($sformatf(
                   "context done for connection %0d before its frame started at cycle %0d left the MAC",
                   c,
                   mac_queue[p][i].first
                   ));
          end
        end
        written_at = ctx_written_at.pop_front();
        if (int'(ctx_done_conn) != c)
          fail($sformatf("context done for connection %0d, expected %0d", ctx_done_conn, c));
        // Every read of the ring issued before the write has been answered
        if (conns.exists(
                c
            ) && mem.open_in(
                conns[c].ctx.ring_base, 64'd1 << conns[c].ctx.ring_log2, written_at
            ) != 0)
          fail($sformatf(
               "connection %0d: context done with %0d reads of its ring open",
               c,
               mem.open_in(
                   conns[c].ctx.ring_base, 64'd1 << conns[c].ctx.ring_log2, written_at
               )
               ));
        read_watch.delete(c);
        kept.delete();
        if (expected.exists(c)) begin
          foreach (expected[c][i]) if (!expected[c][i].optional) kept.push_back(expected[c][i]);
          cancelled_seen += expected[c].size() - kept.size();
          expected[c] = kept;
        end
      end
    end
  end

  // PLACEMENT LOOKUP
  // Answers three cycles after each lookup. The ACK number of a connection
  // only grows, the window is random, and the match and known flags are
  // drawn with the percentages below. In echo mode the answer repeats the
  // grant's fields, so that steered checksums keep their targets.
  int              match_percent = 95;
  int              known_percent = 85;
  bit              answer_echo = 0;
  seq_t            place_ack                [int];
  logic      [1:0] lookup_pipe_valid = '0;
  conn_ref_t       lookup_pipe              [2];
  int              lookups = 0;
  conn_ref_t       lookup_ref               [int];
  int              returns_checked = 0;
  int              returns_skipped = 0;
  int              first_beats_together = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pipe_valid = '0;
      ack_answer_valid <= 1'b0;
    end else begin
      ack_answer_valid <= 1'b0;
      // A lookup seen at the end of cycle d is answered in cycle d + 3
      if (lookup_pipe_valid[1]) begin
        int c;
        answer_t a;
        tso_ack_answer_t port;
        c = int'(lookup_pipe[1].id);
        if (!place_ack.exists(c)) place_ack[c] = $urandom;
        place_ack[c] += 32'($urandom_range(overtake_on ? 1 : 0, 3000));
        a.match  = $urandom_range(99) < match_percent;
        a.known  = $urandom_range(99) < known_percent;
        a.ack    = place_ack[c];
        a.window = 16'($urandom);
        a.tag    = 4'($urandom);
        if (answer_echo && expected.exists(c) && expected[c].size() != 0) begin
          a.match  = 1;
          a.known  = 1;
          a.ack    = expected[c][0].grant.ack;
          a.window = expected[c][0].grant.window;
        end
        answers[c].push_back(a);
        returns[c].push_back(a);
        port        = '0;
        port.conn   = lookup_pipe[1];
        port.match  = a.match;
        port.known  = a.known;
        port.ack    = a.ack;
        port.window = a.window;
        port.tag    = a.tag;
        ack_answer       <= port;
        ack_answer_valid <= 1'b1;
      end
      if (lookup_pipe_valid[1]) lookup_ref[int'(lookup_pipe[1].id)] = lookup_pipe[1];
      lookup_pipe[1] = lookup_pipe[0];
      lookup_pipe[0] = ack_lookup;
      lookup_pipe_valid = {lookup_pipe_valid[0], ack_lookup_valid};
      if (ack_lookup_valid) lookups++;
    end
  end

  // Each return must be the next reported answer of its connection. The
  // pair drops the new-data return when both paths return in one cycle.
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready && out_beat.first && retx_out_valid && retx_out_ready
        && retx_out_beat.first)
      first_beats_together++;
    if (rst_n && ack_sent_valid && !overtake_on) begin
      int c;
      bit found;
      c = int'(ack_sent.conn.id);
      found = 0;
      while (!found && returns.exists(
          c
      ) && returns[c].size() != 0) begin
        answer_t a;
        a = returns[c].pop_front();
        if (!a.match) continue;
        if (a.ack == ack_sent.ack && a.tag == ack_sent.tag) found = 1;
        else returns_skipped++;
      end
      returns_checked++;
      if (!found)
        fail($sformatf(
             "connection %0d: ACK sent 0x%h tag %0d not answered", c, ack_sent.ack, ack_sent.tag));
    end
  end

  // READS AGAINST SND_UNA AND CONTEXT WRITES
  // A burst whose first beat lies wholly below a snd_una reported UnaToRead cycles
  // before it was taken must not be read, nor any burst of a ring rewritten
  // while the write is watched.
  localparam int UnaToRead = 8;
  localparam int UnaToFrame = 600;  // decision to first beat, with a frame streaming ahead

  seq_t   una_at          [int];
  longint una_cycle       [int];
  seq_t   una_reported    [int] [$];  // every snd_una reported since install
  seq_t   read_end        [int];  // sequence after the last burst taken
  bit     reuse_on = 0;  // the host writes ring bytes below each report again
  int     reads_below = 0;
  int     frames_trimmed = 0;

  function automatic int conn_of_address(longint unsigned address);
    int c;
    c = int'((address - RingArea) / RingSpacing);
    return conns.exists(
        c
    ) && address >= conns[c].ctx.ring_base &&
        address < conns[c].ctx.ring_base + (64'd1 << conns[c].ctx.ring_log2) ? c : -1;
  endfunction

  // Sequence number of the ring byte at address, the one nearest to snd_una
  function automatic seq_t seq_of_address(int c, longint unsigned address);
    seq_t offset;
    seq_t ring_mask;
    seq_t half;
    ring_mask = (32'd1 << conns[c].ctx.ring_log2) - 1;
    half = 32'd1 << (conns[c].ctx.ring_log2 - 1);
    offset = 32'(address - conns[c].ctx.ring_base);
    return una_at[c] + (((offset - (una_at[c] - conns[c].ctx.iss - 32'd1) + half) & ring_mask) - half);
  endfunction

  function automatic void check_read(axi_rd_req_t req);
    int   c;
    seq_t last;
    c = conn_of_address(req.addr);
    if (c < 0) return;
    if (una_at.exists(c)) read_end[c] = seq_of_address(c, req.addr + 64'(32 * (int'(req.len) + 1)));
    if (read_watch.exists(c) && cycle > read_watch[c])
      fail($sformatf(
           "connection %0d: read at 0x%h after the context write of cycle %0d",
           c,
           req.addr,
           read_watch[c]
           ));
    if (!una_at.exists(c) || cycle < una_cycle[c] + UnaToRead) return;
    last = seq_of_address(c, req.addr + 64'd31);
    if ($signed(una_at[c] - last) > 0) begin
      reads_below++;
      fail($sformatf(
           "connection %0d: burst at 0x%h, first beat ending at seq 0x%h, read, snd_una 0x%h reported at %0d",
           c,
           req.addr,
           last,
           una_at[c],
           una_cycle[c]
           ));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready) check_read(rd_req);
    if (rst_n && retx_rd_req_valid && retx_rd_req_ready) check_read(retx_rd_req);
  end

  // Reports snd_una of connection c. Expected segments that it passes whole
  // may still leave if they were decided before it. With reuse_on the host
  // writes the 64 KiB below it again, as it may once a completion has
  // reported it, and reads taken UnaToRead cycles later see the new bytes.
  task automatic report_una(int c, seq_t una);
    @(posedge clk);
    una_valid <= 1'b1;
    una_conn  <= '{id: conn_id_t'(c), gen: conns[c].ctx.gen};
    una_seq   <= una;
    una_at[c] = una;
    una_cycle[c] = cycle;
    una_reported[c].push_back(una);
    if (reuse_on) begin
      longint unsigned low;
      longint unsigned ring_end;
      low = ring_address(c, una - 32'd65536);
      ring_end = conns[c].ctx.ring_base + (64'd1 << conns[c].ctx.ring_log2);
      if (low + 65536 <= ring_end) begin
        mem.reuse(low, 65536, mem.cycle + UnaToRead);
      end else begin
        mem.reuse(low, ring_end - low, mem.cycle + UnaToRead);
        mem.reuse(conns[c].ctx.ring_base, 65536 - (ring_end - low), mem.cycle + UnaToRead);
      end
    end
    foreach (expected[c][i]) begin
      if ($signed(una - (expected[c][i].seq + 32'(expected[c][i].length))) >= 0)
        expected[c][i].optional = 1;
    end
    if ($signed(una - conns[c].sent_next) > 0) conns[c].sent_next = una;
    @(posedge clk);
    una_valid <= 1'b0;
  endtask

  // SEGMENTS SENT
  // One record per frame started on either output, in first-beat order,
  // new data first when both start in one cycle. The fields come from the
  // frame once it has been parsed.
  typedef struct {
    bit        filled;
    conn_ref_t conn;
    seq_t      seq;
    seq_t      seq_end;
    bit        retransmit;
  } start_t;

  start_t    start_want                                                        [$];
  tso_sent_t start_seen                                                        [$];
  int        start_base = 0;  // index of start_want[0] since the last reset
  int        start_open                                                        [2];
  int        starts_checked = 0;
  int        starts_reset = 0;  // frames started whose records a reset dropped
  int        sent_ready_percent = 70;

  always @(posedge clk) begin
    if (!rst_n) begin
      starts_reset += start_want.size();
      start_want.delete();
      start_seen.delete();
      start_base = 0;
      seg_sent_ready <= 1'b0;
    end else begin
      if (out_valid && out_ready && out_beat.first) begin
        start_open[0] = start_base + start_want.size();
        start_want.push_back('{filled: 0, conn: '0, seq: '0, seq_end: '0, retransmit: 0});
      end
      if (retx_out_valid && retx_out_ready && retx_out_beat.first) begin
        start_open[1] = start_base + start_want.size();
        start_want.push_back('{filled: 0, conn: '0, seq: '0, seq_end: '0, retransmit: 1});
      end
      if (seg_sent_valid && seg_sent_ready) start_seen.push_back(seg_sent);
      seg_sent_ready <= $urandom_range(99) < sent_ready_percent;
    end
  end

  function automatic void fill_start(bit on_retx, conn_ref_t conn, seq_t seq, int payload);
    int i;
    i = start_open[on_retx] - start_base;
    if (i < 0 || i >= start_want.size()) return;
    start_want[i].filled  = 1;
    start_want[i].conn    = conn;
    start_want[i].seq     = seq;
    start_want[i].seq_end = seq + 32'(payload);
  endfunction

  always @(negedge clk) begin
    while (start_seen.size() != 0 && start_want.size() != 0 && start_want[0].filled) begin
      start_t    want;
      tso_sent_t seen;
      want = start_want.pop_front();
      seen = start_seen.pop_front();
      start_base++;
      starts_checked++;
      if (seen.conn != want.conn || seen.seq != want.seq || seen.seq_end != want.seq_end
          || seen.retransmit != want.retransmit)
        fail($sformatf(
             "segment sent: connection %0d gen %0d seq 0x%h to 0x%h retransmit %0d, expected %0d gen %0d 0x%h to 0x%h retransmit %0d",
             seen.conn.id,
             seen.conn.gen,
             seen.seq,
             seen.seq_end,
             seen.retransmit,
             want.conn.id,
             want.conn.gen,
             want.seq,
             want.seq_end,
             want.retransmit
             ));
    end
    if (start_seen.size() > start_want.size())
      fail($sformatf("%0d segment records without a frame started", start_seen.size()));
  end



  // LATENCY PROBES
  longint grant_cycle = 0;
  longint request_cycle = 0;
  longint data_cycle = 0;
  longint start_cycle = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant_valid && grant_ready) grant_cycle = cycle;
      if (rd_req_valid && rd_req_ready) request_cycle = cycle;
      if (rd_rsp_valid) data_cycle = cycle;
      if (out_valid && out_beat.first && start_cycle < data_cycle) start_cycle = cycle;
    end
  end

  // HEADER MODEL
  function automatic int l2_length(ack_template_t tpl);
    return 14 + 4 * int'(tpl.vlan_count);
  endfunction

  function automatic int tcp_length(ack_template_t tpl);
    return tpl.ts_on ? 32 : 20;
  endfunction

  function automatic void push16(ref byte_q_t q, input logic [15:0] value);
    q.push_back(value[15:8]);
    q.push_back(value[7:0]);
  endfunction

  function automatic void push32(ref byte_q_t q, input logic [31:0] value);
    push16(q, value[31:16]);
    push16(q, value[15:0]);
  endfunction

  function automatic longint unsigned ring_address_of(tso_ctx_t ctx, seq_t seq);
    longint unsigned offset;
    offset = 64'(seq - ctx.iss - 32'd1) & ((64'd1 << ctx.ring_log2) - 1);
    return ctx.ring_base + offset;
  endfunction

  function automatic longint unsigned ring_address(int c, seq_t seq);
    return ring_address_of(conns[c].ctx, seq);
  endfunction

  // Whole expected frame, checksums by full summing
  function automatic void build_frame(int c, expect_t e, ref byte_q_t q);
    ack_template_t         tpl;
    int                    l3;
    int                    l4;
    int                    tcp_bytes;
    logic          [127:0] local_addr;
    logic          [127:0] remote_addr;
    logic          [ 15:0] sum;
    byte_q_t               pseudo;
    tpl = e.tpl;
    q.delete();
    tcp_bytes = tcp_length(tpl);
    for (int i = 5; i >= 0; i--) q.push_back(tpl.peer_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) q.push_back(tpl.local_mac[8*i+:8]);
    if (tpl.vlan_count >= 1) begin
      push16(q, tpl.outer_tpid);
      push16(q, tpl.outer_tci);
    end
    if (tpl.vlan_count == 2) begin
      push16(q, tpl.inner_tpid);
      push16(q, tpl.inner_tci);
    end
    push16(q, tpl.ipv6 ? 16'h86DD : 16'h0800);
    l3 = q.size();
    local_addr = tpl.ipv6 ? tpl.local_addr : {96'b0, tpl.local_addr[31:0]};
    remote_addr = tpl.ipv6 ? tpl.remote_addr : {96'b0, tpl.remote_addr[31:0]};
    if (tpl.ipv6) begin
      push32(q, {4'h6, tpl.traffic_class, tpl.flow_label});
      push16(q, 16'(tcp_bytes + e.length));
      q.push_back(8'd6);
      q.push_back(tpl.hop_limit);
      for (int i = 15; i >= 0; i--) q.push_back(local_addr[8*i+:8]);
      for (int i = 15; i >= 0; i--) q.push_back(remote_addr[8*i+:8]);
    end else begin
      q.push_back(8'h45);
      q.push_back(tpl.traffic_class);
      push16(q, 16'(20 + tcp_bytes + e.length));
      push16(q, e.ip_id);
      push16(q, 16'h4000);
      q.push_back(tpl.hop_limit);
      q.push_back(8'd6);
      push16(q, 16'h0);
      push32(q, local_addr[31:0]);
      push32(q, remote_addr[31:0]);
      sum = csum_bytes(q, l3, l3 + 20);
      q[l3+10] = ~sum[15:8];
      q[l3+11] = ~sum[7:0];
    end
    l4 = q.size();
    push16(q, tpl.local_port);
    push16(q, tpl.remote_port);
    push32(q, e.seq);
    push32(q, e.grant.ack);
    q.push_back(8'(tcp_bytes / 4) << 4);
    q.push_back(e.psh ? 8'h18 : 8'h10);
    push16(q, e.grant.window);
    push16(q, 16'h0);
    push16(q, 16'h0);
    if (tpl.ts_on) begin
      push32(q, 32'h0101080A);
      push32(q, e.grant.ts_val);
      push32(q, e.grant.ts_ecr);
    end
    for (int i = 0; i < e.length; i++)
    q.push_back(mem.host_byte(ring_address_of(e.ctx, e.seq + 32'(i))));
    // Pseudo-header
    for (int i = 15; i >= 0; i--) pseudo.push_back(local_addr[8*i+:8]);
    for (int i = 15; i >= 0; i--) pseudo.push_back(remote_addr[8*i+:8]);
    push16(pseudo, 16'd6);
    push16(pseudo, 16'(tcp_bytes + e.length));
    sum = csum_bytes(q, l4, q.size(), csum_bytes(pseudo, 0, pseudo.size()));
    q[l4+16] = ~sum[15:8];
    q[l4+17] = ~sum[7:0];
  endfunction

  // FRAME CHECKER
  // The frame is parsed on its own first: tags by TPID, IP version,
  // lengths and both checksums summed over the received bytes.
  function automatic int get16(ref byte_q_t q, input int offset);
    return (int'(q[offset]) << 8) | int'(q[offset+1]);
  endfunction

  function automatic logic [31:0] get32(ref byte_q_t q, input int offset);
    return {q[offset], q[offset+1], q[offset+2], q[offset+3]};
  endfunction

  // Offset of the IP header, behind the tags
  function automatic int frame_l3(ref byte_q_t q);
    int l3;
    int ether;
    l3 = 12;
    ether = get16(q, l3);
    while (ether == 'h8100 || ether == 'h88A8 || ether == 'h9100) begin
      l3 += 4;
      ether = get16(q, l3);
    end
    return l3 + 2;
  endfunction

  // Offset of the TCP header, or -1 for a frame that is not IP
  function automatic int frame_l4(ref byte_q_t q);
    int l3;
    l3 = frame_l3(q);
    if (get16(q, l3 - 2) == 'h86DD) return l3 + 40;
    if (get16(q, l3 - 2) == 'h0800) return l3 + 20;
    return -1;
  endfunction

  function automatic int frame_conn(ref byte_q_t q);
    int l4;
    l4 = frame_l4(q);
    return l4 < 0 ? -1 : get16(q, l4) - PortBase;
  endfunction

  // True when a frame at seq is segment e, whole or from a report inside it
  function automatic bit starts_inside(int c, expect_t e, seq_t seq);
    if (seq == e.seq) return 1;
    if ($signed(seq - e.seq) < 0 || $signed(e.seq + 32'(e.length) - seq) <= 0) return 0;
    foreach (una_reported[c][i]) if (una_reported[c][i] == seq) return 1;
    return 0;
  endfunction

  // True when a report of connection c fell inside segment e
  function automatic bit reported_inside(int c, expect_t e);
    foreach (una_reported[c][i]) begin
      seq_t una;
      una = una_reported[c][i];
      if ($signed(una - e.seq) > 0 && $signed(e.seq + 32'(e.length) - una) > 0) return 1;
    end
    return 0;
  endfunction

  function automatic void check_frame(ref byte_q_t q, input port_t port, input bit on_retx = 0);
    int             l3;
    int             l4;
    int             ether;
    int             c;
    int             tcp_bytes;
    int             payload;
    int             total;
    bit             ipv6;
    logic    [15:0] sum;
    byte_q_t        pseudo;
    byte_q_t        want;
    expect_t        e;
    seq_t           seq;
    bit             psh;

    l3 = 12;
    ether = get16(q, l3);
    while (ether == 'h8100 || ether == 'h88A8 || ether == 'h9100) begin
      l3 += 4;
      ether = get16(q, l3);
    end
    l3 += 2;
    ipv6 = ether == 'h86DD;
    if (!ipv6 && ether != 'h0800) begin
      fail($sformatf("frame of %0d bytes with ethertype 0x%h", q.size(), ether));
      return;
    end
    if (ipv6) begin
      total = get16(q, l3 + 4) + 40;
      l4 = l3 + 40;
    end else begin
      total = get16(q, l3 + 2);
      l4 = l3 + 20;
      sum = csum_bytes(q, l3, l3 + 20);
      if (sum != 16'hFFFF) fail($sformatf("IPv4 header sums to 0x%h", sum));
    end
    if (l3 + total != q.size()) begin
      fail($sformatf("IP length %0d at offset %0d in a frame of %0d bytes", total, l3, q.size()));
      return;
    end
    c = get16(q, l4) - PortBase;
    sent_conn_want[on_retx].push_back(c);
    if (!conns.exists(c)) begin
      fail($sformatf("frame from unknown port %0d", c + PortBase));
      return;
    end
    if (retx_conn.exists(c) != on_retx)
      fail($sformatf(
           "connection %0d: frame on the %s output", c, on_retx ? "retransmission" : "new-data"));
    tcp_bytes = int'(q[l4+12] >> 4) * 4;
    payload = q.size() - l4 - tcp_bytes;
    seq = get32(q, l4 + 4);
    psh = q[l4+13][3];

    for (int i = 0; i < 16; i++)
    pseudo.push_back(ipv6 ? q[l3+8+i] : (i < 12 ? 8'h00 : q[l3+12+i-12]));
    for (int i = 0; i < 16; i++)
    pseudo.push_back(ipv6 ? q[l3+24+i] : (i < 12 ? 8'h00 : q[l3+16+i-12]));
    push16(pseudo, 16'd6);
    push16(pseudo, 16'(q.size() - l4));
    sum = csum_bytes(q, l4, q.size(), csum_bytes(pseudo, 0, pseudo.size()));
    if (sum != 16'hFFFF)
      fail($sformatf("connection %0d seq 0x%h: TCP segment sums to 0x%h", c, seq, sum));

    if (expected[c].size() == 0) begin
      fail($sformatf("connection %0d: unexpected frame seq 0x%h", c, seq));
      return;
    end
    while (expected[c].size() > 1 && expected[c][0].optional
           && !starts_inside(c, expected[c][0], seq)) begin
      void'(expected[c].pop_front());
      cancelled_seen++;
    end
    e = expected[c].pop_front();
    // A segment that a report entered while its bytes at the report were
    // still to be read starts at that report
    if (seq != e.seq && starts_inside(c, e, seq)) begin
      e.length  = e.length - int'(seq - e.seq);
      e.seq     = seq;
      e.trimmed = 1;
      frames_trimmed++;
    end
    if (!answers.exists(c) || answers[c].size() == 0) begin
      fail($sformatf("connection %0d seq 0x%h: frame without a placement lookup", c, seq));
    end else begin
      answer_t a;
      a = answers[c].pop_front();
      if (a.match) e.grant.ack = a.ack;
      if (a.match && a.known) e.grant.window = a.window;
      if (a.match && a.known) check_order(c, on_retx ? retx_frame_cycle : new_first_cycle, a);
    end
    if (e.error)
      fail($sformatf("connection %0d: segment 0x%h sent although its read failed", c, e.seq));
    // A segment that a report entered may overlap bytes already counted as sent
    if (seq != e.seq || !e.optional && (reported_inside(c, e) ? $signed(seq - conns[c].sent_next) > 0
                                                               : seq != conns[c].sent_next))
      fail($sformatf(
           "connection %0d: seq 0x%h, expected 0x%h, continuing from 0x%h",
           c,
           seq,
           e.seq,
           conns[c].sent_next
           ));
    if (payload != e.length || payload > int'(e.ctx.mss)
        || (!psh && !e.trimmed && payload != int'(e.ctx.mss)))
      fail($sformatf(
           "connection %0d: payload %0d, expected %0d, MSS %0d, PSH %0d",
           c,
           payload,
           e.length,
           e.ctx.mss,
           psh
           ));
    if (psh != e.psh) fail($sformatf("connection %0d seq 0x%h: PSH %0d", c, seq, psh));
    if (port != e.tpl.port) fail($sformatf("connection %0d: port %0d", c, port));
    if (!e.optional && $signed(seq + 32'(payload) - conns[c].sent_next) > 0)
      conns[c].sent_next = seq + 32'(payload);
    conns[c].frames++;

    fill_start(on_retx, e.grant.conn, seq, payload);
    check_front(c, on_retx, seq, payload);
    if (una_at.exists(
            c
        ) && $signed(
            una_at[c] - (seq + 32'(payload))
        ) >= 0 && (on_retx ? retx_frame_cycle : new_first_cycle) > una_cycle[c] + UnaToFrame)
      fail($sformatf(
           "connection %0d: segment 0x%h to 0x%h sent, snd_una 0x%h reported at %0d",
           c,
           seq,
           seq + 32'(payload),
           una_at[c],
           una_cycle[c]
           ));
    check_departure(c, on_retx, e.grant.ack, e.grant.window);
    build_frame(c, e, want);
    if (want.size() != q.size()) begin
      fail($sformatf(
           "connection %0d seq 0x%h: %0d bytes, expected %0d", c, seq, q.size(), want.size()));
    end else begin
      for (int i = 0; i < q.size(); i++) begin
        if (q[i] != want[i]) begin
          fail($sformatf(
               "connection %0d seq 0x%h: byte %0d is 0x%h, expected 0x%h (header %0d bytes)",
               c,
               seq,
               i,
               q[i],
               want[i],
               l4 + tcp_bytes
               ));
          break;
        end
      end
    end
    frames_checked++;
    payload_checked += payload;
  endfunction

  // FRAME SINK
  byte_q_t collected;
  bit      in_frame = 0;
  port_t   frame_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_frame = 0;
      collected.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (out_beat.first != !in_frame)
          fail($sformatf("first flag %0d inside frame %0d", out_beat.first, in_frame));
        if (out_beat.first) begin
          collected.delete();
          frame_port = out_beat.port;
          frames_started++;
          new_first_cycle = cycle;
          if (first_frame_cycle < 0) first_frame_cycle = cycle;
        end
        if (!out_beat.last && out_beat.bytes != 6'd32) fail("short beat inside a frame");
        if (out_beat.error) fail("error flag set");
        for (int i = 0; i < int'(out_beat.bytes); i++) collected.push_back(out_beat.data[8*i+:8]);
        in_frame = !out_beat.last;
        if (out_beat.last) begin
          last_frame_cycle = cycle;
          frame_bytes += collected.size();
          frames_measured++;
          if (overtake_on) check_overtake(collected, 0);
          else check_frame(collected, frame_port);
          mac_push(0, frame_conn(collected), new_first_cycle);
        end
      end
      if (in_frame && !out_valid) fail("gap inside a frame");
      out_ready_draw <= $urandom_range(99) < ready_percent;
    end
  end

  // FOUR 25G PORTS
  // Stand-in for the egress of the four-port build behind the new-data path.
  // Each port has a FIFO of 512 beats and drains 25 Gb/s of wire bytes (frame,
  // FCS, preamble and gap). A frame starts only while its port holds at most
  // 230 beats, and the frames behind it wait, as in the egress class queue.
  localparam int PortCount = 4;
  localparam real PortDrain = 25.0 / 8.0 / ClockGHz;  // wire bytes per cycle
  localparam real PortStartLimit = 230.0 * 32.0;

  bit   ports_on = 0;
  real  port_fill             [PortCount];
  real  port_drained          [PortCount];
  bit   port_stopped          [PortCount];
  bit   port_in_frame = 0;
  logic out_ready_draw = 1'b0;
  logic port_ready;

  // With port_stall the port also stops inside a frame, as an egress port
  // FIFO that has filled does.
  bit   port_stall = 0;

  always @*
    port_ready = (port_in_frame && !port_stall) || port_fill[out_beat.port] <= PortStartLimit;

  assign out_ready = ports_on ? port_ready : overtake_on ? overtake_pick_q == 0 : out_ready_draw;
  assign retx_out_ready = overtake_on ? overtake_pick_q == 1 : retx_ready_draw;

  always @(posedge clk) begin
    if (!rst_n || !ports_on) begin
      port_in_frame <= 1'b0;
    end else begin
      for (int p = 0; p < PortCount; p++) begin
        real fill;
        real step;
        fill = port_fill[p];
        step = port_stopped[p] ? 0.0 : fill < PortDrain ? fill : PortDrain;
        if (out_valid && out_ready && int'(out_beat.port) == p)
          fill += real'(out_beat.bytes) + (out_beat.last ? 24.0 : 0.0);
        port_fill[p] <= fill - step;
        port_drained[p] <= port_drained[p] + step;
      end
      if (out_valid && out_ready) port_in_frame <= !out_beat.last;
    end
  end

  // RETRANSMISSION FRAME SINK
  byte_q_t retx_collected;
  bit      retx_in_frame = 0;
  port_t   retx_frame_port;

  always @(posedge clk) begin
    if (!rst_n) begin
      retx_in_frame = 0;
      retx_collected.delete();
    end else begin
      if (retx_out_valid && retx_out_ready) begin
        if (retx_out_beat.first != !retx_in_frame)
          fail($sformatf(
               "retransmission first flag %0d inside frame %0d", retx_out_beat.first, retx_in_frame
               ));
        if (retx_out_beat.first) begin
          retx_collected.delete();
          retx_frame_port = retx_out_beat.port;
          frames_started++;
          retx_frame_cycle = cycle;
        end
        if (!retx_out_beat.last && retx_out_beat.bytes != 6'd32) fail("short beat inside a frame");
        if (retx_out_beat.error) fail("error flag set");
        for (int i = 0; i < int'(retx_out_beat.bytes); i++)
        retx_collected.push_back(retx_out_beat.data[8*i+:8]);
        retx_in_frame = !retx_out_beat.last;
        if (retx_out_beat.last) begin
          if (overtake_on) check_overtake(retx_collected, 1);
          else check_frame(retx_collected, retx_frame_port, 1);
          mac_push(1, frame_conn(retx_collected), retx_frame_cycle);
        end
      end
      if (retx_in_frame && !retx_out_valid) fail("gap inside a retransmission frame");
      retx_ready_draw <= $urandom_range(99) < ready_percent;
    end
  end

  // ORDER WITH PURE ACKS
  // The bench stands in for the ACK generator's queue head. It offers pure
  // ACKs of connections with frames in flight, each older than every answer
  // still to come, and issues one as the generator would. A frame must not
  // start after a pure ACK of its connection with a newer answer was issued.
  typedef struct {
    longint      cycle;
    seq_t        ack;
    logic [15:0] window;
  } issued_t;

  bit               order_on = 0;
  bit               order_seen_valid = 0;
  conn_ref_t        order_seen_conn;
  seq_t             order_seen_ack;
  logic      [15:0] order_seen_window;
  issued_t          order_issued         [int][$];
  int               order_issues = 0;
  int               order_holds = 0;
  int               order_checks = 0;

  function automatic bit answer_older(seq_t ack, logic [15:0] window, issued_t issued);
    seq_t ahead;
    ahead = issued.ack - ack;
    return ahead == '0 ? issued.window > window : !ahead[31];
  endfunction

  function automatic void check_order(int c, longint first, answer_t a);
    if (!order_issued.exists(c)) return;
    order_checks++;
    foreach (order_issued[c][i]) begin
      if (order_issued[c][i].cycle < first && answer_older(
              a.ack, a.window, order_issued[c][i]
          )) begin
        fail($sformatf(
             "connection %0d: frame with ACK 0x%h window 0x%h started at %0d after a pure ACK 0x%h window 0x%h issued at %0d",
             c,
             a.ack,
             a.window,
             first,
             order_issued[c][i].ack,
             order_issued[c][i].window,
             order_issued[c][i].cycle
             ));
        break;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
      order_seen_valid = 0;
    end else begin
      bit settled;
      bit issue;
      settled = order_seen_valid && order_seen_conn == order_conn && order_seen_ack == order_ack
                && order_seen_window == order_window;
      issue = order_valid && (!order_busy || settled && !order_hold);
      order_seen_valid = order_valid;
      order_seen_conn = order_conn;
      order_seen_ack = order_ack;
      order_seen_window = order_window;
      if (order_valid && !issue) order_holds++;
      if (issue) begin
        int c;
        c = int'(order_conn.id);
        order_issued[c].push_back('{cycle, order_ack, order_window});
        if (order_issued[c].size() > 32) void'(order_issued[c].pop_front());
        order_issues++;
      end
      if (issue || !order_valid) begin
        int candidates[$];
        order_valid <= 1'b0;
        if (order_on) begin
          foreach (answers[c])
          if (answers[c].size() != 0 && lookup_ref.exists(c)) candidates.push_back(c);
        end
        if (candidates.size() != 0 && $urandom_range(99) < 60) begin
          int c;
          c = candidates[$urandom_range(candidates.size()-1)];
          order_valid  <= 1'b1;
          order_conn   <= lookup_ref[c];
          order_ack    <= place_ack[c] - 32'($urandom_range(1, 3000));
          order_window <= 16'($urandom);
        end
      end
    end
  end

  // Every frame's values go to the ACK generator once its first beat is taken
  typedef struct {
    conn_ref_t   conn;
    seq_t        ack;
    logic [15:0] window;
  } departed_t;

  departed_t departures[2][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      departures[0].delete();
      departures[1].delete();
    end else begin
      for (int p = 0; p < 2; p++)
      if (departed_valid[p])
        departures[p].push_back('{departed_conn[p], departed_ack[p], departed_window[p]});
    end
  end

  function automatic void check_departure(int c, bit on_retx, seq_t ack, logic [15:0] window);
    departed_t d;
    if (departures[on_retx].size() == 0) begin
      fail($sformatf("connection %0d: frame without a departure record", c));
      return;
    end
    d = departures[on_retx].pop_front();
    if (int'(d.conn.id) != c || d.ack != ack || d.window != window)
      fail($sformatf(
           "connection %0d: departure record of connection %0d ACK 0x%h window 0x%h, frame ACK 0x%h window 0x%h",
           c,
           d.conn.id,
           d.ack,
           d.window,
           ack,
           window
           ));
  endfunction

  // OVERTAKING BETWEEN THE PATHS
  // The egress stand-in takes one frame at a time, retransmissions first, so
  // a frame decided later on the retransmission path passes new data that
  // waits. Answers only grow in this mode, so the ACK number and window of a
  // connection must never go back from one frame to the next.
  int          overtake_frames = 0;
  int          overtake_passes = 0;  // retransmissions started while new data waited
  seq_t        overtake_ack      [int];
  logic [15:0] overtake_window   [int];
  logic [31:0] overtake_ts       [int];
  int          overtake_raised = 0;  // frames whose TSval is above their grant's

  always @(posedge clk) begin
    if (!rst_n || !overtake_on) begin
      overtake_pick_q <= -1;
    end else begin
      bit taken;
      bit last;
      taken = overtake_pick_q == 0 ? out_valid && out_ready
              : overtake_pick_q == 1 ? retx_out_valid && retx_out_ready : 0;
      last = overtake_pick_q == 0 ? out_beat.last : retx_out_beat.last;
      if (taken && overtake_pick_q == 1 && retx_out_beat.first && out_valid) overtake_passes++;
      if (taken && !last) overtake_pick_q <= overtake_pick_q;
      else if ($urandom_range(99) >= ready_percent) overtake_pick_q <= -1;
      else if (retx_out_valid && !(taken && overtake_pick_q == 1)) overtake_pick_q <= 1;
      else if (out_valid && !(taken && overtake_pick_q == 0)) overtake_pick_q <= 0;
      else overtake_pick_q <= -1;
    end
  end

  function automatic void check_overtake(ref byte_q_t q, input bit on_retx);
    int          l4;
    int          c;
    logic [15:0] sum;
    byte_q_t     pseudo;
    seq_t        ack;
    logic [15:0] window;
    bit          ipv6;
    l4 = frame_l4(q);
    if (l4 < 0) begin
      fail($sformatf("frame of %0d bytes without IP", q.size()));
      return;
    end
    c = get16(q, l4) - PortBase;
    sent_conn_want[on_retx].push_back(c);
    ipv6 = get16(q, frame_l3(q) - 2) == 'h86DD;
    if (!ipv6) begin
      sum = csum_bytes(q, l4 - 20, l4);
      if (sum != 16'hFFFF) fail($sformatf("connection %0d: IPv4 header sums to 0x%h", c, sum));
    end
    for (int i = 0; i < 16; i++) pseudo.push_back(ipv6 ? q[l4-32+i] : (i < 12 ? 8'h00 : q[l4-8+i-12]));
    for (int i = 0; i < 16; i++) pseudo.push_back(ipv6 ? q[l4-16+i] : (i < 12 ? 8'h00 : q[l4-4+i-12]));
    push16(pseudo, 16'd6);
    push16(pseudo, 16'(q.size() - l4));
    sum = csum_bytes(q, l4, q.size(), csum_bytes(pseudo, 0, pseudo.size()));
    if (sum != 16'hFFFF) fail($sformatf("connection %0d: TCP segment sums to 0x%h", c, sum));
    ack = get32(q, l4 + 8);
    window = 16'(get16(q, l4 + 14));
    if (overtake_ack.exists(c) && answer_older(ack, window, '{0, overtake_ack[c], overtake_window[c]}))
      fail($sformatf(
           "connection %0d: %s frame with ACK 0x%h window 0x%h after ACK 0x%h window 0x%h",
           c,
           on_retx ? "retransmission" : "new-data",
           ack,
           window,
           overtake_ack[c],
           overtake_window[c]
           ));
    overtake_ack[c] = ack;
    overtake_window[c] = window;
    // RFC 7323 section 5.3: the peer drops a segment whose TSval is below one it has seen
    if (int'(q[l4+12] >> 4) == 8 && get32(q, l4 + 20) == 32'h0101080A) begin
      logic [31:0] ts;
      ts = get32(q, l4 + 24);
      if (overtake_ts.exists(c) && $signed(ts - overtake_ts[c]) < 0)
        fail($sformatf(
             "connection %0d: %s frame with TSval 0x%h after TSval 0x%h",
             c,
             on_retx ? "retransmission" : "new-data",
             ts,
             overtake_ts[c]
             ));
      if (overtake_ts.exists(c) && ts == overtake_ts[c]) overtake_raised++;
      overtake_ts[c] = ts;
    end
    check_departure(c, on_retx, ack, window);
    // Grants of this phase expect no frames, so the record is checked
    // against the frame it describes
    fill_start(on_retx, '{gen: conns[c].ctx.gen, id: conn_id_t'(c)}, get32(q, l4 + 4),
               q.size() - l4 - int'(q[l4+12] >> 4) * 4);
    overtake_frames++;
  endfunction

  // ERROR SINK
  always @(posedge clk) begin
    if (rst_n && err_valid && err_ready) begin
      int c;
      int first;
      c = int'(err.conn.id);
      errors_reported++;
      first = -1;
      if (conns.exists(c)) begin
        foreach (expected[c][i]) begin
          if (first < 0 && expected[c][i].error) first = i;
        end
      end
      if (first < 0) begin
        fail($sformatf("read error reported for connection %0d seq 0x%h, none expected", c, err.seq
             ));
      end else begin
        if (err.seq != expected[c][first].seq || err.conn.gen != conns[c].ctx.gen
            || err.resp != axi_resp_e'(expected[c][first].resp))
          fail($sformatf(
               "connection %0d: error at 0x%h gen %0d resp %0d, expected 0x%h gen %0d resp %0d",
               c,
               err.seq,
               err.conn.gen,
               err.resp,
               expected[c][first].seq,
               conns[c].ctx.gen,
               expected[c][first].resp
               ));
        while (expected[c].size() > first) void'(expected[c].pop_back());
        conns[c].paused   = 1;
        conns[c].next_seq = err.seq;
      end
    end
  end

  // STIMULUS
  function automatic logic [15:0] random_tpid();
    int pick = $urandom_range(2);
    return pick == 0 ? 16'h8100 : pick == 1 ? 16'h88A8 : 16'h9100;
  endfunction

  function automatic ack_template_t random_template(int c, bit ipv6, int tags, bit ts_on);
    ack_template_t tpl;
    tpl.gen           = gen_t'($urandom);
    tpl.port          = port_t'($urandom);
    tpl.peer_mac      = {$urandom, $urandom};
    tpl.local_mac     = {$urandom, $urandom};
    tpl.vlan_count    = 2'(tags);
    tpl.outer_tpid    = random_tpid();
    tpl.outer_tci     = 16'($urandom);
    tpl.inner_tpid    = 16'h8100;
    tpl.inner_tci     = 16'($urandom);
    tpl.ipv6          = ipv6;
    tpl.hop_limit     = 8'($urandom);
    tpl.traffic_class = 8'($urandom);
    tpl.flow_label    = 20'($urandom);
    tpl.remote_addr   = {$urandom, $urandom, $urandom, $urandom};
    tpl.local_addr    = {$urandom, $urandom, $urandom, $urandom};
    tpl.remote_port   = 16'($urandom);
    tpl.local_port    = 16'(PortBase + c);
    tpl.ts_on         = ts_on;
    tpl.sack_ok       = 1'($urandom);
    return tpl;
  endfunction

  task automatic write_context(int c);
    @(posedge clk);
    ctx_valid <= 1'b1;
    ctx_conn  <= conn_id_t'(c);
    ctx_data  <= conns[c].ctx;
    do @(posedge clk); while (!ctx_ready);
    ctx_valid <= 1'b0;
  endtask

  // Installs connection c with a fresh ring position and template
  task automatic install(int c, bit ipv6, int tags, bit ts_on, int mss, int ring_log2, int fill,
                         int start_offset = -1, int gen = -1);
    conn_t entry;
    entry.tpl = random_template(c, ipv6, tags, ts_on);
    if (gen >= 0) entry.tpl.gen = gen_t'(gen);
    entry.ctx.gen       = entry.tpl.gen;
    entry.ctx.ring_base = RingArea + 64'(c) * RingSpacing;
    entry.ctx.ring_log2 = 5'(ring_log2);
    entry.ctx.iss       = $urandom;
    entry.ctx.mss       = 16'(mss);
    entry.fill          = fill;
    if (start_offset < 0) start_offset = $urandom_range((1 << ring_log2) - 1);
    entry.next_seq  = entry.ctx.iss + 32'd1 + 32'(start_offset);
    entry.sent_next = entry.next_seq;
    entry.paused    = 0;
    entry.frames    = 0;
    conns[c]        = entry;
    expected[c]     = {};
    una_at.delete(c);
    una_cycle.delete(c);
    una_reported.delete(c);
    read_end.delete(c);
    foreach (mem.regions[i]) if (mem.regions[i].base == entry.ctx.ring_base) mem.regions.delete(i);
    mem.regions.push_back('{entry.ctx.ring_base, 64'd1 << ring_log2, fill});
    write_context(c);
  endtask

  // Transmit resume from the command path at the connection's next byte.
  // Grants checked from the next cycle on see it.
  task automatic resume(int c);
    @(posedge clk);
    resume_valid <= 1'b1;
    resume_conn  <= conn_id_t'(c);
    resume_seq   <= conns[c].next_seq;
    @(posedge clk);
    resume_valid <= 1'b0;
    conns[c].paused = 0;
  endtask

  // Expected segments of one grant. A segment fails when any beat that
  // holds one of its bytes is answered with an error.
  // A grant whose first skip bytes were acknowledged before the unit took it
  // is sent from the first byte after them, and one acknowledged whole sends
  // nothing.
  function automatic void add_grant(int c, int length, bit produce = 1, gen_t gen_offset = '0,
                                    int seq_offset = 0, int window = -1, int ip_id = -1,
                                    int skip = 0);
    if (retx_conn.exists(c)) begin
      add_grant_to(retx_todo, c, length, produce, gen_offset, seq_offset, window, ip_id, skip);
    end else begin
      add_grant_to(grant_todo, c, length, produce, gen_offset, seq_offset, window, ip_id, skip);
    end
  endfunction

  logic [31:0] ts_of[int];  // TSval of the connection's next grant

  function automatic void add_grant_to(ref tso_grant_t todo[$], input int c, int length,
                                       bit produce, gen_t gen_offset, int seq_offset, int window,
                                       int ip_id, int skip);
    tso_grant_t g;
    int         mss;
    int         done;
    int         index;
    g.conn.id = conn_id_t'(c);
    g.conn.gen = conns[c].ctx.gen + gen_offset;
    g.seq = conns[c].next_seq + 32'(seq_offset);
    g.length = GrantLenBits'(length);
    g.ack = $urandom;
    g.window = window < 0 ? 16'($urandom) : 16'(window);
    // A connection keeps one TSval, which no frame can raise, except in the
    // overtake phase, where it grows by grant as the connection pipeline
    // would make it. The draw stays so that other phases see the same stimulus.
    g.ts_val = $urandom;
    if (!ts_of.exists(c)) ts_of[c] = 32'(c) * 32'h9e37_79b9;
    if (overtake_on) ts_of[c] += 32'($urandom_range(0, 2));
    g.ts_val = ts_of[c];
    g.ts_ecr = $urandom;
    g.ip_id = ip_id < 0 ? 16'($urandom) : 16'(ip_id);
    todo.push_back(g);
    if (!produce) return;
    mss   = int'(conns[c].ctx.mss);
    done  = skip;
    index = 0;
    while (done < length) begin
      expect_t e;
      e.seq    = g.seq + 32'(done);
      e.length = length - done > mss ? mss : length - done;
      e.psh    = done + e.length == length;
      e.ip_id  = g.ip_id + 16'(index);
      e.grant  = g;
      e.error  = 0;
      e.resp   = 2'b00;
      e.tpl    = conns[c].tpl;
      e.ctx    = conns[c].ctx;
      e.optional = 0;
      e.trimmed = 0;
      if (mem.error_beats.size() != 0) begin
        int b;
        b = 0;
        while (b < e.length) begin
          longint unsigned address;
          address = ring_address(c, e.seq + 32'(b));
          if (mem.error_beats.exists(address & ~64'd31) && !e.error) begin
            e.error = 1;
            e.resp  = mem.error_beats[address&~64'd31];
          end
          b += 32 - int'(address % 32);
        end
      end
      expected[c].push_back(e);
      done += e.length;
      index++;
    end
    conns[c].next_seq = g.seq + 32'(length);
  endfunction

  function automatic int pending_frames();
    int count;
    count = 0;
    foreach (expected[c]) foreach (expected[c][i]) count += int'(!expected[c][i].optional);
    return count;
  endfunction

  task automatic wait_drained(string phase);
    longint start;
    start = cycle;
    while ((grant_todo.size() != 0 || retx_todo.size() != 0 || pending_frames() != 0 || grant_valid
            || retx_grant_valid) && cycle - start < PhaseLimit)
      @(posedge clk);
    repeat (200) @(posedge clk);
    foreach (expected[c]) begin
      while (expected[c].size() != 0 && expected[c][0].optional) begin
        void'(expected[c].pop_front());
        cancelled_seen++;
      end
    end
    // Both paths have sent everything, so every context write has had its pulse
    if (ctx_written.size() != 0)
      fail($sformatf("%s: %0d context writes without a done pulse", phase, ctx_written.size()));
    if (grant_todo.size() != 0 || retx_todo.size() != 0 || pending_frames() != 0) begin
      fail($sformatf(
           "%s: %0d grants not taken, %0d frames missing",
           phase,
           grant_todo.size() + retx_todo.size(),
           pending_frames()
           ));
      foreach (expected[c]) begin
        if (expected[c].size() != 0)
          $display(
              "  connection %0d: next 0x%h, %0d segments", c, expected[c][0].seq, expected[c].size()
          );
      end
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    grant_todo.delete();
    answers.delete();
    returns.delete();
    retx_todo.delete();
    ctx_written.delete();
    ctx_written_cycle.delete();
    ctx_written_at.delete();
    read_watch.delete();
    foreach (expected[c]) expected[c].delete();
    foreach (sent_conn_seen[p]) sent_conn_seen[p].delete();
    foreach (sent_conn_want[p]) sent_conn_want[p].delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_traffic(int ready, int tpl_ready_pct, int ar_ready, int r_valid, int latency,
                             int extra);
    ready_percent     = ready;
    tpl_percent       = tpl_ready_pct;
    mem.ready_percent = ar_ready;
    mem.valid_percent = r_valid;
    mem.latency       = latency;
    mem.extra_max     = extra;
  endtask

  // PHASES
  // One 400-byte grant into an idle unit, one burst of 13 beats
  task automatic phase_latency();
    $display("phase latency");
    set_traffic(100, 100, 100, 100, 533, 0);
    install(70, 0, 0, 1, 1460, 16, 0, 0);
    repeat (10) @(posedge clk);
    add_grant(70, 400);
    wait_drained("latency");
    $display(
        "  grant taken to read request taken %0d cycles, last read beat to first frame beat %0d cycles",
        request_cycle - grant_cycle, start_cycle - data_cycle);
    if (request_cycle - grant_cycle > GrantToRead || start_cycle - data_cycle > DataToFrame)
      fail("latency above the documented figures");
  endtask

  task automatic phase_sweep();
    int c;
    int lengths[6];
    $display("phase sweep");
    set_traffic(80, 70, 90, 95, 533, 64);
    c = 0;
    for (int ipv6 = 0; ipv6 < 2; ipv6++) begin
      for (int tags = 0; tags < 3; tags++) begin
        for (int ts_on = 0; ts_on < 2; ts_on++) begin
          install(c, ipv6[0], tags, ts_on[0], c % 3 == 0 ? 1460 : c % 3 == 1 ? 512 : 8920, 16,
                  c % 4 == 3 ? 1 : 0);
          lengths = '{
              1,
              63,
              int'(conns[c].ctx.mss) - 1,
              int'(conns[c].ctx.mss),
              int'(conns[c].ctx.mss) + 1,
              2 * int'(conns[c].ctx.mss) + 17
          };
          foreach (lengths[i]) add_grant(c, lengths[i]);
          c++;
        end
      end
    end
    wait_drained("sweep");
  endtask

  task automatic phase_rings();
    $display("phase rings");
    set_traffic(90, 90, 100, 100, 533, 32);
    // Ring wrap in a 4 KiB ring, starting on an odd lane
    install(20, 0, 0, 1, 1460, 12, 0, 4096 - 1001);
    add_grant(20, 3000);
    // Page splits in a 64 KiB ring
    install(21, 1, 1, 1, 1460, 16, 0, 4000);
    add_grant(21, 9000);
    // The largest grant, across the end of a 64 KiB ring
    install(22, 0, 2, 0, 8920, 16, 0, 65536 - 7);
    add_grant(22, 65536);
    // Ones everywhere, so the payload sums fold over and over
    install(23, 0, 0, 0, 1448, 14, 1, 3);
    add_grant(23, 12000);
    // All-zero payload
    install(24, 1, 0, 0, 1440, 13, 2, 5);
    add_grant(24, 5000);
    wait_drained("rings");
  endtask

  task automatic phase_random(int grants, int conn_count);
    $display("phase random");
    order_on = 1;
    set_traffic(30 + $urandom_range(70), 70, 80, 90, 533, 300);
    grant_gap_percent = 20;
    for (int c = 30; c < 30 + conn_count; c++) begin
      int mss;
      // The last two send on the retransmission path
      if (c >= 28 + conn_count) retx_conn[c] = 1;
      mss = $urandom_range(1) ? 1460 : $urandom_range(MinMss, MaxMss);
      install(c, 1'($urandom), $urandom_range(2), 1'($urandom), mss, $urandom_range(12, 18),
              $urandom_range(99) < 10 ? 1 : 0);
    end
    for (int i = 0; i < grants; i++) begin
      int c;
      int ring;
      int pick;
      int length;
      c = 30 + $urandom_range(conn_count - 1);
      ring = 1 << conns[c].ctx.ring_log2;
      pick = $urandom_range(99);
      if (pick < 30) length = $urandom_range(1, 2 * int'(conns[c].ctx.mss));
      else if (pick < 90) length = $urandom_range(1, 16384);
      else length = $urandom_range(1, 65536);
      if (length > ring) length = ring;
      add_grant(c, length);
    end
    wait_drained("random");
    grant_gap_percent = 0;
    order_on = 0;
    $display("pure ACKs: %0d issued, %0d cycles held, %0d frames checked", order_issues,
             order_holds, order_checks);
    if (order_issues == 0 || order_holds == 0 || order_checks == 0)
      fail("pure ACK order not exercised");
  endtask

  // A retransmission granted behind 1 MiB of new data leaves after one read latency
  task automatic phase_retransmit();
    int     backlog;
    longint start;
    longint waited;
    $display("phase retransmit");
    set_traffic(100, 100, 100, 100, 533, 0);
    for (int c = 110; c < 114; c++) install(c, 0, 0, 1, 1460, 20, 0);
    retx_conn[114] = 1;
    install(114, 0, 1, 1, 1460, 16, 0);
    for (int i = 0; i < 16; i++) add_grant(110 + i % 4, 65536);
    repeat (3000) @(posedge clk);
    backlog = pending_frames();
    add_grant(114, 1460);
    start = cycle;
    while (retx_frame_cycle < start && cycle - start < PhaseLimit) @(posedge clk);
    waited = retx_frame_cycle - retx_taken_cycle;
    $display(
        "  retransmission taken to its first beat %0d cycles, %0d new-data frames queued ahead",
        waited, backlog);
    if (waited > RetxToFrame) fail($sformatf("retransmission waited %0d cycles", waited));
    if (pending_frames() < 100) fail("new data drained before the retransmission left");
    wait_drained("retransmit");
  endtask

  // Moves the connection's next byte to sequence number seq, keeping its ring position
  task automatic place_seq(int c, seq_t seq);
    seq_t offset;
    offset = (conns[c].next_seq - conns[c].ctx.iss - 32'd1) & ((32'd1 << conns[c].ctx.ring_log2) - 1);
    conns[c].ctx.iss = seq - 32'd1 - offset;
    conns[c].next_seq = seq;
    conns[c].sent_next = seq;
    write_context(c);
  endtask

  // One-segment grant whose window and IP ID are chosen so that the TCP and
  // IPv4 sums fold to the targets (checksum fields ~tcp_target, ~ip_target)
  task automatic steered_grant(int c, int length, logic [15:0] tcp_target, logic [15:0] ip_target);
    byte_q_t        q;
    expect_t        e;
    int             l3;
    int             l4;
    logic    [15:0] window;
    logic    [15:0] ip_id;
    add_grant(c, length, 1, 0, 0, 0, 0);
    e  = expected[c][$];
    l3 = l2_length(e.tpl);
    l4 = l3 + (e.tpl.ipv6 ? 40 : 20);
    build_frame(c, e, q);
    window = csum_add(tcp_target, {q[l4+16], q[l4+17]});
    ip_id = csum_add(ip_target, {q[l3+10], q[l3+11]});
    grant_todo[$].window = window;
    grant_todo[$].ip_id = ip_id;
    expected[c][$].grant = grant_todo[$];
    expected[c][$].ip_id = ip_id;
    build_frame(c, expected[c][$], q);
    if ({q[l4+16], q[l4+17]} != ~tcp_target || !e.tpl.ipv6 && {q[l3+10], q[l3+11]} != ~ip_target)
      fail($sformatf("carry stimulus for connection %0d missed its target", c));
  endtask

  // Sums that fold with an end-around carry. Ones in the payload and the
  // sequence number make the unfolded per-segment sum large, and a zero
  // payload at sequence zero leaves the per-grant sum alone to carry.
  task automatic phase_carry();
    int          c;
    logic [15:0] target;
    $display("phase carry");
    set_traffic(100, 100, 100, 100, 533, 16);
    answer_echo = 1;
    for (int i = 0; i < 24; i++) begin
      c = 80 + i;
      install(c, i[0], i % 3, i[1], 1460, 14, i < 12 ? 1 : 2);
      if (i < 12) begin
        place_seq(c, {16'hFFFF, 16'($urandom)});
        steered_grant(c, 200 + i, i % 4 == 0 ? 16'hFFFF : 16'(i % 4), 16'd1);
      end else begin
        place_seq(c, 32'h0);
        target = 16'(2 + tcp_length(conns[c].tpl) + 300 + i + 8);
        steered_grant(c, 300 + i, target, 16'd2);
      end
    end
    wait_drained("carry");
    answer_echo = 0;
  endtask

  task automatic phase_errors();
    longint unsigned bad;
    int refused_before;
    int stale_before;
    int cancelled_before;
    longint start;
    expect_t old[$];
    $display("phase errors");
    set_traffic(90, 90, 100, 100, 533, 100);
    err_percent = 30;
    install(40, 0, 0, 1, 1460, 16, 0, 100);
    install(41, 1, 1, 1, 1460, 16, 0, 200);
    install(42, 0, 0, 0, 1460, 16, 0, 300);
    install(43, 0, 2, 1, 4000, 16, 0, 301);
    // SLVERR on one beat of connection 41, DECERR on one of 43
    bad = ring_address(41, conns[41].next_seq + 32'd5000) & ~64'd31;
    mem.error_beats[bad] = 2'b10;
    bad = ring_address(43, conns[43].next_seq + 32'd9001) & ~64'd31;
    mem.error_beats[bad] = 2'b11;
    for (int round = 0; round < 3; round++) begin
      for (int c = 40; c < 44; c++) add_grant(c, 6000);
    end
    wait_drained("errors");
    if (!conns[41].paused || !conns[43].paused || errors_reported != 2)
      fail($sformatf(
           "%0d errors reported, expected one each for connections 41 and 43", errors_reported));

    // A grant for a paused connection is refused, also one that starts at
    // the stop sequence, and one with an old generation is stale
    refused_before = refused_pulses;
    stale_before   = stale_pulses;
    add_grant(41, 3000, 0, 0, 1460);
    add_grant(41, 3000, 0);
    add_grant(43, 2000, 0);
    add_grant(40, 3000, 0, 4'd1);
    add_grant(40, 3000);
    wait_drained("refused");
    if (refused_pulses != refused_before + 3 || stale_pulses != stale_before + 1)
      fail($sformatf(
           "%0d refused and %0d stale grants, expected three and one",
           refused_pulses - refused_before,
           stale_pulses - stale_before
           ));

    // Grants from the failed segment go out after the resume from the command path
    mem.error_beats.delete();
    resume(41);
    resume(43);
    add_grant(41, 20000);
    add_grant(43, 20000);
    add_grant(42, 7000);
    wait_drained("resume");

    // Resume as soon as the error is reported, with later segments still in flight
    install(44, 0, 1, 1, 1460, 16, 0, 64);
    mem.error_beats[ring_address(44, conns[44].next_seq+32'd3000)&~64'd31] = 2'b10;
    for (int i = 0; i < 4; i++) add_grant(44, 16000);
    start = cycle;
    while (!conns[44].paused && cycle - start < PhaseLimit) @(posedge clk);
    mem.error_beats.delete();
    resume(44);
    add_grant(44, 20000);
    wait_drained("resume in flight");
    if (errors_reported != 3) fail($sformatf("%0d errors reported, expected 3", errors_reported));

    // A new generation while grants of the old one are in flight
    install(45, 1, 0, 1, 2000, 17, 0);
    for (int i = 0; i < 5; i++) add_grant(45, 12000);
    repeat (900) @(posedge clk);
    // A frame streaming when the write is taken holds back this path's report
    start = cycle;
    while (!in_frame && cycle - start < PhaseLimit) @(posedge clk);
    old = expected[45];
    foreach (old[i]) old[i].optional = 1;
    install(45, 1, 0, 1, 2000, 17, 0, -1, int'(conns[45].ctx.gen + 4'd1));
    expected[45] = old;
    add_grant(45, 10000);
    cancelled_before = cancelled_seen;
    wait_drained("new generation");
    if (cancelled_seen == cancelled_before) fail("no segment of the old generation was cancelled");
    $display("  %0d segments of the old generation cancelled", cancelled_seen - cancelled_before);

    // The same on the retransmission path with the new-data path idle, so the
    // new-data path reports the write first
    retx_conn[46] = 1;
    install(46, 0, 1, 1, 1460, 17, 0);
    for (int i = 0; i < 5; i++) add_grant(46, 12000);
    repeat (900) @(posedge clk);
    start = cycle;
    while (!retx_in_frame && cycle - start < PhaseLimit) @(posedge clk);
    old = expected[46];
    foreach (old[i]) old[i].optional = 1;
    install(46, 0, 1, 1, 1460, 17, 0, -1, int'(conns[46].ctx.gen + 4'd1));
    expected[46] = old;
    add_grant(46, 10000);
    cancelled_before = cancelled_seen;
    wait_drained("new generation on the retransmission path");
    $display("  %0d segments of the old generation cancelled on the retransmission path",
             cancelled_seen - cancelled_before);

    // Read errors on both paths at once share the error port. Each connection
    // has two failed segments, and only the first is reported.
    retx_conn[47] = 1;
    install(47, 1, 0, 1, 1460, 16, 0, 500);
    install(48, 0, 1, 0, 1460, 16, 0, 600);
    mem.error_beats[ring_address(47, conns[47].next_seq+32'd4000)&~64'd31] = 2'b11;
    mem.error_beats[ring_address(47, conns[47].next_seq+32'd7000)&~64'd31] = 2'b10;
    mem.error_beats[ring_address(48, conns[48].next_seq+32'd2500)&~64'd31] = 2'b10;
    mem.error_beats[ring_address(48, conns[48].next_seq+32'd5000)&~64'd31] = 2'b11;
    for (int i = 0; i < 2; i++) begin
      add_grant(47, 8000);
      add_grant(48, 8000);
    end
    wait_drained("errors on both paths");
    if (!conns[47].paused || !conns[48].paused || errors_reported != 5)
      fail($sformatf(
           "%0d errors reported, expected one each for connections 47 and 48", errors_reported - 3
           ));
    mem.error_beats.delete();
    resume(47);
    resume(48);
    add_grant(47, 6000);
    add_grant(48, 6000);
    wait_drained("resume on both paths");
    err_percent = 100;
  endtask

  // snd_una reported before the grants reach the unit, and while they are
  // in it on segment boundaries, so that the expected cut does not depend on
  // when the report meets them
  task automatic phase_acked();
    seq_t una;
    seq_t start;
    $display("phase acked");
    set_traffic(90, 90, 100, 100, 533, 100);
    install(90, 0, 0, 1, 1460, 16, 0, 1000);
    una = conns[90].next_seq + 32'd5000;
    report_una(90, una);
    add_grant(90, 3000, 1, '0, 0, -1, -1, 3000);
    add_grant(90, 6000, 1, '0, 0, -1, -1, 2000);
    add_grant(90, 4000);
    wait_drained("acked before the grants");

    install(91, 1, 1, 1, 2000, 20, 0);
    install(92, 1, 0, 0, 8920, 20, 0);
    start = conns[91].next_seq;
    for (int i = 0; i < 6; i++) begin
      add_grant(91, 20000);
      add_grant(92, 35680);
    end
    repeat (800) @(posedge clk);
    report_una(91, start + 32'd46000);
    report_una(92, conns[92].next_seq - 32'd6 * 32'd35680 + 32'd2 * 32'd35680 + 32'd8920);
    repeat (1500) @(posedge clk);
    report_una(91, start + 32'd100000);
    wait_drained("acked while in the unit");
    if (frames_checked == 0) fail("acked phase sent nothing");
  endtask

  // snd_una reported at random points inside segments, just ahead of the
  // reads or behind them, while the host writes the ring again below each
  // report. A report stays inside the grant being read, because one that
  // meets a grant at intake cuts its segments again from snd_una.
  task automatic phase_acked_inside();
    int   list     [2] = '{93, 94};
    seq_t una      [2];
    seq_t grant_end[2][$];
    int   trimmed_before;
    $display("phase acked inside");
    set_traffic(90, 90, 60, 90, 533, 200);
    install(93, 1, 0, 1, 8920, 20, 0);
    install(94, 0, 1, 1, 1460, 20, 0);
    foreach (list[k]) begin
      una[k] = conns[list[k]].next_seq;
      report_una(list[k], una[k]);
    end
    for (int i = 0; i < 8; i++) begin
      add_grant(93, 35680);
      grant_end[0].push_back(conns[93].next_seq);
      add_grant(94, 14600);
      grant_end[1].push_back(conns[94].next_seq);
    end
    reuse_on = 1;
    trimmed_before = frames_trimmed;
    repeat (300) @(posedge clk);
    for (int r = 0; r < 50; r++) begin
      int   k;
      seq_t next;
      seq_t limit;
      k = r % 2;
      repeat ($urandom_range(50, 800)) @(posedge clk);
      if (!read_end.exists(list[k])) continue;
      // The grant being read is the first whose end lies past the last read
      while (grant_end[k].size() > 1 && $signed(grant_end[k][0] - read_end[list[k]]) < 0)
        void'(grant_end[k].pop_front());
      limit = grant_end[k][0];
      next  = read_end[list[k]] + 32'($urandom_range(3000)) - 32'd1000;
      if ($signed(next - una[k]) <= 0) next = una[k] + 32'd1 + 32'($urandom_range(200));
      if ($signed(next - limit) >= 0) continue;
      una[k] = next;
      report_una(list[k], next);
    end
    wait_drained("acked inside segments");
    reuse_on = 0;
    mem.reused.delete();
    $display("  %0d segments started at a report inside them", frames_trimmed - trimmed_before);
    if (frames_trimmed == trimmed_before) fail("no segment started at a report inside it");
  endtask

  // snd_una reported every 20 to 500 cycles at an odd offset from two MSS
  // below the last read to half an MSS past it, or stepped by an odd count
  // when the reads are behind it. Reads wait 400 to 1,500 cycles behind an
  // address channel that is ready in 12 % of cycles, so most reports land in
  // segments that are cut and partly read. The host writes the ring again
  // below each report.
  task automatic phase_acked_steps();
    int   list           [2] = '{95, 96};
    int   mss            [2] = '{8000, 6001};
    seq_t una            [2];
    seq_t grant_end      [2]                 [$];
    seq_t single_una;
    int   trimmed_before;
    $display("phase acked steps");
    set_traffic(90, 90, 12, 90, 400, 1100);
    install(95, 1, 0, 1, mss[0], 20, 0);
    install(96, 0, 1, 1, mss[1], 20, 0);
    foreach (list[k]) begin
      una[k] = conns[list[k]].next_seq;
      report_una(list[k], una[k]);
    end
    for (int i = 0; i < 6; i++) begin
      foreach (list[k]) begin
        add_grant(list[k], 8 * mss[k]);
        grant_end[k].push_back(conns[list[k]].next_seq);
      end
    end
    reuse_on = 1;
    trimmed_before = frames_trimmed;
    repeat (1000) @(posedge clk);
    for (int r = 0; r < 400; r++) begin
      int   k;
      seq_t next;
      k = $urandom_range(1);
      repeat ($urandom_range(20, 500)) @(posedge clk);
      if (!read_end.exists(list[k])) continue;
      while (grant_end[k].size() > 1 && $signed(
          grant_end[k][0] - read_end[list[k]]
      ) < 0)
      void'(grant_end[k].pop_front());
      next = read_end[list[k]] - 32'(2 * mss[k]) + 32'(2 * $urandom_range(mss[k] + mss[k] / 4) + 1);
      if ($signed(next - una[k]) <= 0) next = una[k] + 32'(2 * $urandom_range(mss[k] / 8) + 1);
      if ($signed(next - grant_end[k][0]) >= 0) continue;
      una[k] = next;
      report_una(list[k], next);
    end
    wait_drained("acked in steps");

    // One segment a grant, as the four-port build grants, so that a report
    // may pass grants in the queue, in intake and in the issue stage at once
    install(97, 0, 0, 1, mss[1], 20, 0);
    single_una = conns[97].next_seq;
    report_una(97, single_una);
    for (int i = 0; i < 40; i++) add_grant(97, mss[1]);
    repeat (1000) @(posedge clk);
    for (int r = 0; r < 60; r++) begin
      seq_t next;
      repeat ($urandom_range(20, 500)) @(posedge clk);
      if (!read_end.exists(97)) continue;
      next = read_end[97] - 32'(2 * mss[1]) + 32'(2 * $urandom_range(2 * mss[1]) + 1);
      if ($signed(next - single_una) <= 0)
        next = single_una + 32'(2 * $urandom_range(mss[1] / 8) + 1);
      if ($signed(next - conns[97].next_seq) >= 0) break;
      single_una = next;
      report_una(97, next);
    end
    wait_drained("acked in steps, one segment a grant");
    reuse_on = 0;
    mem.reused.delete();
    $display("  %0d segments started at a report inside them", frames_trimmed - trimmed_before);
    if (frames_trimmed == trimmed_before) fail("no segment started at a report inside it");
  endtask

  // Context writes of a new generation while reads of 64 KiB grants are in
  // flight on both paths. No read of either ring may be taken after its
  // write, and the done pulse waits for the reads taken before it.
  task automatic phase_cancel_reads();
    expect_t old[$];
    longint start;
    $display("phase cancel reads");
    set_traffic(100, 100, 100, 100, 533, 200);
    install(85, 0, 0, 1, 8920, 20, 0);
    retx_conn[86] = 1;
    install(86, 0, 0, 1, 1460, 20, 0);
    for (int i = 0; i < 4; i++) begin
      add_grant(85, 65536);
      add_grant(86, 65536);
    end
    repeat (1500) @(posedge clk);
    watch_reads = 1;
    for (int c = 85; c < 87; c++) begin
      old = expected[c];
      foreach (old[i]) old[i].optional = 1;
      install(c, 0, 0, 1, c == 85 ? 8920 : 1460, 20, 0, -1, int'(conns[c].ctx.gen + 4'd1));
      expected[c] = old;
    end
    start = cycle;
    while (ctx_written.size() != 0 && cycle - start < PhaseLimit) @(posedge clk);
    watch_reads = 0;
    add_grant(85, 20000);
    add_grant(86, 5000);
    wait_drained("cancel reads");
  endtask

  // New generations written at random moments while a connection sends on a
  // 25G port of the four-port egress model, as RETRIEVE and a new INSTALL do
  task automatic phase_retrieve();
    expect_t old   [$];
    longint  start;
    int      mss;
    $display("phase retrieve");
    set_traffic(100, 100, 100, 100, 533, 200);
    for (int p = 0; p < PortCount; p++) begin
      port_fill[p] = 0.0;
      port_drained[p] = 0.0;
      port_stopped[p] = 0;
    end
    ports_on   = 1;
    port_stall = 1;
    install(96, 0, 0, 1, 1460, 20, 0);
    conns[96].tpl.port = port_t'(1);
    for (int round = 0; round < 8; round++) begin
      mss = $urandom_range(536, 4000);
      old.delete();
      if (expected.exists(95)) old = expected[95];
      foreach (old[i]) old[i].optional = 1;
      watch_reads = round != 0;
      install(95, 0, 0, 1, mss, 20, 0, -1, conns.exists(95) ? int'(conns[95].ctx.gen + 4'd1) : -1);
      conns[95].tpl.port = port_t'(0);
      expected[95] = old;
      // The segments cancelled behind a frame held in its port are dropped
      // while that frame waits
      if (port_stopped[0]) begin
        repeat (2500) @(posedge clk);
        port_stopped[0] = 0;
      end
      start = cycle;
      while (ctx_written.size() != 0 && cycle - start < PhaseLimit) @(posedge clk);
      watch_reads = 0;
      for (int i = 0; i < 6; i++) add_grant(95, 9216);
      add_grant(96, 9216);
      repeat ($urandom_range(200, 3000)) @(posedge clk);
      // Reads answered far apart leave the frame held in its port without a
      // prepared frame behind it when the next write comes
      if (round % 2 == 1 && round != 7) begin
        mem.extra_max   = 3000;
        port_stopped[0] = 1;
        repeat (1500) @(posedge clk);
      end else begin
        mem.extra_max = 200;
      end
    end
    wait_drained("retrieve");
    while (port_fill[0] + port_fill[1] > 0.0) @(posedge clk);
    ports_on   = 0;
    port_stall = 0;
  endtask

  task automatic phase_reset();
    int taken_first;
    $display("phase reset");
    set_traffic(70, 80, 90, 90, 533, 50);
    install(50, 0, 1, 1, 1460, 16, 0);
    install(51, 1, 0, 0, 1460, 16, 0);
    for (int i = 0; i < 10; i++) add_grant(50 + i % 2, 9000);
    repeat (2500) @(posedge clk);
    if (frames_checked == 0) fail("reset phase: no frame before the reset");
    reset_dut(5);

    // Context write and grant offered in the first cycle after reset: taken in the next one
    conns[52] = conns[50];
    conns[52].tpl.local_port = 16'(PortBase + 52);
    conns[52].ctx.ring_base = RingArea + 64'd52 * RingSpacing;
    conns[52].ctx.gen = conns[52].ctx.gen + 4'd3;
    conns[52].tpl.gen = conns[52].ctx.gen;
    conns[52].sent_next = conns[52].next_seq;
    expected[52] = {};
    mem.regions.push_back('{conns[52].ctx.ring_base, 64'd1 << conns[52].ctx.ring_log2, 0});
    ctx_valid = 1'b1;
    ctx_conn  = conn_id_t'(52);
    ctx_data  = conns[52].ctx;
    add_grant(52, 4000);
    grant_valid = 1'b1;
    grant       = grant_todo[0];
    @(posedge clk);
    taken_first = int'(ctx_ready) + int'(grant_ready);
    #0.1;
    @(posedge clk);
    if (taken_first != 0 || !ctx_ready || !grant_ready)
      fail($sformatf(
           "first cycle after reset: ready %0d, then context %0d grant %0d",
           taken_first,
           ctx_ready,
           grant_ready
           ));
    ctx_valid <= 1'b0;
    wait_drained("reset");

    // The other connections start again after a new install
    install(50, 0, 1, 1, 1460, 16, 0);
    add_grant(50, 7000);
    wait_drained("after reset");
  endtask

  task automatic measure(string name, bit ipv6, int tags, bit ts_on, int mss, int grants);
    longint cycles;
    real    payload_gbps;
    real    wire_gbps;
    longint bytes_before;
    int     frames_before;
    int     payload_before;
    set_traffic(100, 100, 100, 100, 533, 0);
    for (int c = 60; c < 64; c++) install(c, ipv6, tags, ts_on, mss, 20, 0);
    repeat (50) @(posedge clk);
    first_frame_cycle = -1;
    bytes_before = frame_bytes;
    frames_before = frames_measured;
    payload_before = payload_checked;
    for (int i = 0; i < grants; i++) add_grant(60 + i % 4, 65536);
    wait_drained(name);
    cycles = last_frame_cycle - first_frame_cycle + 1;
    payload_gbps = real'(payload_checked - payload_before) * 8.0 * ClockGHz / real'(cycles);
    // On the wire each frame adds its FCS, preamble and the minimum gap
    wire_gbps = real'(frame_bytes - bytes_before + (frames_measured - frames_before) * 24) * 8.0 * ClockGHz
                / real'(cycles);
    $display(
        "throughput %s: %0d frames in %0d cycles, payload %0.1f Gb/s, wire %0.1f Gb/s, peak reads %0d",
        name, frames_measured - frames_before, cycles, payload_gbps, wire_gbps,
        mem.outstanding_max);
    if (wire_gbps < 100.0) fail($sformatf("throughput %s below 100 Gb/s", name));
  endtask

  // Many connections with one small grant each, as the scheduler issues them
  // at a quantum near one MSS
  task automatic measure_quantum(int quantum, int conn_count, output real wire_gbps);
    longint cycles;
    longint bytes_before;
    int     frames_before;
    set_traffic(100, 100, 100, 100, 533, 0);
    for (int c = 0; c < conn_count; c++) install(c, 0, 0, 1, 1460, 13, 0);
    // One region over every ring keeps the memory model's lookups short
    mem.regions.delete();
    mem.regions.push_back('{RingArea, 64'(conn_count) * RingSpacing, 0});
    repeat (50) @(posedge clk);
    first_frame_cycle = -1;
    bytes_before = frame_bytes;
    frames_before = frames_measured;
    for (int c = 0; c < conn_count; c++) add_grant(c, quantum);
    wait_drained("quantum");
    cycles = last_frame_cycle - first_frame_cycle + 1;
    wire_gbps = real'(frame_bytes - bytes_before + (frames_measured - frames_before) * 24) * 8.0 * ClockGHz
                / real'(cycles);
    $display("quantum %0d on %0d connections: %0d frames in %0d cycles, wire %0.1f Gb/s", quantum,
             conn_count, frames_measured - frames_before, cycles, wire_gbps);
  endtask

  // Four connections, connection 70 + p on port p, granted in turn. With
  // stop_cycles above zero, port 0 stops for that long from the first frame.
  task automatic measure_ports(string name, int grant_bytes, int grants, int stop_cycles,
                               output real total_gbps, output real others_gbps);
    longint start;
    longint finish;
    real    others_before;
    real    others_stop;
    real    total;
    set_traffic(100, 100, 100, 100, 533, 0);
    for (int p = 0; p < PortCount; p++) begin
      install(70 + p, 0, 0, 1, 1460, 20, 0, 0);
      conns[70+p].tpl.port = port_t'(p);
      port_drained[p] = 0.0;
    end
    repeat (50) @(posedge clk);
    ports_on = 1;
    first_frame_cycle = -1;
    port_stopped[0] = stop_cycles > 0;
    for (int i = 0; i < grants; i++) add_grant(70 + i % PortCount, grant_bytes);
    while (first_frame_cycle < 0) @(posedge clk);
    start = first_frame_cycle;
    others_before = 0.0;
    for (int p = 1; p < PortCount; p++) others_before += port_drained[p];
    if (stop_cycles > 0) begin
      while (cycle < start + stop_cycles) @(posedge clk);
      others_stop = -others_before;
      for (int p = 1; p < PortCount; p++) others_stop += port_drained[p];
      port_stopped[0] = 0;
    end
    wait_drained(name);
    while (port_fill[0] + port_fill[1] + port_fill[2] + port_fill[3] > 0.0) @(posedge clk);
    finish = cycle;
    ports_on = 0;
    total = 0.0;
    for (int p = 0; p < PortCount; p++) total += port_drained[p];
    total_gbps  = total * 8.0 * ClockGHz / real'(finish - start);
    others_gbps = stop_cycles > 0 ? others_stop * 8.0 * ClockGHz / real'(stop_cycles) : 0.0;
    $display("ports %s: %0d grants of %0d bytes, %0d cycles, %0.1f Gb/s on four 25G ports", name,
             grants, grant_bytes, finish - start, total_gbps);
    if (stop_cycles > 0)
      $display(
          "  port 0 stopped for %0d cycles: ports 1 to 3 sent %0.1f Gb/s meanwhile",
          stop_cycles,
          others_gbps
      );
  endtask

  // Two connections on both paths, retransmissions passing new data that waits
  task automatic phase_overtake();
    int     want;
    int     match_before;
    int     known_before;
    longint start;
    $display("phase overtake");
    match_before  = match_percent;
    known_before  = known_percent;
    match_percent = 100;
    known_percent = 100;
    overtake_on   = 1;
    set_traffic(70, 100, 90, 90, 300, 233);
    for (int c = 60; c < 62; c++) begin
      install(c, 1'($urandom), $urandom_range(2), 1'b1, 1200, 17, 0);
    end
    want = 0;
    for (int i = 0; i < 80; i++) begin
      int c;
      int length;
      c = 60 + i % 2;
      length = $urandom_range(1, 8000);
      add_grant_to(grant_todo, c, length, 0, '0, 0, -1, -1, 0);
      conns[c].next_seq += 32'(length);
      want += (length + 1199) / 1200;
      length = $urandom_range(1, 3000);
      add_grant_to(retx_todo, c, length, 0, '0, -int'($urandom_range(1, 30000)), -1, -1, 0);
      want += (length + 1199) / 1200;
    end
    start = cycle;
    while (overtake_frames < want && cycle - start < PhaseLimit) @(posedge clk);
    repeat (200) @(posedge clk);
    $display("  %0d of %0d frames, %0d retransmissions started while new data waited",
             overtake_frames, want, overtake_passes);
    $display("  %0d frames with the TSval of the frame before", overtake_raised);
    if (overtake_frames != want) fail($sformatf("overtake: %0d frames, expected %0d", overtake_frames, want));
    if (overtake_passes == 0) fail("no retransmission passed waiting new data");
    overtake_on   = 0;
    match_percent = match_before;
    known_percent = known_before;
    for (int c = 60; c < 62; c++) begin
      answers.delete(c);
      returns.delete(c);
    end
  endtask

  task automatic phase_ports();
    real total;
    real others;
    $display("phase ports");
    measure_ports("64 KiB grants", 65536, 16, 0, total, others);
    measure_ports("4 KiB grants", 4096, 128, 0, total, others);
    measure_ports("4 KiB grants, port 0 stopped", 4096, 128, 20_000, total, others);
  endtask

  task automatic phase_quantum();
    real one_mss;
    real two_kib;
    real smallest;
    $display("phase quantum");
    measure_quantum(1460, CFG.conn_count, one_mss);
    measure_quantum(2048, CFG.conn_count, two_kib);
    measure_quantum(LineRateQuantum, CFG.conn_count, smallest);
    if (two_kib < 100.0) fail($sformatf("quantum 2048 gives %0.1f Gb/s", two_kib));
    if (smallest < 100.0)
      fail($sformatf("quantum %0d gives %0.1f Gb/s", LineRateQuantum, smallest));
  endtask

  task automatic run_all();
    phase_latency();
    phase_sweep();
    phase_rings();
    phase_carry();
    phase_errors();
    phase_retransmit();
    sent_ready_percent = 20;
    phase_random(150, 12);
    sent_ready_percent = 70;
    phase_acked();
    phase_acked_inside();
    phase_front();
    phase_cancel_reads();
    phase_retrieve();
    phase_reset();
    mem.outstanding_max = 0;
    sent_ready_percent  = 100;
    measure("IPv4 MSS 1460 timestamps", 0, 0, 1, 1460, 16);
    measure("IPv6 two tags MSS 8920 timestamps", 1, 2, 1, 8920, 12);
  endtask

`include "tb_tso_front.svh"

  // MAIN
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("lookup_mix")) begin
      match_percent = 50;
      known_percent = 50;
    end
    $display("tb_tso: %0d connections, seed %0d", CFG.conn_count, seed);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("quantum") || $test$plusargs("ports")) sent_ready_percent = 100;
    if ($test$plusargs("quantum")) phase_quantum();
    else if ($test$plusargs("ports")) phase_ports();
    else if ($test$plusargs("overtake")) begin
      phase_overtake();
      phase_random(60, 8);
    end else if ($test$plusargs("acked_steps")) begin
      sent_ready_percent = 70;
      phase_acked_steps();
    end else if ($test$plusargs("mac_drain")) begin
      mac_delay = 300;
      phase_errors();
      phase_random(60, 8);
    end else run_all();

    repeat (100) @(posedge clk);
    if (mem.errors != 0) fail($sformatf("memory model found %0d protocol errors", mem.errors));
    if (ctx_written.size() != 0)
      fail($sformatf("%0d context writes without a done pulse", ctx_written.size()));
    if (returns_skipped > first_beats_together)
      fail($sformatf(
           "%0d ACK returns missing, %0d first beats met", returns_skipped, first_beats_together));
    if (returns_checked == 0) fail("no ACK return checked");
    if (starts_checked + starts_reset != frames_started || start_want.size() != 0
        || start_seen.size() != 0)
      fail($sformatf(
           "%0d segment records checked for %0d frames started, %0d frames and %0d records left",
           starts_checked,
           frames_started,
           start_want.size(),
           start_seen.size()
           ));
    $display("%0d placement lookups, %0d ACK returns checked, %0d dropped", lookups,
             returns_checked, returns_skipped);
    if (sent_pulses != frames_started)
      fail($sformatf("sent_o pulsed %0d times for %0d frames started", sent_pulses, frames_started
           ));
    for (int p = 0; p < 2; p++) begin
      if (sent_conn_seen[p].size() != 0 || sent_conn_want[p].size() != 0)
        fail($sformatf(
             "path %0d: %0d sent connections and %0d frames left unmatched",
             p,
             sent_conn_seen[p].size(),
             sent_conn_want[p].size()
             ));
    end
    $display(
        "checked %0d frames, %0d payload bytes, %0d bursts, %0d error beats, %0d beats interleaved, %0d context writes done, %0d segment records",
        frames_checked, payload_checked, mem.bursts, mem.error_responses, mem.interleaved,
        ctx_done_pulses, starts_checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
