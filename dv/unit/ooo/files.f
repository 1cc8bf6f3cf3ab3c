-f rtl/ooo/flt_ooo.f
dv/unit/ooo/tb_ooo_model_pkg.sv
dv/unit/ooo/tb_ooo.sv
