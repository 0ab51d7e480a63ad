-f rtl/common/common.f
dv/common/bhr_common_lint.sv
