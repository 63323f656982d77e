// Load pipe with its LS0 to LS2 and LS3 stages, split logic and data decode.
`include "lvl_defs.vh"

module lvl_ld_pipe #(
    parameter PIPE = 0
) (
    input wire clk,
    input wire rst,

    // CORE ISSUE
    input wire                    s_ld_valid,
    input wire [`LVL_LQ_ID_W-1:0] s_ld_lq_id,
    input wire [   `LVL_XLEN-1:0] s_ld_base,
    input wire [  `LVL_OFF_W-1:0] s_ld_offset,

    // LQ READ FOR A CORE ISSUE
    output wire [ `LVL_LQ_ID_W-1:0] m_rd_lq_id,
    input  wire [   `LVL_TID_W-1:0] s_rd_tid,
    input  wire [   `LVL_ROB_W-1:0] s_rd_rob,
    input  wire [    `LVL_OP_W-1:0] s_rd_op,
    input  wire [  `LVL_SIZE_W-1:0] s_rd_size,
    input  wire                     s_rd_unsigned,
    input  wire [`LVL_SQ_POS_W-1:0] s_rd_sq_tail,
    input  wire                     s_rd_pred_valid,
    input  wire [`LVL_SQ_POS_W-1:0] s_rd_pred_pos,
    input  wire                     s_rd_err,
    input  wire [   `LVL_PCH_W-1:0] s_rd_pch,

    // LQ REPLAY
    input wire                     s_rp_valid,
    input wire [ `LVL_LQ_ID_W-1:0] s_rp_lq_id,
    input wire [    `LVL_XLEN-1:0] s_rp_va,
    input wire                     s_rp_pair,
    input wire [   `LVL_TID_W-1:0] s_rp_tid,
    input wire [   `LVL_ROB_W-1:0] s_rp_rob,
    input wire [    `LVL_OP_W-1:0] s_rp_op,
    input wire [  `LVL_SIZE_W-1:0] s_rp_size,
    input wire                     s_rp_unsigned,
    input wire [`LVL_SQ_POS_W-1:0] s_rp_sq_tail,
    input wire                     s_rp_pred_valid,
    input wire [`LVL_SQ_POS_W-1:0] s_rp_pred_pos,
    input wire                     s_rp_err,
    input wire [   `LVL_PCH_W-1:0] s_rp_pch,
    input wire                     s_rp_trained,

    // DTLB
    output wire                      m_tlbq_valid,
    output wire [    `LVL_TID_W-1:0] m_tlbq_tid,
    output wire [     `LVL_XLEN-1:0] m_tlbq_base,
    output wire [    `LVL_OFF_W-1:0] m_tlbq_offset,
    output wire [     `LVL_XLEN-1:0] m_tlbq_va,
    output wire                      m_tlbq_store,
    output wire                      m_tlbq_kill,
    input  wire                      s_tlbr_hit,
    input  wire [     `LVL_PA_W-1:0] s_tlbr_pa,
    input  wire                      s_tlbr_miss,
    input  wire [`LVL_WALK_ID_W-1:0] s_tlbr_walk_id,
    input  wire                      s_tlbr_mq_full,
    input  wire                      s_tlbr_pf,
    input  wire                      s_tlbr_af,
    input  wire [   `LVL_PGSZ_W-1:0] s_tlbr_pgsz,

    // SQ FORWARDING
    output wire                        m_fwdq_valid,
    output wire [      `LVL_TID_W-1:0] m_fwdq_tid,
    output wire [`LVL_VADDR_IDX_W-1:0] m_fwdq_idx,
    output wire [     `LVL_MASK_W-1:0] m_fwdq_mask,
    output wire [   `LVL_SQ_POS_W-1:0] m_fwdq_tail,
    output wire                        m_fwdq_pred_valid,
    output wire [   `LVL_SQ_POS_W-1:0] m_fwdq_pred_pos,
    output wire [      `LVL_TAG_W-1:0] m_fwdq_pa_hi,
    output wire                        m_fwdq_kill,
    input  wire                        s_fwdr_hit,
    input  wire [       `LVL_XLEN-1:0] s_fwdr_data,
    input  wire [     `LVL_MASK_W-1:0] s_fwdr_mask,
    input  wire [   `LVL_SQ_POS_W-1:0] s_fwdr_pos,
    input  wire                        s_fwdr_wait_data,
    input  wire                        s_fwdr_wait_drain,
    input  wire                        s_fwdr_pred_wait,
    input  wire [   `LVL_SQ_POS_W-1:0] s_fwdr_wait_pos,

    // L1D
    output wire m_dcq_valid,
    output wire [`LVL_SET_W-1:0] m_dcq_set,
    output wire [`LVL_BANK_W-1:0] m_dcq_bank,
    output wire [1:0] m_dcq_halves,
    output wire [`LVL_VADDR_IDX_W-1:0] m_dcq_word_va,
    output wire [`LVL_TAG_W-1:0] m_dcq_tag,
    input wire s_dcr_gnt,
    input wire s_dcr_hit,
    input wire s_dcr_rpl,
    input wire [`LVL_XLEN-1:0] s_dcr_data,
    input wire [`LVL_WAYS-1:0] s_dcr_bad,  // LS1, ways of the set with bad parity
    input wire [`LVL_WAY_W-1:0] s_dcr_way,  // LS1
    input wire s_dcr_dirty,  // LS1
    input wire [`LVL_BANK_HALVES*`LVL_CHECK_W-1:0] s_dcr_check,  // LS2

    // MISS REQUEST
    output wire                      m_mq_valid,
    output wire [   `LVL_LINE_W-1:0] m_mq_line,
    output wire [    `LVL_SET_W-1:0] m_mq_set,
    output wire [  `LVL_LQ_ID_W-1:0] m_mq_lq_id,
    output wire [    `LVL_TID_W-1:0] m_mq_tid,
    input  wire [               1:0] s_mr_status,
    input  wire [`LVL_MSHR_ID_W-1:0] s_mr_id,
    input  wire                      s_mr_tag_bad,

    // LQ WRITES
    output wire                      m_lqw_valid,
    output wire [  `LVL_LQ_ID_W-1:0] m_lqw_lq_id,
    output wire                      m_lqw_part,
    output wire [   `LVL_WORD_W-1:0] m_lqw_word,
    output wire [   `LVL_MASK_W-1:0] m_lqw_mask,
    output wire [     `LVL_XLEN-1:0] m_lqw_va,
    output wire                      m_lqu_valid,
    output wire [  `LVL_LQ_ID_W-1:0] m_lqu_lq_id,
    output wire [   `LVL_WAIT_W-1:0] m_lqu_wait,
    output wire [`LVL_WAKE_ID_W-1:0] m_lqu_wait_id,
    output wire                      m_lqu_fwd_valid,
    output wire [ `LVL_SQ_POS_W-1:0] m_lqu_fwd_pos,
    output wire                      m_lqu_exc,
    output wire                      m_lqu_fwd_only,
    output wire                      m_lqu_trained,
    output wire                      m_lqu_watch_valid,  // zero on pipe 1
    output wire [`LVL_WAKE_ID_W-1:0] m_lqu_watch_id,

    // RESULT, WAKEUP AND REPLAY
    output wire                  m_res_valid,
    output wire [`LVL_TID_W-1:0] m_res_tid,
    output wire [`LVL_ROB_W-1:0] m_res_rob,
    output wire [ `LVL_XLEN-1:0] m_res_data,
    output wire                  m_res_exc,
    output wire [`LVL_EXC_W-1:0] m_res_cause,
    output wire [ `LVL_XLEN-1:0] m_res_tval,
    output wire                  m_res_busy,
    output wire                  m_swk_valid,
    output wire [`LVL_TID_W-1:0] m_swk_tid,
    output wire [`LVL_ROB_W-1:0] m_swk_rob,
    output wire                  m_rpl_valid,
    output wire [`LVL_TID_W-1:0] m_rpl_tid,
    output wire [`LVL_ROB_W-1:0] m_rpl_rob,

    // LR RESERVATION
    output wire                   m_lr_valid,
    output wire [ `LVL_TID_W-1:0] m_lr_tid,
    output wire [ `LVL_ROB_W-1:0] m_lr_rob,
    output wire [`LVL_LINE_W-1:0] m_lr_line,

    // PREFETCH TRAINING
    output wire                    m_pft_valid,
    output wire [  `LVL_TID_W-1:0] m_pft_tid,
    output wire [  `LVL_PCH_W-1:0] m_pft_pch,
    output wire [   `LVL_XLEN-1:0] m_pft_va,
    output wire [`LVL_PA_W-12-1:0] m_pft_page,
    output wire [ `LVL_PGSZ_W-1:0] m_pft_pgsz,
    output wire                    m_pft_alloc,

    // PAIR EXCHANGE
    output wire                      m_pr_valid,
    output wire [     `LVL_XLEN-1:0] m_pr_data,
    output wire                      m_pr_ok,
    output wire                      m_pr_exc,
    output wire                      m_pr_tlb,
    output wire [   `LVL_WAIT_W-1:0] m_pr_wait,
    output wire [`LVL_WAKE_ID_W-1:0] m_pr_wait_id,
    output wire [    `LVL_EXC_W-1:0] m_pr_cause,
    output wire [     `LVL_XLEN-1:0] m_pr_tval,
    output wire                      m_pr_fwd,
    output wire [ `LVL_SQ_POS_W-1:0] m_pr_fwd_pos,
    input  wire                      s_pr_valid,
    input  wire [     `LVL_XLEN-1:0] s_pr_data,
    input  wire                      s_pr_ok,
    input  wire                      s_pr_exc,
    input  wire                      s_pr_tlb,
    input  wire [   `LVL_WAIT_W-1:0] s_pr_wait,
    input  wire [`LVL_WAKE_ID_W-1:0] s_pr_wait_id,
    input  wire [    `LVL_EXC_W-1:0] s_pr_cause,
    input  wire [     `LVL_XLEN-1:0] s_pr_tval,
    input  wire                      s_pr_fwd,
    input  wire [ `LVL_SQ_POS_W-1:0] s_pr_fwd_pos,

    // EVENTS
    input wire                        s_chk_valid,
    input wire [      `LVL_TID_W-1:0] s_chk_tid,
    input wire [   `LVL_SQ_POS_W-1:0] s_chk_sq_pos,
    input wire [     `LVL_WORD_W-1:0] s_chk_word,
    input wire [     `LVL_MASK_W-1:0] s_chk_mask,
    input wire [                 2:0] s_snp_valid,
    input wire [   3*`LVL_LINE_W-1:0] s_snp_line,
    input wire [    3*`LVL_TID_W-1:0] s_snp_tid,
    input wire [                 2:0] s_snp_all,
    input wire [                 3:0] s_wk_valid,
    input wire [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input wire [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire [                 3:0] s_wk_err,
    input wire                        s_flush_valid,
    input wire [      `LVL_TID_W-1:0] s_flush_tid,
    input wire [      `LVL_ROB_W-1:0] s_flush_rob,
    input wire [      `LVL_END_W-1:0] s_ras_end,

    // ERROR REPORTS, LS3
    output wire [`LVL_BANK_HALVES-1:0] m_lde_valid,
    output wire [`LVL_BANK_HALVES-1:0] m_lde_uncorrectable,
    output wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] m_lde_syndrome,
    output wire [`LVL_SET_W-1:0] m_lde_set,
    output wire [`LVL_WAY_W-1:0] m_lde_way,
    output wire [`LVL_BANK_W-1:0] m_lde_bank,
    output wire m_ltr_valid,
    output wire [`LVL_SET_W-1:0] m_ltr_set,
    output wire [`LVL_WAYS-1:0] m_ltr_ways,

    // MMIO REGIONS
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_base,
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_mask,
    input wire [            1:0] s_csr_mmio_en
);

  localparam XLEN = `LVL_XLEN;
  localparam MASK_W = `LVL_MASK_W;

  // SPLIT AND MERGE
  wire [2:0] ls0_offset;
  wire [`LVL_SIZE_W-1:0] ls0_size;
  wire [MASK_W-1:0] mask_lo;
  wire [MASK_W-1:0] mask_hi;
  wire ls0_cross;
  wire ls0_unaligned;
  wire [XLEN-1:0] merged_data;
  wire [2:0] ls3_offset;
  wire [`LVL_SIZE_W-1:0] ls3_size;
  wire ls3_unsigned;
  wire [XLEN-1:0] ls3_own_data;
  wire [XLEN-1:0] ls3_partner_data;

  lvl_misalign u_misalign (
      .s_req_offset   (ls0_offset),
      .s_req_size     (ls0_size),
      .m_req_mask_lo  (mask_lo),
      .m_req_mask_hi  (mask_hi),
      .m_req_cross    (ls0_cross),
      .m_req_unaligned(ls0_unaligned),
      .s_mrg_offset   (ls3_offset),
      .s_mrg_size     (ls3_size),
      .s_mrg_unsigned (ls3_unsigned),
      .s_mrg_lo       (ls3_own_data),
      .s_mrg_hi       (ls3_partner_data),
      .m_mrg_data     (merged_data)
  );

  // LS0 TO LS2
  wire                      ls2_alive;
  wire                      ls2_pair;
  wire                      ls2_part1;
  wire [  `LVL_LQ_ID_W-1:0] ls2_lq_id;
  wire [    `LVL_TID_W-1:0] ls2_tid;
  wire [    `LVL_ROB_W-1:0] ls2_rob;
  wire [     `LVL_OP_W-1:0] ls2_op;
  wire [   `LVL_SIZE_W-1:0] ls2_size;
  wire                      ls2_unsigned;
  wire [ `LVL_SQ_POS_W-1:0] ls2_sq_tail;
  wire [               2:0] ls2_offset;
  wire [     `LVL_XLEN-1:0] ls2_va;
  wire [   `LVL_MASK_W-1:0] ls2_mask;
  wire                      ls2_err;
  wire                      ls2_first_split;
  wire                      ls2_lr_mis;
  wire                      ls2_gnt;
  wire                      ls2_tlb_hit;
  wire                      ls2_tlb_miss;
  wire [`LVL_WALK_ID_W-1:0] ls2_walk_id;
  wire                      ls2_mq_full;
  wire                      ls2_pf;
  wire                      ls2_af;
  wire                      ls2_mmio;
  wire                      ls2_hit;
  wire                      ls2_mq;
  wire [   `LVL_WORD_W-1:0] ls2_word;
  wire                      ls2_wants_data;
  wire                      ls2_event;
  wire [    `LVL_PCH_W-1:0] ls2_pch;
  wire                      ls2_trained;
  wire [   `LVL_PGSZ_W-1:0] ls2_pgsz;
  wire [     `LVL_WAYS-1:0] ls2_bad;
  wire [    `LVL_WAY_W-1:0] ls2_way;
  wire                      ls2_dirty;

  lvl_ld_pipe_access #(
      .PIPE(PIPE)
  ) u_access (
      .clk              (clk),
      .rst              (rst),
      .s_ld_valid       (s_ld_valid),
      .s_ld_lq_id       (s_ld_lq_id),
      .s_ld_base        (s_ld_base),
      .s_ld_offset      (s_ld_offset),
      .m_rd_lq_id       (m_rd_lq_id),
      .s_rd_tid         (s_rd_tid),
      .s_rd_rob         (s_rd_rob),
      .s_rd_op          (s_rd_op),
      .s_rd_size        (s_rd_size),
      .s_rd_unsigned    (s_rd_unsigned),
      .s_rd_sq_tail     (s_rd_sq_tail),
      .s_rd_pred_valid  (s_rd_pred_valid),
      .s_rd_pred_pos    (s_rd_pred_pos),
      .s_rd_err         (s_rd_err),
      .s_rd_pch         (s_rd_pch),
      .s_rp_valid       (s_rp_valid),
      .s_rp_lq_id       (s_rp_lq_id),
      .s_rp_va          (s_rp_va),
      .s_rp_pair        (s_rp_pair),
      .s_rp_tid         (s_rp_tid),
      .s_rp_rob         (s_rp_rob),
      .s_rp_op          (s_rp_op),
      .s_rp_size        (s_rp_size),
      .s_rp_unsigned    (s_rp_unsigned),
      .s_rp_sq_tail     (s_rp_sq_tail),
      .s_rp_pred_valid  (s_rp_pred_valid),
      .s_rp_pred_pos    (s_rp_pred_pos),
      .s_rp_err         (s_rp_err),
      .s_rp_pch         (s_rp_pch),
      .s_rp_trained     (s_rp_trained),
      .m_tlbq_valid     (m_tlbq_valid),
      .m_tlbq_tid       (m_tlbq_tid),
      .m_tlbq_base      (m_tlbq_base),
      .m_tlbq_offset    (m_tlbq_offset),
      .m_tlbq_va        (m_tlbq_va),
      .m_tlbq_store     (m_tlbq_store),
      .m_tlbq_kill      (m_tlbq_kill),
      .s_tlbr_hit       (s_tlbr_hit),
      .s_tlbr_pa        (s_tlbr_pa),
      .s_tlbr_miss      (s_tlbr_miss),
      .s_tlbr_walk_id   (s_tlbr_walk_id),
      .s_tlbr_mq_full   (s_tlbr_mq_full),
      .s_tlbr_pf        (s_tlbr_pf),
      .s_tlbr_af        (s_tlbr_af),
      .s_tlbr_pgsz      (s_tlbr_pgsz),
      .m_fwdq_valid     (m_fwdq_valid),
      .m_fwdq_tid       (m_fwdq_tid),
      .m_fwdq_idx       (m_fwdq_idx),
      .m_fwdq_mask      (m_fwdq_mask),
      .m_fwdq_tail      (m_fwdq_tail),
      .m_fwdq_pred_valid(m_fwdq_pred_valid),
      .m_fwdq_pred_pos  (m_fwdq_pred_pos),
      .m_fwdq_pa_hi     (m_fwdq_pa_hi),
      .m_fwdq_kill      (m_fwdq_kill),
      .m_dcq_valid      (m_dcq_valid),
      .m_dcq_set        (m_dcq_set),
      .m_dcq_bank       (m_dcq_bank),
      .m_dcq_halves     (m_dcq_halves),
      .m_dcq_word_va    (m_dcq_word_va),
      .m_dcq_tag        (m_dcq_tag),
      .s_dcr_gnt        (s_dcr_gnt),
      .s_dcr_hit        (s_dcr_hit),
      .s_dcr_rpl        (s_dcr_rpl),
      .s_dcr_bad        (s_dcr_bad),
      .s_dcr_way        (s_dcr_way),
      .s_dcr_dirty      (s_dcr_dirty),
      .m_mq_valid       (m_mq_valid),
      .m_mq_line        (m_mq_line),
      .m_mq_set         (m_mq_set),
      .m_mq_lq_id       (m_mq_lq_id),
      .m_mq_tid         (m_mq_tid),
      .m_lqw_valid      (m_lqw_valid),
      .m_lqw_lq_id      (m_lqw_lq_id),
      .m_lqw_part       (m_lqw_part),
      .m_lqw_word       (m_lqw_word),
      .m_lqw_mask       (m_lqw_mask),
      .m_lqw_va         (m_lqw_va),
      .m_swk_valid      (m_swk_valid),
      .m_swk_tid        (m_swk_tid),
      .m_swk_rob        (m_swk_rob),
      .s_chk_valid      (s_chk_valid),
      .s_chk_tid        (s_chk_tid),
      .s_chk_sq_pos     (s_chk_sq_pos),
      .s_chk_word       (s_chk_word),
      .s_chk_mask       (s_chk_mask),
      .s_snp_valid      (s_snp_valid),
      .s_snp_line       (s_snp_line),
      .s_snp_tid        (s_snp_tid),
      .s_snp_all        (s_snp_all),
      .s_flush_valid    (s_flush_valid),
      .s_flush_tid      (s_flush_tid),
      .s_flush_rob      (s_flush_rob),
      .s_csr_mmio_base  (s_csr_mmio_base),
      .s_csr_mmio_mask  (s_csr_mmio_mask),
      .s_csr_mmio_en    (s_csr_mmio_en),
      .m_req_offset     (ls0_offset),
      .m_req_size       (ls0_size),
      .s_req_mask_lo    (mask_lo),
      .s_req_mask_hi    (mask_hi),
      .s_req_cross      (ls0_cross),
      .s_req_unaligned  (ls0_unaligned),
      .m_ls2_alive      (ls2_alive),
      .m_ls2_pair       (ls2_pair),
      .m_ls2_part1      (ls2_part1),
      .m_ls2_lq_id      (ls2_lq_id),
      .m_ls2_tid        (ls2_tid),
      .m_ls2_rob        (ls2_rob),
      .m_ls2_op         (ls2_op),
      .m_ls2_size       (ls2_size),
      .m_ls2_unsigned   (ls2_unsigned),
      .m_ls2_sq_tail    (ls2_sq_tail),
      .m_ls2_offset     (ls2_offset),
      .m_ls2_va         (ls2_va),
      .m_ls2_mask       (ls2_mask),
      .m_ls2_err        (ls2_err),
      .m_ls2_first_split(ls2_first_split),
      .m_ls2_lr_mis     (ls2_lr_mis),
      .m_ls2_gnt        (ls2_gnt),
      .m_ls2_tlb_hit    (ls2_tlb_hit),
      .m_ls2_tlb_miss   (ls2_tlb_miss),
      .m_ls2_walk_id    (ls2_walk_id),
      .m_ls2_mq_full    (ls2_mq_full),
      .m_ls2_pf         (ls2_pf),
      .m_ls2_af         (ls2_af),
      .m_ls2_mmio       (ls2_mmio),
      .m_ls2_hit        (ls2_hit),
      .m_ls2_mq         (ls2_mq),
      .m_ls2_word       (ls2_word),
      .m_ls2_wants_data (ls2_wants_data),
      .m_ls2_event      (ls2_event),
      .m_ls2_pch        (ls2_pch),
      .m_ls2_trained    (ls2_trained),
      .m_ls2_pgsz       (ls2_pgsz),
      .m_ls2_bad        (ls2_bad),
      .m_ls2_way        (ls2_way),
      .m_ls2_dirty      (ls2_dirty)
  );

  // LS2 DECODE
  wire [XLEN-1:0] dcr_data;
  wire [`LVL_BANK_HALVES-1:0] dcr_corrected;
  wire [`LVL_BANK_HALVES-1:0] dcr_uncorrectable;
  wire [`LVL_BANK_HALVES-1:0] dcr_poisoned;
  wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] dcr_syndrome;

  lvl_ld_decode u_decode (
      .s_dcr_data     (s_dcr_data),
      .s_dcr_check    (s_dcr_check),
      .m_data         (dcr_data),
      .m_corrected    (dcr_corrected),
      .m_uncorrectable(dcr_uncorrectable),
      .m_poisoned     (dcr_poisoned),
      .m_syndrome     (dcr_syndrome)
  );

  // LS3
  lvl_ld_pipe_ls3 #(
      .PIPE(PIPE)
  ) u_ls3 (
      .clk                (clk),
      .rst                (rst),
      .s_ls2_alive        (ls2_alive),
      .s_ls2_pair         (ls2_pair),
      .s_ls2_part1        (ls2_part1),
      .s_ls2_lq_id        (ls2_lq_id),
      .s_ls2_tid          (ls2_tid),
      .s_ls2_rob          (ls2_rob),
      .s_ls2_op           (ls2_op),
      .s_ls2_size         (ls2_size),
      .s_ls2_unsigned     (ls2_unsigned),
      .s_ls2_sq_tail      (ls2_sq_tail),
      .s_ls2_offset       (ls2_offset),
      .s_ls2_va           (ls2_va),
      .s_ls2_mask         (ls2_mask),
      .s_ls2_err          (ls2_err),
      .s_ls2_first_split  (ls2_first_split),
      .s_ls2_lr_mis       (ls2_lr_mis),
      .s_ls2_gnt          (ls2_gnt),
      .s_ls2_tlb_hit      (ls2_tlb_hit),
      .s_ls2_tlb_miss     (ls2_tlb_miss),
      .s_ls2_walk_id      (ls2_walk_id),
      .s_ls2_mq_full      (ls2_mq_full),
      .s_ls2_pf           (ls2_pf),
      .s_ls2_af           (ls2_af),
      .s_ls2_mmio         (ls2_mmio),
      .s_ls2_hit          (ls2_hit),
      .s_ls2_mq           (ls2_mq),
      .s_ls2_word         (ls2_word),
      .s_ls2_wants_data   (ls2_wants_data),
      .s_ls2_event        (ls2_event),
      .s_ls2_pch          (ls2_pch),
      .s_ls2_trained      (ls2_trained),
      .s_ls2_pgsz         (ls2_pgsz),
      .s_ls2_bad          (ls2_bad),
      .s_ls2_way          (ls2_way),
      .s_ls2_dirty        (ls2_dirty),
      .s_dcr_data         (dcr_data),
      .s_dcr_corrected    (dcr_corrected),
      .s_dcr_uncorrectable(dcr_uncorrectable),
      .s_dcr_poisoned     (dcr_poisoned),
      .s_dcr_syndrome     (dcr_syndrome),
      .s_mr_status        (s_mr_status),
      .s_mr_id            (s_mr_id),
      .s_mr_tag_bad       (s_mr_tag_bad),
      .s_fwdr_hit         (s_fwdr_hit),
      .s_fwdr_data        (s_fwdr_data),
      .s_fwdr_mask        (s_fwdr_mask),
      .s_fwdr_pos         (s_fwdr_pos),
      .s_fwdr_wait_data   (s_fwdr_wait_data),
      .s_fwdr_wait_drain  (s_fwdr_wait_drain),
      .s_fwdr_pred_wait   (s_fwdr_pred_wait),
      .s_fwdr_wait_pos    (s_fwdr_wait_pos),
      .m_mrg_offset       (ls3_offset),
      .m_mrg_size         (ls3_size),
      .m_mrg_unsigned     (ls3_unsigned),
      .m_mrg_lo           (ls3_own_data),
      .m_mrg_hi           (ls3_partner_data),
      .s_mrg_data         (merged_data),
      .m_lqu_valid        (m_lqu_valid),
      .m_lqu_lq_id        (m_lqu_lq_id),
      .m_lqu_wait         (m_lqu_wait),
      .m_lqu_wait_id      (m_lqu_wait_id),
      .m_lqu_fwd_valid    (m_lqu_fwd_valid),
      .m_lqu_fwd_pos      (m_lqu_fwd_pos),
      .m_lqu_exc          (m_lqu_exc),
      .m_lqu_fwd_only     (m_lqu_fwd_only),
      .m_lqu_trained      (m_lqu_trained),
      .m_lqu_watch_valid  (m_lqu_watch_valid),
      .m_lqu_watch_id     (m_lqu_watch_id),
      .m_res_valid        (m_res_valid),
      .m_res_tid          (m_res_tid),
      .m_res_rob          (m_res_rob),
      .m_res_data         (m_res_data),
      .m_res_exc          (m_res_exc),
      .m_res_cause        (m_res_cause),
      .m_res_tval         (m_res_tval),
      .m_res_busy         (m_res_busy),
      .m_rpl_valid        (m_rpl_valid),
      .m_rpl_tid          (m_rpl_tid),
      .m_rpl_rob          (m_rpl_rob),
      .m_lr_valid         (m_lr_valid),
      .m_lr_tid           (m_lr_tid),
      .m_lr_rob           (m_lr_rob),
      .m_lr_line          (m_lr_line),
      .m_pft_valid        (m_pft_valid),
      .m_pft_tid          (m_pft_tid),
      .m_pft_pch          (m_pft_pch),
      .m_pft_va           (m_pft_va),
      .m_pft_page         (m_pft_page),
      .m_pft_pgsz         (m_pft_pgsz),
      .m_pft_alloc        (m_pft_alloc),
      .m_pr_valid         (m_pr_valid),
      .m_pr_data          (m_pr_data),
      .m_pr_ok            (m_pr_ok),
      .m_pr_exc           (m_pr_exc),
      .m_pr_tlb           (m_pr_tlb),
      .m_pr_wait          (m_pr_wait),
      .m_pr_wait_id       (m_pr_wait_id),
      .m_pr_cause         (m_pr_cause),
      .m_pr_tval          (m_pr_tval),
      .m_pr_fwd           (m_pr_fwd),
      .m_pr_fwd_pos       (m_pr_fwd_pos),
      .s_pr_valid         (s_pr_valid),
      .s_pr_data          (s_pr_data),
      .s_pr_ok            (s_pr_ok),
      .s_pr_exc           (s_pr_exc),
      .s_pr_tlb           (s_pr_tlb),
      .s_pr_wait          (s_pr_wait),
      .s_pr_wait_id       (s_pr_wait_id),
      .s_pr_cause         (s_pr_cause),
      .s_pr_tval          (s_pr_tval),
      .s_pr_fwd           (s_pr_fwd),
      .s_pr_fwd_pos       (s_pr_fwd_pos),
      .s_chk_valid        (s_chk_valid),
      .s_chk_tid          (s_chk_tid),
      .s_chk_sq_pos       (s_chk_sq_pos),
      .s_chk_word         (s_chk_word),
      .s_chk_mask         (s_chk_mask),
      .s_snp_valid        (s_snp_valid),
      .s_snp_line         (s_snp_line),
      .s_snp_tid          (s_snp_tid),
      .s_snp_all          (s_snp_all),
      .s_wk_valid         (s_wk_valid),
      .s_wk_kind          (s_wk_kind),
      .s_wk_id            (s_wk_id),
      .s_wk_err           (s_wk_err),
      .s_flush_valid      (s_flush_valid),
      .s_flush_tid        (s_flush_tid),
      .s_flush_rob        (s_flush_rob),
      .s_ras_end          (s_ras_end),
      .m_lde_valid        (m_lde_valid),
      .m_lde_uncorrectable(m_lde_uncorrectable),
      .m_lde_syndrome     (m_lde_syndrome),
      .m_lde_set          (m_lde_set),
      .m_lde_way          (m_lde_way),
      .m_lde_bank         (m_lde_bank),
      .m_ltr_valid        (m_ltr_valid),
      .m_ltr_set          (m_ltr_set),
      .m_ltr_ways         (m_ltr_ways)
  );

endmodule
