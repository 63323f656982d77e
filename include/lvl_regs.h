#ifndef LVL_REGS_H
#define LVL_REGS_H

/* Register offsets, in bytes from the block base. Every register is 64 bits. */
#define LVL_REG_ID             0x00u
#define LVL_REG_STATUS         0x08u
#define LVL_REG_MMIO0_BASE     0x10u
#define LVL_REG_MMIO0_MASK     0x18u
#define LVL_REG_MMIO1_BASE     0x20u
#define LVL_REG_MMIO1_MASK     0x28u
#define LVL_REG_SHARE_THRESH   0x30u
#define LVL_REG_MDP_INTERVAL   0x38u
#define LVL_REG_ST_ERROR       0x40u
#define LVL_REG_LQ_CAP         0x48u
#define LVL_REG_LQ_COUNT       0x50u
#define LVL_REG_PF_CTRL        0x58u
#define LVL_REG_PERF_LOADS     0x80u
#define LVL_REG_PERF_STORES    0x88u
#define LVL_REG_PERF_REPLAYS   0x90u
#define LVL_REG_PERF_SQUASHES  0x98u
#define LVL_REG_PERF_FILLS     0xA0u
#define LVL_REG_PERF_PROBES    0xA8u
#define LVL_REG_PERF_PF_GETS   0xB0u
#define LVL_REG_PERF_PF_USEFUL 0xB8u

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

/* PF_CTRL: one byte per thread and the MSHR reserve; a DIST of 0 is taken as 1 */
#define LVL_PF_SHIFT(t)        (8 * (t))
#define LVL_PF_STRIDE(t)       (0x1ull << LVL_PF_SHIFT(t))
#define LVL_PF_NEXT(t)         (0x2ull << LVL_PF_SHIFT(t))
#define LVL_PF_DIST_SHIFT(t)   (LVL_PF_SHIFT(t) + 4)
#define LVL_PF_DIST_MASK(t)    (0xFull << LVL_PF_DIST_SHIFT(t))
#define LVL_PF_DIST(d, t)      (((unsigned long long)(d) & 0xFu) << LVL_PF_DIST_SHIFT(t))
#define LVL_PF_DIST_RESET      8u
#define LVL_PF_RSV_SHIFT       32
#define LVL_PF_RSV_MASK        (0xFull << LVL_PF_RSV_SHIFT)
#define LVL_PF_RSV(n)          (((unsigned long long)(n) & 0xFu) << LVL_PF_RSV_SHIFT)

#endif
