# Tests of the hit unit
TESTS += hit_full
hit_full_F := dv/hit/hit_tb.f
hit_full_TOP := bhr_hit_tb
hit_full_SEEDS := 1 2 3
hit_full_RANDOM_INIT := bhr_hit

TESTS += hit_sort
hit_sort_F := dv/hit/hit_tb.f
hit_sort_TOP := bhr_hit_tb
hit_sort_SEEDS := 1 2
hit_sort_RANDOM_INIT := bhr_hit
hit_sort_ARGS := -GBUILD_SEL=1
