# Lint of the instance transformer
LINT_UNITS += inst

inst_LINT_F := dv/inst/inst_lint.f
inst_LINT_TOP := bhr_inst_lint
