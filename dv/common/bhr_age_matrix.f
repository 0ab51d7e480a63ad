-f rtl/common/common.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_age_matrix_bench.sv
dv/common/bhr_age_matrix_tb.sv
