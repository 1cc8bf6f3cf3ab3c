module tb_axi #(
    parameter int N_RD = 3
);

  timeunit 1ns; timeprecision 1ps;

  import flt_pkg::*;

  localparam cfg_t CFG = CFG_100G;
  localparam int N_WR = 3;
  localparam int IdBits = CFG.axi_id_bits;
  localparam int MaxReads = CFG.max_reads;
  localparam longint Watchdog = 400_000;
  localparam longint unsigned SlverrBase = 64'h0000_0001_1000_0000;
  localparam longint unsigned DecerrBase = 64'h0000_0001_2000_0000;
  localparam longint unsigned ErrorSpan = 64'h1_0000;
  localparam longint unsigned ReadBase = 64'h0000_0000_4000_0000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // A falling edge at the start, so the asynchronous resets take effect
  initial #0.1 rst_n = 1'b0;

  always #1 clk = ~clk;

  logic         [  N_WR-1:0] wr_req_valid;
  logic         [  N_WR-1:0] wr_req_ready;
  axi_wr_req_t               wr_req        [N_WR];
  logic         [  N_WR-1:0] wr_beat_valid;
  logic         [  N_WR-1:0] wr_beat_ready;
  axi_wr_beat_t              wr_beat       [N_WR];
  logic         [  N_WR-1:0] wr_rsp_valid;
  axi_wr_rsp_t               wr_rsp;
  logic         [  N_RD-1:0] rd_req_valid;
  logic         [  N_RD-1:0] rd_req_ready;
  axi_rd_req_t               rd_req        [N_RD];
  logic         [  N_RD-1:0] rd_rsp_valid;
  axi_rd_rsp_t               rd_rsp;

  logic         [IdBits-1:0] awid;
  logic         [      63:0] awaddr;
  logic         [       7:0] awlen;
  logic         [       2:0] awsize;
  logic         [       1:0] awburst;
  logic         [       3:0] awcache;
  logic         [       2:0] awprot;
  logic                      awvalid;
  logic                      awready;
  logic         [     255:0] wdata;
  logic         [      31:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic         [IdBits-1:0] bid;
  logic         [       1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic         [IdBits-1:0] arid;
  logic         [      63:0] araddr;
  logic         [       7:0] arlen;
  logic         [       2:0] arsize;
  logic         [       1:0] arburst;
  logic         [       3:0] arcache;
  logic         [       2:0] arprot;
  logic                      arvalid;
  logic                      arready;
  logic         [IdBits-1:0] rid;
  logic         [     255:0] rdata;
  logic         [       1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;

  flt_axi #(
      .CFG (CFG),
      .N_WR(N_WR),
      .N_RD(N_RD)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_beat_valid_i(wr_beat_valid),
      .wr_beat_ready_o(wr_beat_ready),
      .wr_beat_i      (wr_beat),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready)
  );

  // TEST STATE
  int     errors = 0;
  longint cycle = 0;
  int     seed;
  int     ready_pct = 70;
  bit     ar_hold = 1'b0;
  int     latency_min = 0;
  int     latency_max = 40;
  longint release_cycle = 0;
  longint first_req = -1, first_aw = -1, first_b = -1, first_wr_rsp = -1;
  longint first_rd_req = -1, first_ar = -1, first_r = -1, first_rd_rsp = -1;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  function automatic logic [1:0] resp_for(longint unsigned addr);
    if (addr >= SlverrBase && addr < SlverrBase + ErrorSpan) return 2'b10;
    if (addr >= DecerrBase && addr < DecerrBase + ErrorSpan) return 2'b11;
    return 2'b00;
  endfunction

  function automatic byte unsigned pattern(longint unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 17) ^ 8'h5a);
  endfunction

  byte unsigned memory[longint unsigned];     // what the memory model holds
  byte unsigned reference[longint unsigned];  // what the clients wrote

  function automatic byte unsigned memory_byte(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : pattern(addr);
  endfunction

  // Start of a burst that stays inside one 4 KiB page
  function automatic longint unsigned burst_addr(longint unsigned base, longint unsigned span,
                                                 int len);
    longint unsigned addr;
    addr = base + 64'($urandom_range(int'(span / 32) - 1)) * 32;
    if (addr[11:5] + len > 127) addr = {addr[63:12], 12'h000} + 64'((127 - len) * 32);
    return addr;
  endfunction

  // WRITE CLIENTS
  class write_burst_c;
    longint unsigned         addr;
    int                      len;
    logic            [ 15:0] tag;
    logic            [255:0] data [];
    logic            [ 31:0] strb [];
  endclass

  write_burst_c            write_todo            [N_WR] [$];  // not yet offered
  write_burst_c            write_open            [N_WR] [$];  // accepted, waiting for B
  axi_wr_beat_t            write_beats           [N_WR] [$];  // beats still to send
  int                      write_issued          [N_WR];
  int                      write_done = 0;
  int                      write_open_max = 0;
  int                      write_errors_seen = 0;
  logic         [N_WR-1:0] write_req_fired;
  logic         [N_WR-1:0] write_beat_fired;
  bit                      beat_hold             [N_WR];

  function automatic write_burst_c new_write(int c);
    write_burst_c burst = new();
    int pick = $urandom_range(99);
    burst.len = $urandom_range(15);
    if (pick < 5) burst.addr = burst_addr(SlverrBase, ErrorSpan, burst.len);
    else if (pick < 10) burst.addr = burst_addr(DecerrBase, ErrorSpan, burst.len);
    else burst.addr = burst_addr(64'h0100_0000 * (c + 1), 64'h4000, burst.len);
    burst.tag = {4'(c), 12'(write_issued[c])};
    write_issued[c]++;
    burst.data = new[burst.len + 1];
    burst.strb = new[burst.len + 1];
    foreach (burst.data[i]) begin
      burst.data[i] = {8{$urandom}};
      burst.strb[i] = $urandom_range(3) == 0 ? $urandom : 32'hffff_ffff;
    end
    return burst;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    write_req_fired  = wr_req_valid & wr_req_ready;
    write_beat_fired = wr_beat_valid & wr_beat_ready;
    if (!rst_n) begin
      if (wr_req_ready != '0 || wr_beat_ready != '0 || rd_req_ready != '0)
        fail("client ready during reset");
      if (awvalid || wvalid || arvalid) fail("AXI valid during reset");
    end
    for (int c = 0; c < N_WR; c++) begin
      if (rst_n && wr_rsp_valid[c]) begin
        write_burst_c burst;
        if (write_open[c].size() == 0) begin
          fail($sformatf("write client %0d response with nothing open", c));
        end else begin
          burst = write_open[c].pop_front();
          if (wr_rsp.tag != burst.tag)
            fail($sformatf("write client %0d tag %h expected %h", c, wr_rsp.tag, burst.tag));
          if (wr_rsp.resp != resp_for(burst.addr))
            fail($sformatf(
                 "write client %0d resp %0d expected %0d", c, wr_rsp.resp, resp_for(burst.addr)));
          if (wr_rsp.resp != RESP_OKAY) write_errors_seen++;
          write_done++;
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < N_WR; c++) begin
      if (!rst_n) begin
        write_req_fired[c] = 1'b0;
        write_beat_fired[c] = 1'b0;
        wr_req_valid[c] = 1'b0;
        wr_beat_valid[c] = 1'b0;
        continue;
      end
      if (write_req_fired[c]) begin
        write_burst_c burst;
        burst = write_todo[c].pop_front();
        write_open[c].push_back(burst);
        if (write_open[c].size() > write_open_max) write_open_max = write_open[c].size();
        foreach (burst.data[i]) begin
          axi_wr_beat_t beat;
          beat.data = burst.data[i];
          beat.strb = burst.strb[i];
          write_beats[c].push_back(beat);
          for (int b = 0; b < 32; b++) begin
            if (burst.strb[i][b] && resp_for(burst.addr) == 2'b00) begin
              reference[burst.addr+64'(i*32+b)] = burst.data[i][8*b+:8];
            end
          end
        end
      end
      if (write_beat_fired[c]) void'(write_beats[c].pop_front());
      wr_req_valid[c] = write_todo[c].size() != 0;
      if (write_todo[c].size() != 0) begin
        wr_req[c].addr = write_todo[c][0].addr;
        wr_req[c].len  = 4'(write_todo[c][0].len);
        wr_req[c].tag  = write_todo[c][0].tag;
      end
      // A gap may follow a taken beat, never a waiting one
      if (!wr_beat_valid[c] || write_beat_fired[c]) beat_hold[c] = $urandom_range(99) < 10;
      wr_beat_valid[c] = write_beats[c].size() != 0 && !beat_hold[c];
      if (write_beats[c].size() != 0) wr_beat[c] = write_beats[c][0];
    end
  end

  // READ CLIENTS
  class read_burst_c;
    longint unsigned        addr;
    int                     len;
    logic            [15:0] tag;
    int                     next_beat;
  endclass

  read_burst_c            read_todo      [N_RD] [$];
  read_burst_c            read_open      [N_RD] [logic [15:0]];
  int                     read_issued    [N_RD];
  int                     read_done = 0;
  logic        [N_RD-1:0] read_req_fired;

  function automatic read_burst_c new_read(int c, bit long_burst);
    read_burst_c burst = new();
    int pick = $urandom_range(99);
    burst.len = long_burst ? 15 : $urandom_range(15);
    if (pick < 5) burst.addr = burst_addr(SlverrBase, ErrorSpan, burst.len);
    else if (pick < 10) burst.addr = burst_addr(DecerrBase, ErrorSpan, burst.len);
    else burst.addr = burst_addr(ReadBase, 64'h10_0000, burst.len);
    burst.tag = {4'(8 + c), 12'(read_issued[c])};
    burst.next_beat = 0;
    read_issued[c]++;
    return burst;
  endfunction

  always @(posedge clk) begin
    read_req_fired = rd_req_valid & rd_req_ready;
    for (int c = 0; c < N_RD; c++) begin
      if (rst_n && rd_rsp_valid[c]) begin
        read_burst_c burst;
        if (!read_open[c].exists(rd_rsp.tag)) begin
          fail($sformatf("read client %0d data for tag %h it does not own", c, rd_rsp.tag));
        end else begin
          burst = read_open[c][rd_rsp.tag];
          if (rd_rsp.beat != 4'(burst.next_beat))
            fail($sformatf(
                 "read tag %h beat %0d expected %0d", rd_rsp.tag, rd_rsp.beat, burst.next_beat));
          if (rd_rsp.resp != resp_for(burst.addr))
            fail($sformatf("read tag %h resp %0d", rd_rsp.tag, rd_rsp.resp));
          if (rd_rsp.last != (burst.next_beat == burst.len))
            fail($sformatf("read tag %h last wrong", rd_rsp.tag));
          if (resp_for(burst.addr) == 2'b00) begin
            for (int b = 0; b < 32; b++) begin
              if (rd_rsp.data[8*b+:8] != pattern(burst.addr + 64'(burst.next_beat * 32 + b))) begin
                fail($sformatf("read tag %h beat %0d byte %0d wrong", rd_rsp.tag, burst.next_beat, b
                     ));
                break;
              end
            end
          end
          burst.next_beat++;
          if (rd_rsp.last) begin
            read_open[c].delete(rd_rsp.tag);
            read_done++;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int c = 0; c < N_RD; c++) begin
      if (!rst_n) begin
        read_req_fired[c] = 1'b0;
        rd_req_valid[c]   = 1'b0;
        continue;
      end
      if (read_req_fired[c]) begin
        read_burst_c burst;
        burst = read_todo[c].pop_front();
        read_open[c][burst.tag] = burst;
      end
      rd_req_valid[c] = read_todo[c].size() != 0;
      if (read_todo[c].size() != 0) begin
        rd_req[c].addr = read_todo[c][0].addr;
        rd_req[c].len  = 4'(read_todo[c][0].len);
        rd_req[c].tag  = read_todo[c][0].tag;
      end
    end
  end

  // MEMORY MODEL
  typedef struct {
    int              id;
    longint unsigned addr;
    int              len;
    int              beat;
    longint          due;
  } burst_t;

  burst_t aw_queue           [$];
  burst_t b_queue            [$];
  burst_t r_queue            [$];
  int     w_beat = 0;
  int     b_pick = -1;
  int     r_pick = -1;
  int     reads_open = 0;
  int     reads_open_max = 0;
  logic aw_fired, w_fired, b_fired, ar_fired, r_fired;
  burst_t         aw_sample;
  burst_t         ar_sample;
  logic   [255:0] wdata_sample;
  logic   [ 31:0] wstrb_sample;
  logic           wlast_sample;

  function automatic longint due_time();
    return cycle + longint'($urandom_range(latency_min, latency_max));
  endfunction

  // Oldest due entry of a randomly chosen ID, so each ID stays in order
  function automatic int pick_entry(ref burst_t entries[$]);
    int candidates[$];
    bit seen[int];
    foreach (entries[i]) begin
      if (!seen.exists(entries[i].id)) begin
        seen[entries[i].id] = 1'b1;
        if (entries[i].due <= cycle) candidates.push_back(i);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    aw_fired = awvalid && awready;
    w_fired = wvalid && wready;
    b_fired = bvalid && bready;
    ar_fired = arvalid && arready;
    r_fired = rvalid && rready;
    aw_sample = '{int'(awid), awaddr, int'(awlen), 0, 0};
    ar_sample = '{int'(arid), araddr, int'(arlen), 0, 0};
    wdata_sample = wdata;
    wstrb_sample = wstrb;
    wlast_sample = wlast;
    if (rst_n) begin
      if (first_req < 0 && wr_req_valid != '0 && (wr_req_valid & wr_req_ready) != '0)
        first_req = cycle;
      if (first_aw < 0 && awvalid) first_aw = cycle;
      if (first_b < 0 && bvalid && bready) first_b = cycle;
      if (first_wr_rsp < 0 && wr_rsp_valid != '0) first_wr_rsp = cycle;
      if (first_rd_req < 0 && (rd_req_valid & rd_req_ready) != '0) first_rd_req = cycle;
      if (first_ar < 0 && arvalid) first_ar = cycle;
      if (first_r < 0 && rvalid && rready) first_r = cycle;
      if (first_rd_rsp < 0 && rd_rsp_valid != '0) first_rd_rsp = cycle;
      if (awvalid && (awsize != 3'd5 || awburst != 2'b01)) fail("AW size or burst type");
      if (arvalid && (arsize != 3'd5 || arburst != 2'b01)) fail("AR size or burst type");
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      b_queue.delete();
      r_queue.delete();
      w_beat = 0;
      b_pick = -1;
      r_pick = -1;
      reads_open = 0;
      {aw_fired, w_fired, b_fired, ar_fired, r_fired} = '0;
      {awready, wready, arready, bvalid, rvalid} = '0;
    end else begin
      if (aw_fired) aw_queue.push_back(aw_sample);
      if (w_fired) begin
        if (aw_queue.size() == 0) begin
          fail("W beat with no AW");
        end else begin
          for (int b = 0; b < 32; b++) begin
            if (wstrb_sample[b] && resp_for(aw_queue[0].addr) == 2'b00) begin
              memory[aw_queue[0].addr+64'(w_beat*32+b)] = wdata_sample[8*b+:8];
            end
          end
          if (wlast_sample != (w_beat == aw_queue[0].len))
            fail($sformatf("W burst of %0d beats ends at beat %0d", aw_queue[0].len + 1, w_beat + 1
                 ));
          if (wlast_sample) begin
            burst_t burst;
            burst = aw_queue.pop_front();
            burst.due = due_time();
            b_queue.push_back(burst);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (b_fired) begin
        b_queue.delete(b_pick);
        b_pick = -1;
      end
      if (ar_fired) begin
        ar_sample.due = due_time();
        r_queue.push_back(ar_sample);
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
        if (reads_open > MaxReads) fail($sformatf("%0d reads outstanding", reads_open));
      end
      if (r_fired) begin
        if (r_queue[r_pick].beat == r_queue[r_pick].len) begin
          r_queue.delete(r_pick);
          reads_open--;
        end else begin
          r_queue[r_pick].beat++;
        end
        r_pick = -1;
      end

      // Responses stay put until taken
      if (b_pick < 0) b_pick = pick_entry(b_queue);
      bvalid = b_pick >= 0;
      if (b_pick >= 0) begin
        bid   = IdBits'(b_queue[b_pick].id);
        bresp = resp_for(b_queue[b_pick].addr);
      end
      if (r_pick < 0) r_pick = pick_entry(r_queue);
      rvalid = r_pick >= 0;
      if (r_pick >= 0) begin
        rid   = IdBits'(r_queue[r_pick].id);
        rresp = resp_for(r_queue[r_pick].addr);
        rlast = r_queue[r_pick].beat == r_queue[r_pick].len;
        for (int b = 0; b < 32; b++)
        rdata[8*b+:8] = memory_byte(r_queue[r_pick].addr + 64'(r_queue[r_pick].beat * 32 + b));
      end
      awready = $urandom_range(99) < ready_pct;
      wready  = aw_queue.size() != 0 && $urandom_range(99) < ready_pct;
      arready = !ar_hold && $urandom_range(99) < ready_pct;
    end
  end

  // WRITES BEHIND READS
  // Every write is offered with the number of reads taken before it, and
  // neither its AW nor its first W beat may show on the bus before that many
  // AR handshakes have happened in earlier cycles.
  longint reads_taken = 0;
  longint reads_on_ar = 0;
  longint write_mark      [N_WR];
  bit     write_offered   [N_WR];
  longint aw_marks        [$];
  longint w_marks         [$];
  bit     aw_shown = 1'b0;
  bit     w_shown = 1'b0;
  int     order_checked = 0;
  int     order_waits = 0;  // writes offered with reads still before AR

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_taken = 0;
      reads_on_ar = 0;
      aw_marks.delete();
      w_marks.delete();
      aw_shown = 1'b0;
      w_shown  = 1'b0;
      foreach (write_offered[c]) write_offered[c] = 1'b0;
    end else begin
      if (awvalid && !aw_shown) begin
        if (aw_marks.size() == 0) fail("AW with no write granted");
        else if (aw_marks[0] > reads_on_ar)
          fail($sformatf("AW issued after %0d AR handshakes, %0d reads were taken before the write",
                         reads_on_ar, aw_marks[0]));
        else order_checked++;
        if (aw_marks.size() != 0) void'(aw_marks.pop_front());
      end
      aw_shown = awvalid && !awready;
      if (wvalid && !w_shown) begin
        if (w_marks.size() == 0) fail("W burst with no write granted");
        else if (w_marks[0] > reads_on_ar)
          fail($sformatf("W issued after %0d AR handshakes, %0d reads were taken before the write",
                         reads_on_ar, w_marks[0]));
        if (w_marks.size() != 0) void'(w_marks.pop_front());
      end
      w_shown = (w_shown || wvalid) && !(wvalid && wready && wlast);

      for (int c = 0; c < N_WR; c++) begin
        if (wr_req_valid[c] && !write_offered[c]) begin
          write_offered[c] = 1'b1;
          write_mark[c] = reads_taken;
          if (reads_taken > reads_on_ar) order_waits++;
        end
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          aw_marks.push_back(write_mark[c]);
          w_marks.push_back(write_mark[c]);
          write_offered[c] = 1'b0;
        end
      end
      if (arvalid && arready) reads_on_ar++;
      for (int c = 0; c < N_RD; c++) if (rd_req_valid[c] && rd_req_ready[c]) reads_taken++;
    end
  end

  // BACK-TO-BACK REQUESTS
  // Requests taken in a phase and the cycles from the first to the last
  longint read_takes = 0;
  longint read_span = 0;
  longint read_first = -1;
  longint write_takes = 0;
  longint write_span = 0;
  longint write_first = -1;

  always @(posedge clk) begin
    if (rst_n && (rd_req_valid & rd_req_ready) != '0) begin
      if (read_first < 0) read_first = cycle;
      read_takes++;
      read_span = cycle - read_first + 1;
    end
    if (rst_n && (wr_req_valid & wr_req_ready) != '0) begin
      if (write_first < 0) write_first = cycle;
      write_takes++;
      write_span = cycle - write_first + 1;
    end
  end

  // PHASES
  function automatic int pending();
    int total = 0;
    for (int c = 0; c < N_WR; c++) total += write_todo[c].size() + write_open[c].size();
    for (int c = 0; c < N_RD; c++) total += read_todo[c].size() + read_open[c].num();
    return total;
  endfunction

  task automatic drain(string phase);
    longint start = cycle;
    while (pending() != 0) begin
      @(posedge clk);
      if (cycle - start > Watchdog) begin
        fail($sformatf("%s: watchdog with %0d bursts pending", phase, pending()));
        return;
      end
    end
    repeat (10) @(posedge clk);
    $display(
        "%s: %0d writes and %0d reads done, %0d error responses, at most %0d reads outstanding",
        phase, write_done, read_done, write_errors_seen, reads_open_max);
  endtask

  task automatic add_traffic(int writes, int reads, bit long_reads);
    for (int c = 0; c < N_WR; c++) repeat (writes) write_todo[c].push_back(new_write(c));
    for (int c = 0; c < N_RD; c++) repeat (reads) read_todo[c].push_back(new_read(c, long_reads));
  endtask

  // Requests offered together must be taken one per cycle with no gap, by
  // one client alone or shared by several. Reads and writes go in separate
  // steps, because every write here waits for the reads taken before it.
  task automatic back_to_back(int clients, int reads, int writes);
    read_takes  = 0;
    read_first  = -1;
    write_takes = 0;
    write_first = -1;
    for (int c = 0; c < clients && c < N_RD; c++)
      repeat (reads) read_todo[c].push_back(new_read(c, 1'b0));
    drain("back to back reads");
    for (int c = 0; c < clients && c < N_WR; c++)
      repeat (writes) write_todo[c].push_back(new_write(c));
    drain("back to back writes");
    $display("back to back, %0d clients: %0d reads taken in %0d cycles, %0d writes in %0d cycles",
             clients, read_takes, read_span, write_takes, write_span);
    if (read_takes == 0 || read_span != read_takes)
      fail($sformatf("%0d reads taken over %0d cycles", read_takes, read_span));
    if (write_takes == 0 || write_span != write_takes)
      fail($sformatf("%0d writes taken over %0d cycles", write_takes, write_span));
  endtask

  // Bursts in flight at the reset may or may not have reached memory, so
  // their bytes are dropped from the comparison.
  task automatic reset_pulse(int cycles);
    int open = 0;
    @(posedge clk);
    #0.5;
    for (int c = 0; c < N_WR; c++) begin
      foreach (write_open[c][k]) begin
        write_burst_c burst = write_open[c][k];
        open++;
        foreach (burst.data[i]) begin
          for (int b = 0; b < 32; b++) begin
            longint unsigned addr = burst.addr + 64'(i * 32 + b);
            if (reference.exists(addr)) reference.delete(addr);
            if (memory.exists(addr)) memory.delete(addr);
          end
        end
      end
      write_open[c].delete();
      write_beats[c].delete();
    end
    for (int c = 0; c < N_RD; c++) begin
      open += read_open[c].num();
      read_open[c].delete();
    end
    $display("reset with %0d bursts open", open);
    if (open == 0) fail("reset found no traffic in flight");
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.5 rst_n = 1'b1;
    release_and_measure();
  endtask

  // Requests are waiting when the reset ends, so they are offered in the
  // first cycle. Every later step is one register stage.
  task automatic release_and_measure();
    release_cycle = cycle;
    {first_req, first_aw, first_b, first_wr_rsp} = {4{64'(-1)}};
    {first_rd_req, first_ar, first_r, first_rd_rsp} = {4{64'(-1)}};
    repeat (100) @(posedge clk);
    $display("after reset: write request taken in cycle %0d, read request in cycle %0d",
             first_req - release_cycle, first_rd_req - release_cycle);
    $display(
        "latency: request to AWVALID %0d, request to ARVALID %0d, B to response %0d, R to data %0d",
        first_aw - first_req, first_ar - first_rd_req, first_wr_rsp - first_b,
        first_rd_rsp - first_r);
    if (first_req < 0 || first_req - release_cycle > 3)
      fail("write request not taken soon after reset");
    if (first_rd_req < 0 || first_rd_req - release_cycle > 3)
      fail("read request not taken soon after reset");
    if (first_aw - first_req != 1 || first_ar - first_rd_req != 1)
      fail("address latency is not one cycle");
    if (first_wr_rsp - first_b != 1 || first_rd_rsp - first_r != 1)
      fail("response latency is not one cycle");
  endtask

  task automatic compare_memory();
    int checked = 0;
    foreach (reference[addr]) begin
      if (!memory.exists(addr)) fail($sformatf("byte %h never written", addr));
      else if (memory[addr] != reference[addr])
        fail($sformatf("byte %h is %02x expected %02x", addr, memory[addr], reference[addr]));
      checked++;
    end
    foreach (memory[addr]) begin
      if (!reference.exists(addr)) fail($sformatf("stray write at %h", addr));
    end
    $display("memory: %0d bytes compared", checked);
    if (checked == 0) fail("no bytes compared");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wr_req_valid = '0;
    wr_beat_valid = '0;
    rd_req_valid = '0;
    {awready, wready, arready, bvalid, rvalid} = '0;
    foreach (write_issued[c]) write_issued[c] = 0;
    foreach (read_issued[c]) read_issued[c] = 0;

    // Requests wait from the start, so they are offered in the first cycle
    add_traffic(600, 600, 1'b0);
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    release_and_measure();
    drain("random");

    // Reads held on AR, then a write offered behind them
    ready_pct = 100;
    ar_hold = 1'b1;
    for (int k = 0; k < 4; k++) read_todo[0].push_back(new_read(0, 1'b0));
    repeat (20) @(posedge clk);
    begin
      longint held;
      longint shown;
      held  = reads_taken - reads_on_ar;
      shown = 0;
      write_todo[1].push_back(new_write(1));
      repeat (50) begin
        @(posedge clk);
        if (awvalid || wvalid) shown++;
      end
      $display("read order: %0d reads held on AR, write shown on AW or W in %0d of 50 cycles",
               held, shown);
      if (held == 0) fail("read order: no read held on AR");
      if (shown != 0) fail("read order: write issued while earlier reads wait on AR");
    end
    ar_hold = 1'b0;
    drain("read order");
    ready_pct = 70;

    // Requests in every cycle, from one client and from all of them
    ready_pct = 100;
    back_to_back(1, 16, 8);
    back_to_back(N_RD, 6, 2);
    ready_pct = 70;

    // Long read latency, so the read limit is reached
    latency_min = 200;
    latency_max = 400;
    ready_pct = 100;
    reads_open_max = 0;
    add_traffic(20, 60, 1'b1);
    drain("read limit");
    if (reads_open_max != MaxReads)
      fail($sformatf("at most %0d reads outstanding", reads_open_max));

    // Longer write response latency, so each client reaches its write limit
    latency_min = 1500;
    latency_max = 2000;
    write_open_max = 0;
    add_traffic(60, 0, 1'b0);
    drain("write limit");
    $display("at most %0d writes of one client outstanding", write_open_max);
    if (write_open_max != 32) fail("write limit of 32 per client not reached or passed");

    // Reset in mid-traffic, then more requests
    latency_min = 0;
    latency_max = 60;
    ready_pct   = 60;
    add_traffic(100, 100, 1'b0);
    repeat (200 + $urandom_range(200)) @(posedge clk);
    reset_pulse(5);
    drain("after reset");

    compare_memory();
    $display("writes checked against earlier reads: %0d, %0d offered with reads before AR",
             order_checked, order_waits);
    if (order_waits == 0) fail("no write offered behind a read waiting for AR");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(Watchdog * 20);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
