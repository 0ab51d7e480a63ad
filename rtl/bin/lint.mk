# Lint of the bin manager, one unit per build and one at small sizes
LINT_UNITS += bin_full bin_sort bin_small

bin_full_LINT_F := dv/bin/bin_lint.f
bin_full_LINT_TOP := bhr_bin_lint
bin_full_LINT_PARAMS := BUILD_SELECT=0

bin_sort_LINT_F := dv/bin/bin_lint.f
bin_sort_LINT_TOP := bhr_bin_lint
bin_sort_LINT_PARAMS := BUILD_SELECT=1

# Small sizes, as a formal harness takes them
bin_small_LINT_F := dv/bin/bin_lint.f
bin_small_LINT_TOP := bhr_bin_lint
bin_small_LINT_PARAMS := BUILD_SELECT=0 DEPTH=16 BINS=4 RELEASES=1

# The harness holds whole interfaces of which the bin manager uses a part
lint-bin_full lint-bin_sort lint-bin_small: LINT_WAIVERS += dv/bin/bin_lint.vlt

# The link arrays, chains and drain alone, synthesized for the area of the link arrays and not linted
# on their own (make synth-bin_chain_full, synth-bin_chain_sort)
bin_chain_full_LINT_F := dv/bin/bin_lint.f
bin_chain_full_LINT_TOP := bhr_bin_chain
bin_chain_full_LINT_PARAMS := DEPTH=1024 RELEASES=2

bin_chain_sort_LINT_F := dv/bin/bin_lint.f
bin_chain_sort_LINT_TOP := bhr_bin_chain
bin_chain_sort_LINT_PARAMS := DEPTH=2048 BINS=128 RELEASES=3
