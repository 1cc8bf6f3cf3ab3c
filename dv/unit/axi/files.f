-f rtl/axi/flt_axi.f
dv/unit/axi/tb_axi.sv
