-f rtl/buf/flt_bufmgr.f
dv/unit/bufmgr/tb_bufmgr.sv
