+define+BHR_USE_MACROS
-f rtl/common/common.f
-f dv/common/macros/macros.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_fifo_bench.sv
dv/common/bhr_fifo_tb.sv
