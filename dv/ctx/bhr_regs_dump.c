/* Register header dump for the context manager testbench */
#include <stdio.h>

#include "bhr_regs.h"

/* One line per register: scope, offset, writable bits (0: not checked), reset flag and value */
static void show(char scope, unsigned offset, unsigned mask, int has_reset, unsigned reset)
{
    printf("%c %03x %08x %d %08x\n", scope, offset, mask, has_reset, reset);
}

int main(void)
{
    unsigned i;

    /* Global registers */
    show('g', BHR_REG_ID, 0u, 1, BHR_ID_VALUE);
    show('g', BHR_REG_BUILD, 0u, 0, 0u);
    show('g', BHR_REG_SPILL_BASE_LO, BHR_SPILL_BASE_LO_MASK, 1, 0u);
    show('g', BHR_REG_SPILL_BASE_HI, BHR_SPILL_BASE_HI_MASK, 1, 0u);
    show('g', BHR_REG_SPILL_STRIDE, BHR_SPILL_STRIDE_MASK, 1, BHR_SPILL_STRIDE_RESET);
    show('g', BHR_REG_STORE_HWM, BHR_STORE_HWM_MASK, 0, 0u);
    show('g', BHR_REG_IRQ_STATUS, BHR_IRQ_RETIRE_MASK, 1, 0u);
    show('g', BHR_REG_IRQ_ENABLE, BHR_IRQ_RING_MASK | BHR_IRQ_FAULT_MASK | BHR_IRQ_RETIRE_MASK, 1, 0u);
    show('g', BHR_REG_PERF_CTRL, BHR_PERF_CTRL_FREEZE, 1, 0u);
    for (i = 0; i < BHR_NUM_PERF; i++) {
        show('g', BHR_REG_PERF(i), 0u, 1, 0u);
    }

    /* Build-dependent reset values */
    printf("b 0 %08x\nb 1 %08x\n", BHR_BUILD_FULL_VALUE, BHR_BUILD_SORT_VALUE);
    printf("h 0 %08x\nh 1 %08x\n", BHR_STORE_HWM_FULL_RESET, BHR_STORE_HWM_SORT_RESET);

    /* Context registers; the LO address registers keep every bit written */
    show('c', BHR_CTX_SCENE_MIN_X, 0xFFFFFFFFu, 1, 0u);
    show('c', BHR_CTX_SCENE_MIN_Y, 0xFFFFFFFFu, 1, 0u);
    show('c', BHR_CTX_SCENE_MIN_Z, 0xFFFFFFFFu, 1, 0u);
    show('c', BHR_CTX_RCP_EXT_X, 0xFFFFFFFFu, 1, BHR_RCP_EXT_RESET);
    show('c', BHR_CTX_RCP_EXT_Y, 0xFFFFFFFFu, 1, BHR_RCP_EXT_RESET);
    show('c', BHR_CTX_RCP_EXT_Z, 0xFFFFFFFFu, 1, BHR_RCP_EXT_RESET);
    show('c', BHR_CTX_GRID, BHR_GRID_X_MASK | BHR_GRID_Y_MASK | BHR_GRID_Z_MASK, 1, BHR_GRID_RESET);
    show('c', BHR_CTX_HASH_MASK, BHR_HASH_MASK_MASK, 1, BHR_HASH_MASK_RESET);
    show('c', BHR_CTX_BIN_RANGE, BHR_BIN_RANGE_BASE_MASK | BHR_BIN_RANGE_LOG2_MASK, 1, BHR_BIN_RANGE_RESET);
    show('c', BHR_CTX_RELEASE, BHR_RELEASE_THRESHOLD16 | BHR_RELEASE_BYPASS, 1, 0u);
    show('c', BHR_CTX_AGE_LIMIT, BHR_AGE_LIMIT_MASK, 1, BHR_AGE_LIMIT_RESET);
    show('c', BHR_CTX_TLAS_ROOT_LO, 0u, 1, 0u);
    show('c', BHR_CTX_TLAS_ROOT_HI, BHR_ADDR_HI_MASK, 1, 0u);
    show('c', BHR_CTX_RING_BASE_LO, 0u, 1, 0u);
    show('c', BHR_CTX_RING_BASE_HI, BHR_ADDR_HI_MASK, 1, 0u);
    show('c', BHR_CTX_RING_SIZE, BHR_RING_SIZE_MASK, 1, 0u);
    show('c', BHR_CTX_RING_WATERMARK, 0xFFFFFFFFu, 1, 0u);
    show('c', BHR_CTX_QUOTA, BHR_QUOTA_MASK, 1, BHR_QUOTA_RESET);
    show('c', BHR_CTX_CMD, 0u, 1, 0u);
    show('c', BHR_CTX_STATUS, 0u, 1, BHR_STATUS_RESET);
    show('c', BHR_CTX_EPOCH_SEQ, 0u, 1, 0u);
    show('c', BHR_CTX_RETIRED_SEQ, 0u, 1, BHR_RETIRED_SEQ_RESET);
    show('c', BHR_CTX_INFLIGHT0, 0u, 1, 0u);
    show('c', BHR_CTX_INFLIGHT1, 0u, 1, 0u);
    show('c', BHR_CTX_RING_WPTR, 0u, 1, 0u);
    show('c', BHR_CTX_RING_RPTR, 0u, 1, 0u);
    show('c', BHR_CTX_FAULT_ADDR_LO, 0u, 1, 0u);
    show('c', BHR_CTX_FAULT_ADDR_HI, 0u, 1, 0u);
    show('c', BHR_CTX_FAULT_INFO, 0u, 1, 0u);

    /* Context block placement */
    for (i = 0; i < BHR_NUM_CTX; i++) {
        printf("p %u %03x\n", i, BHR_CTX_REG(i, BHR_CTX_CMD));
    }
    return 0;
}
