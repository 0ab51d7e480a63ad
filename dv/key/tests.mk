# Tests of the intake and key generator
TESTS += key_full
key_full_F := dv/key/key_tb.f
key_full_TOP := bhr_key_tb
key_full_SEEDS := 1 2 3
key_full_RANDOM_INIT := bhr_key

TESTS += key_sort
key_sort_F := dv/key/key_tb.f
key_sort_TOP := bhr_key_tb
key_sort_SEEDS := 1 2
key_sort_RANDOM_INIT := bhr_key
key_sort_ARGS := -GBUILD_SEL=1
