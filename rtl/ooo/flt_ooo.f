rtl/ooo/flt_ooo_pkg.sv
rtl/ooo/flt_ooo_merge.sv
rtl/ooo/flt_ooo_queue.sv
rtl/ooo/flt_ooo.sv
