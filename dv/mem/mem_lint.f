-f rtl/common/common.f
-f rtl/mem/mem.f
dv/mem/bhr_mem_lint.sv
