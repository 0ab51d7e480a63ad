rtl/common/bhr_pkg.sv
-f rtl/fp/fp.f
dv/fp/bhr_fp_lint.sv
