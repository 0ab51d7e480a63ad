-f rtl/common/common.f
dv/common/bhr_bench_runner.sv
dv/common/bhr_ram_tb_pkg.sv
dv/common/bhr_ram_1p_bench.sv
dv/common/bhr_ram_1r1w_bench.sv
dv/common/bhr_ram_tb.sv
