-f rtl/common/common.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_pipe_bench.sv
dv/common/bhr_pipe_tb.sv
