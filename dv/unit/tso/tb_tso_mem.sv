// Send-ring memory on the AXI read channels, with interleaved and out-of-order bursts.
module tb_tso_mem #(
    parameter int unsigned ID_BITS   = 6,
    parameter int unsigned MAX_READS = 32
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ID_BITS-1:0] arid_i,
    input  logic [       63:0] araddr_i,
    input  logic [        7:0] arlen_i,
    input  logic [        2:0] arsize_i,
    input  logic [        1:0] arburst_i,
    input  logic               arvalid_i,
    output logic               arready_o,
    output logic [ID_BITS-1:0] rid_o,
    output logic [      255:0] rdata_o,
    output logic [        1:0] rresp_o,
    output logic               rlast_o,
    output logic               rvalid_o,
    input  logic               rready_i
);

  typedef struct {
    logic [ID_BITS-1:0] id;
    longint unsigned    addr;
    int unsigned        beats;
    int unsigned        sent;
    longint unsigned    due;
    longint unsigned    taken;  // cycle of the address handshake
  } burst_t;

  typedef struct {
    longint unsigned base;
    longint unsigned size;
    int unsigned     fill;  // 0 pattern, 1 all ones, 2 all zeros
  } region_t;

  // Bytes the host has written again, seen by reads taken from cycle from on
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    longint unsigned from;
  } reuse_t;

  // SETTINGS
  int unsigned latency = 533;  // address handshake to the first cycle a beat may go
  int unsigned extra_max = 0;  // random extra latency per burst
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;
  region_t regions[$];
  logic [1:0] error_beats[longint unsigned];  // beat address to RRESP
  reuse_t reused[$];

  // STATE AND COUNTS
  burst_t open[$];
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned outstanding_max = 0;
  int unsigned bursts = 0;
  int unsigned error_responses = 0;
  int unsigned interleaved = 0;  // beats sent while another burst was part way
  logic [ID_BITS-1:0] last_id;

  function automatic byte unsigned pattern(longint unsigned addr);
    longint unsigned mix;
    mix = (addr ^ 64'h5bd1e995) * 64'h9E3779B97F4A7C15;
    return 8'(mix >> 56);
  endfunction

  function automatic int find_region(longint unsigned addr);
    foreach (regions[i]) begin
      if (addr >= regions[i].base && addr < regions[i].base + regions[i].size) return i;
    end
    return -1;
  endfunction

  function automatic byte unsigned host_byte(longint unsigned addr);
    int r;
    r = find_region(addr);
    if (r >= 0 && regions[r].fill == 1) return 8'hFF;
    if (r >= 0 && regions[r].fill == 2) return 8'h00;
    return pattern(addr);
  endfunction

  // Marks bytes as rewritten by the host for reads taken from cycle from on
  function automatic void reuse(longint unsigned base, longint unsigned size,
                                longint unsigned from);
    reused.push_back('{base, size, from});
  endfunction

  function automatic byte unsigned read_byte(longint unsigned addr, longint unsigned taken);
    foreach (reused[i]) begin
      if (addr >= reused[i].base && addr < reused[i].base + reused[i].size
          && taken >= reused[i].from)
        return ~host_byte(addr);
    end
    return host_byte(addr);
  endfunction

  function automatic logic [255:0] beat_data(longint unsigned addr, longint unsigned taken);
    logic [255:0] data;
    for (int i = 0; i < 32; i++) data[8*i+:8] = read_byte(addr + 64'(i), taken);
    return data;
  endfunction

  function automatic logic [1:0] beat_resp(longint unsigned addr);
    return error_beats.exists(addr) ? error_beats[addr] : 2'b00;
  endfunction

  task automatic check_request();
    int r;
    longint unsigned last_byte;
    last_byte = araddr_i + 64'((arlen_i + 1) * 32) - 1;
    r = find_region(araddr_i);
    if (arsize_i != 3'd5 || arburst_i != 2'b01 || arlen_i > 8'd15 || araddr_i[4:0] != 5'd0) begin
      $display("ERROR mem: burst at 0x%h size %0d burst %0d len %0d", araddr_i, arsize_i,
               arburst_i, arlen_i);
      errors++;
    end
    if ((araddr_i >> 12) != (last_byte >> 12)) begin
      $display("ERROR mem: burst at 0x%h of %0d beats crosses 4 KiB", araddr_i, arlen_i + 1);
      errors++;
    end
    if (r < 0 || last_byte >= regions[r].base + regions[r].size) begin
      $display("ERROR mem: burst at 0x%h of %0d beats is not inside one send ring", araddr_i,
               arlen_i + 1);
      errors++;
    end
  endtask

  // Bursts in [base, base + size) taken at or before cycle taken and not yet answered in full
  function automatic int open_in(longint unsigned base, longint unsigned size,
                                 longint unsigned taken);
    int count;
    count = 0;
    foreach (open[i])
    count += int'(open[i].addr >= base && open[i].addr < base + size && open[i].taken <= taken);
    return count;
  endfunction

  // Beats go out at most one a cycle, each from a random burst that is due.
  function automatic int pick_burst();
    int chosen;
    int candidates;
    chosen = -1;
    candidates = 0;
    foreach (open[i]) begin
      if (open[i].due <= cycle) begin
        candidates++;
        if ($urandom_range(candidates - 1) == 0) chosen = i;
      end
    end
    return chosen;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open.delete();
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= '0;
      rlast_o   <= 1'b0;
    end else begin
      cycle++;

      if (arvalid_i && arready_o) begin
        burst_t burst;
        check_request();
        burst.id    = arid_i;
        burst.addr  = araddr_i;
        burst.beats = arlen_i + 1;
        burst.sent  = 0;
        burst.due   = cycle + latency + $urandom_range(extra_max);
        burst.taken = cycle;
        foreach (open[i]) begin
          if (open[i].id == arid_i) begin
            $display("ERROR mem: ID %0d reused while open", arid_i);
            errors++;
          end
        end
        open.push_back(burst);
        bursts++;
        if (open.size() > MAX_READS) begin
          $display("ERROR mem: %0d reads outstanding", open.size());
          errors++;
        end
        if (open.size() > outstanding_max) outstanding_max = open.size();
      end

      if (!rvalid_o || rready_i) begin
        int chosen;
        rvalid_o <= 1'b0;
        chosen = $urandom_range(99) < valid_percent ? pick_burst() : -1;
        if (chosen >= 0) begin
          burst_t burst;
          longint unsigned addr;
          burst = open[chosen];
          addr  = burst.addr + 64'(burst.sent * 32);
          if (burst.id != last_id) begin
            foreach (open[i]) if (open[i].id == last_id && open[i].sent != 0) interleaved++;
          end
          rid_o    <= burst.id;
          rdata_o  <= beat_data(addr, burst.taken);
          rresp_o  <= beat_resp(addr);
          rlast_o  <= burst.sent + 1 == burst.beats;
          rvalid_o <= 1'b1;
          if (beat_resp(addr) != 2'b00) error_responses++;
          last_id = burst.id;
          open[chosen].sent++;
          if (open[chosen].sent == burst.beats) open.delete(chosen);
        end
      end

      arready_o <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
