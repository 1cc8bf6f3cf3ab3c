rtl/rx/flt_rx_parse_pkg.sv
rtl/rx/flt_rx_parse_opts.sv
rtl/rx/flt_rx_parse_ext.sv
rtl/rx/flt_rx_parse_hdr.sv
rtl/rx/flt_rx_parse.sv
