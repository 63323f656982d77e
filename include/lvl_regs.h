#ifndef LVL_REGS_H
#define LVL_REGS_H

/* Register offsets, in bytes from the block base. Every register is 64 bits. */
#define LVL_REG_ID            0x00u
#define LVL_REG_STATUS        0x08u
#define LVL_REG_MMIO0_BASE    0x10u
#define LVL_REG_MMIO0_MASK    0x18u
#define LVL_REG_MMIO1_BASE    0x20u
#define LVL_REG_MMIO1_MASK    0x28u
#define LVL_REG_SHARE_THRESH  0x30u
#define LVL_REG_MDP_INTERVAL  0x38u
#define LVL_REG_ST_ERROR      0x40u
#define LVL_REG_LQ_CAP        0x48u
#define LVL_REG_LQ_COUNT      0x50u
#define LVL_REG_PERF_LOADS    0x80u
#define LVL_REG_PERF_STORES   0x88u
#define LVL_REG_PERF_REPLAYS  0x90u
#define LVL_REG_PERF_SQUASHES 0x98u
#define LVL_REG_PERF_FILLS    0xA0u
#define LVL_REG_PERF_PROBES   0xA8u

/* ID */
#define LVL_ID_BLOCK_MASK     0xFFFFFFFFull
#define LVL_ID_BLOCK          0x4C564C53ull /* "LVLS" */
#define LVL_ID_THREADS_SHIFT  32
#define LVL_ID_THREADS_MASK   (0xFull << LVL_ID_THREADS_SHIFT)

/* STATUS */
#define LVL_STATUS_ACTIVE_SHIFT   0
#define LVL_STATUS_ACTIVE_MASK    (0xFull << LVL_STATUS_ACTIVE_SHIFT)
#define LVL_STATUS_SQ_PARTS_SHIFT 4
#define LVL_STATUS_SQ_PARTS_MASK  (0x7ull << LVL_STATUS_SQ_PARTS_SHIFT)

/* MMIO regions: a PA is MMIO in region r when MASK != 0 and (PA & MASK) == (BASE & MASK) */
#define LVL_MMIO_ADDR_MASK    0x00FFFFFFFFFFFFFFull /* 56-bit PA */

/* SHARE_THRESH: miss-wait cycles per 1,024-cycle interval */
#define LVL_SHARE_THRESH_MASK  0xFFFFull
#define LVL_SHARE_THRESH_RESET 256u

/* MDP_INTERVAL: cycles between predictor clears, 0 never clears */
#define LVL_MDP_INTERVAL_MASK  0xFFFFFFFFull
#define LVL_MDP_INTERVAL_RESET 65536u

/* ST_ERROR: one bit per thread, write 1 to clear */
#define LVL_ST_ERROR_THREAD(t) (1ull << (t))

/* LQ_CAP and LQ_COUNT: 8 bits per thread */
#define LVL_LQ_FIELD_SHIFT(t)  (8 * (t))
#define LVL_LQ_FIELD(value, t) (((value) >> LVL_LQ_FIELD_SHIFT(t)) & 0xFFu)

#endif
