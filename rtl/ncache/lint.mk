# Lint of the node cache
LINT_UNITS += ncache

ncache_LINT_F := dv/ncache/ncache_lint.f
ncache_LINT_TOP := bhr_ncache_lint
lint-ncache: LINT_WAIVERS += dv/ncache/ncache_lint.vlt
