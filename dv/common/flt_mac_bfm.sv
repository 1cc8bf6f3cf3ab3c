module flt_mac_bfm #(
    parameter int unsigned WIDTH_BYTES = 32,
    parameter real CLOCK_MHZ = 533.0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    output logic [WIDTH_BYTES*8-1:0]   tdata_o,
    output logic [  WIDTH_BYTES-1:0]   tkeep_o,
    output logic                       tlast_o,
    output logic                       tuser_o,
    output logic                       tvalid_o,
    input  logic                       tready_i
);

  import flt_frame_pkg::*;

  localparam int unsigned Overhead = 20;  // preamble, SFD and inter-frame gap
  localparam longint CreditOne = 65536;
  localparam longint CreditCap = longint'(WIDTH_BYTES) * CreditOne;

  // FRAME QUEUE
  byte unsigned stream[$];
  int unsigned  lengths[$];
  bit           errors[$];
  int unsigned  ids[$];

  int unsigned  completed_ids[$];  // frames whose last word was taken
  int unsigned  aborted_ids[$];    // frames cut by a reset

  // RATE AND STATISTICS
  longint       rate = 0;          // bytes per cycle times 65536, 0 is unpaced
  longint       credit = 0;
  longint unsigned cycle = 0;
  longint unsigned first_cycle = 0;
  longint unsigned last_cycle = 0;
  longint unsigned frames_sent = 0;
  longint unsigned bytes_sent = 0;

  bit           active = 1'b0;     // a frame is in progress
  int unsigned  offset = 0;        // bytes of the current frame already taken

  task automatic set_rate_gbps(real gbps);
    rate = (gbps <= 0.0) ? 0 : longint'(gbps * 1.0e3 / 8.0 / CLOCK_MHZ * real'(CreditOne));
  endtask

  task automatic send(bytes_t frame, bit mac_error, int unsigned id);
    foreach (frame[i]) stream.push_back(frame[i]);
    lengths.push_back(frame.size());
    errors.push_back(mac_error);
    ids.push_back(id);
  endtask

  function automatic int unsigned pending();
    return lengths.size();
  endfunction

  task automatic clear_statistics();
    frames_sent = 0;
    bytes_sent = 0;
    first_cycle = 0;
    last_cycle = 0;
  endtask

  task automatic flush();
    stream.delete();
    lengths.delete();
    errors.delete();
    ids.delete();
    active = 1'b0;
    offset = 0;
  endtask

  // Measured rate in Gb/s with preamble and gap, from the first to the last word taken
  function automatic real measured_gbps();
    if (last_cycle <= first_cycle) return 0.0;
    return real'(bytes_sent + Overhead * frames_sent) * 8.0 * CLOCK_MHZ /
           real'(last_cycle - first_cycle + 1) / 1.0e3;
  endfunction

  function automatic int unsigned word_bytes();
    int unsigned left;
    left = lengths[0] - offset;
    return (left > WIDTH_BYTES) ? WIDTH_BYTES : left;
  endfunction

  function automatic longint word_cost();
    int unsigned bytes;
    bytes = word_bytes();
    return longint'(bytes + ((offset + bytes == lengths[0]) ? Overhead : 0)) * CreditOne;
  endfunction

  // DRIVER
  // Words are offered only while the credit is not negative, so the average
  // stays at the configured rate and idle time is not saved up.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (active) begin
        aborted_ids.push_back(ids[0]);
        for (int unsigned i = offset; i < lengths[0]; i++) void'(stream.pop_front());
        void'(lengths.pop_front());
        void'(errors.pop_front());
        void'(ids.pop_front());
      end
      active = 1'b0;
      offset = 0;
      credit = 0;
      tvalid_o <= 1'b0;
      tlast_o <= 1'b0;
      tuser_o <= 1'b0;
      tkeep_o <= '0;
      tdata_o <= '0;
    end else begin
      cycle++;

      // word taken
      if (tvalid_o && tready_i) begin
        int unsigned bytes;
        bytes = word_bytes();
        if (rate != 0) credit -= word_cost();
        if (bytes_sent == 0) first_cycle = cycle;
        last_cycle = cycle;
        bytes_sent += bytes;
        repeat (bytes) void'(stream.pop_front());
        offset += bytes;
        active = 1'b1;
        if (offset == lengths[0]) begin
          completed_ids.push_back(ids[0]);
          void'(lengths.pop_front());
          void'(errors.pop_front());
          void'(ids.pop_front());
          offset = 0;
          active = 1'b0;
          frames_sent++;
        end
      end

      // pace
      if (rate != 0) begin
        credit += rate;
        if (credit > CreditCap) credit = CreditCap;
      end

      // next word
      if (lengths.size() != 0 && (rate == 0 || credit >= 0)) begin
        int unsigned bytes;
        logic [WIDTH_BYTES*8-1:0] data;
        logic [WIDTH_BYTES-1:0] keep;
        bytes = word_bytes();
        data = '0;
        keep = '0;
        for (int unsigned i = 0; i < bytes; i++) begin
          data[8*i+:8] = stream[i];
          keep[i] = 1'b1;
        end
        tdata_o <= data;
        tkeep_o <= keep;
        tlast_o <= (offset + bytes == lengths[0]);
        tuser_o <= (offset + bytes == lengths[0]) && errors[0];
        tvalid_o <= 1'b1;
      end else begin
        tvalid_o <= 1'b0;
      end
    end
  end

endmodule
