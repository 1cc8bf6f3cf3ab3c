module tb_ctrl_cmd #(
    parameter int unsigned BUILD = 0
);

  import flt_pkg::*;

  timeunit 1ns / 1ps;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam longint unsigned WatchdogCycles = 400_000;

  // RECORD LAYOUT, from the interface specification
  localparam int unsigned EntryBytes = 32;
  localparam int unsigned CompletionBytes = 16;
  localparam int unsigned BlockBytes = 256;

  localparam int unsigned StOk = 0;
  localparam int unsigned StBadConn = 1;
  localparam int unsigned StTableFull = 2;
  localparam int unsigned StDuplicate = 3;
  localparam int unsigned StAxiError = 4;
  localparam int unsigned StBadOpcode = 5;
  localparam int unsigned StBadBlock = 6;
  localparam int unsigned Statuses = 7;

  // Limits of the connection block fields that install and modify check
  localparam int unsigned MssMin = 512;
  localparam int unsigned MssMax = 8920;
  localparam int unsigned RingLog2Min = 12;
  localparam int unsigned RingLog2Max = 30;

  localparam longint unsigned CmdBase = 64'h0000_0012_3400_0000;
  localparam longint unsigned CcBase = 64'h0000_0012_3500_0000;
  localparam longint unsigned BlockArea = 64'h0000_0040_0000_0000;
  localparam longint unsigned BlockAreaBytes = 64'h0010_0000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  int seed;

  initial forever #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("MISMATCH @%0d: %s", cycle, text);
  endfunction

  // DUT
  logic                  run;
  ring_cfg_t             cmd_ring;
  logic           [31:0] cmd_prod;
  logic           [31:0] cmd_cons;
  ring_cfg_t             cc_ring;
  logic           [31:0] cc_cons;
  logic           [31:0] cc_prod;
  logic                  idle;

  logic                  rd_valid;
  logic                  rd_ready;
  axi_rd_req_t           rd_req;
  logic                  rd_rsp_valid;
  axi_rd_rsp_t           rd_rsp;
  logic                  wr_req_valid;
  logic                  wr_req_ready;
  axi_wr_req_t           wr_req;
  logic                  wr_beat_valid;
  logic                  wr_beat_ready;
  axi_wr_beat_t          wr_beat;
  logic                  wr_rsp_valid;
  axi_wr_rsp_t           wr_rsp;

  logic                  lookup_valid;
  logic                  lookup_ready;
  lookup_cmd_t           lookup_cmd;
  logic                  lookup_done;
  logic                  lookup_ok;
  logic                  lookup_full;
  logic                  conn_valid;
  logic                  conn_ready;
  conn_cmd_t             conn_cmd;
  logic                  conn_rsp_valid;
  conn_cmd_rsp_t         conn_rsp;
  logic                  ctx_valid;
  logic                  ctx_ready;
  place_ctx_cmd_t        ctx_cmd;
  logic                  ctx_done;
  place_ctx_rsp_t        ctx_rsp;
  logic                  tpl_valid;
  logic                  tpl_ready;
  conn_id_t              tpl_conn;
  ack_template_t         tpl_data;
  logic                  send_valid;
  logic                  send_ready;
  conn_id_t              send_conn;
  flt_tso_pkg::tso_ctx_t send_ctx;
  logic                  send_done;
  logic                  send_resume;
  seq_t                  send_resume_seq;
  logic                  hold_valid;
  logic                  hold_set;
  conn_id_t              hold_id;
  logic                  release_idle;
  logic                  release_walked;
  logic                  done;
  logic                  axi_error;

  flt_ctrl_cmd #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .run_i           (run),
      .cmd_ring_i      (cmd_ring),
      .cmd_prod_i      (cmd_prod),
      .cmd_cons_o      (cmd_cons),
      .cc_ring_i       (cc_ring),
      .cc_cons_i       (cc_cons),
      .cc_prod_o       (cc_prod),
      .idle_o          (idle),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_o            (rd_req),
      .rd_rsp_valid_i  (rd_rsp_valid),
      .rd_rsp_i        (rd_rsp),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready),
      .wr_req_o        (wr_req),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready),
      .wr_beat_o       (wr_beat),
      .wr_rsp_valid_i  (wr_rsp_valid),
      .wr_rsp_i        (wr_rsp),
      .lookup_valid_o  (lookup_valid),
      .lookup_ready_i  (lookup_ready),
      .lookup_o        (lookup_cmd),
      .lookup_done_i   (lookup_done),
      .lookup_ok_i     (lookup_ok),
      .lookup_full_i   (lookup_full),
      .conn_valid_o    (conn_valid),
      .conn_ready_i    (conn_ready),
      .conn_o          (conn_cmd),
      .conn_rsp_valid_i(conn_rsp_valid),
      .conn_rsp_i      (conn_rsp),
      .ctx_valid_o     (ctx_valid),
      .ctx_ready_i     (ctx_ready),
      .ctx_o           (ctx_cmd),
      .ctx_done_i      (ctx_done),
      .ctx_rsp_i       (ctx_rsp),
      .tpl_valid_o     (tpl_valid),
      .tpl_ready_i     (tpl_ready),
      .tpl_conn_o      (tpl_conn),
      .tpl_o           (tpl_data),
      .send_valid_o    (send_valid),
      .send_ready_i    (send_ready),
      .send_conn_o     (send_conn),
      .send_o          (send_ctx),
      .send_done_i     (send_done),
      .send_wait_acks_o(),
      .send_resume_o   (send_resume),
      .send_resume_seq_o(send_resume_seq),
      .hold_valid_o    (hold_valid),
      .hold_set_o      (hold_set),
      .hold_id_o       (hold_id),
      .release_idle_i  (release_idle),
      .release_walked_i(release_walked),
      .done_o          (done),
      .axi_error_o     (axi_error)
  );

  // KNOBS
  int ready_pct = 70;  // ready of every model, per cycle
  int latency_max = 30;  // memory and unit answer latency
  int lookup_capacity = 1 << 30;  // inserts beyond it are refused for lack of room

  // EVENT LOG
  // Every request the queue makes, in handshake order, with the answer it got.
  typedef enum int unsigned {
    K_RD,
    K_WR,
    K_LOOKUP,
    K_CONN,
    K_CTX,
    K_TPL,
    K_SEND
  } kind_e;

  typedef struct {
    kind_e           kind;
    longint unsigned addr;
    int              beats;
    bit              error;
    bit              answered;
    lookup_cmd_t     lookup;
    bit              ok;
    bit              full;
    conn_cmd_t       conn;
    conn_cmd_rsp_t   conn_rsp;
    place_ctx_cmd_t  ctx;
    place_ctx_rsp_t  ctx_rsp;
    conn_id_t        tpl_conn;
    ack_template_t   tpl;
    flt_tso_pkg::tso_ctx_t send;
  } event_t;

  event_t events[$];
  event_t empty_event;

  function automatic void log_event(event_t item);
    events.push_back(item);
  endfunction

  // HOST MEMORY
  byte unsigned memory[longint unsigned];

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    axi_resp_e       resp;
  } error_range_t;

  error_range_t error_ranges[$];

  function automatic byte unsigned mem_byte(longint unsigned addr);
    return memory.exists(addr) ? memory[addr] : 8'h00;
  endfunction

  function automatic axi_resp_e resp_for(longint unsigned addr, int bytes);
    foreach (error_ranges[index]) begin
      if (addr + longint'(bytes) > error_ranges[index].low && addr < error_ranges[index].high)
        return error_ranges[index].resp;
    end
    return RESP_OKAY;
  endfunction

  // Current command and the addresses it may write
  longint unsigned write_block = 0;
  bit              write_block_allowed = 1'b0;
  int unsigned     cc_entries;
  int unsigned     completions_seen = 0;  // OKAY completions since reset
  int unsigned     completion_okays = 0;

  // READ MODEL
  // Bursts of different IDs return in any order and interleave.
  typedef struct {
    longint unsigned addr;
    int              len;
    logic [15:0]     tag;
    int              beat;
    longint unsigned due;
    int              log_index;
  } read_burst_t;

  read_burst_t reads_open[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open.delete();
      rd_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
      rd_rsp <= '0;
    end else begin
      rd_rsp_valid <= 1'b0;
      if (rd_valid && rd_ready) begin
        read_burst_t burst;
        event_t item;
        burst.addr = rd_req.addr;
        burst.len = int'(rd_req.len);
        burst.tag = rd_req.tag;
        burst.beat = 0;
        burst.due = cycle + 64'($urandom_range(latency_max));
        burst.log_index = events.size();
        reads_open.push_back(burst);
        if (rd_req.addr[4:0] != 5'd0) fail($sformatf("read at 0x%h not beat aligned", rd_req.addr));
        if (rd_req.addr[11:0] + 32 * (rd_req.len + 1) > 4096)
          fail($sformatf("read at 0x%h of %0d beats crosses 4 KiB", rd_req.addr, rd_req.len + 1));
        item = empty_event;
        item.kind = K_RD;
        item.addr = rd_req.addr;
        item.beats = int'(rd_req.len) + 1;
        log_event(item);
      end
      if (reads_open.size() > 0) begin
        int pick;
        pick = $urandom_range(reads_open.size() - 1);
        if (reads_open[pick].due <= cycle) begin
          longint unsigned addr;
          logic [255:0] data;
          axi_resp_e resp;
          addr = reads_open[pick].addr + 64'(32 * reads_open[pick].beat);
          for (int index = 0; index < 32; index++) data[8*index+:8] = mem_byte(addr + 64'(index));
          resp = resp_for(addr, 32);
          rd_rsp_valid <= 1'b1;
          rd_rsp.tag   <= reads_open[pick].tag;
          rd_rsp.beat  <= 4'(reads_open[pick].beat);
          rd_rsp.last  <= reads_open[pick].beat == reads_open[pick].len;
          rd_rsp.resp  <= resp;
          rd_rsp.data  <= (resp == RESP_OKAY) ? data : 256'(64'hDEAD_BEEF_0BAD_F00D);
          if (resp != RESP_OKAY && reads_open[pick].log_index < events.size())
            events[reads_open[pick].log_index].error = 1'b1;
          if (reads_open[pick].beat == reads_open[pick].len) reads_open.delete(pick);
          else reads_open[pick].beat++;
        end
      end
      rd_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // WRITE MODEL
  // One ID, so responses return in order. Bursts that touch an error range write nothing.
  typedef struct {
    longint unsigned addr;
    int              len;
    int              beat;
    axi_resp_e       resp;
    longint unsigned due;
    bit              completion;
  } write_burst_t;

  write_burst_t writes_open[$];  // waiting for data
  write_burst_t writes_done[$];  // waiting for the response

  function automatic bit in_cc_ring(longint unsigned addr);
    return addr >= cc_ring.base && addr < cc_ring.base + 64'(cc_entries * CompletionBytes);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open.delete();
      writes_done.delete();
      wr_req_ready <= 1'b0;
      wr_beat_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
    end else begin
      wr_rsp_valid <= 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        write_burst_t burst;
        event_t item;
        burst.addr = wr_req.addr;
        burst.len = int'(wr_req.len);
        burst.beat = 0;
        burst.resp = resp_for(wr_req.addr, 32 * (int'(wr_req.len) + 1) - int'(wr_req.addr[4:0]));
        burst.completion = in_cc_ring(wr_req.addr);
        writes_open.push_back(burst);
        if ({wr_req.addr[11:5], 5'd0} + 32 * (wr_req.len + 1) > 4096)
          fail($sformatf("write at 0x%h of %0d beats crosses 4 KiB", wr_req.addr, wr_req.len + 1));
        if (burst.completion) begin
          int unsigned index;
          index = int'((wr_req.addr - cc_ring.base) / CompletionBytes);
          if (index != completions_seen % cc_entries)
            fail(
                $sformatf(
                "completion written to slot %0d, expected %0d", index, completions_seen % cc_entries
                ));
          if (completions_seen - cc_cons >= cc_entries)
            fail($sformatf(
                 "completion written with the ring full (%0d written, %0d consumed)",
                 completions_seen,
                 cc_cons
                 ));
          if (wr_req.len != 0) fail("completion burst longer than one beat");
        end else if (!(write_block_allowed && wr_req.addr >= write_block
                       && wr_req.addr < write_block + BlockBytes)) begin
          fail($sformatf(
               "write at 0x%h outside the completion ring and the retrieved block", wr_req.addr));
        end
        item = empty_event;
        item.kind = K_WR;
        item.addr = wr_req.addr;
        item.beats = int'(wr_req.len) + 1;
        item.error = burst.resp != RESP_OKAY;
        log_event(item);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        if (writes_open.size() == 0) begin
          fail("write beat ahead of its request");
        end else begin
          longint unsigned addr;
          addr = {writes_open[0].addr[63:5], 5'd0} + 64'(32 * writes_open[0].beat);
          if (writes_open[0].resp == RESP_OKAY) begin
            for (int index = 0; index < 32; index++) begin
              if (wr_beat.strb[index]) begin
                if (addr + 64'(index) < writes_open[0].addr) fail("strobe below the burst address");
                else if (!in_cc_ring(
                        addr + 64'(index)
                    ) && !(write_block_allowed && addr + 64'(index) >= write_block + 64 &&
                           addr + 64'(index) < write_block + 224))
                  fail($sformatf("byte written at 0x%h outside the allowed bytes", addr + 64'(index)
                       ));
                memory[addr+64'(index)] = wr_beat.data[8*index+:8];
              end
            end
          end
          if (writes_open[0].beat == writes_open[0].len) begin
            write_burst_t burst;
            burst = writes_open.pop_front();
            burst.due = cycle + 64'($urandom_range(latency_max));
            writes_done.push_back(burst);
          end else begin
            writes_open[0].beat++;
          end
        end
      end
      if (writes_done.size() > 0 && writes_done[0].due <= cycle) begin
        write_burst_t burst;
        burst = writes_done.pop_front();
        wr_rsp_valid <= 1'b1;
        wr_rsp.resp  <= burst.resp;
        if (burst.completion && burst.resp == RESP_OKAY) completion_okays++;
      end
      // Beats are taken only for a burst whose address has been taken, as the AXI manager does
      wr_req_ready  <= $urandom_range(99) < ready_pct;
      wr_beat_ready <= writes_open.size() > 0 && $urandom_range(99) < ready_pct;
    end
  end

  // The producer index moves only after the completion's OKAY has been delivered
  always @(posedge clk) begin
    if (rst_n && cc_prod > completion_okays)
      fail($sformatf("CC_PROD %0d ahead of %0d OKAY completions", cc_prod, completion_okays));
  end

  // LOOKUP MODEL
  // Exact tuples with the connection each maps to, keyed by the tuple's hex text.
  conn_ref_t lookup_table[string];

  function automatic string tuple_key(tuple_t tuple);
    return $sformatf("%h", tuple);
  endfunction

  bit lookup_busy = 1'b0;
  longint unsigned lookup_due;
  int lookup_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_busy = 1'b0;
      lookup_table.delete();
      lookup_ready <= 1'b0;
      lookup_done <= 1'b0;
      lookup_ok <= 1'b0;
      lookup_full <= 1'b0;
    end else begin
      lookup_done <= 1'b0;
      lookup_ok   <= 1'b0;
      lookup_full <= 1'b0;
      if (lookup_valid && lookup_ready) begin
        event_t item;
        if (lookup_busy) fail("lookup command while one is open");
        item = empty_event;
        item.kind = K_LOOKUP;
        item.lookup = lookup_cmd;
        lookup_index = events.size();
        log_event(item);
        lookup_busy = 1'b1;
        lookup_due  = cycle + 64'($urandom_range(latency_max, 6));
      end else if (lookup_busy && lookup_due <= cycle) begin
        string key;
        bit ok;
        bit full;
        key  = tuple_key(events[lookup_index].lookup.tuple);
        ok   = 1'b0;
        full = 1'b0;
        if (events[lookup_index].lookup.op == LOOKUP_DELETE) begin
          ok = lookup_table.exists(key);
          if (ok) lookup_table.delete(key);
        end else if (!lookup_table.exists(key)) begin
          if (lookup_table.num() < lookup_capacity) begin
            lookup_table[key] = events[lookup_index].lookup.conn;
            ok = 1'b1;
          end else begin
            full = 1'b1;
          end
        end
        events[lookup_index].ok = ok;
        events[lookup_index].full = full;
        events[lookup_index].answered = 1'b1;
        lookup_done <= 1'b1;
        lookup_ok   <= ok;
        lookup_full <= full;
        lookup_busy = 1'b0;
      end
      lookup_ready <= !lookup_busy && $urandom_range(99) < ready_pct;
    end
  end

  // CONNECTION PIPELINE MODEL
  // Command rules of the connection pipeline note, on the connection number alone.
  conn_state_t     conn_state       [CFG.conn_count];
  bit              conn_quarantined [CFG.conn_count];

  bit              conn_busy = 1'b0;
  longint unsigned conn_due;
  int              conn_index;

  function automatic conn_state_t installed_state(conn_block_t block, gen_t gen);
    conn_state_t state;
    state = '0;
    state.flags.installed = 1'b1;
    state.flags.ts_on = block.ts_on;
    state.flags.sack_ok = block.sack_ok;
    state.gen = gen;
    state.mss = block.mss;
    state.rcv_nxt = block.rcv_nxt;
    state.snd_una = block.snd_una;
    state.snd_nxt = block.snd_nxt;
    state.snd_wnd = block.snd_wnd;
    state.ts_recent = block.ts_recent;
    state.ts_offset = block.ts_offset;
    // Fields the block does not hold, so that a write-back of them shows
    state.reserved = {$urandom, 8'($urandom)};
    state.bytes_acked = CwndBits'($urandom_range(1, (1 << CwndBits) - 1));
    state.cwnd = block.cwnd;
    state.ssthresh = block.ssthresh;
    state.last_ack = block.rcv_nxt;
    state.rcv_limit = block.rcv_credit + (32'd1 << block.rcv_ring_log2);
    state.send_tail = block.send_tail;
    state.snd_wscale = block.snd_wscale;
    state.rcv_wscale = block.rcv_wscale;
    state.rcv_ring_log2 = block.rcv_ring_log2;
    return state;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conn_busy = 1'b0;
      foreach (conn_state[index]) begin
        conn_state[index] = '0;
        conn_quarantined[index] = 1'b0;
      end
      conn_ready <= 1'b0;
      conn_rsp_valid <= 1'b0;
      conn_rsp <= '0;
    end else begin
      conn_rsp_valid <= 1'b0;
      if (conn_valid && conn_ready) begin
        event_t item;
        if (conn_busy) fail("connection command while one is open");
        item = empty_event;
        item.kind = K_CONN;
        item.conn = conn_cmd;
        conn_index = events.size();
        log_event(item);
        conn_busy = 1'b1;
        conn_due  = cycle + 64'($urandom_range(latency_max, 5));
      end else if (conn_busy && conn_due <= cycle) begin
        conn_cmd_t command;
        conn_cmd_rsp_t answer;
        conn_state_t state;
        bit installed;
        bit quarantined;
        int unsigned id;
        command = events[conn_index].conn;
        id = int'(command.id) % CFG.conn_count;
        state = conn_state[id];
        installed = state.flags.installed;
        quarantined = conn_quarantined[id];
        answer = '0;
        answer.op = command.op;
        answer.id = command.id;
        answer.status = CMD_OK;
        unique case (command.op)
          CMD_INSTALL: begin
            if (installed || quarantined) answer.status = CMD_BAD_CONN;
            else state = installed_state(command.block, state.gen + 1'b1);
          end
          CMD_MODIFY: begin
            if (!installed || quarantined) answer.status = CMD_BAD_CONN;
            else if (command.resume) state.flags.paused = 1'b0;
          end
          CMD_RETRIEVE: begin
            if (!installed && !quarantined) answer.status = CMD_BAD_CONN;
            else state.flags.installed = 1'b0;
          end
          default: begin
            if (!installed && !quarantined) begin
              answer.status = CMD_BAD_CONN;
            end else begin
              state = '0;
              state.gen = conn_state[id].gen + 1'b1;
              quarantined = 1'b0;
            end
          end
        endcase
        answer.gen = state.gen;
        answer.quarantined = quarantined;
        answer.state = command.op == CMD_RETRIEVE ? conn_state[id] : state;
        conn_state[id] = state;
        conn_quarantined[id] = quarantined;
        events[conn_index].conn_rsp = answer;
        events[conn_index].answered = 1'b1;
        conn_rsp_valid <= 1'b1;
        conn_rsp <= answer;
        conn_busy = 1'b0;
      end
      conn_ready <= !conn_busy && $urandom_range(99) < ready_pct;
    end
  end

  // PLACEMENT CONTEXT MODEL
  seq_t            ctx_confirmed   [CFG.conn_count];

  bit              ctx_busy = 1'b0;
  longint unsigned ctx_due;
  int              ctx_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy = 1'b0;
      foreach (ctx_confirmed[index]) ctx_confirmed[index] = '0;
      ctx_ready <= 1'b0;
      ctx_done  <= 1'b0;
      ctx_rsp   <= '0;
    end else begin
      ctx_done <= 1'b0;
      if (ctx_valid && ctx_ready) begin
        event_t item;
        if (ctx_busy) fail("context command while one is open");
        item = empty_event;
        item.kind = K_CTX;
        item.ctx = ctx_cmd;
        ctx_index = events.size();
        log_event(item);
        ctx_busy = 1'b1;

        // A remove waits for the old generation's writes, so it can take long
        ctx_due = cycle +
            64'($urandom_range(ctx_cmd.op == PCTX_REMOVE ? 4 * latency_max : latency_max, 1));
      end else if (ctx_busy && ctx_due <= cycle) begin
        place_ctx_rsp_t answer;
        int unsigned id;
        id = int'(events[ctx_index].ctx.conn.id) % CFG.conn_count;
        if (events[ctx_index].ctx.op == PCTX_INSTALL)
          ctx_confirmed[id] = events[ctx_index].ctx.rcv_nxt;
        answer.op = events[ctx_index].ctx.op;
        answer.id = events[ctx_index].ctx.conn.id;
        answer.confirmed = ctx_confirmed[id];
        events[ctx_index].ctx_rsp = answer;
        events[ctx_index].answered = 1'b1;
        ctx_done <= 1'b1;
        ctx_rsp  <= answer;
        ctx_busy = 1'b0;
      end
      ctx_ready <= !ctx_busy && $urandom_range(99) < ready_pct;
    end
  end

  // TEMPLATE PORT
  ack_template_t templates[CFG.conn_count];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tpl_ready <= 1'b0;
    end else begin
      if (tpl_valid && tpl_ready) begin
        event_t item;
        item = empty_event;
        item.kind = K_TPL;
        item.tpl_conn = tpl_conn;
        item.tpl = tpl_data;
        item.answered = 1'b1;
        log_event(item);
        templates[int'(tpl_conn)%CFG.conn_count] = tpl_data;
      end
      tpl_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // SEND CONTEXT MODEL
  // The write is answered after a random drain time, and the command must not go on before that.
  bit              send_busy = 1'b0;
  longint unsigned send_due;
  typedef struct {
    conn_id_t conn;
    seq_t     seq;
  } resume_t;

  resume_t         resumes[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_busy = 1'b0;
      resumes.delete();
      send_ready <= 1'b0;
      send_done  <= 1'b0;
    end else begin
      send_done <= 1'b0;
      if (send_resume) resumes.push_back('{conn: send_conn, seq: send_resume_seq});
      if (send_busy && (rd_valid || wr_req_valid || lookup_valid || conn_valid || ctx_valid || tpl_valid
                        || send_valid || done))
        fail("command went on before its send context write drained");
      if (send_valid && send_ready) begin
        event_t item;
        if (send_busy) fail("send context write while one is open");
        item = empty_event;
        item.kind = K_SEND;
        item.tpl_conn = send_conn;
        item.send = send_ctx;
        item.answered = 1'b1;
        log_event(item);
        send_busy = 1'b1;
        send_due = cycle + 64'($urandom_range(2 * latency_max, 1));
      end else if (send_busy && send_due <= cycle) begin
        send_done <= 1'b1;
        send_busy = 1'b0;
      end
      send_ready <= !send_busy && $urandom_range(99) < ready_pct;
    end
  end

  // RELEASING BIT
  // Every retrieve and abort that reaches the pipeline must hold its connection's releasing bit from
  // before the pipeline command until, after the response, either the walk of its islands has ended
  // or the walk path has been quiet for four cycles. The walk path is modelled as busy for a random
  // time after each response, with short idle gaps that must not end the wait, and ends half of its
  // busy times with the end of the connection's walk.
  localparam int unsigned QuietNeeded = 4;

  logic     hold_open;
  conn_id_t hold_conn;
  logic     hold_answered;  // pipeline response seen while the bit is held
  logic     walked_seen;  // the connection's walk ended after the response
  int       walked_age;
  int       busy_left;
  int       quiet_run;
  int unsigned holds_set = 0;
  int unsigned holds_cleared = 0;
  int unsigned releases_expected = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_open     = 1'b0;
      hold_answered = 1'b0;
      busy_left     = 0;
      quiet_run     = 0;
      release_idle <= 1'b1;
      release_walked <= 1'b0;
      walked_seen = 1'b0;
    end else begin
      if (conn_valid && conn_ready && conn_cmd.op inside {CMD_RETRIEVE, CMD_ABORT} && hold_open) begin
        if (conn_cmd.id != hold_conn) fail("pipeline command for another connection than the held one");
        releases_expected++;
      end else if (conn_valid && conn_ready && conn_cmd.op == CMD_RETRIEVE) begin
        fail("retrieve reached the pipeline without its releasing bit");
      end
      if (hold_open && hold_answered && release_walked) begin
        walked_seen = 1'b1;
        walked_age  = 0;
      end
      if (conn_rsp_valid && hold_open) begin
        hold_answered = 1'b1;
        walked_seen = 1'b0;
        busy_left = $urandom_range(99) < 30 ? 0 : $urandom_range(60, 1);
      end
      if (hold_valid && hold_set) begin
        if (hold_open) fail("releasing bit set twice");
        hold_open = 1'b1;
        hold_conn = hold_id;
        hold_answered = 1'b0;
        walked_seen = 1'b0;
        holds_set++;
      end else if (hold_valid) begin
        if (!hold_open) fail("releasing bit cleared while not set");
        else if (hold_id != hold_conn) fail("releasing bit cleared for another connection");
        if (!hold_answered) fail("releasing bit cleared before the pipeline response");
        if (quiet_run < QuietNeeded && !walked_seen)
          fail($sformatf("releasing bit cleared after %0d quiet cycles and no walk", quiet_run));
        hold_open = 1'b0;
        holds_cleared++;
      end
      if (hold_open && (tpl_valid || ctx_valid || done))
        fail("command went on while the releasing bit was held");
      if (hold_open && hold_answered && !conn_rsp_valid &&
          (quiet_run > QuietNeeded + 1 || walked_seen && walked_age > 1))
        fail("releasing bit held after the walk path went quiet or the walk ended");
      if (walked_seen) walked_age++;

      quiet_run = release_idle ? quiet_run + 1 : 0;
      if (conn_rsp_valid && hold_open) quiet_run = 0;
      release_walked <= busy_left == 1 && $urandom_range(1) == 1;
      if (busy_left > 0) begin
        busy_left--;
        release_idle <= $urandom_range(99) < 10;
      end else begin
        release_idle <= $urandom_range(99) < 97;
      end
    end
  end

  // Nothing is offered while the reset is asserted
  always @(posedge clk) begin
    if (!rst_n && (rd_valid || wr_req_valid || wr_beat_valid || lookup_valid || conn_valid || ctx_valid
                   || tpl_valid || send_valid || send_resume || hold_valid || done || axi_error))
      fail("request or event during reset");
  end

  // HOST SIDE
  typedef byte unsigned block_t[BlockBytes];

  typedef struct {
    byte unsigned    opcode;
    logic [15:0]     number;
    logic [31:0]     tag;
    longint unsigned block_addr;
    logic [31:0]     mask;
    block_t          block;       // as the host wrote it
    int unsigned     index;       // command ring position
  } posted_t;

  posted_t posted[$];
  int unsigned posted_count = 0;  // entries written since reset
  int unsigned checked = 0;  // completions checked
  int unsigned done_pulses = 0;
  int unsigned error_pulses = 0;
  int unsigned status_seen[Statuses];
  int unsigned bad_block_pct = 0;  // blocks with a field outside its limits
  longint unsigned block_next = BlockArea;
  byte unsigned cc_shadow[longint unsigned];

  function automatic logic [31:0] le32(block_t block, int offset);
    return {block[offset+3], block[offset+2], block[offset+1], block[offset]};
  endfunction

  function automatic logic [15:0] le16(block_t block, int offset);
    return {block[offset+1], block[offset]};
  endfunction

  function automatic void put32(ref block_t block, input int offset, input logic [31:0] value);
    for (int index = 0; index < 4; index++) block[offset+index] = value[8*index+:8];
  endfunction

  // EXPECTED FIELDS, from the connection block table
  function automatic tuple_t exp_tuple(block_t block);
    tuple_t tuple;
    tuple = '0;
    tuple.port = block[36][1:0];
    tuple.vlan_id = block[37][4:3] != 0 ? le16(block, 38) & 16'h0FFF : 16'd0;
    tuple.ipv6 = block[37][0];
    for (int index = 0; index < 16; index++) begin
      if (tuple.ipv6 || index < 4) begin
        tuple.remote_addr = (tuple.remote_addr << 8) | 128'(block[index]);
        tuple.local_addr  = (tuple.local_addr << 8) | 128'(block[16+index]);
      end
    end
    tuple.remote_port = le16(block, 32);
    tuple.local_port  = le16(block, 34);
    return tuple;
  endfunction

  function automatic ack_template_t exp_template(block_t block, gen_t gen);
    ack_template_t tpl;
    tuple_t tuple;
    tuple = exp_tuple(block);
    tpl = '0;
    tpl.gen = gen;
    tpl.port = block[36][1:0];
    for (int index = 0; index < 6; index++) begin
      tpl.peer_mac  = (tpl.peer_mac << 8) | 48'(block[40+index]);
      tpl.local_mac = (tpl.local_mac << 8) | 48'(block[46+index]);
    end
    tpl.vlan_count = block[37][4:3];
    tpl.outer_tpid = le16(block, 52);
    tpl.outer_tci = le16(block, 38);
    tpl.inner_tpid = le16(block, 54);
    tpl.inner_tci = le16(block, 56);
    tpl.ipv6 = block[37][0];
    tpl.hop_limit = block[58];
    tpl.traffic_class = block[59];
    tpl.flow_label = 20'(le32(block, 60));
    tpl.remote_addr = tuple.remote_addr;
    tpl.local_addr = tuple.local_addr;
    tpl.remote_port = tuple.remote_port;
    tpl.local_port = tuple.local_port;
    tpl.ts_on = block[37][1];
    tpl.sack_ok = block[37][2];
    return tpl;
  endfunction

  function automatic conn_block_t exp_conn_block(block_t block);
    conn_block_t fields;
    fields.ts_on = block[37][1];
    fields.sack_ok = block[37][2];
    fields.irs = le32(block, 64);
    fields.iss = le32(block, 68);
    fields.rcv_nxt = le32(block, 72);
    fields.snd_una = le32(block, 76);
    fields.snd_nxt = le32(block, 80);
    fields.snd_wnd = le32(block, 84);
    fields.snd_wscale = block[88][3:0];
    fields.rcv_wscale = block[89][3:0];
    fields.mss = le16(block, 90);
    fields.ts_recent = le32(block, 92);
    fields.ts_offset = le32(block, 96);
    fields.cwnd = le32(block, 100);
    fields.ssthresh = le32(block, 104);
    fields.rcv_ring_log2 = block[120][4:0];
    fields.send_tail = le32(block, 140);
    fields.rcv_credit = le32(block, 144);
    return fields;
  endfunction

  // Send context: the block's send ring and MSS, or the smallest legal values for a removed connection
  function automatic flt_tso_pkg::tso_ctx_t exp_send(block_t block, gen_t gen, bit removed);
    flt_tso_pkg::tso_ctx_t ctx;
    ctx = '0;
    ctx.gen = gen;
    if (removed) begin
      ctx.ring_log2 = 5'd12;
      ctx.mss = 16'd512;
    end else begin
      ctx.ring_base = {le32(block, 132), le32(block, 128)};
      ctx.ring_log2 = block[136][4:0];
      ctx.iss = le32(block, 68);
      ctx.mss = le16(block, 90);
    end
    return ctx;
  endfunction

  function automatic void check_send(conn_id_t id, block_t block, gen_t gen, bit removed, string what);
    event_t item;
    if (!take(K_SEND, what, item)) return;
    if (item.tpl_conn != id || item.send !== exp_send(block, gen, removed))
      fail($sformatf("%s %0d %h, expected %h", what, item.tpl_conn, item.send, exp_send(block, gen, removed)));
  endfunction

  function automatic place_ctx_cmd_t exp_ctx(place_ctx_op_e op, block_t block, gen_t gen,
                                             conn_id_t id);
    place_ctx_cmd_t ctx;
    ctx = '0;
    ctx.op = op;
    ctx.conn.gen = gen;
    ctx.conn.id = id;
    if (op != PCTX_REMOVE) begin
      ctx.ring_base = {le32(block, 116), le32(block, 112)};
      ctx.ring_log2 = block[120][4:0];
      ctx.irs = le32(block, 64);
      ctx.rcv_nxt = le32(block, 72);
      ctx.credit = le32(block, 144);
      ctx.snd_una = le32(block, 76);
      ctx.digest_valid = block[176][1:0];
      ctx.digest_start[0] = le32(block, 160);
      ctx.digest_end[0] = le32(block, 164);
      ctx.digest_start[1] = le32(block, 168);
      ctx.digest_end[1] = le32(block, 172);
    end
    return ctx;
  endfunction

  // Block after a retrieve: the state fields the block defines, the rest as the host left it
  function automatic block_t exp_writeback(block_t block, conn_cmd_rsp_t answer, seq_t confirmed);
    block_t result;
    conn_state_t state;
    result = block;
    state  = answer.state;
    put32(result, 72, confirmed);
    put32(result, 76, state.snd_una);
    put32(result, 80, state.snd_nxt);
    put32(result, 84, state.snd_wnd);
    result[88] = 8'(state.snd_wscale);
    result[89] = 8'(state.rcv_wscale);
    result[90] = state.mss[7:0];
    result[91] = state.mss[15:8];
    put32(result, 92, state.ts_recent);
    put32(result, 96, state.ts_offset);
    put32(result, 100, state.cwnd);
    put32(result, 104, state.ssthresh);
    result[120] = 8'(state.rcv_ring_log2);
    put32(result, 140, state.send_tail);
    put32(result, 144, state.rcv_limit - (32'd1 << state.rcv_ring_log2));
    put32(result, 192, {
          28'd0, answer.quarantined, state.flags.paused, state.flags.rst_seen, state.flags.fin_seen
          });
    put32(result, 196, confirmed);
    return result;
  endfunction

  // COMMAND CHECKER
  // Runs at each completion on the events since the fetch, and derives the expected requests from
  // the answers the models gave.
  int position;

  function automatic bit take(kind_e kind, string what, output event_t item);
    if (position >= events.size()) begin
      fail($sformatf("expected %s, no more requests", what));
      return 1'b0;
    end
    item = events[position];
    if (item.kind != kind) begin
      fail($sformatf("expected %s, saw request kind %s", what, item.kind.name()));
      return 1'b0;
    end
    position++;
    return 1'b1;
  endfunction

  function automatic void check_command(posted_t command);
    event_t item;
    int unsigned status;
    gen_t gen;
    longint unsigned entry_addr;
    longint unsigned cc_addr;
    bit read_error;
    bit [BlockBytes-1:0] covered;
    int need;
    block_t expected_block;
    bit check_block;
    seq_t confirmed;
    conn_cmd_rsp_t retrieved;

    position = 0;
    status = StOk;
    gen = '0;
    check_block = 1'b1;
    expected_block = command.block;

    // fetch
    entry_addr = cmd_ring.base + 64'((command.index % (1 << cmd_ring.log2_entries)) * EntryBytes);
    if (!take(K_RD, "command fetch", item)) return;
    if (item.addr != entry_addr || item.beats != 1)
      fail($sformatf("fetch at 0x%h (%0d beats), expected 0x%h", item.addr, item.beats, entry_addr
           ));

    if (!(command.opcode inside {8'd1, 8'd2, 8'd3, 8'd4})) begin
      status = StBadOpcode;
    end else if (32'(command.number) >= CFG.conn_count) begin
      status = StBadConn;
    end else begin
      conn_id_t id;
      id = command.number[ConnBits-1:0];

      // block reads come first and cover the fields the command needs
      read_error = 1'b0;
      covered = '0;
      while (position < events.size() && events[position].kind == K_RD) begin
        item = events[position++];
        read_error |= item.error;
        if (item.addr < command.block_addr || item.addr + 64'(32 * item.beats) > command.block_addr + BlockBytes)
          fail($sformatf(
               "block read at 0x%h outside the block at 0x%h", item.addr, command.block_addr));
        else
          for (int index = 0; index < 32 * item.beats; index++)
          covered[int'(item.addr-command.block_addr)+index] = 1;
      end
      need = command.opcode inside {8'd1, 8'd2} ? 177 : 58;
      for (int index = 0; index < need; index++) begin
        if (!covered[index]) begin
          fail($sformatf("block byte %0d not read for opcode %0d", index, command.opcode));
          break;
        end
      end

      if (read_error) begin
        status = StAxiError;
      end else if ((command.opcode == 8'd1 || (command.opcode == 8'd2 && command.mask[2])) &&
                   !block_legal(command.block)) begin
        status = StBadBlock;
      end else begin
        unique case (command.opcode)
          8'd1: begin
            if (!take(K_CONN, "connection install", item)) return;
            if (item.conn.op != CMD_INSTALL || item.conn.id != id || item.conn.resume)
              fail($sformatf(
                   "install command op %0d id %0d resume %b",
                   item.conn.op,
                   item.conn.id,
                   item.conn.resume
                   ));
            if (item.conn.block !== exp_conn_block(command.block))
              fail($sformatf(
                   "install block fields %h, expected %h",
                   item.conn.block,
                   exp_conn_block(
                       command.block
                   )
                   ));
            gen = item.conn_rsp.gen;
            if (item.conn_rsp.status != CMD_OK) begin
              status = StBadConn;
            end else begin
              if (!take(K_TPL, "template write", item)) return;
              if (item.tpl_conn != id || item.tpl !== exp_template(command.block, gen))
                fail($sformatf(
                     "template %0d %h, expected %h",
                     item.tpl_conn,
                     item.tpl,
                     exp_template(
                         command.block, gen
                     )
                     ));
              check_send(id, command.block, gen, 1'b0, "send context install");
              if (!take(K_CTX, "context install", item)) return;
              if (item.ctx !== exp_ctx(PCTX_INSTALL, command.block, gen, id))
                fail($sformatf(
                     "context install %h, expected %h",
                     item.ctx,
                     exp_ctx(
                         PCTX_INSTALL, command.block, gen, id
                     )
                     ));
              if (!take(K_LOOKUP, "lookup insert", item)) return;
              if (item.lookup.op != LOOKUP_INSERT || item.lookup.tuple !== exp_tuple(
                      command.block
                  ) || item.lookup.conn !==
                  '{gen: gen, id: id}
                  )
                fail($sformatf(
                     "lookup insert %h, expected tuple %h conn %h",
                     item.lookup,
                     exp_tuple(
                         command.block
                     ),
                     {
                       gen, id
                     }
                     ));
              if (!item.ok) begin
                status = item.full ? StTableFull : StDuplicate;
                if (!take(K_CONN, "connection abort after a refused insert", item)) return;
                if (item.conn.op != CMD_ABORT || item.conn.id != id || item.conn.resume)
                  fail($sformatf("rollback command op %0d id %0d", item.conn.op, item.conn.id));
                gen = item.conn_rsp.gen;
                if (!take(K_TPL, "template write after a refused insert", item)) return;
                if (item.tpl_conn != id || item.tpl.gen != gen)
                  fail("rollback template generation");
                check_send(id, command.block, gen, 1'b1, "send context after a refused insert");
                if (!take(K_CTX, "context remove after a refused insert", item)) return;
                if (item.ctx !== exp_ctx(PCTX_REMOVE, command.block, gen, id))
                  fail($sformatf("rollback context %h", item.ctx));
              end
            end
          end
          8'd2: begin
            if (!take(K_CONN, "connection modify", item)) return;
            if (item.conn.op != CMD_MODIFY || item.conn.id != id || item.conn.resume != command.mask[0]
                || item.conn.tx_resume != command.mask[3])
              fail($sformatf(
                   "modify command op %0d id %0d resume %b transmit resume %b",
                   item.conn.op,
                   item.conn.id,
                   item.conn.resume,
                   item.conn.tx_resume
                   ));
            if (item.conn.block !== exp_conn_block(command.block)) fail("modify block fields");
            gen = item.conn_rsp.gen;
            if (item.conn_rsp.status != CMD_OK) begin
              status = StBadConn;
            end else begin
              if (command.mask[3]) begin
                if (resumes.size() == 0 || resumes[0].conn != id) fail("no transmit resume for the modify");
                else if (resumes[0].seq != item.conn_rsp.state.snd_nxt)
                  fail($sformatf("transmit resume at %h, expected snd_nxt %h", resumes[0].seq,
                                 item.conn_rsp.state.snd_nxt));
                if (resumes.size() != 0) void'(resumes.pop_front());
              end
              if (command.mask[2]) check_send(id, command.block, gen, 1'b0, "send context modify");
            end
            if (item.conn_rsp.status == CMD_OK && command.mask[1]) begin
              if (!take(K_CTX, "digest ranges", item)) return;
              if (item.ctx !== exp_ctx(PCTX_DIGEST, command.block, gen, id))
                fail($sformatf(
                     "digest context %h, expected %h",
                     item.ctx,
                     exp_ctx(
                         PCTX_DIGEST, command.block, gen, id
                     )
                     ));
            end
          end
          default: begin
            bit retrieve;
            retrieve = command.opcode == 8'd3;
            if (!take(K_LOOKUP, "lookup delete", item)) return;
            if (item.lookup.op != LOOKUP_DELETE || item.lookup.tuple !== exp_tuple(command.block))
              fail($sformatf("lookup delete %h", item.lookup));
            if (!take(K_CONN, retrieve ? "connection retrieve" : "connection abort", item)) return;
            if (item.conn.op != (retrieve ? CMD_RETRIEVE : CMD_ABORT) || item.conn.id != id || item.conn.resume
                || item.conn.block != '0)
              fail($sformatf("remove command %h", item.conn));
            gen = item.conn_rsp.gen;
            retrieved = item.conn_rsp;
            if (item.conn_rsp.status != CMD_OK) begin
              status = StBadConn;
            end else begin
              if (!take(K_TPL, "template write", item)) return;
              if (item.tpl_conn != id || item.tpl !== exp_template(
                      command.block, retrieve ? gen + 1'b1 : gen
                  ))
                fail($sformatf("template after remove %h", item.tpl));
              check_send(id, command.block, retrieve ? gen + 1'b1 : gen, 1'b1, "send context remove");
              if (!take(K_CTX, "context remove", item)) return;
              if (item.ctx !== exp_ctx(PCTX_REMOVE, command.block, gen, id))
                fail($sformatf("context remove %h", item.ctx));
              confirmed = item.ctx_rsp.confirmed;
              if (retrieve) begin
                bit write_error;
                write_error = 1'b0;
                while (position < events.size() && events[position].kind == K_WR && !in_cc_ring(
                    events[position].addr
                )) begin
                  item = events[position++];
                  write_error |= item.error;
                end
                if (write_error) begin
                  status = StAxiError;
                  check_block = 1'b0;
                end else begin
                  expected_block = exp_writeback(command.block, retrieved, confirmed);
                end
              end
            end
          end
        endcase
      end
    end

    if (resumes.size() != 0) begin
      fail($sformatf("transmit resume for connection %0d without a modify asking for it", resumes[0].conn));
      resumes.delete();
    end

    // completion
    cc_addr = cc_ring.base + 64'((checked % cc_entries) * CompletionBytes);
    if (!take(K_WR, "completion write", item)) return;
    if (item.addr != cc_addr)
      fail($sformatf("completion at 0x%h, expected 0x%h", item.addr, cc_addr));
    if (position != events.size())
      fail($sformatf("%0d requests after the completion", events.size() - position));
    begin
      byte unsigned record[CompletionBytes];
      record = '{default: 8'h00};
      record[0] = command.opcode;
      record[1] = 8'(status);
      record[2] = command.number[7:0];
      record[3] = command.number[15:8];
      for (int index = 0; index < 4; index++) record[4+index] = command.tag[8*index+:8];
      record[8]  = 8'(gen);
      record[15] = ((checked / cc_entries) % 2 == 0) ? 8'h80 : 8'h00;
      for (int index = 0; index < CompletionBytes; index++)
      cc_shadow[cc_addr+64'(index)] = record[index];
      foreach (cc_shadow[addr]) begin
        if (mem_byte(addr) != cc_shadow[addr]) begin
          fail($sformatf(
               "completion ring byte 0x%h is 0x%02h, expected 0x%02h (opcode %0d status %0d)",
               addr,
               mem_byte(
                   addr
               ),
               cc_shadow[addr],
               command.opcode,
               status
               ));
          break;
        end
      end
    end
    if (check_block) begin
      for (int index = 0; index < BlockBytes; index++) begin
        if (mem_byte(command.block_addr + 64'(index)) != expected_block[index]) begin
          fail($sformatf(
               "block byte %0d is 0x%02h, expected 0x%02h (opcode %0d status %0d)",
               index,
               mem_byte(
                   command.block_addr + 64'(index)
               ),
               expected_block[index],
               command.opcode,
               status
               ));
          break;
        end
      end
    end
    status_seen[status]++;
    checked++;
  endfunction

  // Completions are checked as they are announced. The next fetch cannot start before this edge.
  always @(posedge clk) begin
    if (rst_n) begin
      if (done) begin
        done_pulses++;
        if (posted.size() == 0) begin
          fail("completion with no command posted");
        end else begin
          posted_t command;
          command = posted.pop_front();
          check_command(command);
          if (cmd_cons != command.index + 1)
            fail($sformatf("CMD_CONS %0d after command %0d", cmd_cons, command.index));
        end
        events.delete();
        completions_seen++;
        write_block_allowed = 1'b0;
        if (posted.size() > 0) begin
          write_block = posted[0].block_addr;
          write_block_allowed = posted[0].opcode == 8'd3;
        end
      end
      if (axi_error) error_pulses++;
    end
  end

  // HOST TASKS
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // A fresh block address, sometimes in the last 256 bytes of a page so that the block straddles it
  function automatic longint unsigned new_block_addr();
    longint unsigned addr;
    if ($urandom_range(3) == 0) begin
      addr = {block_next[63:12], 12'hF00} + 64'(64 * $urandom_range(3));
      block_next = {block_next[63:12], 12'h000} + 64'h2000;
    end else begin
      addr = block_next;
      block_next += 64'h140;
    end
    if (block_next >= BlockArea + BlockAreaBytes) block_next = BlockArea;
    return addr;
  endfunction

  function automatic bit block_legal(block_t block);
    int unsigned mss;
    mss = {block[91], block[90]};
    return mss >= MssMin && mss <= MssMax && block[120] >= RingLog2Min &&
        block[120] <= RingLog2Max && block[136] >= RingLog2Min && block[136] <= RingLog2Max;
  endfunction

  // One field of the block outside its limits, or on one of them
  function automatic void bend_block(ref block_t block, input bit legal);
    int unsigned field;
    int unsigned value;
    field = $urandom_range(2);
    if (field == 0) begin
      if (legal) value = $urandom_range(1) ? MssMin : MssMax;
      else value = $urandom_range(1) ? $urandom_range(MssMin - 1) : $urandom_range(16'hFFFF, MssMax + 1);
      block[90] = value[7:0];
      block[91] = value[15:8];
    end else begin
      if (legal) value = $urandom_range(1) ? RingLog2Min : RingLog2Max;
      else value = $urandom_range(1) ? $urandom_range(RingLog2Min - 1) : $urandom_range(255, RingLog2Max + 1);
      block[field == 1 ? 120 : 136] = value[7:0];
    end
  endfunction

  // Tuples come from a small pool so that duplicates happen
  function automatic block_t random_block(int unsigned tuple_index);
    block_t block;
    int unsigned state;
    foreach (block[index]) block[index] = 8'($urandom);
    state = tuple_index * 32'h9E37_79B9 + 32'h1234_5678;
    block[37] = 8'($urandom) & 8'h1F;
    if (block[37][4:3] == 2'd3) block[37][4:3] = 2'd2;
    for (int index = 0; index < 40; index++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      if (index != 37) block[index] = 8'(state);
    end
    block[37][0] = tuple_index[0];
    if (!block[37][0]) begin
      for (int index = 4; index < 16; index++) begin
        block[index] = 8'h00;
        block[16+index] = 8'h00;
      end
    end
    block[88]  = 8'($urandom_range(14));
    block[89]  = 8'($urandom_range(14));
    block[120] = 8'($urandom_range(30, 12));
    block[136] = 8'($urandom_range(30, 12));
    {block[91], block[90]} = 16'($urandom_range(MssMax, MssMin));
    block[176] = 8'($urandom_range(3));
    if ($urandom_range(99) < bad_block_pct) bend_block(block, 1'b0);
    return block;
  endfunction

  task automatic post(byte unsigned opcode, logic [15:0] number, logic [31:0] mask, block_t block,
                      bit ring_doorbell = 1'b1);
    posted_t command;
    longint unsigned entry;
    while (posted_count - cmd_cons >= (1 << cmd_ring.log2_entries)) step();
    command.opcode = opcode;
    command.number = number;
    command.tag = $urandom;
    command.block_addr = new_block_addr();
    command.mask = mask;
    command.block = block;
    command.index = posted_count;
    for (int index = 0; index < BlockBytes; index++)
      memory[command.block_addr+64'(index)] = block[index];
    entry = cmd_ring.base + 64'((posted_count % (1 << cmd_ring.log2_entries)) * EntryBytes);
    for (int index = 0; index < EntryBytes; index++) memory[entry+64'(index)] = 8'($urandom);
    memory[entry]   = opcode;
    memory[entry+1] = 8'h00;
    memory[entry+2] = number[7:0];
    memory[entry+3] = number[15:8];
    for (int index = 0; index < 4; index++) memory[entry+4+64'(index)] = command.tag[8*index+:8];
    for (int index = 0; index < 8; index++)
      memory[entry+8+64'(index)] = command.block_addr[8*index+:8];
    for (int index = 0; index < 4; index++) memory[entry+16+64'(index)] = mask[8*index+:8];
    if (posted.size() == 0) begin
      write_block = command.block_addr;
      write_block_allowed = opcode == 8'd3;
    end
    posted.push_back(command);
    posted_count++;
    if (ring_doorbell) cmd_prod = posted_count;
  endtask

  // Room in the command ring before posting
  task automatic post_when_room(byte unsigned opcode, logic [15:0] number, logic [31:0] mask,
                                block_t block);
    while (posted_count - cmd_cons >= (1 << cmd_ring.log2_entries)) step();
    post(opcode, number, mask, block);
  endtask

  // Completion consumer, with a rate in percent per cycle
  int consume_pct = 60;

  always @(posedge clk) begin
    if (rst_n && consume_pct > 0 && cc_cons != cc_prod && $urandom_range(99) < consume_pct) begin
      #1 cc_cons = cc_cons + 1;
    end
  end

  task automatic wait_drained(int unsigned limit = 40000);
    int unsigned count = 0;
    while ((posted.size() != 0 || !idle) && count < limit) begin
      step();
      count++;
    end
    if (count >= limit)
      fail($sformatf("queue did not drain (%0d posted, state idle %b)", posted.size(), idle));
  endtask

  // Connection numbers and tuples the host knows to be installed
  block_t installed_block[int unsigned];

  task automatic configure(int cmd_log2, int cc_log2);
    cmd_ring.base = CmdBase;
    cmd_ring.log2_entries = 5'(cmd_log2);
    cc_ring.base = CcBase;
    cc_ring.log2_entries = 5'(cc_log2);
    cc_entries = 1 << cc_log2;
    cc_shadow.delete();
  endtask

  task automatic reset_all(int unsigned cycles, bit keep_config = 1'b0);
    #3 rst_n = 1'b0;
    run = 1'b0;
    cmd_prod = '0;
    cc_cons = '0;
    posted.delete();
    events.delete();
    installed_block.delete();
    posted_count = 0;
    checked = 0;
    completions_seen = 0;
    completion_okays = 0;
    write_block_allowed = 1'b0;
    idle_cycles(cycles);
    if (!keep_config) configure(3, 2);
    #3 rst_n = 1'b1;
  endtask

  // Random traffic moves the state that a later retrieve reports
  task automatic age_connection(int unsigned id);
    if (conn_state[id].flags.installed) begin
      conn_state[id].rcv_nxt += $urandom_range(100000);
      conn_state[id].snd_una += $urandom_range(5000);
      conn_state[id].snd_nxt = conn_state[id].snd_una + $urandom_range(5000);
      conn_state[id].flags.fin_seen = $urandom_range(3) == 0;
      conn_state[id].flags.rst_seen = $urandom_range(3) == 0;
      conn_state[id].flags.paused = $urandom_range(3) == 0;
      conn_state[id].rcv_limit += $urandom_range(70000);
      ctx_confirmed[id] = conn_state[id].rcv_nxt - $urandom_range(3000);
    end
  endtask

  // TESTS
  task automatic test_directed();
    block_t block;
    block_t other;
    int unsigned first;

    // A doorbell written before run_i is held
    configure(3, 2);
    block = random_block(2);
    post(8'd1, 16'd5, 0, block);
    post(8'd1, 16'd6, 0, random_block(3));
    idle_cycles(200);
    if (!idle) fail("queue busy before run_i");
    if (cmd_cons != 0) fail("entry fetched before run_i");
    if (events.size() != 0) fail("request made before run_i");
    run = 1'b1;
    wait_drained();
    installed_block[5] = block;

    // The same number again, a duplicate tuple, a full table, out of range and bad opcodes
    post(8'd1, 16'd5, 0, random_block(9));
    other = block;
    post(8'd1, 16'd7, 0, other);
    lookup_capacity = lookup_table.num();
    post(8'd1, 16'd8, 0, random_block(11));
    wait_drained();
    lookup_capacity = 1 << 30;
    post(8'd1, 16'(CFG.conn_count), 0, random_block(12));
    post(8'd1, 16'hFFFF, 0, random_block(13));
    post(8'd0, 16'd5, 0, block);
    post(8'd5, 16'd5, 0, block);
    post(8'd255, 16'd5, 0, block);
    wait_drained();

    // Modify masks, and a modify of a connection that is not installed
    for (int mask = 0; mask < 8; mask++)
      post(8'd2, 16'd5, 32'(mask) | 32'hFFFF_FFF8, random_block(2));
    post(8'd2, 16'd9, 32'h3, random_block(2));
    wait_drained();

    // Block fields on and beyond their limits, for install and for modify with and without mask bit 2
    for (int index = 0; index < 12; index++) begin
      block_t bent;
      bent = random_block(16 + index % 4);
      bend_block(bent, index % 2 == 0);
      post(8'd1, 16'(11 + index % 3), 0, bent);
      post(8'd2, 16'd5, index % 4 < 2 ? 32'h4 : 32'h3, bent);
    end
    wait_drained();

    // Retrieve after traffic, retrieve again, reinstall, abort, abort again
    age_connection(5);
    post(8'd3, 16'd5, 0, block);
    post(8'd3, 16'd5, 0, block);
    post(8'd1, 16'd5, 0, block);
    post(8'd4, 16'd5, 0, block);
    post(8'd4, 16'd5, 0, block);
    wait_drained();

    // Quarantined connections: install refused, retrieve and abort accepted
    post(8'd1, 16'd10, 0, random_block(14));
    wait_drained();
    conn_quarantined[10] = 1'b1;
    post(8'd1, 16'd10, 0, random_block(15));
    post(8'd2, 16'd10, 32'h1, random_block(14));
    post(8'd3, 16'd10, 0, random_block(14));
    wait_drained();
    conn_quarantined[10] = 1'b1;
    post(8'd4, 16'd10, 0, random_block(14));
    wait_drained();
    if (conn_quarantined[10]) fail("abort left the connection quarantined");

    // A full completion ring holds the queue until the host consumes
    configure(2, 1);
    reset_all(3, 1'b1);
    run = 1'b1;
    consume_pct = 0;
    for (int index = 0; index < 4; index++)
      post(8'd1, 16'(20 + index), 0, random_block(20 + index));
    idle_cycles(600);
    if (cc_prod != 2) fail($sformatf("CC_PROD %0d with a full two-entry ring", cc_prod));
    if (idle) fail("idle while a completion waits for room");
    consume_pct = 60;
    wait_drained();

    // Ring wrap on both rings, with a slow consumer
    consume_pct = 5;
    for (int index = 0; index < 24; index++) begin
      post_when_room(8'd1 + 8'($urandom_range(3)), 16'(20 + $urandom_range(7)), $urandom,
                     random_block($urandom_range(30)));
    end
    wait_drained();
    consume_pct = 60;
    first = checked;
    $display("INFO: directed part checked %0d completions", first);
  endtask

  // Random commands on a small set of connections and tuples
  task automatic test_random(int unsigned commands);
    int unsigned id;
    int unsigned pick;
    block_t block;
    configure($urandom_range(4, 1), $urandom_range(3, 1));
    reset_all(3, 1'b1);
    run = 1'b1;
    bad_block_pct = 8;
    for (int unsigned count = 0; count < commands; count++) begin
      id   = $urandom_range(15);
      pick = $urandom_range(99);
      if (installed_block.exists(id) && $urandom_range(3) != 0) block = installed_block[id];
      else block = random_block($urandom_range(23));
      if ($urandom_range(9) == 0) age_connection(id);
      if ($urandom_range(39) == 0) conn_quarantined[id] = 1'b1;
      if (pick < 35) begin
        post_when_room(8'd1, 16'(id), 0, block);
        installed_block[id] = block;
      end else if (pick < 55) begin
        post_when_room(8'd2, 16'(id), $urandom, block);
      end else if (pick < 70) begin
        post_when_room(8'd3, 16'(id), 0, block);
      end else if (pick < 90) begin
        post_when_room(8'd4, 16'(id), 0, block);
      end else if (pick < 95) begin
        post_when_room(8'($urandom_range(255, 5)), 16'(id), 0, block);
      end else begin
        post_when_room(8'd1 + 8'($urandom_range(3)), 16'($urandom_range(16'hFFFF, CFG.conn_count)),
                       0, block);
      end
      if ($urandom_range(7) == 0) begin
        lookup_capacity = $urandom_range(4) == 0 ? lookup_table.num() : 1 << 30;
        ready_pct = $urandom_range(100, 20);
        latency_max = $urandom_range(60);
        consume_pct = $urandom_range(100, 2);
      end
      if ($urandom_range(3) == 0) idle_cycles($urandom_range(30));
    end
    wait_drained();
    bad_block_pct = 0;
    lookup_capacity = 1 << 30;
    ready_pct = 70;
    latency_max = 30;
    consume_pct = 60;
  endtask

  // Errors stop the queue. Each case starts from reset.
  task automatic error_case(string name, int unsigned kind);
    block_t block;
    longint unsigned entry;
    int unsigned errors_before;
    int unsigned done_before;
    int unsigned expect_checked;
    configure(3, 2);
    reset_all(3, 1'b1);
    error_ranges.delete();
    errors_before = error_pulses;
    run = 1'b1;
    post(8'd1, 16'd1, 0, random_block(1));
    wait_drained();
    block = random_block(2);
    unique case (kind)
      0: begin
        // the second entry cannot be fetched
        entry = cmd_ring.base + 64'(EntryBytes);
        error_ranges.push_back(error_range_t'{entry, entry + 32, RESP_SLVERR});
        post(8'd1, 16'd2, 0, block);
      end
      1: begin
        // the block of an install, on its last beat
        post(8'd1, 16'd2, 0, block, 1'b0);
        error_ranges.push_back(error_range_t
'{posted[0].block_addr + 160, posted[0].block_addr + 192, RESP_DECERR});
        cmd_prod = posted_count;
      end
      2: begin
        // the write-back of a retrieve
        post(8'd1, 16'd2, 0, block);
        wait_drained();
        post(8'd3, 16'd2, 0, block, 1'b0);
        error_ranges.push_back(error_range_t
'{posted[0].block_addr + 192, posted[0].block_addr + 200, RESP_SLVERR});
        cmd_prod = posted_count;
      end
      default: begin
        // the completion of an install
        error_ranges.push_back(error_range_t
'{cc_ring.base + 64'(CompletionBytes), cc_ring.base + 64'(2 * CompletionBytes), RESP_DECERR});
        post(8'd1, 16'd2, 0, block);
      end
    endcase
    post(8'd1, 16'd3, 0, random_block(3));
    done_before = done_pulses;
    expect_checked = checked + ((kind == 1 || kind == 2) ? 1 : 0);
    idle_cycles(1500);
    if (error_pulses == errors_before) fail($sformatf("%s: no CMD_AXI event", name));
    if (checked != expect_checked)
      fail($sformatf("%s: %0d completions, expected %0d", name, checked, expect_checked));
    if (!idle) fail($sformatf("%s: queue not idle after stopping", name));
    if (kind == 0 && cmd_cons != posted_count - 2)
      fail($sformatf("%s: CMD_CONS %0d", name, cmd_cons));
    if (kind != 0 && cmd_cons != posted_count - 1)
      fail($sformatf("%s: CMD_CONS %0d, the queue kept going", name, cmd_cons));
    if (kind == 1 && events.size() != 0)
      fail($sformatf("%s: %0d requests after the stop", name, events.size()));
    if (kind == 3 && cc_prod != checked + 0)
      fail($sformatf("%s: CC_PROD %0d advanced", name, cc_prod));
    $display("INFO: %s stopped the queue (%0d error events, %0d completions after it)", name,
             error_pulses - errors_before, done_pulses - done_before);
    error_ranges.delete();
  endtask

  task automatic test_errors();
    error_case("fetch error", 0);
    error_case("block read error", 1);
    error_case("write-back error", 2);
    error_case("completion error", 3);
  endtask

  // Resets in mid-command, then entries posted before the release and seen in the first cycle
  task automatic test_reset(int unsigned trials);
    for (int unsigned trial = 0; trial < trials; trial++) begin
      configure(3, 2);
      reset_all(3, 1'b1);
      run = 1'b1;
      for (int index = 0; index < 6; index++)
      post(8'd1 + 8'($urandom_range(3)), 16'($urandom_range(7)), $urandom, random_block(
           $urandom_range(9)));
      idle_cycles($urandom_range(400, 5));
      #3 rst_n = 1'b0;
      run = 1'b0;
      posted.delete();
      events.delete();
      posted_count = 0;
      checked = 0;
      completions_seen = 0;
      completion_okays = 0;
      cmd_prod = 0;
      cc_cons = 0;
      cc_shadow.delete();
      write_block_allowed = 1'b0;
      idle_cycles($urandom_range(4, 1));
      for (int index = 0; index < 3; index++) post(8'd1, 16'(index), 0, random_block(index), 1'b0);
      #3 rst_n = 1'b1;

      // first cycle after the release
      @(negedge clk);
      run = 1'b1;
      cmd_prod = posted_count;
      idle_cycles(2);
      if (idle && posted.size() == 3)
        fail("doorbell seen in the first cycle after reset not acted on");
      wait_drained();
      if (checked != 3) fail($sformatf("%0d completions after reset, expected 3", checked));
    end
  endtask

  // MAIN
  initial begin
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    empty_event = '{default: 0, kind: K_RD};
    run = 1'b0;
    cmd_prod = '0;
    cc_cons = '0;
    configure(3, 2);
    idle_cycles(2);
    reset_all(3, 1'b1);
    step();

    if (test == "all" || test == "directed") test_directed();
    if (test == "all" || test == "errors") test_errors();
    if (test == "all" || test == "random") test_random(test == "all" ? 300 : 1500);
    if (test == "all" || test == "reset") test_reset(test == "all" ? 4 : 12);

    $display(
        "INFO: %0d completions checked, statuses OK %0d BAD_CONN %0d TABLE_FULL %0d DUPLICATE %0d AXI_ERROR %0d BAD_OPCODE %0d BAD_BLOCK %0d",
        done_pulses, status_seen[0], status_seen[1], status_seen[2], status_seen[3],
        status_seen[4], status_seen[5], status_seen[6]);
    if (test inside {"directed", "random"} && status_seen[StBadBlock] == 0)
      fail("no command refused for a block field");
    $display("INFO: releasing bit set %0d times, cleared %0d times, %0d retrieves and aborts under it",
             holds_set, holds_cleared, releases_expected);
    if (hold_open) fail("releasing bit still held at the end");
    if (test != "errors" && holds_cleared == 0) fail("no retrieve or abort released its bit");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
