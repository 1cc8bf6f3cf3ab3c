-f rtl/tx/flt_ackgen.f
dv/unit/ackgen_seam/tb_ackgen_seam.sv
