# Lint of the box tester
LINT_UNITS += box

box_LINT_F := dv/box/box_lint.f
box_LINT_TOP := bhr_box_lint

# The harness holds whole interfaces of which the tester uses a part
lint-box: LINT_WAIVERS += dv/box/box_lint.vlt
