rtl/rtx/flt_rtx_pkg.sv
rtl/rtx/flt_rtx_rtt.sv
rtl/rtx/flt_rtx_sack.sv
rtl/rtx/flt_rtx.sv
