rtl/rx/flt_rx_port_lane.sv
rtl/rx/flt_rx_port.sv
rtl/rx/flt_rx_merge.sv
