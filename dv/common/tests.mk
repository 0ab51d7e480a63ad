# Tests of the shared primitives
COMMON_SEEDS := 1 2 3

TESTS += bhr_fifo
bhr_fifo_F := dv/common/bhr_fifo.f
bhr_fifo_TOP := bhr_fifo_tb
bhr_fifo_SEEDS := $(COMMON_SEEDS)
bhr_fifo_RANDOM_INIT := bhr_fifo bhr_fifo_ram

# The same benches with the RAM-backed sizes on the macro models
TESTS += bhr_fifo_macros
bhr_fifo_macros_F := dv/common/bhr_fifo_macros.f
bhr_fifo_macros_TOP := bhr_fifo_tb
bhr_fifo_macros_SEEDS := $(COMMON_SEEDS)
bhr_fifo_macros_RANDOM_INIT := bhr_fifo bhr_fifo_ram

TESTS += bhr_skid
bhr_skid_F := dv/common/bhr_skid.f
bhr_skid_TOP := bhr_skid_tb
bhr_skid_SEEDS := $(COMMON_SEEDS)
bhr_skid_RANDOM_INIT := bhr_skid

TESTS += bhr_rr_arb
bhr_rr_arb_F := dv/common/bhr_rr_arb.f
bhr_rr_arb_TOP := bhr_rr_arb_tb
bhr_rr_arb_SEEDS := $(COMMON_SEEDS)
bhr_rr_arb_RANDOM_INIT := bhr_rr_arb

TESTS += bhr_age_matrix
bhr_age_matrix_F := dv/common/bhr_age_matrix.f
bhr_age_matrix_TOP := bhr_age_matrix_tb
bhr_age_matrix_SEEDS := $(COMMON_SEEDS)
bhr_age_matrix_RANDOM_INIT := bhr_age_matrix

TESTS += bhr_pipe
bhr_pipe_F := dv/common/bhr_pipe.f
bhr_pipe_TOP := bhr_pipe_tb
bhr_pipe_SEEDS := $(COMMON_SEEDS)
bhr_pipe_RANDOM_INIT := bhr_pipe

TESTS += bhr_ram_1p
bhr_ram_1p_F := dv/common/bhr_ram.f
bhr_ram_1p_TOP := bhr_ram_tb
bhr_ram_1p_SEEDS := $(COMMON_SEEDS)

TESTS += bhr_ram_1p_macros
bhr_ram_1p_macros_F := dv/common/bhr_ram_macros.f
bhr_ram_1p_macros_TOP := bhr_ram_tb
bhr_ram_1p_macros_SEEDS := $(COMMON_SEEDS)

TESTS += bhr_ram_1r1w
bhr_ram_1r1w_F := dv/common/bhr_ram.f
bhr_ram_1r1w_TOP := bhr_ram_tb
bhr_ram_1r1w_SEEDS := $(COMMON_SEEDS)
bhr_ram_1r1w_ARGS := -G PORTS=2

TESTS += bhr_ram_1r1w_macros
bhr_ram_1r1w_macros_F := dv/common/bhr_ram_macros.f
bhr_ram_1r1w_macros_TOP := bhr_ram_tb
bhr_ram_1r1w_macros_SEEDS := $(COMMON_SEEDS)
bhr_ram_1r1w_macros_ARGS := -G PORTS=2
