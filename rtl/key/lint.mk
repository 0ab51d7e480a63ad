# Lint of the intake and key generator, both builds in one harness
LINT_UNITS += key

key_LINT_F := dv/key/key_lint.f
key_LINT_TOP := bhr_key_lint

# Waivers for the interface signals that the harness holds but the unit does not use
lint-key: LINT_WAIVERS += dv/key/key_lint.vlt
