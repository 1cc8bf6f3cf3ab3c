rtl/tso/flt_tso_pkg.sv
rtl/buf/flt_bufmgr_ext_pkg.sv
-f rtl/conn/flt_conn.f
rtl/rtx/flt_rtx_rtt.sv
rtl/rtx/flt_rtx_sack.sv
rtl/rtx/flt_rtx.sv
dv/unit/ooo/tb_ooo_model_pkg.sv
dv/unit/conn_send/tb_conn_send_model_pkg.sv
dv/unit/conn/tb_conn_model_pkg.sv
dv/unit/conn/tb_conn.sv
