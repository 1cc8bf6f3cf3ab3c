rtl/tso/flt_tso_pkg.sv
rtl/buf/flt_bufmgr_ext_pkg.sv
-f rtl/conn/flt_conn.f
dv/model/flt_ref_pkg.sv
dv/unit/conn_send/tb_conn_send_model_pkg.sv
dv/unit/conn_ref/tb_conn_ref.sv
