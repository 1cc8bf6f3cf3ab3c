+incdir+dv/unit/tso
-f rtl/axi/flt_axi.f
-f rtl/tso/flt_tso.f
dv/model/flt_ref_pkg.sv
dv/unit/tso/tb_tso_mem.sv
dv/unit/tso/tb_tso.sv
