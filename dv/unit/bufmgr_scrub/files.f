rtl/buf/flt_bufmgr_scrub.sv
dv/unit/bufmgr_scrub/tb_bufmgr_scrub.sv
