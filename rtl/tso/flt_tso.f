rtl/tso/flt_tso_pkg.sv
rtl/tso/flt_tso_hdr.sv
rtl/tso/flt_tso_issue.sv
rtl/tso/flt_tso_land.sv
rtl/tso/flt_tso_front.sv
rtl/tso/flt_tso_emit.sv
rtl/tso/flt_tso_drain.sv
rtl/tso/flt_tso.sv
rtl/tso/flt_tso_stamp.sv
rtl/tso/flt_tso_pair.sv
rtl/tso/flt_tso_pass.sv
