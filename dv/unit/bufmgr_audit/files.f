rtl/buf/flt_bufmgr_ext_pkg.sv
rtl/buf/flt_bufmgr_audit.sv
dv/unit/bufmgr_audit/tb_bufmgr_audit.sv
