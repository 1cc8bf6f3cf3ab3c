-f rtl/rx/flt_rx_port.f
dv/unit/rx_port/tb_rx_port.sv
