# Tests of the context manager; the C dump checks the register header against the testbench's map
ctx_header_pre = mkdir -p $(TEST_OUT)/$(1) && gcc -std=c99 -Wall -Wextra -Werror -pedantic -Iinclude \
  dv/ctx/bhr_regs_dump.c -o $(TEST_OUT)/$(1)/regs_dump && $(TEST_OUT)/$(1)/regs_dump > $(TEST_OUT)/$(1)/regs.txt

TESTS += ctx_full
ctx_full_F := dv/ctx/ctx_tb.f
ctx_full_TOP := bhr_ctx_tb
ctx_full_SEEDS := 1 2 3
ctx_full_RANDOM_INIT := bhr_ctx
ctx_full_PRE = $(call ctx_header_pre,ctx_full)
ctx_full_ARGS = +regs=$(TEST_OUT)/ctx_full/regs.txt

TESTS += ctx_sort
ctx_sort_F := dv/ctx/ctx_tb.f
ctx_sort_TOP := bhr_ctx_tb
ctx_sort_SEEDS := 1 2
ctx_sort_RANDOM_INIT := bhr_ctx
ctx_sort_PRE = $(call ctx_header_pre,ctx_sort)
ctx_sort_ARGS = -GBUILD_SEL=1 +regs=$(TEST_OUT)/ctx_sort/regs.txt
