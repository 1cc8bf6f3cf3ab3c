rtl/buf/flt_bufmgr_ext_pkg.sv
rtl/buf/flt_bufmgr_steal.sv
dv/unit/bufmgr_steal/tb_bufmgr_steal.sv
