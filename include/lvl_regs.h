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
#define LVL_REG_RAS_STATUS     0x60u
#define LVL_REG_RAS_CTRL       0x68u
#define LVL_REG_RAS_INJECT     0x70u
#define LVL_REG_PERF_LOADS     0x80u
#define LVL_REG_PERF_STORES    0x88u
#define LVL_REG_PERF_REPLAYS   0x90u
#define LVL_REG_PERF_SQUASHES  0x98u
#define LVL_REG_PERF_FILLS     0xA0u
#define LVL_REG_PERF_PROBES    0xA8u
#define LVL_REG_PERF_PF_GETS   0xB0u
#define LVL_REG_PERF_PF_USEFUL 0xB8u
#define LVL_REG_RAS_CE_COUNT   0xC0u
#define LVL_REG_RAS_UE_COUNT   0xC8u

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

/* L1D error kinds, the bit number in RAS_STATUS.PENDING and RAS_CTRL.ENABLE */
#define LVL_RAS_KIND_CORRECTED    0u
#define LVL_RAS_KIND_REFETCHED    1u
#define LVL_RAS_KIND_POISONED     2u
#define LVL_RAS_KIND_TAG_REPAIRED 3u
#define LVL_RAS_KIND_WAY_RETIRED  4u
#define LVL_RAS_KIND_FATAL        5u

/* Readers in RAS_STATUS.READER */
#define LVL_RAS_READER_LOAD0  0u
#define LVL_RAS_READER_LOAD1  1u
#define LVL_RAS_READER_DRAIN  2u /* store group or SC */
#define LVL_RAS_READER_AMO    3u
#define LVL_RAS_READER_VICTIM 4u
#define LVL_RAS_READER_PROBE  5u
#define LVL_RAS_READER_MISS   6u
#define LVL_RAS_READER_MAINT  7u

/* RAS_STATUS: VALID, OVERFLOW and PENDING are write 1 to clear */
#define LVL_RAS_STATUS_VALID          (1ull << 0)
#define LVL_RAS_STATUS_OVERFLOW       (1ull << 1)
#define LVL_RAS_STATUS_PENDING_SHIFT  8
#define LVL_RAS_STATUS_PENDING_MASK   (0x3Full << LVL_RAS_STATUS_PENDING_SHIFT)
#define LVL_RAS_STATUS_PENDING(k)     (1ull << (LVL_RAS_STATUS_PENDING_SHIFT + (k)))
#define LVL_RAS_STATUS_KIND_SHIFT     16
#define LVL_RAS_STATUS_KIND_MASK      (0x7ull << LVL_RAS_STATUS_KIND_SHIFT)
#define LVL_RAS_STATUS_READER_SHIFT   20
#define LVL_RAS_STATUS_READER_MASK    (0xFull << LVL_RAS_STATUS_READER_SHIFT)
#define LVL_RAS_STATUS_SET_SHIFT      24
#define LVL_RAS_STATUS_SET_MASK       (0x3Full << LVL_RAS_STATUS_SET_SHIFT)
#define LVL_RAS_STATUS_WAY_SHIFT      32
#define LVL_RAS_STATUS_WAY_MASK       (0x7ull << LVL_RAS_STATUS_WAY_SHIFT)
#define LVL_RAS_STATUS_HALF_SHIFT     36
#define LVL_RAS_STATUS_HALF_MASK      (0xFull << LVL_RAS_STATUS_HALF_SHIFT)
#define LVL_RAS_STATUS_SYNDROME_SHIFT 40
#define LVL_RAS_STATUS_SYNDROME_MASK  (0x7Full << LVL_RAS_STATUS_SYNDROME_SHIFT)
#define LVL_RAS_STATUS_COPIES_SHIFT   48
#define LVL_RAS_STATUS_COPIES_MASK    (0x7ull << LVL_RAS_STATUS_COPIES_SHIFT)
#define LVL_RAS_SYNDROME_POISON       0x7Fu

/* RAS_CTRL: one enable per kind; FATAL reads as 1 and ignores writes */
#define LVL_RAS_CTRL_ENABLE(k)  (1ull << (k))
#define LVL_RAS_CTRL_MASK       0x3Full
#define LVL_RAS_CTRL_RESET      0x3Cull

/* RAS_INJECT: one flip mask, taken by the next fill */
#define LVL_RAS_INJECT_ARM        (1ull << 0)
#define LVL_RAS_INJECT_TAG        (1ull << 1)
#define LVL_RAS_INJECT_HALF_SHIFT 2
#define LVL_RAS_INJECT_HALF(h)    (((unsigned long long)(h) & 0xFu) << LVL_RAS_INJECT_HALF_SHIFT)
#define LVL_RAS_INJECT_COPY_SHIFT 6
#define LVL_RAS_INJECT_COPY(c)    (((unsigned long long)(c) & 0x3u) << LVL_RAS_INJECT_COPY_SHIFT)
#define LVL_RAS_INJECT_COPY_LOAD0 0u
#define LVL_RAS_INJECT_COPY_LOAD1 1u
#define LVL_RAS_INJECT_COPY_THIRD 2u
#define LVL_RAS_INJECT_COPY_ALL   3u
#define LVL_RAS_INJECT_BIT0_SHIFT 8
#define LVL_RAS_INJECT_BIT0(b)    (((unsigned long long)(b) & 0x3Fu) << LVL_RAS_INJECT_BIT0_SHIFT)
#define LVL_RAS_INJECT_BIT1_SHIFT 16
#define LVL_RAS_INJECT_BIT1(b)    (((unsigned long long)(b) & 0x3Fu) << LVL_RAS_INJECT_BIT1_SHIFT)
#define LVL_RAS_INJECT_TWO        (1ull << 24)

/* RAS_CE_COUNT and RAS_UE_COUNT: saturating, cleared by any write */
#define LVL_RAS_COUNT_MASK  0xFFFFull

/* Data word of a half: data in [31:0], check bits in [38:32]; check bit j is the XOR of data & mask j */
#define LVL_ECC_MASK0  0x0894965Bu
#define LVL_ECC_MASK1  0x11292AADu
#define LVL_ECC_MASK2  0x224E4D36u
#define LVL_ECC_MASK3  0x447071C7u
#define LVL_ECC_MASK4  0x878381F8u
#define LVL_ECC_MASK5  0xF803FE00u
#define LVL_ECC_MASK6  0xFFFC0000u

#endif
