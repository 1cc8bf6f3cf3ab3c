rtl/buf/flt_bufmgr_addr.sv
rtl/buf/flt_bufmgr_bank.sv
rtl/buf/flt_bufmgr_cache.sv
rtl/buf/flt_bufmgr_cfg.sv
rtl/buf/flt_bufmgr_freelist.sv
rtl/buf/flt_bufmgr_desc.sv
rtl/buf/flt_bufmgr_walker.sv
rtl/buf/flt_bufmgr_writer.sv
rtl/buf/flt_bufmgr_reader.sv
rtl/buf/flt_bufmgr.sv
