/* Register map of the Hamsterley-S2G mapping block (AXI4-Lite, 32-bit registers). */
#ifndef HSL_REGS_H
#define HSL_REGS_H

#define HSL_REG_ID            0x000u
#define HSL_REG_BUILD         0x004u
#define HSL_REG_CTRL          0x008u
#define HSL_REG_STATUS        0x00Cu
#define HSL_REG_IRQ_STATUS    0x010u
#define HSL_REG_IRQ_ENABLE    0x014u
#define HSL_REG_FATAL         0x018u
#define HSL_REG_SQ_BASE_LO    0x020u
#define HSL_REG_SQ_BASE_HI    0x024u
#define HSL_REG_SQ_SIZE       0x028u
#define HSL_REG_SQ_TAIL       0x02Cu
#define HSL_REG_SQ_HEAD       0x030u
#define HSL_REG_CQ_BASE_LO    0x040u
#define HSL_REG_CQ_BASE_HI    0x044u
#define HSL_REG_CQ_SIZE       0x048u
#define HSL_REG_CQ_HEAD       0x04Cu
#define HSL_REG_CQ_TAIL       0x050u
#define HSL_REG_ABORT         0x060u
#define HSL_REG_ABORT_STATUS  0x064u
#define HSL_REG_PRF_CTRL      0x070u
#define HSL_REG_PRF_LO(n)     (0x100u + 8u * (n))
#define HSL_REG_PRF_HI(n)     (0x104u + 8u * (n))

#define HSL_ID_VALUE          0x48534C01u

#define HSL_CTRL_ENABLE       (1u << 0)
#define HSL_STATUS_BUSY       (1u << 0)
#define HSL_STATUS_FATAL      (1u << 1)
#define HSL_STATUS_CQ_FULL    (1u << 2)
#define HSL_IRQ_COMPLETION    (1u << 0)
#define HSL_IRQ_FATAL         (1u << 1)
#define HSL_ABORT_PENDING     (1u << 31)
#define HSL_PRF_CTRL_CLEAR    (1u << 0)
#define HSL_PRF_CTRL_FREEZE   (1u << 1)

/* Performance counter indices */
#define HSL_PRF_BYTES(cls)        (0u + (cls))
#define HSL_PRF_ROW_BUSY(row)     (16u + (row))
#define HSL_PRF_HEAP_OCC_SUM      32u
#define HSL_PRF_HEAP_OCC_MAX      33u
#define HSL_PRF_HEAP_FULL_CYCLES  34u
#define HSL_PRF_CYCLES            35u
#define HSL_PRF_LC_ANCHORS        36u
#define HSL_PRF_LC_CYCLES         37u
#define HSL_PRF_ALIGN_CYCLES      38u
#define HSL_PRF_EDIT_CYCLES       39u
#define HSL_PRF_STALL_GPF_WAIT    40u
#define HSL_PRF_STALL_SPAD_FULL   41u
#define HSL_PRF_STALL_GLB         42u
#define HSL_PRF_STALL_DMA         43u
#define HSL_PRF_STALL_MODE        44u
#define HSL_PRF_STALL_CQ_FULL     45u
#define HSL_PRF_TILES             46u
#define HSL_PRF_JOBS              47u

/* Request classes */
#define HSL_CLASS_JOB_DESC    1u
#define HSL_CLASS_TILE_DESC   2u
#define HSL_CLASS_ANCHOR      3u
#define HSL_CLASS_QUERY       4u
#define HSL_CLASS_TOPOLOGY    5u
#define HSL_CLASS_RECORD      6u
#define HSL_CLASS_COMPLETION  7u
#define HSL_CLASS_CHECK       8u
#define HSL_CLASS_COMPUTE     9u

/* Record status */
#define HSL_REC_OK            0u
#define HSL_REC_CAPACITY      1u
#define HSL_REC_IR_OVERFLOW   2u
#define HSL_REC_BUS_ERROR     3u
#define HSL_REC_ABORTED       4u
#define HSL_REC_TRUNCATED     5u
#define HSL_REC_BAD_ANCHORS   6u
#define HSL_REC_BAD_TILE      7u

/* Job status */
#define HSL_JOB_OK            0u
#define HSL_JOB_TILE_ERRORS   1u
#define HSL_JOB_BUS_ERROR     3u
#define HSL_JOB_ABORTED       4u
#define HSL_JOB_BAD_DESC      8u

/* Error codes */
#define HSL_ERR_NONE          0x00u
#define HSL_ERR_K_RANGE       0x01u
#define HSL_ERR_SPLIT_SUM     0x02u
#define HSL_ERR_ZERO_SIZE     0x03u
#define HSL_ERR_ANCHOR_ORDER  0x04u
#define HSL_ERR_BIN_SIZE      0x05u
#define HSL_ERR_KGC_RANGE     0x06u
#define HSL_ERR_BIN_FORMAT    0x07u
#define HSL_ERR_ALIGN         0x08u
#define HSL_ERR_ANCHOR_COUNT  0x09u
#define HSL_ERR_PENALTY       0x0Au
#define HSL_ERR_RD_SLVERR     0x10u
#define HSL_ERR_RD_DECERR     0x11u
#define HSL_ERR_WR_SLVERR     0x12u
#define HSL_ERR_WR_DECERR     0x13u
#define HSL_ERR_CAPACITY      0x20u
#define HSL_ERR_IR_OVERFLOW   0x21u
#define HSL_ERR_TRUNCATED     0x22u
#define HSL_ERR_ABORTED       0x30u

/* Fatal codes */
#define HSL_FATAL_SQ_READ     0x01u
#define HSL_FATAL_CQ_WRITE    0x02u

#endif
