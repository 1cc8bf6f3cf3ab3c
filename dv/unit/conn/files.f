-f rtl/conn/flt_conn.f
dv/unit/conn/tb_conn_model_pkg.sv
dv/unit/conn/tb_conn.sv
