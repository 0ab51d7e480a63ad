# Lint of the memory port in both builds
LINT_UNITS += mem_full mem_sort

mem_full_LINT_F := dv/mem/mem_lint.f
mem_full_LINT_TOP := bhr_mem_lint
mem_full_LINT_PARAMS := SORT_BUILD=0

mem_sort_LINT_F := dv/mem/mem_lint.f
mem_sort_LINT_TOP := bhr_mem_lint
mem_sort_LINT_PARAMS := SORT_BUILD=1
