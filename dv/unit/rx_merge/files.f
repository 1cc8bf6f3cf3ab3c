-f rtl/rx/flt_rx_port.f
dv/unit/rx_merge/tb_rx_merge.sv
