# Lint of the hit unit in both builds
LINT_UNITS += hit_full hit_sort

hit_full_LINT_F := dv/hit/hit_lint.f
hit_full_LINT_TOP := bhr_hit_lint
hit_full_LINT_PARAMS := SORT_BUILD=0

hit_sort_LINT_F := dv/hit/hit_lint.f
hit_sort_LINT_TOP := bhr_hit_lint
hit_sort_LINT_PARAMS := SORT_BUILD=1

# Waivers for the interface signals that the harness holds but the unit does not use
lint-hit_full lint-hit_sort: LINT_WAIVERS += dv/hit/hit_lint.vlt
