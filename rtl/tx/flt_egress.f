rtl/tx/flt_egress_port.sv
rtl/tx/flt_egress.sv
