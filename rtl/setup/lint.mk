# Lint of the ray setup
LINT_UNITS += setup

setup_LINT_F := dv/setup/setup_lint.f
setup_LINT_TOP := bhr_ray_setup
