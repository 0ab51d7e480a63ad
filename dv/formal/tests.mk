# Proof properties as concurrent assertions, bound into the unit testbenches
FORMAL_SEEDS := 1 2

TESTS += formal_fifo
formal_fifo_F := dv/formal/bhr_fifo_sva.f
formal_fifo_TOP := bhr_fifo_tb
formal_fifo_SEEDS := $(FORMAL_SEEDS)
formal_fifo_RANDOM_INIT := bhr_fifo

TESTS += formal_skid
formal_skid_F := dv/formal/bhr_skid_sva.f
formal_skid_TOP := bhr_skid_tb
formal_skid_SEEDS := $(FORMAL_SEEDS)
formal_skid_RANDOM_INIT := bhr_skid

TESTS += formal_rr_arb
formal_rr_arb_F := dv/formal/bhr_rr_arb_sva.f
formal_rr_arb_TOP := bhr_rr_arb_tb
formal_rr_arb_SEEDS := $(FORMAL_SEEDS)
formal_rr_arb_RANDOM_INIT := bhr_rr_arb

TESTS += formal_age_matrix
formal_age_matrix_F := dv/formal/bhr_age_matrix_sva.f
formal_age_matrix_TOP := bhr_age_matrix_tb
formal_age_matrix_SEEDS := $(FORMAL_SEEDS)
formal_age_matrix_RANDOM_INIT := bhr_age_matrix

TESTS += formal_mem_full
formal_mem_full_F := dv/formal/bhr_mem_full_sva.f
formal_mem_full_TOP := tb_mem_full
formal_mem_full_SEEDS := $(FORMAL_SEEDS)
formal_mem_full_RANDOM_INIT := bhr_mem

TESTS += formal_mem_sort
formal_mem_sort_F := dv/formal/bhr_mem_sort_sva.f
formal_mem_sort_TOP := tb_mem_sort
formal_mem_sort_SEEDS := $(FORMAL_SEEDS)
formal_mem_sort_RANDOM_INIT := bhr_mem

# The context testbench checks the register header, which its own pre-step dumps
TESTS += formal_ctx
formal_ctx_F := dv/formal/bhr_ctx_sva.f
formal_ctx_TOP := bhr_ctx_tb
formal_ctx_SEEDS := $(FORMAL_SEEDS)
formal_ctx_RANDOM_INIT := bhr_ctx
formal_ctx_PRE = $(call ctx_header_pre,formal_ctx)
formal_ctx_ARGS = +regs=$(TEST_OUT)/formal_ctx/regs.txt

# One full-build run of the bin manager, because its testbench takes minutes per run
TESTS += formal_bin
formal_bin_F := dv/formal/bhr_bin_sva.f
formal_bin_TOP := bhr_bin_tb
formal_bin_SEEDS := 1
formal_bin_RANDOM_INIT := bhr_bin_lists bhr_bin_chain bhr_bin_free
formal_bin_ARGS := -GBUILD_SEL=0

# Every node cache test drives the MSHRs, and the random one reaches commits and fill errors
TESTS += formal_ncache_mshr
formal_ncache_mshr_F := dv/formal/bhr_ncache_mshr_sva.f
formal_ncache_mshr_TOP := bhr_ncache_tb
formal_ncache_mshr_SEEDS := $(FORMAL_SEEDS)
formal_ncache_mshr_ARGS := +test=random

# The random node cache test installs into every way and evicts
TESTS += formal_ncache_bank
formal_ncache_bank_F := dv/formal/bhr_ncache_bank_sva.f
formal_ncache_bank_TOP := bhr_ncache_tb
formal_ncache_bank_SEEDS := $(FORMAL_SEEDS)
formal_ncache_bank_ARGS := +test=random
