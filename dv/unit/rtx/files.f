-f rtl/rtx/flt_rtx.f
dv/unit/rtx/tb_rtx_model_pkg.sv
dv/unit/rtx/tb_rtx.sv
