-f rtl/common/common.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_rr_arb_bench.sv
dv/common/bhr_rr_arb_tb.sv
