-f rtl/tx/flt_ackgen.f
dv/unit/ackgen/tb_ackgen.sv
