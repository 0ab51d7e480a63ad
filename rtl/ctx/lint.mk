# Lint of the context manager, both builds in one harness
LINT_UNITS += ctx

ctx_LINT_F := dv/ctx/ctx_lint.f
ctx_LINT_TOP := bhr_ctx_lint

# The configuration interface names its abort level after the command
lint-ctx: LINT_WAIVERS += dv/ctx/ctx_lint.vlt
