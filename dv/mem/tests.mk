# Tests of the memory port
MEM_SEEDS := 1 2 3

TESTS += mem_full
mem_full_F := dv/mem/tb_mem_full.f
mem_full_TOP := tb_mem_full
mem_full_SEEDS := $(MEM_SEEDS)
mem_full_RANDOM_INIT := bhr_mem

# The tag RAM checker inside the packet writer does not start from a random state yet
TESTS += mem_sort
mem_sort_F := dv/mem/tb_mem_sort.f
mem_sort_TOP := tb_mem_sort
mem_sort_SEEDS := $(MEM_SEEDS)
mem_sort_RANDOM_INIT := bhr_mem
