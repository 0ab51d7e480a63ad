/* Bharal-RTU register map */
#ifndef BHR_REGS_H
#define BHR_REGS_H

/* Byte offsets of the global registers in the 4 KB APB space */
#define BHR_REG_ID              0x000u
#define BHR_REG_BUILD           0x004u
#define BHR_REG_SPILL_BASE_LO   0x010u
#define BHR_REG_SPILL_BASE_HI   0x014u
#define BHR_REG_SPILL_STRIDE    0x018u
#define BHR_REG_STORE_HWM       0x01Cu
#define BHR_REG_IRQ_STATUS      0x020u
#define BHR_REG_IRQ_ENABLE      0x024u
#define BHR_REG_PERF_CTRL       0x03Cu
#define BHR_REG_PERF(i)         (0x040u + 4u * (unsigned)(i))

/* Context blocks */
#define BHR_NUM_CTX             4u
#define BHR_CTX_BASE(c)         (0x100u + 0x100u * (unsigned)(c))
#define BHR_CTX_REG(c, offset)  (BHR_CTX_BASE(c) + (offset))

/* Byte offsets inside a context block; the shadow set is 0x00 to 0x40 */
#define BHR_CTX_SCENE_MIN_X     0x00u
#define BHR_CTX_SCENE_MIN_Y     0x04u
#define BHR_CTX_SCENE_MIN_Z     0x08u
#define BHR_CTX_RCP_EXT_X       0x0Cu
#define BHR_CTX_RCP_EXT_Y       0x10u
#define BHR_CTX_RCP_EXT_Z       0x14u
#define BHR_CTX_GRID            0x18u
#define BHR_CTX_HASH_MASK       0x1Cu
#define BHR_CTX_BIN_RANGE       0x20u
#define BHR_CTX_RELEASE         0x24u
#define BHR_CTX_AGE_LIMIT       0x28u
#define BHR_CTX_TLAS_ROOT_LO    0x2Cu
#define BHR_CTX_TLAS_ROOT_HI    0x30u
#define BHR_CTX_RING_BASE_LO    0x34u
#define BHR_CTX_RING_BASE_HI    0x38u
#define BHR_CTX_RING_SIZE       0x3Cu
#define BHR_CTX_RING_WATERMARK  0x40u
#define BHR_CTX_QUOTA           0x50u
#define BHR_CTX_CMD             0x60u
#define BHR_CTX_STATUS          0x64u
#define BHR_CTX_EPOCH_SEQ       0x68u
#define BHR_CTX_RETIRED_SEQ     0x6Cu
#define BHR_CTX_INFLIGHT0       0x70u
#define BHR_CTX_INFLIGHT1       0x74u
#define BHR_CTX_RING_WPTR       0x78u
#define BHR_CTX_RING_RPTR       0x7Cu
#define BHR_CTX_FAULT_ADDR_LO   0x80u
#define BHR_CTX_FAULT_ADDR_HI   0x84u
#define BHR_CTX_FAULT_INFO      0x88u

/* ID */
#define BHR_ID_VALUE            0x42485201u

/* BUILD */
#define BHR_BUILD_SORT_SHIFT    0u
#define BHR_BUILD_SORT_MASK     0x00000001u
#define BHR_BUILD_STORE_SHIFT   8u
#define BHR_BUILD_STORE_MASK    0x00FFFF00u
#define BHR_BUILD_BINS_SHIFT    24u
#define BHR_BUILD_BINS_MASK     0xFF000000u
#define BHR_BUILD_FULL_VALUE    0x40040000u
#define BHR_BUILD_SORT_VALUE    0x80080001u

/* SPILL_BASE_LO holds address bits 31:5, SPILL_BASE_HI bits 39:32 */
#define BHR_SPILL_BASE_LO_MASK  0xFFFFFFE0u
#define BHR_SPILL_BASE_HI_MASK  0x000000FFu

/* SPILL_STRIDE, bytes per slot in bits 15:5 */
#define BHR_SPILL_STRIDE_MASK   0x0000FFE0u
#define BHR_SPILL_STRIDE_RESET  0x00000100u

/* STORE_HWM, rays in bits 11:0 */
#define BHR_STORE_HWM_MASK      0x00000FFFu
#define BHR_STORE_HWM_FULL_RESET 896u
#define BHR_STORE_HWM_SORT_RESET 1792u

/* IRQ_STATUS and IRQ_ENABLE: ring at watermark, fault record nonzero, epoch retired (W1C) */
#define BHR_IRQ_RING_SHIFT      0u
#define BHR_IRQ_RING_MASK       0x0000000Fu
#define BHR_IRQ_FAULT_SHIFT     4u
#define BHR_IRQ_FAULT_MASK      0x000000F0u
#define BHR_IRQ_RETIRE_SHIFT    8u
#define BHR_IRQ_RETIRE_MASK     0x00000F00u
#define BHR_IRQ_RING(c)         (1u << (BHR_IRQ_RING_SHIFT + (unsigned)(c)))
#define BHR_IRQ_FAULT(c)        (1u << (BHR_IRQ_FAULT_SHIFT + (unsigned)(c)))
#define BHR_IRQ_RETIRE(c)       (1u << (BHR_IRQ_RETIRE_SHIFT + (unsigned)(c)))

/* PERF_CTRL */
#define BHR_PERF_CTRL_CLEAR     0x00000001u
#define BHR_PERF_CTRL_FREEZE    0x00000002u

/* Performance counters, PERF_i */
#define BHR_PERF_RAYS_ACCEPTED  0u
#define BHR_PERF_RESULTS        1u
#define BHR_PERF_INTAKE_STALL   2u
#define BHR_PERF_PACKETS        3u
#define BHR_PERF_NODE_FETCHES   4u
#define BHR_PERF_BOX_NODES      5u
#define BHR_PERF_TRI_TESTS      6u
#define BHR_PERF_CACHE_HITS     7u
#define BHR_PERF_CACHE_MISSES   8u
#define BHR_PERF_SPILLS         9u
#define BHR_PERF_REFILLS        10u
#define BHR_PERF_AGE_RELEASES   11u
#define BHR_NUM_PERF            12u

/* RCP_EXT reset, 1.0f */
#define BHR_RCP_EXT_RESET       0x3F800000u

/* GRID, bits per axis; values below 2 act as 2 and above 4 as 4 */
#define BHR_GRID_X_SHIFT        0u
#define BHR_GRID_X_MASK         0x00000007u
#define BHR_GRID_Y_SHIFT        4u
#define BHR_GRID_Y_MASK         0x00000070u
#define BHR_GRID_Z_SHIFT        8u
#define BHR_GRID_Z_MASK         0x00000700u
#define BHR_GRID_RESET          0x00000444u

/* HASH_MASK, 21-bit sort key */
#define BHR_HASH_MASK_MASK      0x001FFFFFu
#define BHR_HASH_MASK_RESET     0x001FFFFFu

/* BIN_RANGE */
#define BHR_BIN_RANGE_BASE_SHIFT 0u
#define BHR_BIN_RANGE_BASE_MASK  0x000000FFu
#define BHR_BIN_RANGE_LOG2_SHIFT 8u
#define BHR_BIN_RANGE_LOG2_MASK  0x00000700u
#define BHR_BIN_RANGE_RESET      0x00000600u

/* RELEASE */
#define BHR_RELEASE_THRESHOLD16 0x00000001u
#define BHR_RELEASE_BYPASS      0x00000002u

/* AGE_LIMIT, cycles */
#define BHR_AGE_LIMIT_MASK      0x0000FFFFu
#define BHR_AGE_LIMIT_RESET     0x00000400u

/* TLAS_ROOT and RING_BASE: byte addresses, bits 39:32 in the HI register */
#define BHR_TLAS_ROOT_LO_MASK   0xFFFFFFC0u
#define BHR_RING_BASE_LO_MASK   0xFFFFFC00u
#define BHR_ADDR_HI_MASK        0x000000FFu

/* RING_SIZE, log2 of the entry count, 0 to 16 */
#define BHR_RING_SIZE_MASK      0x0000001Fu
#define BHR_RING_SIZE_MAX       16u
#define BHR_RING_ENTRY_BYTES    1024u

/* RING_WATERMARK, ring level in bits 31:0; 0 disables the ring interrupt */
#define BHR_RING_WATERMARK_MASK 0xFFFFFFFFu

/* QUOTA, traversal slots */
#define BHR_QUOTA_MASK          0x000001FFu
#define BHR_QUOTA_RESET         64u

/* CMD */
#define BHR_CMD_COMMIT          0x00000001u
#define BHR_CMD_ABORT           0x00000002u
#define BHR_CMD_FLUSH           0x00000004u

/* STATUS */
#define BHR_STATUS_COMMIT_PENDING 0x00000001u
#define BHR_STATUS_ABORT_BUSY   0x00000002u
#define BHR_STATUS_FLUSH_BUSY   0x00000004u
#define BHR_STATUS_EPOCH        0x00000008u
#define BHR_STATUS_RING_EMPTY   0x00000010u
#define BHR_STATUS_RESET        0x00000010u

/* EPOCH_SEQ and RETIRED_SEQ, 16-bit sequence numbers */
#define BHR_SEQ_MASK            0x0000FFFFu
#define BHR_RETIRED_SEQ_RESET   0x0000FFFFu

/* FAULT_ADDR_HI holds address bits 39:32 */
#define BHR_FAULT_ADDR_HI_MASK  0x000000FFu

/* FAULT_INFO; any write clears the record */
#define BHR_FAULT_INFO_KIND_SHIFT  0u
#define BHR_FAULT_INFO_KIND_MASK   0x00000007u
#define BHR_FAULT_INFO_RESP_SHIFT  3u
#define BHR_FAULT_INFO_RESP_MASK   0x00000018u
#define BHR_FAULT_INFO_COUNT_SHIFT 16u
#define BHR_FAULT_INFO_COUNT_MASK  0xFFFF0000u

/* Fault kinds */
#define BHR_FAULT_FILL          1u
#define BHR_FAULT_REFILL        2u
#define BHR_FAULT_SPILL         3u
#define BHR_FAULT_PACKET        4u
#define BHR_FAULT_OVERFLOW      5u

/* Result status on the hit return port */
#define BHR_RESULT_MISS         0u
#define BHR_RESULT_HIT          1u
#define BHR_RESULT_INVALID      2u
#define BHR_RESULT_ABORTED      3u
#define BHR_RESULT_FAULT        4u

#endif /* BHR_REGS_H */
