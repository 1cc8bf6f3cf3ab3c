-f rtl/place/flt_place.f
dv/unit/place/tb_place_model_pkg.sv
dv/unit/place/tb_place.sv
