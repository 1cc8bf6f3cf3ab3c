dv/model/flt_ref_pkg.sv
dv/unit/ref_rfc1624/tb_ref_rfc1624.sv
