rtl/place/flt_place_host_pkg.sv
rtl/place/flt_place_host_ring.sv
rtl/place/flt_place_host_copy.sv
rtl/place/flt_place_host_cmpl.sv
rtl/place/flt_place_host.sv
dv/unit/place_host/tb_place_host.sv
