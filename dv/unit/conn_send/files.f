rtl/rtx/flt_rtx_pkg.sv
rtl/sched/flt_sched_pkg.sv
rtl/conn/flt_conn_pkg.sv
rtl/conn/flt_conn_send.sv
dv/unit/conn_send/tb_conn_send_model_pkg.sv
dv/unit/conn_send/tb_conn_send.sv
