dv/unit/common_fifo/fifo_bench.sv
dv/unit/common_fifo/tb_common_fifo.sv
