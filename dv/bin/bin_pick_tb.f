rtl/bin/bhr_bin_pick.sv
dv/common/bhr_bench_runner.sv
dv/bin/bhr_bin_pick_bench.sv
dv/bin/bhr_bin_pick_tb.sv
