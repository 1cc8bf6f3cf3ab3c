// Unit testbench of placement with its mover and host queues.
module tb_place #(
    parameter int unsigned BUILD = 2
);

  import flt_pkg::*;
  import tb_place_model_pkg::*;

  localparam cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned Conns = CFG.conn_count;
  localparam int unsigned Bufs = CFG.buf_count;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned CommitDelay = 12;  // last beat to decision: verdict 4, commit 8
  localparam longint RingArea = 64'h1_0000_0000;
  localparam longint RcBase = 64'h8000_0000;
  localparam int unsigned RcLog2 = 12;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  int unsigned cycle = 0;
  int unsigned seed = 1;
  string test_name = "inorder";
  int errors = 0;

  // The first clock edge comes after the reset has fallen, so every flop starts from its reset value
  initial begin
    #2;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      foreach (model[c]) begin
        $display("connection %0d: rcv_nxt %0d confirmed %0d next_send %0d paused %0d", c,
                 model[c].rcv_nxt - model[c].irs, model[c].confirmed - model[c].irs,
                 model[c].next_send - model[c].irs, model[c].paused);
      end
      $display("queues: %0d frames, %0d commits, %0d other, %0d free buffers, last decision %0d",
               frame_queue.size(), commit_queue.size(), other_queue.size(), buf_free_list.size(),
               last_decision);
      if (commit_queue.size() != 0) $display("head commit ends at %0d", commit_queue[0].last_cycle);
      for (int i = 0; i < 32; i++) begin
        if (dut.u_table.entries[i].valid)
          $display(
              "entry %0d: conn %0d job %0d live %0d com %0d sync %0d done %0d start %0d",
              i,
              dut.u_table.entries[i].conn.id,
              dut.u_table.entries[i].job,
              dut.u_table.entries[i].live,
              dut.u_table.entries[i].committed,
              dut.u_table.entries[i].synced,
              dut.u_table.entries[i].done,
              dut.u_table.entries[i].start
          );
      end
      $display("issue state %0d, queue %0d, jobs free %0d", dut.u_issue.state,
               dut.u_issue.issue_count_o, dut.u_table.job_free_count_o);
      $display(
          "memory: %0d and %0d responses due, %0d and %0d bursts open, %0d reads queued, mover %0d out",
          b_queue[0].size(), b_queue[1].size(), open_bursts[0].size(), open_bursts[1].size(),
          read_queue.size(), dut.u_move.outstanding_q);
      if (b_queue[0].size() != 0) $display("first due %0d hold %0d", b_queue[0][0].due, hold_b);
      $display("wr_req_valid %b beat_valid %b burst_valid %b rd_req_valid %b", wr_req_valid,
               wr_beat_valid, dut.burst_valid, rd_req_valid);
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  task automatic fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endtask

  // DUT
  logic                  init_done;
  logic                  spec_valid;
  place_spec_t           spec;
  logic                  progress_valid;
  buf_progress_t         progress;
  logic                  dec_valid;
  conn_decision_t        dec;
  logic                  buf_valid;
  conn_buf_t             buf_data;
  logic                  ack_req_valid;
  ack_req_t              ack_req;
  logic                  dack_fire_valid = 1'b0;
  conn_id_t              dack_fire_conn = '0;
  logic                  drain_valid;
  place_job_t            drain;
  logic           [15:0] drain_fence;
  logic                  drain_room;
  logic           [15:0] desc_retired = '0;
  logic                  desc_valid;
  logic                  desc_ready;
  buf_desc_req_t         desc_req;
  logic                  desc_rsp_valid;
  buf_desc_rsp_t         desc_rsp;
  logic                  other_valid;
  logic                  other_ready;
  conn_other_t           other;
  logic                  credit_valid;
  logic                  credit_ready;
  doorbell_t             credit;
  logic                  ctx_valid;
  logic                  ctx_ready;
  place_ctx_cmd_t        ctx;
  logic                  ctx_done;
  place_ctx_rsp_t        ctx_rsp;
  logic                  ack_valid;
  logic                  ack_ready;
  ack_req_t              ack;
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  buf_read_req_t         rd_req;
  logic                  rd_rsp_valid;
  logic                  rd_rsp_ready;
  buf_read_rsp_t         rd_rsp;
  logic                  free_valid;
  logic                  free_ready;
  buf_desc_req_t         free_req;
  logic           [ 1:0] wr_req_valid;
  logic           [ 1:0] wr_req_ready;
  axi_wr_req_t           wr_req           [2];
  logic           [ 1:0] wr_beat_valid;
  logic           [ 1:0] wr_beat_ready;
  axi_wr_beat_t          wr_beat          [2];
  logic           [ 1:0] wr_rsp_valid;
  axi_wr_rsp_t           wr_rsp;
  logic                  rd_axi_valid;
  logic                  rd_axi_ready;
  axi_rd_req_t           rd_axi;
  logic                  rd_axi_rsp_valid;
  axi_rd_rsp_t           rd_axi_rsp;
  logic                  stale;
  logic           [31:0] rc_prod;
  logic           [31:0] rc_cons = '0;
  logic                  lookup_valid = 1'b0;
  conn_ref_t             lookup = '0;
  logic                  answer_valid;
  flt_place_pkg::place_ack_answer_t answer;
  logic                  sent_valid = 1'b0;
  flt_place_pkg::place_ack_sent_t sent = '0;
  logic                  tx_error_valid = 1'b0;
  logic                  tx_error_ready;
  flt_place_pkg::place_tx_error_t tx_error = '0;

  flt_place #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .tick_i            (1'b0),
      .rc_ring_i         ('{base: RcBase, log2_entries: 5'(RcLog2)}),
      .ex_ring_i         ('0),
      .pr_ring_i         ('0),
      .rc_cons_i         (rc_cons),
      .ex_prod_i         ('0),
      .pr_prod_i         ('0),
      .rc_prod_o         (rc_prod),
      .ex_cons_o         (),
      .pr_cons_o         (),
      .irq_mod_count_i   (16'd1),
      .irq_mod_time_i    (16'd0),
      .spec_valid_i      (spec_valid),
      .spec_i            (spec),
      .progress_valid_i  (progress_valid),
      .progress_i        (progress),
      .dec_valid_i       (dec_valid),
      .dec_i             (dec),
      .buf_valid_i       (buf_valid),
      .buf_i             (buf_data),
      .ack_valid_i       (ack_req_valid),
      .ack_i             (ack_req),
      .dack_fire_valid_i (dack_fire_valid),
      .dack_fire_i       (dack_fire_conn),
      .drain_valid_i     (drain_valid),
      .drain_i           (drain),
      .drain_fence_i     (drain_fence),
      .drain_room_o      (drain_room),
      .exc_valid_i       (1'b0),
      .exc_i             ('0),
      .exc_credit_o      (),
      .other_valid_o     (other_valid),
      .other_ready_i     (other_ready),
      .other_o           (other),
      .credit_valid_i    (credit_valid),
      .credit_ready_o    (credit_ready),
      .credit_i          (credit),
      .pass_valid_i      (1'b0),
      .pass_ready_o      (),
      .pass_i            ('0),
      .ctx_valid_i       (ctx_valid),
      .ctx_ready_o       (ctx_ready),
      .ctx_i             (ctx),
      .ctx_done_o        (ctx_done),
      .ctx_rsp_o         (ctx_rsp),
      .ack_valid_o       (ack_valid),
      .ack_ready_i       (ack_ready),
      .ack_o             (ack),
      .ack_lookup_valid_i(lookup_valid),
      .ack_lookup_i      (lookup),
      .ack_lookup_valid_o(answer_valid),
      .ack_lookup_o      (answer),
      .ack_sent_valid_i  (sent_valid),
      .ack_sent_i        (sent),
      .tx_error_valid_i  (tx_error_valid),
      .tx_error_ready_o  (tx_error_ready),
      .tx_error_i        (tx_error),
      .rd_req_valid_o    (rd_req_valid),
      .rd_req_ready_i    (rd_req_ready),
      .rd_req_o          (rd_req),
      .rd_rsp_valid_i    (rd_rsp_valid),
      .rd_rsp_ready_o    (rd_rsp_ready),
      .rd_rsp_i          (rd_rsp),
      .free_valid_o      (free_valid),
      .free_ready_i      (free_ready),
      .free_o            (free_req),
      .desc_retired_i    (desc_retired),
      .desc_valid_o      (desc_valid),
      .desc_ready_i      (desc_ready),
      .desc_o            (desc_req),
      .desc_rsp_valid_i  (desc_rsp_valid),
      .desc_rsp_i        (desc_rsp),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_beat_valid_o   (wr_beat_valid),
      .wr_beat_ready_i   (wr_beat_ready),
      .wr_beat_o         (wr_beat),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_i          (wr_rsp),
      .rd_axi_valid_o    (rd_axi_valid),
      .rd_axi_ready_i    (rd_axi_ready),
      .rd_axi_o          (rd_axi),
      .rd_axi_rsp_valid_i(rd_axi_rsp_valid),
      .rd_axi_rsp_i      (rd_axi_rsp),
      .irq_event_o       (),
      .err_event_o       (),
      .stale_o           (stale)
  );

  // Every ACK lookup answer comes exactly three cycles after its lookup, and none without one
  logic [2:0] lookup_history;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_history <= '0;
    end else begin
      if (answer_valid && !lookup_history[2]) fail("ACK lookup answer without a lookup");
      lookup_history <= {lookup_history[1:0], lookup_valid};
    end
  end

  // KNOBS
  int unsigned axi_ready_percent = 100;
  int unsigned b_latency_min = 16;
  int unsigned b_latency_max = 16;
  int unsigned read_ready_percent = 100;
  int unsigned free_ready_percent = 100;
  int unsigned ack_ready_percent = 100;
  int unsigned other_ready_percent = 100;
  int other_limit = -1;  // events the pipeline model may still take, -1 for any number
  int unsigned immediate_percent = 50;  // ACK requests marked immediate
  int unsigned header_bytes = 66;  // headers ahead of the payload, 54 without TCP options
  int unsigned cons_delay = 0;  // cycles before the host consumes a completion record
  int unsigned resume_delay = 200;  // cycles from a placement failure to the resume
  bit hold_b = 1'b0;  // write responses held back
  int wscale_default = 0;  // receive window scale of new connections
  bit ack_hold = 1'b0;  // transmit backpressure holds the ACK port
  bit islands_on = 1'b0;  // clean segments above rcv_nxt form one island per connection
  int unsigned desc_ready_percent = 100;
  int unsigned fence_max = 0;  // drain fences up to this far ahead of the retired count
  int unsigned drains_total = 0;
  int unsigned fence_hold = 0;  // added once, to the next drain's fence
  int unsigned room_waits = 0;  // cycles a commit waited for walker room
  int unsigned place_fails = 0;  // EV_PLACE_FAIL events answered
  int desc_bad_buffer = -1;  // its descriptor reads uncorrectable
  int unsigned drain_short = 0;  // added once, to the next drain's end
  int unsigned drains_refused = 0;  // drains rolled back for lack of job room
  int unsigned acks_below_newest = 0;

  // STATE OF THE MODEL
  conn_model_t model[int];
  int unsigned stale_seen = 0;
  int unsigned stale_expected = 0;
  int unsigned acks_total = 0;
  int unsigned cmpl_total = 0;
  int unsigned frames_sent = 0;
  int unsigned frees_total = 0;
  int unsigned latency_max = 0;
  int unsigned latency_count = 0;
  longint unsigned latency_total = 0;
  int unsigned rollbacks = 0;
  bit checks_on = 1'b1;
  int probe_conn = -1;  // completions of this connection are timed from the last beat
  logic [31:0] probe_end;
  int unsigned probe_cycle;
  // Completions of watched connections are timed from the last beat of every frame they report
  typedef struct {
    logic [31:0] end_seq;
    int unsigned cycle;
  } frame_end_t;
  frame_end_t watch_ends[int][$];
  int unsigned watch_worst = 0;
  int unsigned watch_samples = 0;
  int unsigned watch_over = 0;
  longint unsigned watch_total = 0;
  int unsigned fault_percent = 0;  // random SLVERR on ring bursts
  longint forbidden_lo = 0;  // no ring write may touch [lo, hi)
  longint forbidden_hi = 0;
  int cap_conn = -1;  // no ACK or completion of this connection may pass cap_seq
  logic [31:0] cap_seq;
  int old_gen[int];  // generation being removed, its completions still allowed
  bit credits_off = 1'b0;  // the host holds its receive credits back
  bit credit_acks = 1'b0;  // every DEC_CREDIT carries an immediate window update
  int unsigned reset_epoch = 0;
  int unsigned islands_refused = 0;
  int unsigned old_segments = 0;
  bit reject_acks = 1'b0;  // DEC_ISLAND and DEC_OLD carry ACK requests
  int unsigned repeats_allowed[int];  // duplicate ACKs asked for by rejects
  bit stop_traffic = 1'b0;
  // Ends the generators of forked tests. A flag local to the test would reach a forked loop as the
  // copy taken at the fork, so it is kept here.
  bit generators_stop = 1'b0;
  bit verbose = 1'b0;
  int unsigned commit_extra = 0;  // added to every decision delay
  int unsigned beat_milli = 0;  // thousandths of a cycle between beats of one frame, 0 for every cycle
  int unsigned spec_delay = 0;  // cycles from the fourth beat to its header event
  int unsigned inorder_jobs = 0;  // segments placed from a job made at their commit

  always @(posedge clk) if (rst_ni && dut.u_front.dec_inorder) inorder_jobs++;
  always @(posedge clk) if (rst_ni && dut.u_front.drain_no_room) drains_refused++;

  int unsigned no_room_total = 0;  // segments rolled back for lack of job room
  always @(posedge clk) if (rst_ni && dut.u_front.dec_no_room) no_room_total++;

  // Peak use of the job slots, issue queue and outstanding bursts
  int unsigned jobs_peak = 0;
  int unsigned queue_peak = 0;
  int unsigned bursts_peak = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      int unsigned jobs_used;
      int unsigned bursts_used;
      jobs_used = 0;
      bursts_used = 0;
      foreach (dut.u_table.jobs[j]) if (dut.u_table.jobs[j].valid) jobs_used++;
      foreach (dut.u_table.entries[e]) if (dut.u_table.entries[e].valid) bursts_used++;
      if (jobs_used > jobs_peak) jobs_peak = jobs_used;
      if (bursts_used > bursts_peak) bursts_peak = bursts_used;
      if (dut.issue_count > queue_peak) queue_peak = dut.issue_count;
    end
  end

  always @(posedge clk) begin
    if (verbose && rst_ni && cycle % 50 == 0) begin
      int used;
      used = 0;
      for (int i = 0; i < 32; i++) if (dut.u_table.entries[i].valid) used++;
      $display(
          "%0d: entries %0d jobs free %0d issue %0d mover out %0d rsp q %0d msg q %0d b0 %0d b1 %0d",
          cycle, used, dut.u_table.job_free_count_o, dut.u_issue.issue_count_o,
          dut.u_move.outstanding_q, dut.u_confirm.u_rsp_fifo.count_o,
          dut.u_confirm.u_msg_fifo.count_o, b_queue[0].size(), b_queue[1].size());
    end
  end

  always @(posedge clk) if (rst_ni && stale) stale_seen++;

  // BUFFERS
  // Each buffer is free, holds a frame waiting for its decision, or is decided and waiting for its free.
  typedef enum int {
    BUF_FREE,
    BUF_FRAME,
    BUF_DECIDED,
    BUF_HOST,
    BUF_ISLAND
  } buf_state_e;

  buf_state_e       buf_state    [Bufs];
  logic       [7:0] buf_bytes    [Bufs]                           [$];
  int               buf_free_list[   $];
  bit               read_error_at[longint];  // buffer * 256 + row

  task automatic reset_buffers();
    buf_free_list.delete();
    for (int b = 0; b < Bufs; b++) begin
      buf_state[b] = BUF_FREE;
      buf_bytes[b].delete();
      buf_free_list.push_back(b);
    end
    buf_free_list.shuffle();
    read_error_at.delete();
  endtask

  // FRAMES
  typedef struct {
    int          conn;
    int          gen;
    logic [31:0] seq;
    int          len;
    bit          corrupt;
    bit          speculate;
    bit          immediate;
    int          bad_row;
    int          buffer;
    int unsigned last_cycle;
    int          port;  // below zero: the connection's own port
  } frame_t;

  frame_t frame_queue        [$];
  frame_t commit_queue       [$];
  int     spec_percent = 100;

  // INGRESS
  // One port, frames back to back. The header event follows the third beat, the decision comes
  // CommitDelay cycles after the last beat.
  initial begin
    spec_valid = 1'b0;
    progress_valid = 1'b0;
    spec = '0;
    progress = '0;
  end

  // Writes the frame's bytes into a fresh buffer
  task automatic fill_buffer(inout frame_t frame, output int total);
    frame.buffer = buf_free_list.pop_front();
    buf_state[frame.buffer] = BUF_FRAME;
    for (int row = 0; row < 144; row++)
    read_error_at.delete(longint'(frame.buffer) * 256 + longint'(row));
    if (frame.bad_row >= 0)
      read_error_at[longint'(frame.buffer)*256+longint'(frame.bad_row)] = 1'b1;
    buf_bytes[frame.buffer].delete();
    for (int i = 0; i < header_bytes; i++) buf_bytes[frame.buffer].push_back(8'(i));
    for (int i = 0; i < frame.len; i++) begin
      logic [31:0] seq;
      seq = frame.seq + 32'(i);
      buf_bytes[frame.buffer].push_back(frame.corrupt ? corrupt_byte(frame.conn, seq
                                        ) : stream_byte(frame.conn, seq));
    end
    for (int i = 0; i < 4; i++) buf_bytes[frame.buffer].push_back(8'hFC);
    total = buf_bytes[frame.buffer].size();
    while (buf_bytes[frame.buffer].size() % 64 != 0) buf_bytes[frame.buffer].push_back(8'h00);
  endtask

  function automatic place_spec_t spec_event(frame_t frame, int port);
    return '{
        conn: '{gen: gen_t'(frame.gen), id: conn_id_t'(frame.conn)},
        port: port_t'(port),
        buffer: '{pool: 2'd0, num: buf_num_t'(frame.buffer)},
        seq: frame.seq,
        payload_offset: 8'(header_bytes),
        payload_len: frame_len_t'(frame.len),
        plain: 1'b1
    };
  endfunction

  task automatic ingress_run();
    forever begin
      frame_t frame;
      int total;
      int beats;
      int unsigned epoch;
      bit spec_pending;
      int unsigned spec_due;
      int unsigned last_beat;
      longint start_milli;
      // Frames follow each other with no idle cycle; the port goes quiet only when none waits
      if (frame_queue.size() == 0 || !init_done || !rst_ni || buf_free_list.size() == 0) begin
        @(negedge clk);
        progress_valid = 1'b0;
        spec_valid = 1'b0;
        while (frame_queue.size() == 0 || !init_done || !rst_ni) @(posedge clk);
      end
      if (ingress_ports > 1) ingress_ports_run();
      epoch = reset_epoch;
      frame = frame_queue.pop_front();
      while (buf_free_list.size() == 0) @(posedge clk);
      fill_buffer(frame, total);
      beats = (total + 31) / 32;
      spec_pending = 1'b0;
      start_milli = longint'(cycle + 1) * 1000;
      for (int beat = 0; beat < beats; beat++) begin
        // Paced beats leave idle cycles
        while (longint'(cycle + 1) * 1000 < start_milli + longint'(beat) * longint'(beat_milli)) begin
          @(negedge clk);
          progress_valid = 1'b0;
          spec_valid = spec_pending && cycle >= spec_due;
          if (spec_valid) spec_pending = 1'b0;
        end
        @(negedge clk);
        progress_valid = 1'b1;
        progress = '{
            port: 2'd0,
            buffer: buf_num_t'(frame.buffer),
            bytes: frame_len_t'((beat + 1) * 32 > total ? total : (beat + 1) * 32),
            last: beat == beats - 1
        };
        spec_valid = spec_pending && cycle >= spec_due;
        if (spec_valid) spec_pending = 1'b0;
        if (beat == (beats > 3 ? 3 : beats - 1) && frame.speculate) begin
          spec = spec_event(frame, 0);
          spec_pending = spec_delay != 0;
          spec_due = cycle + spec_delay;
          spec_valid = spec_delay == 0;
        end
      end
      last_beat = cycle;

      // A late header event can follow the last beat
      while (spec_pending) begin
        @(negedge clk);
        progress_valid = 1'b0;
        spec_valid = cycle >= spec_due;
        if (spec_valid) spec_pending = 1'b0;
      end
      if (epoch != reset_epoch) continue;
      frame.last_cycle = last_beat + 1;
      frames_sent++;
      if (frame.conn == probe_conn && !frame.corrupt) begin
        probe_end   = frame.seq + 32'(frame.len);
        probe_cycle = last_beat;
      end
      commit_queue.push_back(frame);
    end
  endtask

  // FOUR-PORT INGRESS
  // Connection c arrives on port c % ingress_ports at 25 Gb/s (0.17 cycles a byte, with 20 bytes of
  // preamble and gap a frame). The ports share one progress pulse a cycle in rotation, so a row may
  // be reported a cycle or two late. Reset is not modelled here.
  localparam int unsigned MilliPerByte = 170;

  int unsigned ingress_ports = 1;
  int          port_backlog[MaxPorts];
  int          port_frames = 0;  // waiting or on the wire, on every port
  longint      port_busy[MaxPorts];  // wire time of the frames sent, in thousandths of a cycle
  longint      port_done[MaxPorts];  // when the last frame left the wire

  task automatic ingress_ports_run();
    frame_t      current [MaxPorts];
    frame_t      waiting [MaxPorts][$];
    bit          busy    [MaxPorts];
    int          total   [MaxPorts];
    int          row     [MaxPorts];
    longint      started [MaxPorts];
    longint      free_at [MaxPorts];
    int unsigned turn = 0;
    for (int p = 0; p < MaxPorts; p++) begin
      busy[p] = 1'b0;
      free_at[p] = 0;
      port_backlog[p] = 0;
      port_busy[p] = 0;
    end
    forever begin
      longint now;
      @(negedge clk);
      now = longint'(cycle) * 1000;
      progress_valid = 1'b0;
      spec_valid = 1'b0;

      // Sort new frames by port
      while (frame_queue.size() != 0) begin
        frame_t frame;
        frame = frame_queue.pop_front();
        waiting[frame.port >= 0 ? frame.port : frame.conn % ingress_ports].push_back(frame);
      end

      // Start frames
      for (int p = 0; p < ingress_ports; p++) begin
        if (!busy[p] && waiting[p].size() != 0 && now >= free_at[p] && buf_free_list.size() != 0)
        begin
          current[p] = waiting[p].pop_front();
          fill_buffer(current[p], total[p]);
          row[p] = 0;
          started[p] = now;
          busy[p] = 1'b1;
        end
        port_backlog[p] = waiting[p].size();
      end
      port_frames = 0;
      for (int p = 0; p < ingress_ports; p++) port_frames += waiting[p].size() + int'(busy[p]);

      // One progress pulse
      for (int k = 0; k < ingress_ports; k++) begin
        int p;
        int rows;
        int bytes;
        p = (turn + k) % ingress_ports;
        if (!busy[p]) continue;
        rows = (total[p] + 31) / 32;
        bytes = (row[p] + 1) * 32 > total[p] ? total[p] : (row[p] + 1) * 32;
        if (now < started[p] + longint'(bytes) * MilliPerByte) continue;
        progress_valid = 1'b1;
        progress = '{
            port: port_t'(p),
            buffer: buf_num_t'(current[p].buffer),
            bytes: frame_len_t'(bytes),
            last: row[p] == rows - 1
        };
        if (row[p] == (rows > 3 ? 3 : rows - 1) && current[p].speculate) begin
          spec_valid = 1'b1;
          spec = spec_event(current[p], p);
        end
        row[p]++;
        if (row[p] == rows) begin
          if (verbose)
            $display("%0d: port %0d frame of conn %0d ends, seq %0d len %0d", cycle, p,
                     current[p].conn, current[p].seq - model[current[p].conn].irs, current[p].len);
          busy[p] = 1'b0;
          free_at[p] = started[p] + longint'(total[p] + 20) * MilliPerByte;
          port_busy[p] += longint'(total[p] + 20) * MilliPerByte;
          port_done[p] = free_at[p];
          current[p].last_cycle = cycle + 1;
          frames_sent++;
          if (watch_ends.exists(current[p].conn))
            watch_ends[current[p].conn].push_back('{current[p].seq + 32'(current[p].len), cycle + 1});
          commit_queue.push_back(current[p]);
        end
        turn = p + 1;
        break;
      end
    end
  endtask

  // CONNECTION PIPELINE MODEL
  // Decides every frame in order, at most one decision every two cycles, from the rules of the
  // connection pipeline: in order and clean completes, anything else is dropped.
  conn_other_t other_queue[$];
  int unsigned last_decision = 0;

  // ISLANDS
  // The out-of-order store as the testbench keeps it: one island per connection, buffers chained
  // through the descriptor table in stream order.
  bit          island_valid[int];
  logic [31:0] island_start[int];
  logic [31:0] island_end  [int];
  int          island_bufs [int][$];
  buf_desc_t   desc_table  [Bufs];
  owner_t      island_owner[Bufs];
  logic [15:0] head_fence  [int];  // fence of each drained chain, by head buffer
  logic [31:0] request_limits[int][$];  // limits of the ACK requests, oldest first
  int unsigned window_checks = 0;

  // REASSEMBLED DATAGRAMS
  // Frames of a connection with an open datagram are its fragments. They get no decision of their
  // own and are chained in arrival order, which the tests keep in stream order. The fragment that
  // ends the datagram commits all of it as a chain owned in flight, as reassembly hands it over.
  logic [31:0] datagram_end  [int];
  logic [31:0] datagram_start[int];
  int          datagram_bufs [int][$];
  int unsigned datagrams_total = 0;

  initial begin
    dec_valid = 1'b0;
    buf_valid = 1'b0;
    ack_req_valid = 1'b0;
    drain_valid = 1'b0;
    drain = '0;
    drain_fence = '0;
    dec = '0;
    buf_data = '0;
    ack_req = '0;
    other_ready = 1'b0;
  end

  task automatic decide_frame(frame_t frame);
    conn_decision_t d;
    logic [31:0] end_seq;
    bit complete;
    bit joined;
    bit requested;
    bit silent;
    bit block_valid;
    sack_block_t block;
    d = '0;
    block_valid = 1'b0;
    block = '0;
    end_seq = frame.seq + 32'(frame.len);
    d.kind = EV_COMMIT;
    d.conn = '{gen: gen_t'(frame.gen), id: conn_id_t'(frame.conn)};
    d.seq = frame.seq;
    d.end_seq = end_seq;
    d.payload_offset = 8'(header_bytes);
    d.payload_len = frame_len_t'(frame.len);
    d.buffer = '{
        dropped: 1'b0,
        provisional: 1'b0,
        buffer: '{pool: 2'd0, num: buf_num_t'(frame.buffer)},
        length: frame_len_t'(frame.len + header_bytes + 4)
    };
    complete = 1'b0;
    joined = 1'b0;
    silent = 1'b0;
    if (!model.exists(
            frame.conn
        ) || !model[frame.conn].installed || model[frame.conn].gen != frame.gen) begin
      d.outcome = DEC_STALE;
    end else if (datagram_end.exists(frame.conn)) begin
      int c;
      c = frame.conn;
      joined = 1'b1;
      island_owner[frame.buffer] = '{kind: OWN_INFLIGHT, id: '0, gen: '0};
      desc_table[frame.buffer] = '0;
      desc_table[frame.buffer].offset = frame_len_t'(header_bytes);
      desc_table[frame.buffer].length = frame_len_t'(frame.len);
      desc_table[frame.buffer].owner = island_owner[frame.buffer];
      if (datagram_bufs[c].size() == 0) begin
        datagram_start[c] = frame.seq;
      end else begin
        int tail;
        tail = datagram_bufs[c][$];
        desc_table[tail].next = '{valid: 1'b1, num: buf_num_t'(frame.buffer)};
        desc_table[frame.buffer].prev = '{valid: 1'b1, num: buf_num_t'(tail)};
      end
      datagram_bufs[c].push_back(frame.buffer);
      if (end_seq != datagram_end[c]) begin
        silent = 1'b1;
      end else begin
        // Bytes below rcv_nxt were placed before, so the decision names the first new byte
        d.outcome = DEC_COMPLETE;
        complete = 1'b1;
        d.seq = seq_diff(datagram_start[c], model[c].rcv_nxt) < 0 ? model[c].rcv_nxt : datagram_start[c];
        d.end_seq = d.seq;
        d.payload_len = '0;
        model[c].rcv_nxt = end_seq;
        drain_valid = 1'b1;
        drain = '0;
        drain.destination = JOB_RING;
        drain.conn = d.conn;
        drain.head = buf_num_t'(datagram_bufs[c][0]);
        drain.seq = datagram_start[c];
        drain.end_seq = end_seq;
        drain.chain = 1'b1;
        drain.datagram = 1'b1;
        drain_fence = desc_retired;
        head_fence[datagram_bufs[c][0]] = drain_fence;
        datagram_bufs[c].delete();
        datagram_end.delete(c);
        datagrams_total++;
      end
    end else if (frame.corrupt) begin
      d.outcome = DEC_REJECT;
    end else if (model[frame.conn].paused) begin
      d.outcome = DEC_STOPPED;
    end else if (islands_on && seq_diff(frame.seq, model[frame.conn].rcv_nxt) > 0 && seq_diff(
            end_seq, model[frame.conn].credit
        ) <= (1 << model[frame.conn].ring_log2) && (!island_valid[frame.conn]
        || frame.seq == island_end[frame.conn])) begin
      int c;
      c = frame.conn;
      d.outcome = DEC_ISLAND;
      joined = 1'b1;
      island_owner[frame.buffer] = '{kind: OWN_CONN, id: conn_id_t'(c), gen: gen_t'(frame.gen)};
      desc_table[frame.buffer] = '0;
      desc_table[frame.buffer].offset = frame_len_t'(header_bytes);
      desc_table[frame.buffer].length = frame_len_t'(frame.len);
      desc_table[frame.buffer].owner = island_owner[frame.buffer];
      if (!island_valid[c]) begin
        island_valid[c] = 1'b1;
        island_start[c] = frame.seq;
        island_bufs[c].delete();
      end else begin
        int tail;
        tail = island_bufs[c][$];
        desc_table[tail].next = '{valid: 1'b1, num: buf_num_t'(frame.buffer)};
        desc_table[frame.buffer].prev = '{valid: 1'b1, num: buf_num_t'(tail)};
      end
      island_end[c] = end_seq;
      island_bufs[c].push_back(frame.buffer);
      block_valid = 1'b1;
      block = '{left: island_start[c], right: island_end[c]};
    end else if (seq_diff(
            frame.seq, model[frame.conn].rcv_nxt
        ) <= 0 && seq_diff(
            end_seq, model[frame.conn].rcv_nxt
        ) > 0 && seq_diff(
            end_seq, model[frame.conn].credit
        ) <= (1 << model[frame.conn].ring_log2)) begin
      d.outcome = DEC_COMPLETE;
      complete = 1'b1;
      model[frame.conn].rcv_nxt = end_seq;
      // A segment that reaches the island drains it behind its own job
      if (islands_on && island_valid[frame.conn] && seq_diff(island_start[frame.conn], end_seq) <= 0
          ) begin
        int c;
        c = frame.conn;
        island_valid[c] = 1'b0;
        // The fill's request still names the island, as the store reports it before the drain
        block_valid = 1'b1;
        block = '{left: island_start[c], right: island_end[c]};
        if (seq_diff(island_end[c], end_seq) > 0) begin
          // A short drain claims bytes beyond its chain, as a lost link would
          model[c].rcv_nxt = island_end[c] + 32'(drain_short);
          drain_valid = 1'b1;
          drain = '0;
          drain.destination = JOB_RING;
          drain.conn = d.conn;
          drain.head = buf_num_t'(island_bufs[c][0]);
          drain.seq = island_start[c];
          drain.end_seq = island_end[c] + 32'(drain_short);
          drain_short = 0;
          drain.chain = 1'b1;
          drain_fence = desc_retired + 16'($urandom_range(fence_max)) + 16'(fence_hold);
          fence_hold = 0;
          head_fence[island_bufs[c][0]] = drain_fence;
          drains_total++;
        end else begin
          foreach (island_bufs[c][i]) begin
            buf_state[island_bufs[c][i]] = BUF_FREE;
            buf_free_list.push_back(island_bufs[c][i]);
          end
        end
      end
    end else if (islands_on && seq_diff(frame.seq, model[frame.conn].rcv_nxt) > 0) begin
      // A second island or a duplicate is refused by the store, and its buffer is freed
      d.outcome = DEC_ISLAND;
      islands_refused++;
    end else if (frame.len != 0 && seq_diff(end_seq, model[frame.conn].rcv_nxt) <= 0) begin
      d.outcome = DEC_OLD;
      old_segments++;
    end else begin
      d.outcome = DEC_EXC_DROP;
    end
    if (model.exists(frame.conn) && d.outcome != DEC_STALE) d.rcv_nxt = model[frame.conn].rcv_nxt;
    if (!complete && !joined && model.exists(frame.conn)
        && model[frame.conn].gen == frame.gen) begin
      model[frame.conn].next_send = model[frame.conn].rcv_nxt;
    end
    if (verbose)
      $display("%0d: decision %0d conn %0d seq %0d len %0d", cycle, d.outcome, frame.conn,
               model.exists(frame.conn) ? frame.seq - model[frame.conn].irs : 0, frame.len);
    if (silent) begin
      buf_state[frame.buffer] = BUF_ISLAND;
      return;
    end
    dec_valid = 1'b1;
    dec = d;
    // A buffer that joined an island has no buffer output
    buf_valid = !joined;
    buf_data = '{buffer: d.buffer.buffer, keep: complete};
    buf_state[frame.buffer] = joined ? BUF_ISLAND : BUF_DECIDED;
    // The pipeline asks for an immediate duplicate ACK on DEC_ISLAND and DEC_OLD
    requested = complete || (reject_acks && (d.outcome == DEC_ISLAND || d.outcome == DEC_OLD));
    ack_req_valid = requested;
    ack_req = '0;
    ack_req.conn = d.conn;
    if (requested) end_seq = model[frame.conn].rcv_nxt;
    ack_req.ack = end_seq;
    ack_req.immediate = frame.immediate || !complete;
    if (block_valid) begin
      ack_req.sack_count = 2'd1;
      ack_req.sack[0] = block;
    end
    if (model.exists(frame.conn)) begin
      logic [31:0] limit;
      limit = model[frame.conn].credit + (32'd1 << model[frame.conn].ring_log2);
      ack_req.rcv_limit = limit;
      ack_req.wscale = 4'(model[frame.conn].wscale);
      ack_req.window = advertised(limit, end_seq, model[frame.conn].wscale);
      if (requested) request_limits[frame.conn].push_back(limit);
    end
    if (requested) begin
      model[frame.conn].newest_request = end_seq;
      model[frame.conn].request_open   = 1'b1;
      if (!complete) repeats_allowed[frame.conn]++;
    end
  endtask

  task automatic decide_other(conn_other_t event_in);
    conn_decision_t d;
    d = '0;
    d.kind = event_in.kind;
    d.conn = event_in.conn;
    d.seq = event_in.seq;
    d.end_seq = event_in.seq;
    if (!model.exists(event_in.conn.id) || model[event_in.conn.id].gen != event_in.conn.gen) begin
      d.outcome = DEC_STALE;
    end else if (event_in.kind == EV_CREDIT) begin
      int c;
      c = event_in.conn.id;
      d.outcome = DEC_CREDIT;
      d.rcv_nxt = model[c].rcv_nxt;
      if (credit_acks) begin
        logic [31:0] limit;
        limit = model[c].credit + (32'd1 << model[c].ring_log2);
        ack_req_valid = 1'b1;
        ack_req = '0;
        ack_req.conn = d.conn;
        ack_req.ack = model[c].rcv_nxt;
        ack_req.immediate = 1'b1;
        ack_req.rcv_limit = limit;
        ack_req.wscale = 4'(model[c].wscale);
        ack_req.window = advertised(limit, model[c].rcv_nxt, model[c].wscale);
        request_limits[c].push_back(limit);
        repeats_allowed[c]++;
        model[c].newest_request = model[c].rcv_nxt;
        model[c].request_open = 1'b1;
      end
    end else begin
      int c;
      c = event_in.conn.id;
      d.outcome = DEC_ROLLBACK;
      if (seq_diff(event_in.seq, model[c].rcv_nxt) > 0)
        fail($sformatf("rollback of %0d above rcv_nxt", c));
      if (seq_diff(event_in.seq, model[c].confirmed) < 0)
        fail($sformatf("rollback of %0d below confirmed", c));
      model[c].rcv_nxt = event_in.seq;
      model[c].next_send = event_in.seq;
      // The rollback empties the ACK gate
      model[c].request_open = 1'b0;
      model[c].newest_request = event_in.seq;
      model[c].ack_repeat_ok = 1'b1;
      rollbacks++;
      if (event_in.kind == EV_PLACE_FAIL) begin
        place_fails++;
        model[c].paused = 1'b1;
        model[c].errors_seen++;
        fork
          begin
            int unsigned wait_cycles;
            wait_cycles = resume_delay;
            repeat (wait_cycles) @(posedge clk);
            model[c].paused = 1'b0;
          end
        join_none
      end
      d.rcv_nxt = event_in.seq;
    end
    dec_valid = 1'b1;
    dec = d;
  endtask

  always @(posedge clk) begin
    if (rst_ni && other_valid && other_ready) begin
      if (other_limit > 0) other_limit--;
      other_queue.push_back(other);
      if (verbose && other.kind != EV_CREDIT)
        $display(
            "%0d: event %0d conn %0d seq %0d",
            cycle,
            other.kind,
            other.conn.id,
            model.exists(
                other.conn.id
            ) ? other.seq - model[other.conn.id].irs : 0
        );
    end
    if (!rst_ni) other_ready <= 1'b0;
    else other_ready <= $urandom_range(99) < other_ready_percent && other_limit != 0;
  end

  task automatic decision_run();
    forever begin
      @(negedge clk);
      dec_valid = 1'b0;
      buf_valid = 1'b0;
      ack_req_valid = 1'b0;
      drain_valid = 1'b0;
      if (!rst_ni || cycle - last_decision < 2) continue;
      // Commits can start drains, so they wait while the walker has no room
      if (commit_queue.size() != 0 && !drain_room) room_waits++;
      if (commit_queue.size() != 0 && drain_room
          && cycle >= commit_queue[0].last_cycle + CommitDelay + commit_extra) begin
        decide_frame(commit_queue.pop_front());
        last_decision = cycle;
      end else if (other_queue.size() != 0) begin
        decide_other(other_queue.pop_front());
        last_decision = cycle;
      end
    end
  endtask

  // SEGMENT BUFFER READS
  typedef struct {
    buf_read_rsp_t rsp;
    int unsigned   due;
  } read_rsp_t;

  read_rsp_t read_queue[$];

  initial begin
    rd_rsp_valid = 1'b0;
    rd_rsp = '0;
    rd_req_ready = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      read_queue.delete();
      rd_req_ready <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        read_rsp_t item;
        int b;
        b = int'(rd_req.num);
        if (buf_state[b] == BUF_FREE) fail($sformatf("read of free buffer %0d", b));
        item.rsp = '0;
        item.rsp.tag = rd_req.tag;
        for (int i = 0; i < 64; i++) begin
          int index;
          index = int'(rd_req.row) * 64 + i;
          item.rsp.data[i*8+:8] = index < buf_bytes[b].size() ? buf_bytes[b][index] : 8'h00;
        end
        item.rsp.uncorrectable = read_error_at.exists(longint'(b) * 256 + longint'(rd_req.row));
        item.due = cycle + 5;
        read_queue.push_back(item);
      end
      rd_req_ready <= $urandom_range(99) < read_ready_percent;
      if (!rd_rsp_valid || rd_rsp_ready) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
          rd_rsp_valid <= 1'b1;
          rd_rsp <= read_queue.pop_front().rsp;
        end else begin
          rd_rsp_valid <= 1'b0;
        end
      end
    end
  end

  // BUFFER FREES
  always @(posedge clk) begin
    if (!rst_ni) begin
      free_ready <= 1'b0;
    end else begin
      if (free_valid && free_ready) begin
        int b;
        b = int'(free_req.num);
        frees_total++;
        if (buf_state[b] == BUF_ISLAND) begin
          if (free_req.op != DESC_FREE || free_req.expected != island_owner[b])
            fail($sformatf("free of island buffer %0d with owner %p", b, free_req.expected));
        end else begin
          if (free_req.op != DESC_FREE || free_req.expected.kind != OWN_INFLIGHT)
            fail("free request form");
          if (buf_state[b] != BUF_DECIDED)
            fail($sformatf("free of buffer %0d in state %0d", b, buf_state[b]));
        end
        buf_state[b] = BUF_FREE;
        buf_free_list.push_back(b);
      end
      free_ready <= $urandom_range(99) < free_ready_percent;
    end
  end

  // DESCRIPTOR READS
  // Three cycles to the answer. The retired count moves one group a cycle.
  typedef struct {
    buf_desc_rsp_t rsp;
    int unsigned   due;
  } desc_item_t;

  desc_item_t desc_queue[$];

  initial begin
    desc_ready = 1'b0;
    desc_rsp_valid = 1'b0;
    desc_rsp = '0;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      desc_queue.delete();
      desc_ready <= 1'b0;
      desc_rsp_valid <= 1'b0;
    end else begin
      desc_retired <= desc_retired + 1'b1;
      desc_rsp_valid <= 1'b0;
      if (desc_valid && desc_ready) begin
        desc_item_t item;
        int b;
        b = int'(desc_req.num);
        if (desc_req.op != DESC_READ) fail("descriptor request is not a read");
        if (buf_state[b] != BUF_ISLAND) fail($sformatf("descriptor read of buffer %0d in state %0d",
                                                       b, buf_state[b]));
        if (head_fence.exists(b)) begin
          if ($signed(desc_retired - head_fence[b]) < 0)
            fail($sformatf("chain at %0d read before its fence", b));
          head_fence.delete(b);
        end
        item.rsp = '0;
        item.rsp.op = DESC_READ;
        item.rsp.num = desc_req.num;
        item.rsp.data = desc_table[b];
        if (b == desc_bad_buffer) begin
          item.rsp.data = '0;
          item.rsp.uncorrectable = 1'b1;
        end
        item.due = cycle + 3;
        desc_queue.push_back(item);
      end
      if (desc_queue.size() != 0 && desc_queue[0].due <= cycle) begin
        desc_rsp_valid <= 1'b1;
        desc_rsp <= desc_queue.pop_front().rsp;
      end
      desc_ready <= $urandom_range(99) < desc_ready_percent;
    end
  end

  // HOST MEMORY
  // Writes of each client answer in order after a random latency. A burst that meets a planned
  // fault answers SLVERR and leaves marker bytes.
  logic   [7:0] memory          [longint];
  longint       fault_addr      [$];
  int           fault_count = 0;

  typedef struct {
    axi_wr_req_t req;
    int          beats_seen;
  } open_burst_t;

  typedef struct {
    axi_wr_rsp_t rsp;
    int          client;
    int unsigned due;
    longint      addr;
  } b_item_t;

  open_burst_t       open_bursts       [2]           [$];
  b_item_t           b_queue           [2]           [$];
  int unsigned       last_due          [2];
  int                open_count        [2] = '{0, 0};
  logic        [1:0] beat_allowed = '0;

  // Like the AXI manager, W beats are taken only for a burst whose address was taken
  for (genvar client = 0; client < 2; client++) begin : g_beat_ready
    assign wr_beat_ready[client] = beat_allowed[client] && open_count[client] != 0;
  end

  initial begin
    wr_req_ready = '0;
    wr_rsp_valid = '0;
    wr_rsp = '0;
    rd_axi_ready = 1'b0;
    rd_axi_rsp_valid = 1'b0;
    rd_axi_rsp = '0;
  end

  function automatic bit planned_fault(longint addr);
    for (int i = 0; i < fault_addr.size(); i++) begin
      if (fault_addr[i] == addr) begin
        fault_addr.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) begin
      for (int client = 0; client < 2; client++) begin
        open_bursts[client].delete();
        b_queue[client].delete();
        last_due[client]   = 0;
        open_count[client] = 0;
      end
      wr_req_ready <= '0;
      beat_allowed <= '0;
      wr_rsp_valid <= '0;
    end else begin
      wr_rsp_valid <= '0;
      for (int client = 0; client < 2; client++) begin
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          open_bursts[client].push_back('{req: wr_req[client], beats_seen: 0});
          if (client == 0 && 64'(wr_req[client].addr[11:0]) + 64'(wr_req[client].len + 1) * 32 > 4096 + 31)
            fail("ring burst crosses 4 KiB");
        end
        if (wr_beat_valid[client] && wr_beat_ready[client]) begin
          open_burst_t head;
          longint base;
          if (open_bursts[client].size() == 0) begin
            fail("W beat before its address");
          end else begin
            head = open_bursts[client][0];
            base = longint'(head.req.addr & ~64'h1F) + longint'(head.beats_seen) * 32;
            for (int i = 0; i < 32; i++) begin
              if (wr_beat[client].strb[i]) memory[base+i] = wr_beat[client].data[i*8+:8];
            end
            if (client == 1) decode_record(base, wr_beat[client]);
            if (client == 0 && base + 32 > forbidden_lo && base < forbidden_hi) begin
              for (int i = 0; i < 32; i++) begin
                if (wr_beat[client].strb[i] && base + i >= forbidden_lo && base + i < forbidden_hi)
                  fail($sformatf("ring write at %0h outside the window", base + i));
              end
            end
            open_bursts[client][0].beats_seen++;
            if (open_bursts[client][0].beats_seen == int'(head.req.len) + 1) begin
              b_item_t item;
              bit bad;
              int unsigned latency;
              bad = client == 0 &&
                  (planned_fault(longint'(head.req.addr)) || $urandom_range(999) < fault_percent);
              if (bad) begin
                fault_count++;
                for (int i = 0; i < 32; i++) memory[longint'(head.req.addr)+i] = 8'hEE;
              end
              latency = $urandom_range(b_latency_max, b_latency_min);
              item.rsp = '{tag: head.req.tag, resp: bad ? RESP_SLVERR : RESP_OKAY};
              item.client = client;
              item.addr = longint'(head.req.addr);
              item.due = cycle + latency > last_due[client] ? cycle + latency : last_due[client];
              last_due[client] = item.due;
              b_queue[client].push_back(item);
              open_bursts[client].pop_front();
            end
          end
        end
        wr_req_ready[client] <= $urandom_range(99) < axi_ready_percent;
        beat_allowed[client] <= $urandom_range(99) < axi_ready_percent;
        open_count[client] = open_bursts[client].size();
      end
      // One response a cycle on the shared bus, client 1 first
      begin
        bit sent;
        sent = 1'b0;
        for (int client = 1; client >= 0; client--) begin
          if (!sent && !hold_b && b_queue[client].size() != 0 && b_queue[client][0].due <= cycle) begin
            wr_rsp_valid[client] <= 1'b1;
            wr_rsp <= b_queue[client][0].rsp;
            b_queue[client].pop_front();
            sent = 1'b1;
          end
        end
      end
      rd_axi_ready <= 1'b1;
      rd_axi_rsp_valid <= 1'b0;
    end
  end

  // RING BYTES
  function automatic longint ring_addr(int c, logic [31:0] seq);
    logic [31:0] offset;
    offset = (seq - model[c].irs - 1) & ((32'd1 << model[c].ring_log2) - 1);
    return model[c].ring_base + longint'(offset);
  endfunction

  // Checks ring bytes up to the given sequence and moves the checked mark
  task automatic verify_ring(int c, logic [31:0] upto, string what);
    int bad;
    bad = 0;
    if (seq_diff(upto, model[c].verified) <= 0) return;
    for (logic [31:0] seq = model[c].verified; seq != upto; seq++) begin
      longint addr;
      addr = ring_addr(c, seq);
      if (!memory.exists(addr) || memory[addr] != stream_byte(c, seq)) begin
        if (bad < 3)
          fail($sformatf("%s of connection %0d covers bad ring byte at sequence %0d", what, c, seq
               ));
        bad++;
      end
    end
    model[c].verified = upto;
  endtask

  // COMPLETION RECORDS
  // The host consumes each record and credits the ring up to its confirmed sequence.
  doorbell_t credit_queue[$];

  // TRANSMIT ERROR RECORDS
  // Each send-ring read error offered must come back exactly once as a TX_ERROR completion that
  // carries the connection, generation, stop sequence and response and nothing else.
  flt_place_pkg::place_tx_error_t tx_errors_expected[$];
  int unsigned tx_errors_seen = 0;

  task automatic check_tx_error(axi_wr_beat_t beat);
    flt_place_pkg::place_tx_error_t found;
    axi_wr_beat_t clean;
    int index;
    found.conn.id = conn_id_t'({beat.data[15:8], beat.data[7:0]});
    found.conn.gen = gen_t'(beat.data[23:16]);
    found.seq = beat.data[63:32];
    found.resp = axi_resp_e'(beat.data[97:96]);
    tx_errors_seen++;
    clean = beat;
    clean.data[63:0] = '0;
    clean.data[97:96] = '0;
    clean.data[BeatBits-1] = 1'b0;
    if (beat.data[31:24] != 8'h10)
      fail($sformatf("TX_ERROR completion with flags %02h", beat.data[31:24]));
    if (clean.data != '0) fail("TX_ERROR completion with other fields set");
    index = -1;
    foreach (tx_errors_expected[i]) if (index < 0 && tx_errors_expected[i] == found) index = i;
    if (index < 0)
      fail($sformatf("TX_ERROR completion of %0d gen %0d seq %08h resp %0d not offered", found.conn.id,
                     found.conn.gen, found.seq, found.resp));
    else tx_errors_expected.delete(index);
  endtask

  task automatic decode_record(longint base, axi_wr_beat_t beat);
    int c;
    int gen;
    logic [4:0] flags;
    logic [31:0] confirmed;
    logic [31:0] digest[2];
    logic [31:0] digest_end[2];
    if (base < RcBase || base >= RcBase + (longint'(1) << (RcLog2 + 5))) return;
    c = int'({beat.data[15:8], beat.data[7:0]});
    gen = int'(beat.data[23:16]);
    flags = beat.data[28:24];
    confirmed = beat.data[63:32];
    digest[0] = beat.data[127:96];
    digest_end[0] = beat.data[159:128];
    digest[1] = beat.data[191:160];
    digest_end[1] = beat.data[223:192];
    cmpl_total++;
    if (flags[4]) begin
      check_tx_error(beat);
      return;
    end
    if (!checks_on) return;
    if (!model.exists(c)) begin
      fail($sformatf("completion of unknown connection %0d", c));
      return;
    end
    if (old_gen.exists(c) && gen == old_gen[c]) return;
    if (c == cap_conn && seq_diff(confirmed, cap_seq) > 0)
      fail($sformatf("completion of %0d passes %0d", c, cap_seq));
    if (gen != model[c].gen) begin
      fail($sformatf(
           "completion of connection %0d with generation %0d, expected %0d", c, gen, model[c].gen));
      return;
    end
    model[c].completions++;
    if (seq_diff(confirmed, model[c].rcv_nxt) > 0)
      fail($sformatf("completion of %0d passes rcv_nxt", c));
    if (seq_diff(confirmed, model[c].confirmed) < 0 && !flags[0]) begin
      fail($sformatf("confirmed of %0d went back from %0d to %0d", c, model[c].confirmed, confirmed
           ));
    end
    verify_ring(c, confirmed, "completion");
    if (c == probe_conn && confirmed == probe_end) begin
      int unsigned latency;
      latency = cycle - probe_cycle;
      latency_total += latency;
      latency_count++;
      if (verbose) $display("%0d: latency %0d cycles to %0d", cycle, latency, confirmed - model[c].irs);
      if (latency > latency_max) latency_max = latency;
    end
    if (watch_ends.exists(c)) begin
      while (watch_ends[c].size() != 0 && seq_diff(confirmed, watch_ends[c][0].end_seq) >= 0) begin
        int unsigned latency;
        latency = cycle - watch_ends[c][0].cycle;
        watch_samples++;
        watch_total += latency;
        if (latency > watch_worst) watch_worst = latency;
        if (latency > 64) begin
          watch_over++;
          if (verbose)
            $display("%0d: conn %0d segment to %0d completed %0d cycles after its last beat", cycle, c,
                     watch_ends[c][0].end_seq - model[c].irs, latency);
        end
        void'(watch_ends[c].pop_front());
      end
    end
    model[c].confirmed = confirmed;
    if (flags[0]) begin
      if (model[c].errors_seen == 0)
        fail($sformatf("ERROR completion of %0d without a failure", c));
      else model[c].errors_seen--;
    end
    for (int k = 0; k < 2; k++) begin
      if (flags[1+k]) begin
        if (!model[c].range_valid[k] || model[c].range_done[k]) begin
          fail($sformatf("digest %0d of %0d not expected", k, c));
        end else begin
          model[c].range_done[k] = 1'b1;
          model[c].range_late[k] = flags[3];
          if (digest_end[k] != model[c].range_end[k])
            fail($sformatf("digest %0d end of %0d", k, c));
          if (!flags[3] && digest[k] != stream_crc(
                  c, model[c].range_start[k], model[c].range_end[k]
              )) begin
            fail($sformatf(
                 "digest %0d of %0d is %08x, expected %08x",
                 k,
                 c,
                 digest[k],
                 stream_crc(
                     c, model[c].range_start[k], model[c].range_end[k]
                 )
                 ));
          end
        end
      end
    end
    if (!credits_off) credit_queue.push_back('{id: conn_id_t'(c), value: confirmed});
  endtask

  always @(posedge clk) begin
    if (!rst_ni) rc_cons <= '0;
    else if (rc_cons != rc_prod && (cons_delay == 0 || $urandom_range(cons_delay) == 0))
      rc_cons <= rc_cons + 1;
  end

  // CREDITS
  initial begin
    credit_valid = 1'b0;
    credit = '0;
  end

  always @(posedge clk) begin
    if (!rst_ni) begin
      credit_valid <= 1'b0;
      credit_queue.delete();
    end else begin
      if (credit_valid && credit_ready) begin
        credit_valid <= 1'b0;
        if (model.exists(credit.id) && seq_diff(credit.value, model[credit.id].credit) > 0)
          model[credit.id].credit = credit.value;
      end
      if ((!credit_valid || credit_ready) && credit_queue.size() != 0) begin
        credit_valid <= 1'b1;
        credit <= credit_queue.pop_front();
      end
    end
  end

  // ACKS
  // The window must be the one for the ACK's own number, from the limit of a request at least as
  // new as the one the previous ACK used, so a credit never pulls the right edge back.
  task automatic check_window(int c);
    int found;
    logic [31:0] edge_now;
    found = -1;
    foreach (request_limits[c][i]) begin
      if (found < 0 && ack.window == advertised(request_limits[c][i], ack.ack, model[c].wscale))
        found = i;
    end
    if (ack.wscale != 4'(model[c].wscale)) fail($sformatf("ACK of %0d with window scale %0d", c,
                                                         ack.wscale));
    if (found < 0) begin
      fail($sformatf("ACK %0d of %0d advertises %0d, no requested limit gives it", ack.ack -
                     model[c].irs, c, ack.window));
      return;
    end
    for (int i = 0; i < found; i++) void'(request_limits[c].pop_front());
    window_checks++;
    edge_now = ack.ack + (32'(ack.window) << model[c].wscale);
    if (ack.window != 16'hFFFF && model[c].acks != 0
        && seq_diff(edge_now + (32'd1 << model[c].wscale) - 1, model[c].last_edge) < 0)
      fail($sformatf("right edge of %0d moved back by %0d", c, seq_diff(model[c].last_edge,
                                                                    edge_now)));
    model[c].last_edge = edge_now;
  endtask

  always @(posedge clk) begin
    if (!rst_ni) begin
      ack_ready <= 1'b0;
    end else begin
      if (ack_valid && ack_ready && checks_on) begin
        int c;
        c = int'(ack.conn.id);
        acks_total++;
        if (verbose)
          $display(
              "%0d: ACK %0d conn %0d", cycle, ack.ack - (model.exists(c) ? model[c].irs : 0), c
          );
        if (!model.exists(c)) begin
          fail("ACK of unknown connection");
        end else if (ack.conn.gen != gen_t'(model[c].gen)) begin
          if (!old_gen.exists(c) || ack.conn.gen != gen_t'(old_gen[c]))
            fail($sformatf("ACK of %0d with old generation", c));
        end else begin
          if (seq_diff(ack.ack, model[c].rcv_nxt) > 0)
            fail($sformatf("ACK of %0d passes rcv_nxt", c));
          if (c == cap_conn && seq_diff(ack.ack, cap_seq) > 0)
            fail($sformatf("ACK of %0d passes %0d", c, cap_seq));
          verify_ring(c, ack.ack, "ACK");
          check_window(c);
          // A block must be accepted data below rcv_nxt or lie in the island the store holds
          for (int i = 0; i < int'(ack.sack_count); i++) begin
            if (seq_diff(ack.sack[i].right, model[c].rcv_nxt) > 0 && !(island_valid.exists(c)
                && island_valid[c] && seq_diff(ack.sack[i].left, island_start[c]) >= 0
                && seq_diff(ack.sack[i].right, island_end[c]) <= 0))
              fail($sformatf("ACK %0d of %0d carries SACK %0d..%0d that is not held", ack.ack - model[c].irs,
                             c, ack.sack[i].left - model[c].irs, ack.sack[i].right - model[c].irs));
          end
          if (ack.ack == model[c].last_ack && model[c].acks != 0 && !model[c].ack_repeat_ok) begin
            if (repeats_allowed.exists(c) && repeats_allowed[c] != 0) repeats_allowed[c]--;
            else fail($sformatf("ACK %0d of %0d repeated", ack.ack - model[c].irs, c));
          end
          model[c].ack_repeat_ok = 1'b0;
          model[c].last_ack = ack.ack;
          model[c].acks++;
          if (seq_diff(ack.ack, model[c].newest_request) >= 0) model[c].request_open = 1'b0;
        end
      end
      if (seq_diff(ack.ack, model.exists(int'(ack.conn.id)) ? model[int'(ack.conn.id)].newest_request : ack.ack) < 0
          && ack_valid && ack_ready)
        acks_below_newest++;
      ack_ready <= !ack_hold && $urandom_range(99) < ack_ready_percent;
    end
  end

  // CONTEXT COMMANDS
  initial begin
    ctx_valid = 1'b0;
    ctx = '0;
  end

  task automatic ctx_command(place_ctx_cmd_t command, output logic [31:0] confirmed);
    @(negedge clk);
    ctx_valid = 1'b1;
    ctx = command;
    do @(posedge clk); while (!(ctx_valid && ctx_ready));
    @(negedge clk);
    ctx_valid = 1'b0;
    while (!ctx_done) @(posedge clk);
    confirmed = ctx_rsp.confirmed;
    if (ctx_rsp.id != command.conn.id || ctx_rsp.op != command.op) fail("context response");
  endtask

  task automatic install(int c, int ring_log2, logic [31:0] irs);
    place_ctx_cmd_t command;
    logic [31:0] confirmed;
    int gen;
    gen = model.exists(c) ? (model[c].gen + 1) % 16 : 1;
    model[c] = '{default: 0};
    model[c].installed = 1'b1;
    model[c].gen = gen;
    model[c].irs = irs;
    model[c].rcv_nxt = irs + 1;
    model[c].next_send = irs + 1;
    model[c].confirmed = irs + 1;
    model[c].verified = irs + 1;
    model[c].last_ack = irs + 1;
    model[c].newest_request = irs + 1;
    model[c].credit = irs + 1;
    model[c].ring_log2 = ring_log2;
    model[c].ring_base = RingArea + longint'(c) * (longint'(1) << 30);
    model[c].wscale = wscale_default;
    request_limits[c].delete();
    command = '0;
    command.op = PCTX_INSTALL;
    command.conn = '{gen: gen_t'(gen), id: conn_id_t'(c)};
    command.ring_base = model[c].ring_base;
    command.ring_log2 = 5'(ring_log2);
    command.irs = irs;
    command.rcv_nxt = irs + 1;
    command.credit = irs + 1;
    ctx_command(command, confirmed);
    if (confirmed != irs + 1) fail("install confirmed");
  endtask

  task automatic set_ranges(int c, bit valid0, logic [31:0] s0, logic [31:0] e0, bit valid1,
                            logic [31:0] s1, logic [31:0] e1);
    place_ctx_cmd_t command;
    logic [31:0] confirmed;
    command = '0;
    command.op = PCTX_DIGEST;
    command.conn = '{gen: gen_t'(model[c].gen), id: conn_id_t'(c)};
    command.digest_valid = {valid1, valid0};
    command.digest_start = {s1, s0};
    command.digest_end = {e1, e0};
    model[c].range_valid[0] = valid0;
    model[c].range_start[0] = s0;
    model[c].range_end[0] = e0;
    model[c].range_valid[1] = valid1;
    model[c].range_start[1] = s1;
    model[c].range_end[1] = e1;
    model[c].range_done[0] = 1'b0;
    model[c].range_done[1] = 1'b0;
    ctx_command(command, confirmed);
  endtask

  task automatic remove(int c, output logic [31:0] confirmed);
    place_ctx_cmd_t command;
    model[c].gen = (model[c].gen + 1) % 16;
    model[c].installed = 1'b0;
    command = '0;
    command.op = PCTX_REMOVE;
    command.conn = '{gen: gen_t'(model[c].gen), id: conn_id_t'(c)};
    ctx_command(command, confirmed);
  endtask

  // TRAFFIC
  task automatic send(int c, logic [31:0] seq, int len, bit corrupt = 1'b0, bit speculate = 1'b1,
                      bit immediate = 1'b1, int bad_row = -1, int port = -1);
    frame_t frame;
    frame = '{
        conn: c,
        gen: model[c].gen,
        seq: seq,
        len: len,
        corrupt: corrupt,
        speculate: speculate,
        immediate: immediate,
        bad_row: bad_row,
        buffer: 0,
        last_cycle: 0,
        port: port
    };
    frame_queue.push_back(frame);
  endtask

  // Sends the next in-order segment of a connection, within the credit window
  task automatic send_next(int c, int len, bit corrupt = 1'b0);
    int room;
    room = seq_diff(model[c].credit + (32'd1 << model[c].ring_log2), model[c].next_send);
    if (room <= 0) return;
    if (len > room) len = room;
    send(c, model[c].next_send, len, corrupt, $urandom_range(99) < spec_percent, $urandom_range(99
         ) < immediate_percent);
    if (!corrupt) model[c].next_send += 32'(len);
  endtask

  function automatic bit idle();
    return frame_queue.size() == 0 && port_frames == 0 && commit_queue.size() == 0 &&
        other_queue.size() == 0;
  endfunction

  task automatic wait_idle(int unsigned extra = 300);
    while (!idle()) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  // Every installed connection ends with its stream confirmed, completed and acknowledged
  task automatic check_settled(string where);
    int unsigned start;
    bit open;
    // Delayed requests leave by the sweep, which scans every connection within 4 * Conns cycles
    start = cycle;
    do begin
      open = 1'b0;
      foreach (model[c]) if (model[c].installed && model[c].request_open) open = 1'b1;
      if (open) @(posedge clk);
    end while (open && cycle - start < 8 * Conns + 500);
    foreach (model[c]) begin
      if (!model[c].installed) continue;
      if (model[c].confirmed != model[c].rcv_nxt) begin
        fail($sformatf(
             "%s: connection %0d confirmed %0d, rcv_nxt %0d",
             where,
             c,
             model[c].confirmed - model[c].irs,
             model[c].rcv_nxt - model[c].irs
             ));
      end
      if (model[c].request_open) begin
        fail($sformatf(
             "%s: connection %0d request %0d unanswered, last ACK %0d",
             where,
             c,
             model[c].newest_request - model[c].irs,
             model[c].last_ack - model[c].irs
             ));
      end
    end
  endtask

  task automatic check_buffers(string where);
    int held;
    held = 0;
    for (int b = 0; b < Bufs; b++) begin
      if (buf_state[b] == BUF_FREE) continue;
      held++;
      $display("%0d: %s: buffer %0d held in state %s", cycle, where, b, buf_state[b].name());
    end
    if (held != 0) fail($sformatf("%s: %0d buffers not freed", where, held));
  endtask

  // Runs traffic until the peer has pushed each connection's stream to the given length
  task automatic stream(int conns[$], int unsigned bytes_each, int min_len, int max_len,
                        int corrupt_percent = 0);
    bit busy;
    do begin
      if (stop_traffic) return;
      busy = 1'b0;
      foreach (conns[i]) begin
        int c;
        c = conns[i];
        if (seq_diff(model[c].rcv_nxt, model[c].irs + 1) < int'(bytes_each)) busy = 1'b1;
      end
      if (frame_queue.size() < 4) begin
        int c;
        c = conns[$urandom_range(conns.size()-1)];
        if (seq_diff(
                model[c].next_send, model[c].irs + 1
            ) < int'(bytes_each) && !model[c].paused) begin
          send_next(c, $urandom_range(max_len, min_len), $urandom_range(99) < corrupt_percent);
        end
      end
      @(posedge clk);
    end while (busy);
  endtask

  `include "tb_place_tests.svh"

  // MAIN
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    reset_buffers();
    #1 rst_ni = 1'b0;
    repeat (5) @(posedge clk);
    // An install presented in the first cycle after reset waits for the context clear
    fork
      ingress_run();
      decision_run();
    join_none
    @(negedge clk);
    rst_ni = 1'b1;
    run_test(test_name);
    $display("counts: %0d rollbacks, %0d write faults, %0d in-order jobs, %0d stale pulses",
             rollbacks, fault_count, inorder_jobs, stale_seen);
    if (errors == 0)
      $display(
          "TEST PASSED: %s, %0d frames, %0d completions, %0d ACKs, %0d frees, worst latency %0d",
          test_name,
          frames_sent,
          cmpl_total,
          acks_total,
          frees_total,
          latency_max
      );
    else $display("TEST FAILED: %s, %0d errors", test_name, errors);
    $finish;
  end

endmodule
