-f rtl/common/common.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_fifo_bench.sv
dv/common/bhr_fifo_tb.sv
