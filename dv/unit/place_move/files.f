-f rtl/buf/flt_bufmgr.f
rtl/place/flt_place_move_pkg.sv
rtl/place/flt_place_move_pack.sv
rtl/place/flt_place_move_digest.sv
rtl/place/flt_place_move.sv
dv/unit/place_move/tb_place_move.sv
