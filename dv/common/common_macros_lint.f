+define+BHR_USE_MACROS
-f rtl/common/common.f
-f dv/common/macros/macros.f
dv/common/bhr_common_lint.sv
