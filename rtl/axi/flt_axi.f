rtl/axi/flt_axi_wr.sv
rtl/axi/flt_axi_rd.sv
rtl/axi/flt_axi.sv
