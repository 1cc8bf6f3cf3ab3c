-f rtl/lookup/flt_lookup.f
dv/unit/lookup/tb_lookup_pkg.sv
dv/unit/lookup/tb_lookup.sv
