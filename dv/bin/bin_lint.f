-f rtl/common/common.f
-f rtl/bin/bin.f
dv/bin/bhr_bin_lint.sv
