module flt_axi_mem #(
    parameter int unsigned ID_BITS = 6,
    parameter int unsigned ADDR_BITS = 64,
    parameter int unsigned DATA_BITS = 256,
    parameter int unsigned MAX_BEATS = 16,    // longest burst the manager may issue
    parameter int unsigned MAX_READS = 32     // outstanding reads the manager may have
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // write address
    input  logic [    ID_BITS-1:0] awid_i,
    input  logic [  ADDR_BITS-1:0] awaddr_i,
    input  logic [            7:0] awlen_i,
    input  logic [            2:0] awsize_i,
    input  logic [            1:0] awburst_i,
    input  logic [            3:0] awcache_i,
    input  logic [            2:0] awprot_i,
    input  logic                   awvalid_i,
    output logic                   awready_o,
    // write data
    input  logic [  DATA_BITS-1:0] wdata_i,
    input  logic [DATA_BITS/8-1:0] wstrb_i,
    input  logic                   wlast_i,
    input  logic                   wvalid_i,
    output logic                   wready_o,
    // write response
    output logic [    ID_BITS-1:0] bid_o,
    output logic [            1:0] bresp_o,
    output logic                   bvalid_o,
    input  logic                   bready_i,
    // read address
    input  logic [    ID_BITS-1:0] arid_i,
    input  logic [  ADDR_BITS-1:0] araddr_i,
    input  logic [            7:0] arlen_i,
    input  logic [            2:0] arsize_i,
    input  logic [            1:0] arburst_i,
    input  logic [            3:0] arcache_i,
    input  logic [            2:0] arprot_i,
    input  logic                   arvalid_i,
    output logic                   arready_o,
    // read data
    output logic [    ID_BITS-1:0] rid_o,
    output logic [  DATA_BITS-1:0] rdata_o,
    output logic [            1:0] rresp_o,
    output logic                   rlast_o,
    output logic                   rvalid_o,
    input  logic                   rready_i
);

  localparam int unsigned StrbBits = DATA_BITS / 8;
  localparam int unsigned BeatShift = $clog2(StrbBits);
  localparam int unsigned MaxRanges = 8;

  typedef logic [ADDR_BITS-1:0] addr_t;
  typedef logic [DATA_BITS-1:0] data_t;

  typedef struct {
    logic [ID_BITS-1:0] id;
    addr_t              addr;
    int unsigned        beats;
    logic [1:0]         resp;
    longint unsigned    due;      // cycle from which the response may go out
    int unsigned        serial;
  } burst_t;

  typedef struct packed {
    int unsigned        serial;
    logic [ID_BITS-1:0] id;
    addr_t              addr;
    int unsigned        beats;
    logic [1:0]         resp;
    longint unsigned    cycle;
  } write_event_t;

  typedef struct {
    addr_t      low;
    addr_t      high;             // inclusive
    logic [1:0] resp;
    bit         on_write;
    bit         on_read;
    int unsigned hits;            // bursts it still answers, 0 for no limit
  } error_range_t;

  // SETTINGS
  int unsigned ready_percent = 70;   // per-cycle ready probability on AW, W and AR
  int unsigned valid_percent = 80;   // per-cycle probability of offering B or R
  int unsigned min_latency = 4;
  int unsigned max_latency = 40;
  bit          in_order_b = 1'b0;    // write responses in burst order instead of any order between IDs
  error_range_t ranges[MaxRanges];
  int unsigned range_count = 0;

  // STATE
  data_t           memory[addr_t];   // sparse, one entry per beat address
  burst_t          aw_queue[$];      // write addresses waiting for data
  burst_t          b_pending[$];
  burst_t          ar_pending[$];
  int unsigned     w_beats = 0;      // beats seen of the oldest write burst
  logic [1:0]      w_resp = 2'b00;
  int unsigned     r_index = 0;      // entry of ar_pending being sent
  int unsigned     r_beat = 0;
  write_event_t    b_shown;          // response on the B channel now
  bit              r_busy = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;
  int unsigned     writes_done = 0;
  int unsigned     reads_done = 0;
  int unsigned     serial = 0;         // write bursts taken

  // WRITE LOG
  // With log_writes set, every write burst is reported once when its last
  // beat has landed and once when its response is taken. The reader deletes
  // the burst's data when it is done with it.
  bit                  log_writes = 1'b0;
  write_event_t        writes_landed[$];
  write_event_t        writes_answered[$];
  data_t               burst_data[int unsigned][$];
  logic [StrbBits-1:0] burst_strb[int unsigned][$];

  // W beats that arrived ahead of their address
  data_t           early_data[$];
  logic [StrbBits-1:0] early_strb[$];
  bit              early_last[$];
  longint unsigned early_cycle[$];

  function automatic void add_error_range(addr_t low, addr_t high, logic [1:0] resp,
                                          bit on_write, bit on_read, int unsigned hits = 0);
    ranges[range_count] = '{low, high, resp, on_write, on_read, hits};
    range_count++;
  endfunction

  function automatic void clear_error_ranges();
    range_count = 0;
  endfunction

  // A range with a hit limit answers that many bursts and then retires.
  function automatic logic [1:0] range_resp(addr_t low, int unsigned beats, bit write);
    addr_t high;
    high = low + addr_t'(beats * StrbBits - 1);
    for (int unsigned i = 0; i < range_count; i++) begin
      if ((write ? ranges[i].on_write : ranges[i].on_read) && low <= ranges[i].high &&
          high >= ranges[i].low) begin
        if (ranges[i].hits == 1) begin
          ranges[i].on_write = 1'b0;
          ranges[i].on_read = 1'b0;
        end
        if (ranges[i].hits != 0) ranges[i].hits--;
        return ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic data_t read_beat(addr_t addr);
    addr_t key;
    key = addr >> BeatShift;
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  function automatic void write_beat(addr_t addr, data_t data, logic [StrbBits-1:0] strb);
    addr_t key;
    data_t old;
    key = addr >> BeatShift;
    old = memory.exists(key) ? memory[key] : '0;
    for (int unsigned i = 0; i < StrbBits; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
    memory[key] = old;
  endfunction

  function automatic logic [7:0] peek_byte(addr_t addr);
    data_t beat;
    beat = read_beat(addr);
    return beat[8*(addr%StrbBits)+:8];
  endfunction

  function automatic void poke_byte(addr_t addr, logic [7:0] value);
    addr_t key;
    data_t beat;
    key = addr >> BeatShift;
    beat = memory.exists(key) ? memory[key] : '0;
    beat[8*(addr%StrbBits)+:8] = value;
    memory[key] = beat;
  endfunction

  function automatic longint unsigned due_cycle(longint unsigned from);
    return from + min_latency + $urandom_range(max_latency - min_latency);
  endfunction

  // PROTOCOL CHECKS
  function automatic void check_burst(string channel, addr_t addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    addr_t first;
    if (size != 3'(BeatShift) || burst != 2'b01 || len >= MAX_BEATS) begin
      $display("ERROR axi_mem: %s size %0d burst %0d len %0d", channel, size, burst, len);
      errors++;
    end
    // An unaligned start is legal AXI4, and the burst then runs from the
    // aligned address below it.
    first = (addr >> BeatShift) << BeatShift;
    if ((first >> 12) != ((first + addr_t'((len + 1) * StrbBits - 1)) >> 12)) begin
      $display("ERROR axi_mem: %s burst at 0x%h, %0d beats, crosses 4 KiB", channel, addr, len + 1);
      errors++;
    end
  endfunction

  // Payload must hold while valid waits for ready, and valid must not fall.
  logic aw_wait, w_wait, ar_wait;
  logic [ID_BITS+ADDR_BITS+8+3+2+4+3-1:0] aw_held, ar_held;
  logic [DATA_BITS+StrbBits:0] w_held;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait <= 1'b0;
      w_wait  <= 1'b0;
      ar_wait <= 1'b0;
    end else begin
      if (aw_wait && (!awvalid_i ||
          aw_held != {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i})) begin
        $display("ERROR axi_mem: AW changed while waiting for awready");
        errors++;
      end
      if (w_wait && (!wvalid_i || w_held != {wdata_i, wstrb_i, wlast_i})) begin
        $display("ERROR axi_mem: W changed while waiting for wready");
        errors++;
      end
      if (ar_wait && (!arvalid_i ||
          ar_held != {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i})) begin
        $display("ERROR axi_mem: AR changed while waiting for arready");
        errors++;
      end
      aw_wait <= awvalid_i && !awready_o;
      w_wait  <= wvalid_i && !wready_o;
      ar_wait <= arvalid_i && !arready_o;
      aw_held <= {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i};
      w_held  <= {wdata_i, wstrb_i, wlast_i};
      ar_held <= {arid_i, araddr_i, arlen_i, arsize_i, arburst_i, arcache_i, arprot_i};
    end
  end

  // WRITE DATA
  // The response delay counts from the cycle the last beat arrived, which for
  // beats ahead of their address is before the address is taken.
  function automatic void take_w(data_t data, logic [StrbBits-1:0] strb, bit last, longint unsigned arrived);
    burst_t burst;
    burst = aw_queue[0];
    if (w_beats == 0 && (strb & ((1 << (burst.addr % StrbBits)) - 1)) != '0) begin
      $display("ERROR axi_mem: write at 0x%h strobes bytes below its start (%h)", burst.addr, strb);
      errors++;
    end
    // an error response leaves memory as it was
    if (!burst.resp[1]) write_beat(burst.addr + addr_t'(w_beats * StrbBits), data, strb);
    if (log_writes) begin
      burst_data[burst.serial].push_back(data);
      burst_strb[burst.serial].push_back(strb);
    end
    w_beats++;
    if (last != (w_beats == burst.beats)) begin
      $display("ERROR axi_mem: wlast %0d on beat %0d of a %0d-beat burst at 0x%h", last, w_beats,
               burst.beats, burst.addr);
      errors++;
    end
    if (last || w_beats == burst.beats) begin
      if (log_writes)
        writes_landed.push_back('{burst.serial, burst.id, burst.addr, burst.beats, burst.resp, cycle});
      burst.due = due_cycle(arrived);
      b_pending.push_back(burst);
      void'(aw_queue.pop_front());
      w_beats = 0;
    end
  endfunction

  // First pending entry that may go out: due, and the oldest of its ID
  function automatic int find_ready(const ref burst_t pending[$]);
    bit seen[logic [ID_BITS-1:0]];
    int chosen;
    int candidates;
    chosen = -1;
    candidates = 0;
    foreach (pending[i]) begin
      if (!seen.exists(pending[i].id)) begin
        seen[pending[i].id] = 1'b1;
        if (pending[i].due <= cycle) begin
          candidates++;
          if ($urandom_range(candidates - 1) == 0) chosen = i;
        end
      end
    end
    return chosen;
  endfunction

  // CHANNELS
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      writes_landed.delete();
      writes_answered.delete();
      burst_data.delete();
      burst_strb.delete();
      b_pending.delete();
      ar_pending.delete();
      early_data.delete();
      early_strb.delete();
      early_last.delete();
      early_cycle.delete();
      w_beats = 0;
      r_busy = 1'b0;
      r_beat = 0;
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= '0;
      rid_o <= '0;
      rdata_o <= '0;
      rresp_o <= '0;
      rlast_o <= 1'b0;
    end else begin
      cycle++;

      // address handshakes
      if (awvalid_i && awready_o) begin
        burst_t burst;
        check_burst("AW", awaddr_i, awlen_i, awsize_i, awburst_i);
        burst = '{awid_i, awaddr_i, awlen_i + 1, range_resp(awaddr_i, awlen_i + 1, 1'b1), 0, serial};
        serial++;
        aw_queue.push_back(burst);
      end
      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_burst("AR", araddr_i, arlen_i, arsize_i, arburst_i);
        burst = '{arid_i, araddr_i, arlen_i + 1, range_resp(araddr_i, arlen_i + 1, 1'b0), 0, 0};
        burst.due = due_cycle(cycle);
        ar_pending.push_back(burst);
        if (ar_pending.size() > MAX_READS) begin
          $display("ERROR axi_mem: %0d reads outstanding", ar_pending.size());
          errors++;
        end
      end

      // write data, in address order
      if (wvalid_i && wready_o) begin
        early_data.push_back(wdata_i);
        early_strb.push_back(wstrb_i);
        early_last.push_back(wlast_i);
        early_cycle.push_back(cycle);
      end
      while (early_data.size() != 0 && aw_queue.size() != 0) begin
        take_w(early_data.pop_front(), early_strb.pop_front(), early_last.pop_front(), early_cycle.pop_front());
      end
      if (early_data.size() > 4 * MAX_BEATS) begin
        $display("ERROR axi_mem: %0d write beats without an address", early_data.size());
        errors++;
        early_data.delete();
        early_strb.delete();
        early_last.delete();
        early_cycle.delete();
      end

      // write response
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        writes_done++;
        if (log_writes) begin
          b_shown.cycle = cycle;
          writes_answered.push_back(b_shown);
        end
      end
      if (!(bvalid_o && !bready_i) && b_pending.size() != 0 &&
          $urandom_range(99) < valid_percent) begin
        int chosen;
        if (in_order_b) chosen = (b_pending[0].due <= cycle) ? 0 : -1;
        else chosen = find_ready(b_pending);
        if (chosen >= 0) begin
          bid_o <= b_pending[chosen].id;
          bresp_o <= b_pending[chosen].resp;
          bvalid_o <= 1'b1;
          b_shown = '{b_pending[chosen].serial, b_pending[chosen].id, b_pending[chosen].addr,
                      b_pending[chosen].beats, b_pending[chosen].resp, 0};
          b_pending.delete(chosen);
        end
      end

      // read data, one burst at a time with gaps
      if (rvalid_o && rready_i) begin
        rvalid_o <= 1'b0;
        r_beat++;
        if (r_beat == ar_pending[r_index].beats) begin
          ar_pending.delete(r_index);
          r_busy = 1'b0;
          r_beat = 0;
          reads_done++;
        end
      end
      if (!(rvalid_o && !rready_i)) begin
        if (!r_busy && ar_pending.size() != 0) begin
          int chosen;
          chosen = find_ready(ar_pending);
          if (chosen >= 0) begin
            r_index = chosen;
            r_busy = 1'b1;
          end
        end
        if (r_busy && $urandom_range(99) < valid_percent) begin
          burst_t burst;
          burst = ar_pending[r_index];
          rid_o <= burst.id;
          rdata_o <= read_beat(burst.addr + addr_t'(r_beat * StrbBits));
          rresp_o <= burst.resp;
          rlast_o <= (r_beat + 1 == burst.beats);
          rvalid_o <= 1'b1;
        end
      end

      // ready
      awready_o <= $urandom_range(99) < ready_percent;
      wready_o  <= $urandom_range(99) < ready_percent;
      arready_o <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
