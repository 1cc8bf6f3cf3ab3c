dv/unit/common_ecc/tb_common_ecc.sv
