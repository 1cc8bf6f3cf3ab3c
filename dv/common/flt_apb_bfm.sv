module flt_apb_bfm #(
    parameter int unsigned ADDR_BITS = 16,
    parameter int unsigned MAX_WAITS = 64
) (
    input  logic                 clk_i,
    output logic [ADDR_BITS-1:0] paddr_o,
    output logic                 psel_o,
    output logic                 penable_o,
    output logic                 pwrite_o,
    output logic [          2:0] pprot_o,
    output logic [         31:0] pwdata_o,
    output logic [          3:0] pstrb_o,
    input  logic                 pready_i,
    input  logic [         31:0] prdata_i,
    input  logic                 pslverr_i
);

  int unsigned     errors = 0;
  int unsigned     last_waits = 0;
  longint unsigned cycle = 0;
  longint unsigned last_setup_cycle = 0;  // posedge count at the setup phase
  longint unsigned last_done_cycle = 0;   // posedge count at completion
  bit              busy = 1'b0;           // held by the process whose transfer is on the bus

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pprot_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // One transfer. Inputs change on the falling edge and pready is sampled on
  // the rising one. With now set the caller is already on a falling edge and
  // the setup phase starts at once.
  task automatic access(input bit write, input logic [ADDR_BITS-1:0] addr,
                        input logic [31:0] wdata, input logic [3:0] strb,
                        output logic [31:0] rdata, output logic slverr, input bit now = 1'b0);
    // Several processes share the bus, so each one waits for the last to finish.
    if (!now) @(negedge clk_i);
    while (busy) @(negedge clk_i);
    busy = 1'b1;
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    pprot_o = 3'($urandom);
    @(posedge clk_i);
    last_setup_cycle = cycle;
    @(negedge clk_i);
    penable_o = 1'b1;
    last_waits = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i) break;
      last_waits++;
      if (last_waits > MAX_WAITS) begin
        $display("ERROR apb: no pready after %0d cycles at 0x%04h", MAX_WAITS, addr);
        errors++;
        break;
      end
    end
    rdata = prdata_i;
    slverr = pslverr_i;
    last_done_cycle = cycle;
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input logic [ADDR_BITS-1:0] addr, input logic [31:0] data,
                       output logic slverr, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [ADDR_BITS-1:0] addr, output logic [31:0] data,
                      output logic slverr);
    access(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // CHECKED ACCESSES
  task automatic write_check(input logic [ADDR_BITS-1:0] addr, input logic [31:0] data,
                             input logic expect_slverr = 1'b0, input logic [3:0] strb = 4'hF);
    logic slverr;
    write(addr, data, slverr, strb);
    if (slverr !== expect_slverr) begin
      $display("ERROR apb: write 0x%08h to 0x%04h strobe %h: pslverr %b, expected %b", data, addr,
               strb, slverr, expect_slverr);
      errors++;
    end
  endtask

  task automatic read_check(input logic [ADDR_BITS-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF,
                            input logic expect_slverr = 1'b0);
    logic [31:0] data;
    logic        slverr;
    read(addr, data, slverr);
    if (slverr !== expect_slverr) begin
      $display("ERROR apb: read of 0x%04h: pslverr %b, expected %b", addr, slverr, expect_slverr);
      errors++;
    end
    if (!expect_slverr && (data & mask) !== (expected & mask)) begin
      $display("ERROR apb: read of 0x%04h returned 0x%08h, expected 0x%08h (mask 0x%08h)", addr,
               data, expected, mask);
      errors++;
    end
  endtask

endmodule
