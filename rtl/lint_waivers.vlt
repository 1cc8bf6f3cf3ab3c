`verilator_config
// Concurrent assertions sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// The APB protection attribute carries no meaning for this block
lint_off -rule UNUSEDSIGNAL -file "*/flt_ctrl_regs.sv" -match "*pprot_i*"
// Registers use the low bits of the 32-bit write data
lint_off -rule UNUSEDSIGNAL -file "*/flt_ctrl_regs.sv" -match "*pwdata_i*"
// Package constants serve builds and units that do not all use each of them
lint_off -rule UNUSEDPARAM -file "*/flt_pkg.sv"
// Outputs a parent does not need are left open by name
lint_off -rule PINCONNECTEMPTY
// Handshake outputs towards units that are not built yet stay unused at the top level
lint_off -rule UNUSEDSIGNAL -file "*/flt_toe.sv" -match "*_ready'*"
