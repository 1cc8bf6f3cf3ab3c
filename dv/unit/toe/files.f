-f rtl/rx/flt_rx_port.f
-f rtl/rx/flt_rx_parse.f
rtl/rx/flt_rx_dispatch.sv
-f rtl/buf/flt_bufmgr.f
-f rtl/lookup/flt_lookup.f
-f rtl/conn/flt_conn.f
-f rtl/axi/flt_axi.f
-f rtl/tx/flt_ackgen.f
-f rtl/tx/flt_egress.f
rtl/top/flt_ctrl_regs.sv
rtl/top/flt_toe.sv
dv/common/flt_frame_pkg.sv
dv/common/flt_mac_bfm.sv
dv/common/flt_mac_mon.sv
dv/common/flt_apb_bfm.sv
dv/common/flt_axi_mem.sv
dv/unit/toe/tb_toe.sv
