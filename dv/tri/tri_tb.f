-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/setup/setup.f
-f rtl/tri/tri.f
dv/tri/bhr_tri_tb.sv
