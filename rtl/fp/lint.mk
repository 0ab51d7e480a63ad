# Lint of the FP32 library
LINT_UNITS += fp

fp_LINT_F := dv/fp/fp_lint.f
fp_LINT_TOP := bhr_fp_lint
