dv/unit/common_crc/crc_bench.sv
dv/unit/common_crc/tb_common_crc.sv
