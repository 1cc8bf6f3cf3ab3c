-f rtl/rx/flt_rx_parse.f
dv/unit/rx_parse/tb_rx_parse.sv
