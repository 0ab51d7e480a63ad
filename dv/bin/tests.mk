# Tests of the bin manager, one run per build, every scenario in each run
BIN_SEEDS := 1 2

# Random start state for the unit's control, less the store banks, whose RAM checker starts its
# read check unset only from reset
BIN_RANDOM_INIT := bhr_bin_lists bhr_bin_chain bhr_bin_free

TESTS += bin_full
bin_full_F := dv/bin/bin_tb.f
bin_full_TOP := bhr_bin_tb
bin_full_SEEDS := $(BIN_SEEDS)
bin_full_RANDOM_INIT := $(BIN_RANDOM_INIT)
bin_full_ARGS := -GBUILD_SEL=0

TESTS += bin_sort
bin_sort_F := dv/bin/bin_tb.f
bin_sort_TOP := bhr_bin_tb
bin_sort_SEEDS := $(BIN_SEEDS)
bin_sort_RANDOM_INIT := $(BIN_RANDOM_INIT)
bin_sort_ARGS := -GBUILD_SEL=1

# The release picker alone, at small sizes and at the sizes of both builds
TESTS += bin_pick
bin_pick_F := dv/bin/bin_pick_tb.f
bin_pick_TOP := bhr_bin_pick_tb
bin_pick_SEEDS := 1 2 3
