// Unit testbench of the ring-data mover.
module tb_place_move;

  import flt_pkg::*;

  parameter int BUILD = 0;

  localparam cfg_t CFG = BUILD == 1 ? CFG_4X25G : CFG_100G;
  localparam int NumPorts = CFG.num_ports;
  localparam logic [31:0] Crc32cReflected = 32'h82F63B78;

  // CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic             progress_valid;
  buf_progress_t    progress;
  logic             model_progress_valid;
  buf_progress_t    model_progress;
  logic             model_rd_req_ready;
  logic             model_rd_rsp_valid;
  buf_read_rsp_t    model_rd_rsp;
  logic             burst_valid;
  logic             burst_ready;
  place_burst_t     burst;
  logic             rsp_valid;
  place_burst_rsp_t rsp;
  logic             rd_req_valid;
  logic             rd_req_ready;
  buf_read_req_t    rd_req;
  logic             rd_rsp_valid;
  logic             rd_rsp_ready;
  buf_read_rsp_t    rd_rsp;
  logic             wr_req_valid;
  logic             wr_req_ready;
  axi_wr_req_t      wr_req;
  logic             wr_beat_valid;
  logic             wr_beat_ready;
  axi_wr_beat_t     wr_beat;
  logic             wr_rsp_valid;
  axi_wr_rsp_t      wr_rsp;

  flt_place_move #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .progress_valid_i(progress_valid),
      .progress_i      (progress),
      .burst_valid_i   (burst_valid),
      .burst_ready_o   (burst_ready),
      .burst_i         (burst),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_rsp_valid_i  (rd_rsp_valid),
      .rd_rsp_ready_o  (rd_rsp_ready),
      .rd_rsp_i        (rd_rsp),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready),
      .wr_req_o        (wr_req),
      .wr_beat_valid_o (wr_beat_valid),
      .wr_beat_ready_i (wr_beat_ready),
      .wr_beat_o       (wr_beat),
      .wr_rsp_valid_i  (wr_rsp_valid),
      .wr_rsp_i        (wr_rsp)
  );

  // SEGMENT BUFFER
  // The models stand in for the buffer manager, or the real one is used.
  localparam int CountBits = BufBits + 1;

  int            reads_held;  // cycles a read waited for the ingress writer
  bit            real_buffer;  // the buffer manager, not the models, serves the DUT

  logic          in_valid;
  logic          in_ready;
  wr_beat_t      in_beat;
  logic          enable;
  logic          init_done;
  logic          start_valid;
  buf_ref_t      start_ref;
  logic          buf_progress_valid;
  buf_progress_t buf_progress;
  logic          buf_rd_req_ready;
  logic          buf_rd_rsp_valid;
  buf_read_rsp_t buf_rd_rsp;

  // The buffer manager's clock runs only in the test that uses it, to keep
  // the other tests fast.
  logic          buffer_clk;
  assign buffer_clk = clk && real_buffer;

  flt_bufmgr #(
      .CFG(CFG)
  ) u_buffer (
      .clk_i(buffer_clk),
      .rst_ni(rst_n),
      .enable_i(enable),
      .pool_bufs_i(
      '{CountBits'(CFG.pool2_bufs), CountBits'(CFG.pool1_bufs), CountBits'(CFG.pool0_bufs)}
      ),
      .cfg_error_o(),
      .init_done_o(init_done),
      .wr_valid_i(in_valid),
      .wr_ready_o(in_ready),
      .wr_beat_i(in_beat),
      .start_valid_o(start_valid),
      .start_o(start_ref),
      .start_port_o(),
      .result_valid_o(),
      .result_o(),
      .result_port_o(),
      .progress_valid_o(buf_progress_valid),
      .progress_o(buf_progress),
      .rd_req_valid_i(real_buffer && rd_req_valid),
      .rd_req_ready_o(buf_rd_req_ready),
      .rd_req_i(rd_req),
      .rd_rsp_valid_o(buf_rd_rsp_valid),
      .rd_rsp_ready_i(real_buffer && rd_rsp_ready),
      .rd_rsp_o(buf_rd_rsp),
      .desc_req_valid_i(1'b0),
      .desc_req_ready_o(),
      .desc_req_i('0),
      .desc_rsp_valid_o(),
      .desc_rsp_o(),
      .walk_valid_i(1'b0),
      .walk_ready_o(),
      .walk_i('0),
      .walk_done_o(),
      .walk_freed_o(),
      .walk_stopped_o(),
      .drop_nobuf_o(),
      .drop_overrun_o(),
      .ecc_corrected_o(),
      .ecc_uncorrectable_o(),
      .double_free_o(),
      .free_count_o()
  );
  always @(posedge buffer_clk) begin
    if (rst_n && u_buffer.u_reader.issue_valid && u_buffer.check_blocked) reads_held++;
  end

  assign progress_valid = real_buffer ? buf_progress_valid : model_progress_valid;
  assign progress = real_buffer ? buf_progress : model_progress;
  assign rd_req_ready = real_buffer ? buf_rd_req_ready : model_rd_req_ready;
  assign rd_rsp_valid = real_buffer ? buf_rd_rsp_valid : model_rd_rsp_valid;
  assign rd_rsp = real_buffer ? buf_rd_rsp : model_rd_rsp;

  // CHECK BOOKKEEPING
  int errors;
  longint cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("ERROR @%0d: %s", cycle, message);
  endfunction

  // CRC-32C MODEL
  // Bit-serial, reflected, from the polynomial alone
  function automatic logic [31:0] crc32c_byte(logic [31:0] state, logic [7:0] value);
    state ^= 32'(value);
    for (int i = 0; i < 8; i++) state = state[0] ? (state >> 1) ^ Crc32cReflected : state >> 1;
    return state;
  endfunction

  // SEGMENT BUFFER MODEL
  // A buffer holds one frame from byte 0. Bytes the writer has not put in
  // the banks read as a stale pattern, so an early read shows up as wrong data.
  typedef struct {
    int id;
    int final_len;  // bytes the frame will have in the buffer
    int filled;     // bytes in the banks
    int stale;      // changes on every reuse
  } buffer_t;

  buffer_t buffers       [int];
  bit      bad_row       [int];  // buffer * 256 + row reads as uncorrectable
  int      next_buffer;
  int      next_frame_id;

  // Frame -1 holds "123456789" from byte 0
  function automatic logic [7:0] frame_byte(int id, int index);
    if (id < 0) return index < 9 ? 8'h31 + 8'(index) : 8'h00;
    return 8'((id * 97) ^ (index * 13) ^ (index >> 8) ^ (id >> 3));
  endfunction

  function automatic logic [7:0] stale_byte(int num, int stale, int index);
    return 8'((num * 31) ^ (index * 7) ^ 8'h5A ^ stale);
  endfunction

  // byte as it will finally read
  function automatic logic [7:0] final_byte(int num, int index);
    buffer_t b = buffers[num];
    return index < b.final_len ? frame_byte(b.id, index) : stale_byte(num, b.stale, index);
  endfunction

  // byte as a read taken now returns it
  function automatic logic [7:0] current_byte(int num, int index);
    buffer_t b = buffers[num];
    return index < b.filled ? frame_byte(b.id, index) : stale_byte(num, b.stale, index);
  endfunction

  function automatic int new_buffer(int final_len, int filled, int error_percent);
    int num = next_buffer;
    int stale = buffers.exists(num) ? buffers[num].stale + 1 : 0;
    next_buffer  = (next_buffer + 1) % (1 << BufBits);
    buffers[num] = '{id: next_frame_id, final_len: final_len, filled: filled, stale: stale};
    next_frame_id++;
    for (int r = 0; r < PoolRows[2]; r++) begin
      bad_row.delete(num * 256 + r);
      if (error_percent > 0 && ($urandom % 1000) < error_percent) bad_row[num*256+r] = 1;
    end
    return num;
  endfunction

  // INGRESS WRITER MODEL
  // Each port writes its frames row by row and pulses its progress: zero
  // bytes at the start, each row, and a last pulse at the end (zero bytes
  // for a frame dropped in the middle).
  typedef struct {
    int num;
    int expect_len;   // bytes placement expects
    int final_len;    // bytes that will arrive
    bit dropped;      // ends with a zero-byte pulse
    int gap;          // idle cycles before the start
    int row_cycles;   // cycles per row
    bit cut_through;  // bursts issued at the start, waiting for data
  } ingress_frame_t;

  ingress_frame_t ingress_q         [NumPorts] [$];
  ingress_frame_t ingress_now       [NumPorts];
  bit             ingress_busy      [NumPorts];
  int             ingress_sent      [NumPorts];
  longint         ingress_next      [NumPorts];
  int             ingress_last_port;
  bit             pulse_pending;
  buf_progress_t  pulse;

  // What the DUT has been told, per port
  typedef struct {
    int num;
    int bytes;
    bit last;
  } seen_t;

  seen_t seen[NumPorts];
  longint pulse_cycle[NumPorts];  // last pulse per port

  // CONTROL MODEL
  // Bursts as placement issues them, and the connection rings they fill
  typedef struct {
    place_burst_t burst;
    longint       not_before;
    longint       released;    // pulse that let it go, -1 before
    bit           at_end;      // that pulse ended the frame
  } burst_item_t;

  burst_item_t burst_q                                      [$];
  bit          burst_pending;
  int          next_entry;
  burst_item_t pending_bursts                               [$];  // handed over, not yet seen on AW
  bit          digest_seen;  // a digest burst to chain from

  typedef struct {
    longint base;
    int     size;
    int     position;
  } ring_t;

  ring_t rings[4];
  int    digest_percent;
  int    chain_percent;
  int    max_burst;
  bit    random_sizes;

  function automatic void make_bursts(int port, int num, int offset, int len, bit wait_data,
                                      longint not_before, int ring_index);
    int done = 0;
    while (done < len) begin
      place_burst_t b = '0;
      ring_t r = rings[ring_index];
      longint addr = r.base + r.position;
      int room = 512 - int'(addr % 32);
      int n = len - done;
      if (n > room) n = room;
      if (n > 4096 - int'(addr % 4096)) n = 4096 - int'(addr % 4096);
      if (n > r.size - r.position) n = r.size - r.position;
      if (random_sizes && (max_burst < 512 || ($urandom % 2 == 0))) begin
        int limit = max_burst < n ? max_burst : n;
        n = 1 + $urandom % limit;
      end else if (n > max_burst) begin
        n = max_burst;
      end
      b.entry = PlaceEntryBits'(next_entry);
      next_entry++;
      b.conn = '{gen: 4'(ring_index), id: 12'(ring_index)};
      b.port = port_t'(port);
      b.buffer = buf_num_t'(num);
      b.src_offset = frame_len_t'(offset + done);
      b.addr = 64'(addr);
      b.bytes = 10'(n);
      b.wait_data = wait_data;
      set_digest(b, ($urandom % 100) < digest_percent);
      burst_q.push_back('{burst: b, not_before: not_before, released: -1, at_end: 0});
      done += n;
      rings[ring_index].position = (r.position + n) % r.size;
    end
  endfunction

  function automatic void set_digest(ref place_burst_t b, input bit digest);
    b.digest = digest;
    b.digest_chain = digest && digest_seen && ($urandom % 100) < chain_percent;
    b.digest_state = $urandom;
    if (digest) digest_seen = 1;
  endfunction

  // One frame: the payload starts at a header offset, the ring is chosen
  // at random, and the frame either streams in (cut-through) or is already
  // in the buffer.
  function automatic void add_frame(int port, int len, bit cut_through, int cut = 0,
                                    bit dropped = 0, int gap = 0, int row_cycles = 2,
                                    int error_percent = 0);
    ingress_frame_t f;
    int header = 14 + 20 + 20 + ($urandom % 4) * 12;
    int final_len = cut > 0 ? cut : len;
    if (dropped) final_len = cut > 0 ? (cut / RowBytes) * RowBytes : 0;
    if (header >= len) header = len / 2;
    f.num = new_buffer(final_len, cut_through ? 0 : final_len, error_percent);
    f.expect_len = len;
    f.final_len = final_len;
    f.dropped = dropped;
    f.gap = gap;
    f.row_cycles = row_cycles;
    f.cut_through = cut_through;
    if (cut_through) begin
      ingress_q[port].push_back(f);
      // the bursts follow the start pulse, queued by the ingress model
    end else begin
      make_bursts(port, f.num, header, len - header, $urandom % 2, 0, $urandom % 4);
    end
  endfunction

  function automatic void start_bursts(int port, ingress_frame_t f);
    int header = 14 + 20 + 20 + ($urandom % 4) * 12;
    if (header >= f.expect_len) header = f.expect_len / 2;
    make_bursts(port, f.num, header, f.expect_len - header, 1, cycle + 4, $urandom % 4);
  endfunction

  // READ PORT MODEL
  typedef struct {
    buf_read_rsp_t rsp;
    longint        due;
  } read_t;

  read_t  read_q             [$];
  int     read_ready_percent;
  int     read_latency_min;
  int     read_latency_max;
  longint read_last_due;
  int     rows_read;

  // AXI WRITE CLIENT MODEL
  // Beats are taken only for an address already taken, as flt_axi does.
  // Responses come back in order after a random delay.
  typedef struct {
    place_burst_t           burst;
    int                     beats;
    int                     taken;
    logic [AxiDataBits-1:0] data[16];
    logic [AxiStrbBits-1:0] strb[16];
    longint                 aw_cycle;
    longint                 released;
    bit                     at_end;
    int                     expect_index;
  } open_t;

  typedef struct {
    logic [PlaceEntryBits-1:0] entry;
    axi_resp_e                 resp;
    bit                        resp_known;
    bit                        b_sent;
    longint                    b_cycle;
    bit                        read_error;
    bit                        digest;
    logic [31:0]               digest_state;
  } expect_t;

  typedef struct {
    axi_wr_rsp_t rsp;
    longint      due;
    int          expect_index;
  } b_t;

  open_t open_q[$];
  expect_t expect_q[$];
  int expect_base;  // expect_q[0] has this index
  b_t b_q[$];
  int aw_ready_percent;
  int w_ready_percent;
  int b_delay_min;
  int b_delay_max;
  int error_resp_percent;
  longint b_last_due;
  logic [31:0] digest_chain_state;

  // Figures
  int bursts_done;
  int beats_taken;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int outstanding;
  int outstanding_peak;
  int slverr_count;
  int read_error_count;
  int digest_count;
  int wait_checked;
  longint release_latency_max;
  longint release_latency_min;
  longint tail_latency_max;
  longint aw_to_last_max;
  longint b_to_rsp_min;
  longint b_to_rsp_max;
  longint intake_to_aw;

  logic [31:0] rsp_digest[int];  // last digest state seen per entry
  longint last_release_measured;

  function automatic void clear_models();
    for (int p = 0; p < NumPorts; p++) begin
      ingress_q[p].delete();
      ingress_busy[p] = 0;
      seen[p] = '{num: -1, bytes: 0, last: 1};
    end
    pulse_pending = 0;
    burst_q.delete();
    burst_pending = 0;
    pending_bursts.delete();
    digest_seen = 0;
    read_q.delete();
    open_q.delete();
    expect_q.delete();
    expect_base = 0;
    b_q.delete();
    read_last_due = 0;
    b_last_due = 0;
    outstanding = 0;
    beat_q.delete();
    started_q.delete();
    beat_index   = 0;
    beat_pending = 0;
  endfunction

  function automatic void reset_figures();
    bursts_done = 0;
    beats_taken = 0;
    first_beat_cycle = -1;
    last_beat_cycle = -1;
    outstanding_peak = 0;
    slverr_count = 0;
    read_error_count = 0;
    digest_count = 0;
    wait_checked = 0;
    release_latency_max = 0;
    release_latency_min = 1000;
    tail_latency_max = 0;
    rows_read = 0;
    b_to_rsp_min = 1000;
    b_to_rsp_max = 0;
  endfunction

  // DRIVERS
  function automatic void drive_ingress();
    progress_valid = 0;
    pulse_pending  = 0;
    for (int step = 1; step <= NumPorts && !pulse_pending; step++) begin
      int p = (ingress_last_port + step) % NumPorts;
      if (!ingress_busy[p] && ingress_q[p].size() > 0) begin
        ingress_now[p]  = ingress_q[p].pop_front();
        ingress_busy[p] = 1;
        ingress_sent[p] = -1;
        ingress_next[p] = cycle + ingress_now[p].gap;
      end
      if (ingress_busy[p] && ingress_next[p] <= cycle) begin
        ingress_frame_t f = ingress_now[p];
        pulse = '0;
        pulse.port = port_t'(p);
        pulse.buffer = buf_num_t'(f.num);
        if (ingress_sent[p] < 0) begin
          ingress_sent[p] = 0;
          if (f.cut_through) start_bursts(p, f);
        end else begin
          int next = (ingress_sent[p] / RowBytes + 1) * RowBytes;
          if (f.dropped && next > f.final_len) begin
            pulse.last = 1;
            ingress_busy[p] = 0;
          end else begin
            if (!f.dropped && next >= f.final_len) begin
              next = f.final_len;
              pulse.last = 1;
              ingress_busy[p] = 0;
            end
            pulse.bytes = frame_len_t'(next);
            ingress_sent[p] = next;
          end
        end
        ingress_next[p] = cycle + f.row_cycles;
        pulse_pending = 1;
        ingress_last_port = p;
      end
    end
    model_progress_valid = pulse_pending;
    model_progress = pulse;
  endfunction

  function automatic void drive_bursts();
    if (!burst_pending && burst_q.size() > 0 && burst_q[0].not_before <= cycle) burst_pending = 1;
    burst_valid = burst_pending;
    if (burst_pending) burst = burst_q[0].burst;
  endfunction

  function automatic void drive_reader();
    model_rd_req_ready = ($urandom % 100) < read_ready_percent;
    model_rd_rsp_valid = read_q.size() > 0 && read_q[0].due <= cycle;
    if (read_q.size() > 0) model_rd_rsp = read_q[0].rsp;
  endfunction

  function automatic void drive_axi();
    int beats_open = 0;
    foreach (open_q[i]) beats_open += open_q[i].beats - open_q[i].taken;
    wr_req_ready  = ($urandom % 100) < aw_ready_percent;
    wr_beat_ready = beats_open > 0 && ($urandom % 100) < w_ready_percent;
    wr_rsp_valid  = b_q.size() > 0 && b_q[0].due <= cycle;
    if (b_q.size() > 0) wr_rsp = b_q[0].rsp;
  endfunction

  // INGRESS BEATS
  // With the real buffer manager, frames go in as beats at about the wire
  // rate, and bursts follow the buffer the writer names at the start.
  typedef struct {
    int id;
    int len;
  } beat_frame_t;

  beat_frame_t beat_q         [$];
  beat_frame_t started_q      [$];  // first beat taken, buffer not yet named
  int          beat_index;
  bit          beat_pending;
  int          idle_percent;
  longint      frame_end_cycle[int];  // by buffer, cycle of the last beat
  int          frame_len      [int];  // by buffer
  longint      frame_tail_max;
  int          current_num;

  function automatic void drive_writer();
    beat_frame_t f;
    int remaining;
    if (!beat_pending && beat_q.size() > 0 && init_done && ($urandom % 100) >= idle_percent)
      beat_pending = 1;
    in_valid = beat_pending;
    if (beat_pending) begin
      f = beat_q[0];
      remaining = f.len - beat_index * BeatBytes;
      in_beat = '0;
      in_beat.pool = f.len <= 256 ? 2'd0 : (f.len <= 2048 ? 2'd1 : 2'd2);
      in_beat.beat.first = beat_index == 0;
      in_beat.beat.last = remaining <= BeatBytes;
      in_beat.beat.bytes = 6'(remaining < BeatBytes ? remaining : BeatBytes);
      for (int j = 0; j < BeatBytes; j++)
      in_beat.beat.data[j*8+:8] = frame_byte(f.id, beat_index * BeatBytes + j);
    end
  endfunction

  function automatic void sample_writer();
    if (start_valid) begin
      beat_frame_t f = started_q.pop_front();
      int num = int'(start_ref.num);
      int header = 14 + 20 + 20 + ($urandom % 4) * 12;
      buffers[num] = '{id: f.id, final_len: f.len, filled: f.len, stale: 0};
      frame_len[num] = f.len;
      current_num = num;
      for (int r = 0; r < PoolRows[2]; r++) bad_row.delete(num * 256 + r);
      make_bursts(0, num, header, f.len - header, 1, cycle + 2, $urandom % 4);
    end
    if (in_valid && in_ready) begin
      if (beat_index == 0) started_q.push_back(beat_q[0]);
      beat_pending = 0;
      if (in_beat.beat.last) begin
        beat_index = 0;
        void'(beat_q.pop_front());
        frame_end_cycle[current_num] = cycle;
      end else begin
        beat_index++;
      end
    end
  endfunction

  // MONITORS
  function automatic void sample_reads();
    if (rd_req_valid && rd_req_ready) begin
      read_t r;
      int num = int'(rd_req.num);
      int row = int'(rd_req.row);
      longint due;
      if (rd_req.tag[7]) fail("read tag bit 7 set");
      if (!buffers.exists(num)) fail($sformatf("read of unknown buffer %0d", num));
      if (row >= PoolRows[2]) fail($sformatf("read of row %0d", row));
      r.rsp = '0;
      r.rsp.tag = rd_req.tag;
      r.rsp.uncorrectable = bad_row.exists(num * 256 + row);
      if (buffers.exists(num)) begin
        for (int j = 0; j < RowBytes; j++)
        r.rsp.data[j*8+:8] = current_byte(num, row * RowBytes + j);
      end
      due = cycle + read_latency_min + $urandom % (read_latency_max - read_latency_min + 1);
      if (due < read_last_due) due = read_last_due;
      read_last_due = due;
      r.due = due;
      read_q.push_back(r);
      rows_read++;
    end
    if (rd_rsp_valid && rd_rsp_ready) void'(read_q.pop_front());
  endfunction

  function automatic void expect_burst(place_burst_t b, longint released, bit at_end);
    open_t o;
    expect_t e;
    int lead = int'(b.addr[4:0]);
    int n = int'(b.bytes);
    int num = int'(b.buffer);
    logic [31:0] state;
    o.burst = b;
    o.beats = (lead + n + 31) / 32;
    o.taken = 0;
    o.aw_cycle = cycle;
    o.released = released;
    o.at_end = at_end;
    e.read_error = 0;
    for (int beat = 0; beat < 16; beat++) begin
      o.data[beat] = '0;
      o.strb[beat] = '0;
    end
    for (int i = 0; i < n; i++) begin
      int d = lead + i;
      int index = int'(b.src_offset) + i;
      bit bad = bad_row.exists(num * 256 + index / RowBytes);
      o.data[d/32][(d%32)*8+:8] = final_byte(num, index);
      o.strb[d/32][d%32] = !bad;
      if (bad) e.read_error = 1;
    end
    e.entry = b.entry;
    e.resp_known = 0;
    e.b_sent = 0;
    e.digest = b.digest;
    e.digest_state = '0;
    if (b.digest) begin
      state = b.digest_chain ? digest_chain_state : b.digest_state;
      for (int i = 0; i < n; i++)
      state = crc32c_byte(state, final_byte(num, int'(b.src_offset) + i));
      e.digest_state = state;
      digest_chain_state = state;
    end
    o.expect_index = expect_base + expect_q.size();
    expect_q.push_back(e);
    open_q.push_back(o);
  endfunction

  function automatic void sample_axi();
    if (wr_req_valid && wr_req_ready) begin
      burst_item_t  item;
      place_burst_t b;
      aw_first_cycle = cycle;
      if (pending_bursts.size() == 0) begin
        fail("write request without a burst");
      end else begin
        item = pending_bursts.pop_front();
        b = item.burst;
        if (wr_req.addr != b.addr) fail($sformatf("AW address %h, burst %h", wr_req.addr, b.addr));
        if (int'(wr_req.len) != (int'(b.addr[4:0]) + int'(b.bytes) + 31) / 32 - 1)
          fail($sformatf("AW len %0d for %0d bytes at offset %0d", wr_req.len, b.bytes, b.addr[4:0]
               ));
        if (wr_req.addr[63:12] != ({wr_req.addr[63:5], 5'b0} + 64'(32 * (int'(wr_req.len) + 1)) - 1) >> 12)
          fail($sformatf("burst at %h crosses 4 KiB", wr_req.addr));
        if (wr_req.tag[PlaceEntryBits-1:0] != b.entry) fail("AW out of burst order");
        // wait rule, against what the DUT has been told before this cycle
        if (b.wait_data) begin
          seen_t s = seen[int'(b.port)];
          wait_checked++;
          if (s.num == int'(b.buffer) && !s.last && s.bytes < int'(b.src_offset) + int'(b.bytes))
            fail($sformatf(
                 "AW of entry %0d before its data: %0d of %0d bytes in",
                 b.entry,
                 s.bytes,
                 int'(b.src_offset) + int'(b.bytes)
                 ));
          // the first burst each pulse lets go, if the DUT held it already
          if (item.released >= 0 && item.released != last_release_measured) begin
            longint latency = cycle - item.released;
            last_release_measured = item.released;
            if (latency > release_latency_max) release_latency_max = latency;
            if (latency < release_latency_min) release_latency_min = latency;
          end
        end
        expect_burst(b, item.released, item.at_end);
        outstanding++;
        if (outstanding > outstanding_peak) outstanding_peak = outstanding;
      end
    end

    if (wr_beat_valid && wr_beat_ready) begin
      if (open_q.size() == 0) begin
        fail("W beat without an open burst");
      end else begin
        int beat = open_q[0].taken;
        logic [AxiStrbBits-1:0] strb = open_q[0].strb[beat];
        if (wr_beat.strb != strb)
          fail($sformatf(
               "entry %0d beat %0d strobes %h, expected %h",
               open_q[0].burst.entry,
               beat,
               wr_beat.strb,
               strb
               ));
        for (int k = 0; k < 32; k++) begin
          if (strb[k] && wr_beat.data[k*8+:8] != open_q[0].data[beat][k*8+:8]) begin
            fail($sformatf(
                 "entry %0d beat %0d byte %0d is %h, expected %h",
                 open_q[0].burst.entry,
                 beat,
                 k,
                 wr_beat.data[k*8+:8],
                 open_q[0].data[beat][k*8+:8]
                 ));
            break;
          end
        end
        beats_taken++;
        if (first_beat_cycle < 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        open_q[0].taken++;
        if (open_q[0].taken == open_q[0].beats) begin
          open_t o = open_q.pop_front();
          b_t b;
          int index = o.expect_index - expect_base;
          int pick = $urandom % 100;
          axi_resp_e resp = RESP_OKAY;
          longint due = cycle + b_delay_min + $urandom % (b_delay_max - b_delay_min + 1);
          if (pick < error_resp_percent) resp = pick % 2 ? RESP_SLVERR : RESP_DECERR;
          else if (pick < error_resp_percent + 2) resp = RESP_EXOKAY;
          if (due <= b_last_due) due = b_last_due + 1;
          b_last_due = due;
          b.rsp = '{tag: AxiTagBits'(o.burst.entry), resp: resp};
          b.due = due;
          b.expect_index = o.expect_index;
          b_q.push_back(b);
          expect_q[index].resp = resp == RESP_EXOKAY ? RESP_OKAY : resp;
          expect_q[index].resp_known = 1;
          if (real_buffer && frame_end_cycle.exists(
                  int'(o.burst.buffer)
              ) && int'(o.burst.src_offset) + int'(o.burst.bytes) == frame_len[int'(o.burst.buffer)]
                  && cycle - frame_end_cycle[int'(o.burst.buffer)] > frame_tail_max)
            frame_tail_max = cycle - frame_end_cycle[int'(o.burst.buffer)];
          if (o.released >= 0 && o.at_end) begin
            longint tail = cycle - o.released;
            if (tail > tail_latency_max) tail_latency_max = tail;
            if (cycle - o.aw_cycle > aw_to_last_max) aw_to_last_max = cycle - o.aw_cycle;
          end
        end
      end
    end

    if (wr_rsp_valid) begin
      b_t b = b_q.pop_front();
      expect_q[b.expect_index-expect_base].b_sent  = 1;
      expect_q[b.expect_index-expect_base].b_cycle = cycle;
    end
  endfunction

  function automatic void sample_responses();
    if (rsp_valid) begin
      expect_t e;
      if (expect_q.size() == 0) begin
        fail("response without a burst");
        return;
      end
      e = expect_q.pop_front();
      expect_base++;
      if (!e.b_sent) fail($sformatf("response of entry %0d before its B", e.entry));
      if (rsp.entry != e.entry)
        fail($sformatf("response entry %0d, expected %0d", rsp.entry, e.entry));
      if (rsp.resp != e.resp)
        fail($sformatf("entry %0d resp %0d, expected %0d", e.entry, rsp.resp, e.resp));
      if (rsp.read_error != e.read_error)
        fail($sformatf(
             "entry %0d read_error %0d, expected %0d", e.entry, rsp.read_error, e.read_error));
      if (e.digest && rsp.digest_state != e.digest_state)
        fail($sformatf("entry %0d digest %h, expected %h", e.entry, rsp.digest_state, e.digest_state
             ));
      rsp_digest[int'(e.entry)] = rsp.digest_state;
      if (cycle - e.b_cycle > b_to_rsp_max) b_to_rsp_max = cycle - e.b_cycle;
      if (cycle - e.b_cycle < b_to_rsp_min) b_to_rsp_min = cycle - e.b_cycle;
      if (e.resp != RESP_OKAY) slverr_count++;
      if (e.read_error) read_error_count++;
      if (e.digest) digest_count++;
      bursts_done++;
      outstanding--;
    end
  endfunction

  function automatic void sample_bursts();
    if (burst_valid && burst_ready) begin
      pending_bursts.push_back(burst_q[0]);
      void'(burst_q.pop_front());
      burst_pending = 0;
    end
  endfunction

  // Progress takes effect after this cycle: the DUT sees it at the next edge
  // and a read taken now does not yet see the row.
  function automatic void sample_progress();
    if (progress_valid) begin
      int p = int'(progress.port);
      int num = int'(progress.buffer);
      seen[p] = '{num: num, bytes: int'(progress.bytes), last: progress.last};
      pulse_cycle[p] = cycle;
      if (buffers.exists(num) && int'(progress.bytes) > buffers[num].filled)
        buffers[num].filled = int'(progress.bytes);
      // bursts that this pulse releases
      foreach (pending_bursts[i]) begin
        if (pending_bursts[i].released < 0 && releases(pending_bursts[i].burst)) begin
          pending_bursts[i].released = cycle;
          pending_bursts[i].at_end   = progress.last;
        end
      end
    end
  endfunction

  function automatic bit releases(place_burst_t b);
    seen_t s = seen[int'(b.port)];
    return b.wait_data
        && (s.num != int'(b.buffer) || s.last || s.bytes >= int'(b.src_offset) + int'(b.bytes));
  endfunction

  // CYCLE LOOP
  bit in_reset;
  bit reset_low;
  longint release_cycle_reset;  // first cycle with the reset released
  longint burst_take_cycle;
  longint aw_first_cycle;

  initial begin
    model_progress_valid = 0;
    model_progress = '0;
    burst_valid = 0;
    burst = '0;
    model_rd_req_ready = 0;
    model_rd_rsp_valid = 0;
    model_rd_rsp = '0;
    in_valid = 0;
    in_beat = '0;
    wr_req_ready = 0;
    wr_beat_ready = 0;
    wr_rsp_valid = 0;
    wr_rsp = '0;
    forever begin
      @(negedge clk);
      cycle++;
      if (!in_reset) begin
        if (real_buffer) drive_writer();
        else drive_ingress();
        drive_bursts();
        drive_reader();
        drive_axi();
      end else begin
        model_progress_valid = 0;
        burst_valid = 0;
        model_rd_rsp_valid = 0;
        wr_rsp_valid = 0;
        model_rd_req_ready = 1;
        wr_req_ready = 1;
        wr_beat_ready = 1;
        in_valid = 0;
      end
      #4;
      if (!rst_n && (rsp_valid || rd_req_valid || wr_req_valid || wr_beat_valid || burst_ready))
        fail("output valid or ready in reset");
      if (!rst_n) reset_low = 1;
      else if (reset_low) begin
        reset_low = 0;
        release_cycle_reset = cycle;
      end
      if (burst_valid && burst_ready) burst_take_cycle = cycle;
      if (!in_reset) begin
        if (real_buffer) sample_writer();
        else sample_reads();
        sample_axi();
        sample_responses();
        sample_bursts();
        sample_progress();
      end
    end
  end

  // WATCHDOG
  longint watchdog_limit;
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 2_000_000;
    wait (cycle > watchdog_limit);
    $display("TEST FAILED: watchdog after %0d cycles", cycle);
    $finish;
  end

  // TEST STEPS
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit idle();
    bit busy = burst_q.size() > 0 || pending_bursts.size() > 0 || expect_q.size() > 0
            || open_q.size() > 0 || b_q.size() > 0 || read_q.size() > 0;
    for (int p = 0; p < NumPorts; p++) busy |= ingress_busy[p] || ingress_q[p].size() > 0;
    busy |= beat_q.size() > 0 || started_q.size() > 0;
    return !busy;
  endfunction

  task automatic wait_idle(int limit = 400000);
    int waited = 0;
    while (!idle()) begin
      @(negedge clk);
      if (++waited > limit) begin
        fail($sformatf(
             "traffic did not drain: %0d bursts queued, %0d handed over, %0d responses due",
             burst_q.size(),
             pending_bursts.size(),
             expect_q.size()
             ));
        return;
      end
    end
    cycles(5);
  endtask

  task automatic defaults();
    read_ready_percent = 100;
    read_latency_min = 6;
    read_latency_max = 6;
    aw_ready_percent = 100;
    w_ready_percent = 100;
    b_delay_min = 16;
    b_delay_max = 16;
    error_resp_percent = 0;
    digest_percent = 0;
    chain_percent = 0;
    max_burst = 512;
    random_sizes = 1;
  endtask

  // The first burst after the reset is driven in the first cycle with the
  // reset released, when the DUT must not take it yet.
  task automatic reset_dut(place_burst_t first);
    in_reset = 1;
    rst_n = 0;
    cycles(5);
    clear_models();
    burst_q.push_back('{burst: first, not_before: 0, released: -1, at_end: 0});
    @(posedge clk);
    #1;
    in_reset = 0;
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic setup_rings();
    for (int i = 0; i < 4; i++) begin
      int size = 4096 << ($urandom % 4);
      rings[i] = '{
          base: 64'h1_0000_0000 + longint'(i) * 64'h10_0000 + longint'($urandom % 16) * size,
          size: size,
          position: $urandom % size
      };
    end
  endtask

  task automatic report(string name);
    $display("%s: B to response %0d to %0d cycles", name, b_to_rsp_min, b_to_rsp_max);
    $display(
        "%s: %0d bursts, %0d beats, %0d error responses, %0d read errors, %0d digests, peak outstanding %0d",
        name, bursts_done, beats_taken, slverr_count, read_error_count, digest_count,
        outstanding_peak);
  endtask

  // TESTS
  // Known CRC-32C value, then every host and source alignment of short and
  // long bursts from a buffer already written.
  task automatic test_basic();
    int num;
    place_burst_t b;
    logic [31:0] state = '1;
    string text = "123456789";
    for (int i = 0; i < text.len(); i++) state = crc32c_byte(state, text[i]);
    if (~state != 32'hE3069283) fail($sformatf("bit-serial CRC-32C model gives %h", ~state));

    // "123456789" at a frame offset, digest from all ones
    num = new_buffer(64, 64, 0);
    next_frame_id--;
    buffers[num].id = -1;
    begin
      b = '0;
      b.entry = 5'd7;
      b.buffer = buf_num_t'(num);
      b.src_offset = 14'd0;
      b.addr = 64'h2000_0003;
      b.bytes = 10'd9;
      b.digest = 1;
      b.digest_state = '1;
      burst_q.push_back('{burst: b, not_before: 0, released: -1, at_end: 0});
    end
    wait_idle();
    $display("known value: burst taken to address taken %0d cycles",
             aw_first_cycle - burst_take_cycle);
    if (!rsp_digest.exists(7) || rsp_digest[7] != ~32'hE3069283)
      fail($sformatf(
           "CRC-32C of 123456789 from all ones reads %h, expected %h", rsp_digest[7], ~32'hE3069283
           ));
    digest_seen = 1;
    report("known value");

    for (int lead = 0; lead < 32; lead++) begin
      for (int source = 0; source < 64; source += 7) begin
        int n = 1 + $urandom % (512 - lead);
        if (source % 3 == 0) n = 512 - lead;
        num = new_buffer(2048, 2048, 0);
        b = '0;
        b.entry = PlaceEntryBits'(next_entry++);
        b.buffer = buf_num_t'(num);
        b.src_offset = frame_len_t'(source + 64 * ($urandom % 8));
        b.addr = 64'h3000_0000 + 64'(lead) + 64'(512 * ($urandom % 8));
        b.bytes = 10'(n);
        chain_percent = 50;
        set_digest(b, $urandom % 2);
        burst_q.push_back('{burst: b, not_before: 0, released: -1, at_end: 0});
      end
    end
    // one-byte and short bursts
    for (int i = 0; i < 200; i++) begin
      num = new_buffer(256, 256, 0);
      b = '0;
      b.entry = PlaceEntryBits'(next_entry++);
      b.buffer = buf_num_t'(num);
      b.src_offset = frame_len_t'($urandom % 192);
      b.addr = 64'h4000_0000 + 64'($urandom % 4096);
      b.bytes = 10'(1 + $urandom % 64);
      if (int'(b.addr[11:0]) + int'(b.bytes) > 4096) b.addr[11:0] = 12'd0;
      set_digest(b, $urandom % 2);
      burst_q.push_back('{burst: b, not_before: 0, released: -1, at_end: 0});
    end
    wait_idle();
    report("alignments");
  endtask

  // Frames streaming in while their bursts wait, with random backpressure
  // everywhere, read errors, error responses and digests
  task automatic test_random(int frames);
    setup_rings();
    digest_percent = 40;
    chain_percent = 60;
    read_ready_percent = 80;
    read_latency_min = 6;
    read_latency_max = 20;
    aw_ready_percent = 70;
    w_ready_percent = 75;
    b_delay_min = 2;
    b_delay_max = 60;
    error_resp_percent = 6;
    for (int i = 0; i < frames; i++) begin
      int port = $urandom % NumPorts;
      int len = 64 + $urandom % (($urandom % 4 == 0) ? 8955 : 1500);
      int kind = $urandom % 20;
      bit cut_through = $urandom % 4 != 0;
      max_burst = ($urandom % 3 == 0) ? 1 + $urandom % 200 : 512;
      if (kind == 0 && cut_through)
        add_frame(port, len, 1, len / 2, 0, $urandom % 30, 2 + $urandom % 3, 5);
      else if (kind == 1 && cut_through)
        add_frame(port, len, 1, len / 3 + 1, 1, $urandom % 30, 2, 5);
      else add_frame(port, len, cut_through, 0, 0, $urandom % 30, 2 + $urandom % 3, 5);
      if (i % 50 == 49) wait_idle();
    end
    wait_idle();
    report("random");
  endtask

  // Back-to-back 512-byte bursts from written buffers, nothing waiting
  task automatic test_throughput();
    setup_rings();
    b_delay_min   = 100;
    b_delay_max   = 150;
    chain_percent = 100;
    for (int phase = 0; phase < 2; phase++) begin
      real rate;
      reset_figures();
      for (int i = 0; i < 300; i++) begin
        int num = new_buffer(9018, 9018, 0);
        int lead = phase == 0 ? 0 : $urandom % 32;
        place_burst_t b = '0;
        b.entry = PlaceEntryBits'(next_entry++);
        b.buffer = buf_num_t'(num);
        b.src_offset = frame_len_t'($urandom % 8000);
        b.addr = 64'h5000_0000 + 64'(512 * i + lead);
        b.bytes = 10'(512 - lead);
        set_digest(b, 1);
        burst_q.push_back('{burst: b, not_before: 0, released: -1, at_end: 0});
      end
      wait_idle();
      rate = real'(beats_taken) / real'(last_beat_cycle - first_beat_cycle + 1);
      $display("throughput, %s host offsets: %0d beats in %0d cycles, %.3f beats per cycle",
               phase == 0 ? "aligned" : "random", beats_taken,
               last_beat_cycle - first_beat_cycle + 1, rate);
      if (rate < 0.99) fail($sformatf("throughput %.3f beats per cycle", rate));
      report("throughput");
    end
  endtask

  // Cut-through frames at line rate with the bursts waiting on progress:
  // measure the cycles from the releasing pulse to AW and to the last beat.
  task automatic test_wait();
    setup_rings();
    random_sizes = 0;
    for (int size = 64; size <= 512; size *= 2) begin
      max_burst = size;
      release_latency_max = 0;
      release_latency_min = 1000;
      tail_latency_max = 0;
      aw_to_last_max = 0;
      for (int i = 0; i < 40; i++) begin
        add_frame(0, 200 + $urandom % 3000, 1, 0, 0, 40, 3, 0);
        wait_idle();
      end
      $display(
          "wait, %0d-byte bursts: pulse to AW %0d to %0d, last pulse to last W beat at most %0d, its AW to last W beat at most %0d",
          size, release_latency_min, release_latency_max, tail_latency_max, aw_to_last_max);
      if (release_latency_max > 2) fail($sformatf("pulse to AW %0d cycles", release_latency_max));
    end
    // a frame cut short and one dropped release their bursts at the end
    max_burst = 512;
    for (int i = 0; i < 20; i++) begin
      add_frame(i % NumPorts, 3000, 1, 1000, i % 2, 10, 3, 0);
      wait_idle();
    end
    report("wait");
  endtask

  // Long write responses: 32 bursts outstanding, never more
  task automatic test_outstanding();
    setup_rings();
    b_delay_min = 400;
    b_delay_max = 500;
    for (int i = 0; i < 120; i++) add_frame(0, 1024, 0, 0, 0, 0, 2, 0);
    wait_idle();
    report("outstanding");
    if (outstanding_peak != 32)
      fail($sformatf("peak outstanding %0d, expected 32", outstanding_peak));
  endtask

  // Reset with everything in flight, then a burst in the first cycle after it
  task automatic test_reset();
    place_burst_t b;
    int num;
    setup_rings();
    digest_percent = 50;
    chain_percent = 50;
    b_delay_min = 5;
    b_delay_max = 80;
    aw_ready_percent = 80;
    w_ready_percent = 80;
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 40; i++)
      add_frame($urandom % NumPorts, 64 + $urandom % 3000, $urandom % 2, 0, 0, 0, 2, 5);
      cycles(300 + $urandom % 300);
      num = new_buffer(1024, 1024, 0);
      b = '0;
      b.entry = PlaceEntryBits'(next_entry++);
      b.buffer = buf_num_t'(num);
      b.src_offset = 14'd100;
      b.addr = 64'h6000_0010;
      b.bytes = 10'd300;
      b.digest = 1;
      b.digest_state = 32'h1234_5678;
      reset_dut(b);
      digest_seen = 1;
      while (burst_q.size() > 0) @(negedge clk);
      if (burst_take_cycle != release_cycle_reset + 1)
        fail($sformatf(
             "first burst after reset taken in cycle %0d after the release",
             burst_take_cycle - release_cycle_reset
             ));
      wait_idle();
    end
    report("reset");
  endtask

  // Frames through the real buffer manager at the wire rate, their bursts
  // issued at the start: no read may wait for the writer, and the last beat
  // of W follows the frame's last beat within the tail figure.
  task automatic test_buffer();
    setup_rings();
    random_sizes = 0;
    idle_percent = 27;
    reads_held   = 0;
    b_delay_min  = 16;
    b_delay_max  = 16;
    for (int size = 64; size <= 512; size *= 2) begin
      max_burst = size;
      frame_tail_max = 0;
      for (int i = 0; i < 20; i++) begin
        int pick = $urandom % 6;
        int len = pick < 2 ? 64 + $urandom % 193 :
            (pick < 5 ? 257 + $urandom % 1792 : 2049 + $urandom % 6970);
        beat_q.push_back('{id: next_frame_id, len: len});
        next_frame_id++;
        wait_idle();
      end
      $display("buffer manager, %0d-byte bursts: last frame beat to last W beat at most %0d cycles",
               size, frame_tail_max);
    end
    $display("buffer manager: reads held %0d cycles", reads_held);
    if (reads_held != 0)
      fail($sformatf("reads waited %0d cycles for the ingress writer", reads_held));
    report("buffer manager");
  endtask

  // MAIN
  initial begin
    string test;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "basic";
    real_buffer = test == "buffer";
    $display("tb_place_move: build %0d, test %s, seed %0d", BUILD, test, seed);
    errors = 0;
    next_buffer = 0;
    next_frame_id = 1;
    next_entry = 0;
    digest_chain_state = '0;
    ingress_last_port = 0;
    defaults();
    clear_models();
    reset_figures();
    in_reset = 1;
    enable   = 0;
    #1 rst_n = 0;
    cycles(5);
    rst_n = 1;
    in_reset = 0;
    enable = 1;
    case (test)
      "basic": test_basic();
      "random": test_random(400);
      "throughput": test_throughput();
      "wait": test_wait();
      "outstanding": test_outstanding();
      "reset": test_reset();
      "buffer": test_buffer();
      default: fail($sformatf("unknown test %s", test));
    endcase
    cycles(10);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
