rtl/buf/flt_bufmgr_ext_pkg.sv
rtl/buf/flt_bufmgr_admit.sv
dv/unit/bufmgr_admit/tb_bufmgr_admit.sv
