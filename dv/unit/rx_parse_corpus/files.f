-f rtl/rx/flt_rx_parse.f
dv/model/flt_ref_pkg.sv
dv/unit/rx_parse_corpus/tb_rx_parse_corpus.sv
