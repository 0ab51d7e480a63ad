-f rtl/common/common.f
-f rtl/fp/fp.f
-f rtl/tri/tri.f
dv/tri/bhr_tri_lint.sv
