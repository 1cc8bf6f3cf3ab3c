// Stand-ins for the RTL scopes that the top-level testbench reads, for the gate-level build.

// PORTS OF THE CONNECTION PIPELINE
module flt_gate_conn_probe (
    input logic                    other_valid_i,
    input logic                    other_ready_o,
    input flt_pkg::conn_other_t    other_i,
    input logic                    dec_valid_o,
    input flt_pkg::conn_decision_t dec_o,
    input logic                    ack_valid_o,
    input flt_pkg::ack_req_t       ack_o,
    input logic                    drain_valid_o
);

  flt_gate_ram_probe u_state ();
  flt_gate_ooo_probe u_ooo ();

endmodule

// PORTS OF THE BUFFER MANAGER
module flt_gate_bufmgr_probe #(
    parameter int unsigned COUNT_BITS = 1
) (
    input logic [flt_pkg::Pools-1:0][COUNT_BITS-1:0] free_count_o
);

  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    flt_gate_ram_holder u_bank ();
  end

  flt_gate_ram_holder u_desc ();

  flt_gate_count_probe #(
      .COUNT_BITS(COUNT_BITS)
  ) u_freelist (
      .free_count_o(free_count_o)
  );

endmodule

module flt_gate_count_probe #(
    parameter int unsigned COUNT_BITS = 1
) (
    input logic [flt_pkg::Pools-1:0][COUNT_BITS-1:0] free_count_o
);
endmodule

module flt_gate_ooo_probe;
  flt_gate_ram_probe u_records ();
endmodule

module flt_gate_ram_holder;
  flt_gate_ram_probe u_ram ();
endmodule

// RAM FAULTS
// The netlist holds macro tiles, not the wrapper's array, so a bit flip stops
// the run as it does in any macro build. The write strobe reads as idle.
module flt_gate_ram_probe;

  logic        wr_en_i = 1'b0;
  logic [31:0] wr_addr_i = '0;

  task automatic flip_bit(int unsigned addr, int unsigned bit_index);
    $fatal(1, "%m.flip_bit: not available in the gate-level build");
  endtask

endmodule
