-f rtl/common/common.f
-f rtl/mem/mem.f
dv/mem/mem_tb_pkg.sv
dv/common/bhr_bench_log.sv
dv/mem/mem_axi_model.sv
dv/bfm/bhr_mem_harness.sv
dv/mem/tb_mem_sort.sv
