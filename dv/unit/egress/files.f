-f rtl/tx/flt_egress.f
dv/unit/egress/tb_egress.sv
