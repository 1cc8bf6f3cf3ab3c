dv/unit/common_csum/csum_bench.sv
dv/unit/common_csum/tb_common_csum.sv
