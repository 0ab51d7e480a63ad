# Lint of the triangle tester
LINT_UNITS += tri

tri_LINT_F := dv/tri/tri_lint.f
tri_LINT_TOP := bhr_tri_lint

# The harness holds whole interfaces of which the tester uses a part
lint-tri: LINT_WAIVERS += dv/tri/tri_lint.vlt
