// Load-store unit and L1 data cache of one SMT core.
`include "lvl_defs.vh"
`default_nettype none

module lvl_top #(
    parameter THREADS = 4,
    parameter LQ_ENTRIES = 72,
    parameter SQ_ENTRIES = 48,
    parameter MSHR_ENTRIES = 16
) (
    input wire clk,
    input wire rst,

    // DISPATCH
    input  wire [                 `LVL_DISP_W-1:0] s_disp_valid,
    input  wire [                  `LVL_TID_W-1:0] s_disp_tid,
    input  wire [     `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input  wire [   `LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size,
    input  wire [                 `LVL_DISP_W-1:0] s_disp_unsigned,
    input  wire [    `LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo,
    input  wire [    `LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    input  wire [    `LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch,
    output wire [                     THREADS-1:0] m_disp_ready,
    output wire [  `LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_disp_lq_id,
    output wire [  `LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_disp_sq_id,

    // LOAD ISSUE
    input  wire [               1:0] s_ld_valid,
    input  wire [2*`LVL_LQ_ID_W-1:0] s_ld_lq_id,
    input  wire [  2*`LVL_XLEN-1:0] s_ld_base,
    input  wire [ 2*`LVL_OFF_W-1:0] s_ld_offset,
    output wire [               1:0] m_ld_ready,

    // STORE ADDRESS AND DATA
    input  wire                     s_sta_valid,
    input  wire [`LVL_SQ_ID_W-1:0] s_sta_sq_id,
    input  wire [   `LVL_XLEN-1:0] s_sta_base,
    input  wire [  `LVL_OFF_W-1:0] s_sta_offset,
    output wire                     m_sta_ready,
    input  wire                     s_std_valid,
    input  wire [`LVL_SQ_ID_W-1:0] s_std_sq_id,
    input  wire [   `LVL_XLEN-1:0] s_std_data,
    output wire                     m_std_ready,

    // RESULTS, WAKEUP, REPLAY
    output wire [             1:0] m_ldres_valid,
    output wire [2*`LVL_TID_W-1:0] m_ldres_tid,
    output wire [2*`LVL_ROB_W-1:0] m_ldres_rob,
    output wire [ 2*`LVL_XLEN-1:0] m_ldres_data,
    output wire [             1:0] m_ldres_exc,
    output wire [2*`LVL_EXC_W-1:0] m_ldres_cause,
    output wire [ 2*`LVL_XLEN-1:0] m_ldres_tval,
    output wire [             1:0] m_wake_valid,
    output wire [2*`LVL_TID_W-1:0] m_wake_tid,
    output wire [2*`LVL_ROB_W-1:0] m_wake_rob,
    output wire [             1:0] m_replay_valid,
    output wire [2*`LVL_TID_W-1:0] m_replay_tid,
    output wire [2*`LVL_ROB_W-1:0] m_replay_rob,

    // STORE COMPLETION
    output wire                   m_stdone_valid,
    output wire [`LVL_TID_W-1:0] m_stdone_tid,
    output wire [`LVL_ROB_W-1:0] m_stdone_rob,
    output wire                   m_stdone_exc,
    output wire [`LVL_EXC_W-1:0] m_stdone_cause,
    output wire [  `LVL_XLEN-1:0] m_stdone_tval,

    // COMMIT, FLUSH, SQUASH, TURN
    input  wire                                s_commit_valid,
    input  wire [              `LVL_TID_W-1:0] s_commit_tid,
    input  wire [             `LVL_DISP_W-1:0] s_commit_lq_valid,
    input  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_commit_lq_id,
    input  wire [          `LVL_DISP_CNT_W-1:0] s_commit_sq_count,
    input  wire                                s_flush_valid,
    input  wire [              `LVL_TID_W-1:0] s_flush_tid,
    input  wire [              `LVL_ROB_W-1:0] s_flush_rob,
    output wire [                 THREADS-1:0] m_squash_valid,
    output wire [      THREADS*`LVL_ROB_W-1:0] m_squash_rob,
    input  wire [                 THREADS-1:0] s_turn_valid,
    input  wire [      THREADS*`LVL_ROB_W-1:0] s_turn_rob,
    output wire                                m_started_valid,
    output wire [              `LVL_TID_W-1:0] m_started_tid,
    output wire [              `LVL_ROB_W-1:0] m_started_rob,

    // TRANSLATION CONTEXT AND CONTROL
    input  wire [THREADS*`LVL_SATP_MODE_W-1:0] s_satp_mode,
    input  wire [     THREADS*`LVL_ASID_W-1:0] s_satp_asid,
    input  wire [      THREADS*`LVL_PPN_W-1:0] s_satp_ppn,
    input  wire [     THREADS*`LVL_PRIV_W-1:0] s_priv,
    input  wire [                 THREADS-1:0] s_sum,
    input  wire [                 THREADS-1:0] s_mxr,
    input  wire                                s_sfence_valid,
    input  wire [              `LVL_TID_W-1:0] s_sfence_tid,
    input  wire [             `LVL_ASID_W-1:0] s_sfence_asid,
    input  wire [               `LVL_XLEN-1:0] s_sfence_vaddr,
    input  wire                                s_sfence_all_asid,
    input  wire                                s_sfence_all_addr,
    input  wire [                 THREADS-1:0] s_active,
    output wire [                 THREADS-1:0] m_st_error,

    // WALKER
    output wire                          m_walk_valid,
    output wire [  `LVL_WALK_ID_W-1:0] m_walk_id,
    output wire [      `LVL_TID_W-1:0] m_walk_tid,
    output wire [      `LVL_VPN_W-1:0] m_walk_vpn,
    output wire [`LVL_SATP_MODE_W-1:0] m_walk_mode,
    output wire [     `LVL_ASID_W-1:0] m_walk_asid,
    output wire [      `LVL_PPN_W-1:0] m_walk_root,
    input  wire                          s_walk_ready,
    input  wire                          s_walkres_valid,
    input  wire [  `LVL_WALK_ID_W-1:0] s_walkres_id,
    input  wire [      `LVL_PPN_W-1:0] s_walkres_ppn,
    input  wire [     `LVL_PGSZ_W-1:0] s_walkres_size,
    input  wire [     `LVL_PERM_W-1:0] s_walkres_perm,
    input  wire                          s_walkres_fault,
    input  wire                          s_walkres_error,

    // L2 REQUEST
    output wire                          m_l2req_valid,
    output wire [     `LVL_L2REQ_W-1:0] m_l2req_op,
    output wire [     `LVL_L2_ID_W-1:0] m_l2req_id,
    output wire [       `LVL_PA_W-1:0] m_l2req_addr,
    output wire [     `LVL_SIZE_W-1:0] m_l2req_size,
    output wire [     `LVL_MASK_W-1:0] m_l2req_mask,
    output wire [     `LVL_BEAT_W-1:0] m_l2req_data,
    output wire                          m_l2req_beat,
    output wire                          m_l2req_last,
    output wire                          m_l2req_poison,
    input  wire [`LVL_L2_CLASSES-1:0] s_l2req_credit,

    // L2 RESPONSE
    input wire                      s_l2rsp_valid,
    input wire [ `LVL_L2RSP_W-1:0] s_l2rsp_op,
    input wire [ `LVL_L2_ID_W-1:0] s_l2rsp_id,
    input wire                      s_l2rsp_state,
    input wire [ `LVL_BEAT_W-1:0] s_l2rsp_data,
    input wire                      s_l2rsp_beat,
    input wire                      s_l2rsp_error,

    // L2 PROBE
    input  wire                  s_l2prb_valid,
    input  wire [`LVL_PA_W-1:0] s_l2prb_addr,
    input  wire                  s_l2prb_op,
    output wire                  m_l2prb_credit,

    // REGISTERS
    input  wire                       s_csr_valid,
    input  wire                       s_csr_write,
    input  wire [`LVL_CSR_ADDR_W-1:0] s_csr_addr,
    input  wire [               63:0] s_csr_wdata,
    output wire                       m_csr_ready,
    output wire                       m_csr_rvalid,
    output wire [               63:0] m_csr_rdata,
    output wire [                1:0] m_ras_irq,

    // STORE-VISIBILITY TRACE
    output wire [              1:0] m_vis_valid,
    output wire [ 2*`LVL_TID_W-1:0] m_vis_tid,
    output wire [  2*`LVL_PA_W-1:0] m_vis_addr,
    output wire [2*`LVL_MASK_W-1:0] m_vis_mask,
    output wire [  2*`LVL_XLEN-1:0] m_vis_data
);

  // UNIT WIRES
  wire [THREADS*8-1:0] alloc_lq_count;
  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] alloc_lq_id;
  wire [THREADS-1:0] alloc_refused;
  wire [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] alloc_sq_id;
  wire [THREADS*`LVL_SQ_ID_W-1:0] alloc_sq_part_base;
  wire [THREADS*`LVL_SQ_POS_W-1:0] alloc_sq_part_size;
  wire [THREADS-1:0] alloc_sq_part_upd;
  wire [THREADS*`LVL_SQ_POS_W-1:0] alloc_sq_part_end;
  wire [3-1:0] alloc_sq_parts;
  wire [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] alloc_sq_tail;
  wire [`LVL_AMO_W-1:0] alu_func;
  wire [`LVL_XLEN-1:0] alu_new;
  wire [`LVL_XLEN-1:0] alu_old;
  wire [`LVL_XLEN-1:0] alu_opnd;
  wire [`LVL_SIZE_W-1:0] alu_size;
  wire [`LVL_EXC_W-1:0] amores_cause;
  wire [`LVL_XLEN-1:0] amores_data;
  wire amores_exc;
  wire amores_ready;
  wire [`LVL_ROB_W-1:0] amores_rob;
  wire [`LVL_TID_W-1:0] amores_tid;
  wire [`LVL_XLEN-1:0] amores_tval;
  wire amores_valid;
  wire [`LVL_EXC_W-1:0] ares_cause;
  wire [`LVL_XLEN-1:0] ares_data;
  wire ares_exc;
  wire ares_ready;
  wire [`LVL_ROB_W-1:0] ares_rob;
  wire [`LVL_TID_W-1:0] ares_tid;
  wire [`LVL_XLEN-1:0] ares_tval;
  wire ares_valid;
  wire [`LVL_MASK_W-1:0] chk_mask;
  wire [`LVL_PCH_W-1:0] chk_pch;
  wire [`LVL_SQ_POS_W-1:0] chk_sq_pos;
  wire [`LVL_TID_W-1:0] chk_tid;
  wire chk_valid;
  wire [`LVL_WORD_W-1:0] chk_word;
  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] commit_lq_id;
  wire [`LVL_DISP_W-1:0] commit_lq_valid;
  wire [`LVL_DISP_CNT_W-1:0] commit_sq_count;
  wire [`LVL_TID_W-1:0] commit_tid;
  wire commit_valid;
  wire [32-1:0] csr_mdp_interval;
  wire [2*`LVL_PA_W-1:0] csr_mmio_base;
  wire [2-1:0] csr_mmio_en;
  wire [2*`LVL_PA_W-1:0] csr_mmio_mask;
  wire [16-1:0] csr_share_thresh;
  wire [2*`LVL_BANK_W-1:0] dcq_bank;
  wire [2*2-1:0] dcq_halves;
  wire [2*`LVL_SET_W-1:0] dcq_set;
  wire [2*`LVL_TAG_W-1:0] dcq_tag;
  wire [2-1:0] dcq_valid;
  wire [2*`LVL_VADDR_IDX_W-1:0] dcq_word_va;
  wire [2*`LVL_XLEN-1:0] dcr_data;
  wire [2-1:0] dcr_gnt;
  wire [2-1:0] dcr_hit;
  wire [2-1:0] dcr_rpl;
  wire [`LVL_DISP_W*`LVL_AMO_W-1:0] disp_amo;
  wire [`LVL_DISP_W*`LVL_OP_W-1:0] disp_op;
  wire [`LVL_DISP_W*`LVL_PCH_W-1:0] disp_pch;
  wire [`LVL_DISP_W*`LVL_ROB_W-1:0] disp_rob;
  wire [`LVL_DISP_W*`LVL_SIZE_W-1:0] disp_size;
  wire [`LVL_TID_W-1:0] disp_tid;
  wire [`LVL_DISP_W-1:0] disp_unsigned;
  wire [`LVL_DISP_W-1:0] disp_valid;
  wire [`LVL_BANKS*`LVL_SET_W-1:0] drb_bank_set;
  wire [`LVL_BANKS*`LVL_WAY_W-1:0] drb_bank_way;
  wire [`LVL_HALVES-1:0] drb_rd_halves;
  wire [`LVL_SET_W-1:0] drb_set;
  wire drb_urgent;
  wire [`LVL_WAY_W-1:0] drb_way;
  wire [`LVL_HALVES*32-1:0] drb_wdata;
  wire [`LVL_HALVES-1:0] drb_wr_halves;
  wire [`LVL_HALVES-1:0] drb_wr_use;
  wire [`LVL_HALVES-1:0] drg_gnt;
  wire [`LVL_HALVES*32-1:0] drr_data;
  wire [`LVL_SET_W-1:0] dsw_set;
  wire dsw_valid;
  wire [`LVL_WAY_W-1:0] dsw_way;
  wire [`LVL_BEAT_W-1:0] fbw_data;
  wire fbw_part;
  wire [`LVL_SET_W-1:0] fbw_set;
  wire fbw_valid;
  wire [`LVL_WAY_W-1:0] fbw_way;
  wire [2*`LVL_WAYS-1:0] ldt_skip;
  wire [`LVL_SET_W-1:0] fil_set;
  wire [`LVL_MESI_W-1:0] fil_state;
  wire [`LVL_TAG_W-1:0] fil_tag;
  wire fil_tag_we;
  wire fil_valid;
  wire [`LVL_WAY_W-1:0] fil_way;
  wire [`LVL_ROB_W-1:0] flush_rob;
  wire [`LVL_TID_W-1:0] flush_tid;
  wire flush_valid;
  wire [2*`LVL_VADDR_IDX_W-1:0] fwdq_idx;
  wire [2-1:0] fwdq_kill;
  wire [2*`LVL_MASK_W-1:0] fwdq_mask;
  wire [2*`LVL_TAG_W-1:0] fwdq_pa_hi;
  wire [2*`LVL_SQ_POS_W-1:0] fwdq_pred_pos;
  wire [2-1:0] fwdq_pred_valid;
  wire [2*`LVL_SQ_POS_W-1:0] fwdq_tail;
  wire [2*`LVL_TID_W-1:0] fwdq_tid;
  wire [2-1:0] fwdq_valid;
  wire [2*`LVL_XLEN-1:0] fwdr_data;
  wire [2-1:0] fwdr_hit;
  wire [2*`LVL_MASK_W-1:0] fwdr_mask;
  wire [2*`LVL_SQ_POS_W-1:0] fwdr_pos;
  wire [2-1:0] fwdr_pred_wait;
  wire [2-1:0] fwdr_wait_data;
  wire [2-1:0] fwdr_wait_drain;
  wire [2*`LVL_SQ_POS_W-1:0] fwdr_wait_pos;
  wire [2*`LVL_PLRU_W-1:0] ldt_plru;
  wire [2*`LVL_WAYS*`LVL_MESI_W-1:0] ldt_state;
  wire [2*`LVL_WAYS*`LVL_TAG_W-1:0] ldt_tags;
  wire [6*`LVL_LINE_W-1:0] lk_line;
  wire [6*`LVL_SET_W-1:0] lk_set;
  wire [6-1:0] lk_valid;
  wire [6*`LVL_WAY_W-1:0] lk_way;
  wire [LQ_ENTRIES-1:0] lq_free_mask;
  wire [THREADS-1:0] lq_miss_wait;
  wire [2-1:0] lqu_exc;
  wire [2-1:0] lqu_fwd_only;
  wire [2*`LVL_SQ_POS_W-1:0] lqu_fwd_pos;
  wire [2-1:0] lqu_fwd_valid;
  wire [2*`LVL_LQ_ID_W-1:0] lqu_lq_id;
  wire [2-1:0] lqu_valid;
  wire [2*`LVL_WAIT_W-1:0] lqu_wait;
  wire [2*`LVL_WAKE_ID_W-1:0] lqu_wait_id;
  wire [2*`LVL_LQ_ID_W-1:0] lqw_lq_id;
  wire [2*`LVL_MASK_W-1:0] lqw_mask;
  wire [2-1:0] lqw_part;
  wire [2*`LVL_XLEN-1:0] lqw_va;
  wire [2-1:0] lqw_valid;
  wire [2*`LVL_WORD_W-1:0] lqw_word;
  wire [2*`LVL_LINE_W-1:0] lr_line;
  wire [2*`LVL_ROB_W-1:0] lr_rob;
  wire [2*`LVL_TID_W-1:0] lr_tid;
  wire [2-1:0] lr_valid;
  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] mdp_lq_id;
  wire [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] mdp_pred_pos;
  wire [`LVL_DISP_W-1:0] mdp_pred_valid;
  wire [`LVL_DISP_W-1:0] mdp_valid;
  wire [`LVL_LQ_ID_W-1:0] mg_lq_id;
  wire [`LVL_MSHR_ID_W-1:0] mg_mshr_id;
  wire mg_valid;
  wire [`LVL_LQ_ID_W-1:0] mm_lq_id;
  wire [`LVL_PA_W-1:0] mm_pa;
  wire mm_ready;
  wire [`LVL_ROB_W-1:0] mm_rob;
  wire [`LVL_SIZE_W-1:0] mm_size;
  wire [`LVL_TID_W-1:0] mm_tid;
  wire mm_unsigned;
  wire [`LVL_XLEN-1:0] mm_va;
  wire mm_valid;
  wire [2*`LVL_LINE_W-1:0] mq_line;
  wire [2*`LVL_LQ_ID_W-1:0] mq_lq_id;
  wire [2*`LVL_SET_W-1:0] mq_set;
  wire [2*`LVL_TID_W-1:0] mq_tid;
  wire [2-1:0] mq_valid;
  wire [2*`LVL_MSHR_ID_W-1:0] mr_id;
  wire [2*2-1:0] mr_status;
  wire mrd_gnt;
  wire mrd_part;
  wire [`LVL_SET_W-1:0] mrd_set;
  wire mrd_valid;
  wire [`LVL_WAY_W-1:0] mrd_way;
  wire [`LVL_BEAT_W-1:0] mrr_data;
  wire [`LVL_LINE_W-1:0] mw_line;
  wire [`LVL_LQ_ID_W-1:0] mw_lq_id;
  wire [`LVL_SET_W-1:0] mw_set;
  wire mw_valid;
  wire [`LVL_MSHR_ID_W-1:0] own_id;
  wire [`LVL_LINE_W-1:0] own_line;
  wire [`LVL_SET_W-1:0] own_set;
  wire [2-1:0] own_status;
  wire [`LVL_TID_W-1:0] own_tid;
  wire own_valid;
  wire [`LVL_LINE_W-1:0] pf_line;
  wire pf_valid;
  wire pfq_ready;
  wire pfq_sent;
  wire [1:0] pfq_useful;
  wire fil_pf;
  wire [`LVL_EXC_W-1:0] pr0_cause;
  wire [`LVL_XLEN-1:0] pr0_data;
  wire pr0_exc;
  wire pr0_ok;
  wire pr0_tlb;
  wire [`LVL_XLEN-1:0] pr0_tval;
  wire pr0_valid;
  wire [`LVL_WAIT_W-1:0] pr0_wait;
  wire [`LVL_WAKE_ID_W-1:0] pr0_wait_id;
  wire [`LVL_EXC_W-1:0] pr1_cause;
  wire [`LVL_XLEN-1:0] pr1_data;
  wire pr1_exc;
  wire pr1_ok;
  wire pr1_tlb;
  wire [`LVL_XLEN-1:0] pr1_tval;
  wire pr1_valid;
  wire [`LVL_WAIT_W-1:0] pr1_wait;
  wire [`LVL_WAKE_ID_W-1:0] pr1_wait_id;
  wire pr0_fwd;
  wire [`LVL_SQ_POS_W-1:0] pr0_fwd_pos;
  wire pr1_fwd;
  wire [`LVL_SQ_POS_W-1:0] pr1_fwd_pos;
  wire [`LVL_SET_W-1:0] psw_set;
  wire [`LVL_MESI_W-1:0] psw_state;
  wire psw_valid;
  wire [`LVL_WAY_W-1:0] psw_way;
  wire [2-1:0] rd_err;
  wire [2*`LVL_LQ_ID_W-1:0] rd_lq_id;
  wire [2*`LVL_OP_W-1:0] rd_op;
  wire [2*`LVL_SQ_POS_W-1:0] rd_pred_pos;
  wire [2-1:0] rd_pred_valid;
  wire [2*`LVL_ROB_W-1:0] rd_rob;
  wire [2*`LVL_SIZE_W-1:0] rd_size;
  wire [2*`LVL_SQ_POS_W-1:0] rd_sq_tail;
  wire [2*`LVL_TID_W-1:0] rd_tid;
  wire [2-1:0] rd_unsigned;
  wire [2-1:0] res_busy;
  wire [2*`LVL_EXC_W-1:0] res_cause;
  wire [2*`LVL_XLEN-1:0] res_data;
  wire [2-1:0] res_exc;
  wire [2*`LVL_ROB_W-1:0] res_rob;
  wire [2*`LVL_TID_W-1:0] res_tid;
  wire [2*`LVL_XLEN-1:0] res_tval;
  wire [2-1:0] res_valid;
  wire [2-1:0] rp_err;
  wire [2*`LVL_PCH_W-1:0] rd_pch;
  wire [2*`LVL_PCH_W-1:0] rp_pch;
  wire [2-1:0] rp_trained;
  wire [2*`LVL_LQ_ID_W-1:0] rp_lq_id;
  wire [2-1:0] rp_next;
  wire [2*`LVL_OP_W-1:0] rp_op;
  wire [2-1:0] rp_pair;
  wire [2*`LVL_SQ_POS_W-1:0] rp_pred_pos;
  wire [2-1:0] rp_pred_valid;
  wire [2*`LVL_ROB_W-1:0] rp_rob;
  wire [2*`LVL_SIZE_W-1:0] rp_size;
  wire [2*`LVL_SQ_POS_W-1:0] rp_sq_tail;
  wire [2*`LVL_TID_W-1:0] rp_tid;
  wire [2-1:0] rp_unsigned;
  wire [2*`LVL_XLEN-1:0] rp_va;
  wire [2-1:0] rp_valid;
  wire [2*`LVL_ROB_W-1:0] rpl_rob;
  wire [2*`LVL_TID_W-1:0] rpl_tid;
  wire [2-1:0] rpl_valid;
  wire [`LVL_EXC_W-1:0] saw_cause;
  wire saw_exc;
  wire saw_last;
  wire [`LVL_MASK_W-1:0] saw_mask;
  wire saw_mmio;
  wire saw_part;
  wire [`LVL_SQ_ID_W-1:0] saw_sq_id;
  wire [`LVL_XLEN-1:0] saw_tval;
  wire saw_valid;
  wire [`LVL_WORD_W-1:0] saw_word;
  wire sc_ok;
  wire [`LVL_LINE_W-1:0] scq_line;
  wire [`LVL_ROB_W-1:0] scq_rob;
  wire [`LVL_TID_W-1:0] scq_tid;
  wire scq_valid;
  wire [`LVL_XLEN-1:0] sdw_data;
  wire [`LVL_SQ_ID_W-1:0] sdw_sq_id;
  wire sdw_valid;
  wire [THREADS*8-1:0] share_cap;
  wire [THREADS*`LVL_SQ_POS_W-1:0] sq_head;
  wire [THREADS*`LVL_SQ_POS_W-1:0] sq_tail;
  wire [THREADS*`LVL_SQ_POS_W-1:0] sq_tail_raw;
  wire [`LVL_OP_W-1:0] sqe_op;
  wire [`LVL_PCH_W-1:0] sqe_pch;
  wire [`LVL_SQ_POS_W-1:0] sqe_pos;
  wire [`LVL_SIZE_W-1:0] sqe_size;
  wire [`LVL_SQ_ID_W-1:0] sqe_sq_id;
  wire [`LVL_TID_W-1:0] sqe_tid;
  wire [`LVL_ROB_W-1:0] sqst_rob;
  wire [`LVL_TID_W-1:0] sqst_tid;
  wire sqst_valid;
  wire [THREADS*`LVL_ROB_W-1:0] squash_rob;
  wire [THREADS-1:0] squash_valid;
  wire [THREADS-1:0] st_err_set;
  wire [`LVL_ROB_W-1:0] started_rob;
  wire [`LVL_TID_W-1:0] started_tid;
  wire started_valid;
  wire [`LVL_EXC_W-1:0] stdone_cause;
  wire stdone_exc;
  wire [`LVL_ROB_W-1:0] stdone_rob;
  wire [`LVL_TID_W-1:0] stdone_tid;
  wire [`LVL_XLEN-1:0] stdone_tval;
  wire stdone_valid;
  wire [2*`LVL_ROB_W-1:0] swk_rob;
  wire [2*`LVL_TID_W-1:0] swk_tid;
  wire [2-1:0] swk_valid;
  wire [3-1:0] t3_gnt;
  wire t3m_pf;
  wire [`LVL_SET_W-1:0] t3m_set;
  wire t3m_valid;
  wire [`LVL_SET_W-1:0] t3p_set;
  wire t3p_valid;
  wire [`LVL_SET_W-1:0] t3q_set;
  wire t3q_valid;
  wire [`LVL_PLRU_W-1:0] t3r_plru;
  wire [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state;
  wire [`LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags;
  wire [3*`LVL_XLEN-1:0] tlbq_base;
  wire [3-1:0] tlbq_kill;
  wire [3*`LVL_OFF_W-1:0] tlbq_offset;
  wire [3-1:0] tlbq_store;
  wire [3*`LVL_TID_W-1:0] tlbq_tid;
  wire [3*`LVL_XLEN-1:0] tlbq_va;
  wire [3-1:0] tlbq_valid;
  wire [3-1:0] tlbr_af;
  wire [3-1:0] tlbr_hit;
  wire [3-1:0] tlbr_miss;
  wire [3-1:0] tlbr_mq_full;
  wire [3*`LVL_PA_W-1:0] tlbr_pa;
  // The store pipe takes no page size.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*`LVL_PGSZ_W-1:0] tlbr_pgsz;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] lqu_trained;
  wire lqu_watch_valid;
  wire [`LVL_WAKE_ID_W-1:0] lqu_watch_id;
  // Pipe 1 ties its watch outputs to zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire pipe1_watch_valid;
  wire [`LVL_WAKE_ID_W-1:0] pipe1_watch_id;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] pf_useful;
  wire [3-1:0] tlbr_pf;
  wire [3*`LVL_WALK_ID_W-1:0] tlbr_walk_id;
  wire [`LVL_PCH_W-1:0] train_ld_pch;
  wire [`LVL_PCH_W-1:0] train_st_pch;
  wire [`LVL_TID_W-1:0] train_tid;
  wire train_valid;
  wire [`LVL_PA_W-1:0] ucr_addr;
  wire ucr_ready;
  wire [`LVL_XLEN-1:0] ucr_rsp_data;
  wire ucr_rsp_error;
  wire ucr_rsp_valid;
  wire [`LVL_SIZE_W-1:0] ucr_size;
  wire ucr_valid;
  wire [`LVL_PA_W-1:0] ucw_addr;
  wire [`LVL_XLEN-1:0] ucw_data;
  wire [`LVL_MASK_W-1:0] ucw_mask;
  wire ucw_ready;
  wire ucw_rsp_error;
  wire ucw_rsp_valid;
  wire [`LVL_SIZE_W-1:0] ucw_size;
  wire ucw_valid;
  wire [`LVL_SET_W-1:0] vic_set;
  wire vic_valid;
  wire [`LVL_WAY_W-1:0] vic_way;
  wire [2*`LVL_PA_W-1:0] vis_addr;
  wire [2*`LVL_XLEN-1:0] vis_data;
  wire [2*`LVL_MASK_W-1:0] vis_mask;
  wire [2*`LVL_TID_W-1:0] vis_tid;
  wire [2-1:0] vis_valid;
  wire [2:0] t3q_valid_all;
  wire [3*`LVL_SET_W-1:0] t3q_set_all;
  wire [THREADS-1:0] perf_squash;
  wire perf_fill;
  wire perf_probe;

  // PREFETCH
  wire [1:0] pft_valid;
  wire [2*`LVL_TID_W-1:0] pft_tid;
  wire [2*`LVL_PCH_W-1:0] pft_pch;
  wire [2*`LVL_XLEN-1:0] pft_va;
  wire [2*(`LVL_PA_W-`LVL_PAGE_OFF_W)-1:0] pft_page;
  wire [2*`LVL_PGSZ_W-1:0] pft_pgsz;
  wire [1:0] pft_alloc;
  wire [THREADS*`LVL_PF_CTRL_W-1:0] csr_pf_ctrl;
  wire [THREADS-1:0] csr_pf_clear;
  wire [`LVL_PF_RSV_W-1:0] csr_pf_reserve;
  wire pfq_valid;
  wire [`LVL_LINE_W-1:0] pfq_line;
  wire pfq_cancel;
  wire [THREADS-1:0] resv_valid;
  wire [THREADS*`LVL_LINE_W-1:0] resv_line;
  wire [`LVL_MAX_THREADS-1:0] resv_valid_all;
  wire [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] resv_line_all;
  wire csr_mmio_write;
  wire [2:0] perf_pf_useful;

  // EVENT BUSES
  wire [2:0] snp_valid;
  wire [3*`LVL_LINE_W-1:0] snp_line;
  wire [3*`LVL_TID_W-1:0] snp_tid;
  wire [2:0] snp_all;
  wire [3:0] wk_valid;
  wire [4*`LVL_WAKE_W-1:0] wk_kind;
  wire [4*`LVL_WAKE_ID_W-1:0] wk_id;
  wire [3:0] wk_err;

  wire miss_snp_valid;
  wire [`LVL_LINE_W-1:0] miss_snp_line;
  wire [`LVL_TID_W-1:0] miss_snp_tid;
  wire miss_snp_all;
  wire miss_wk_valid;
  wire [`LVL_WAKE_W-1:0] miss_wk_kind;
  wire [`LVL_WAKE_ID_W-1:0] miss_wk_id;
  wire miss_wk_err;
  wire dtlb_wk_valid;
  wire [`LVL_WAKE_W-1:0] dtlb_wk_kind;
  wire [`LVL_WAKE_ID_W-1:0] dtlb_wk_id;
  wire dtlb_wk_err;
  wire [1:0] st_wk_valid;
  wire [2*`LVL_WAKE_W-1:0] st_wk_kind;
  wire [2*`LVL_WAKE_ID_W-1:0] st_wk_id;
  wire [1:0] st_wk_err;

  // ERROR PROTECTION WIRES
  wire [2*`LVL_WAYS-1:0] ldt_bad;
  wire [2*`LVL_WAY_W-1:0] dcr_way;
  wire [1:0] dcr_dirty;
  wire [2*`LVL_BANK_HALVES*`LVL_CHECK_W-1:0] dcr_check;
  wire [`LVL_WAYS-1:0] t3r_bad;
  wire [`LVL_HALVES*`LVL_CHECK_W-1:0] drb_check;
  wire [`LVL_HALVES*`LVL_CHECK_W-1:0] drr_check;
  wire [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] fbw_check;
  wire fil_repair;
  wire fil_parity;
  wire [`LVL_TAG_WORD_W-1:0] fil_flip;
  wire [`LVL_TAG_COPIES-1:0] fil_flip_copies;
  wire [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] mrr_check;
  wire [1:0] mr_tag_bad;
  wire own_tag_bad;
  wire [2*`LVL_BANK_HALVES-1:0] lde_valid;
  wire [2*`LVL_BANK_HALVES-1:0] lde_uncorrectable;
  wire [2*`LVL_BANK_HALVES*`LVL_SYND_W-1:0] lde_syndrome;
  wire [2*`LVL_SET_W-1:0] lde_set;
  wire [2*`LVL_WAY_W-1:0] lde_way;
  wire [2*`LVL_BANK_W-1:0] lde_bank;
  wire [1:0] ltr_valid;
  wire [2*`LVL_SET_W-1:0] ltr_set;
  wire [2*`LVL_WAYS-1:0] ltr_ways;
  wire [`LVL_HALVES-1:0] dde_valid;
  wire [`LVL_HALVES-1:0] dde_uncorrectable;
  wire [`LVL_HALVES-1:0] dde_poison;
  wire [`LVL_HALVES*`LVL_SYND_W-1:0] dde_syndrome;
  wire [`LVL_SET_W-1:0] dde_set;
  wire [`LVL_WAY_W-1:0] dde_way;
  wire [`LVL_LINE_W-1:0] dde_line;
  wire [`LVL_READER_W-1:0] dde_reader;
  wire dtr_valid;
  wire [`LVL_SET_W-1:0] dtr_set;
  wire [`LVL_WAYS-1:0] dtr_ways;
  wire [`LVL_READER_W-1:0] dtr_reader;
  wire mnt_valid;
  wire [`LVL_SET_W-1:0] mnt_set;
  wire [`LVL_WAY_W-1:0] mnt_way;
  wire [`LVL_HALF_IDX_W-1:0] mnt_half;
  wire mnt_urgent;
  wire mnt_reserved;
  wire mnd_valid;
  wire [`LVL_MAINT_W-1:0] mnd_action;
  wire [`LVL_SYND_W-1:0] mnd_syndrome;
  wire [`LVL_LINE_W-1:0] mnd_line;
  wire mnd_ready;
  wire [`LVL_BEAT_HALVES-1:0] mde_valid;
  wire [`LVL_BEAT_HALVES-1:0] mde_uncorrectable;
  wire [`LVL_BEAT_HALVES*`LVL_SYND_W-1:0] mde_syndrome;
  wire [`LVL_SET_W-1:0] mde_set;
  wire [`LVL_WAY_W-1:0] mde_way;
  wire mde_part;
  wire [`LVL_READER_W-1:0] mde_reader;
  wire mde_request;
  wire mtr_valid;
  wire [`LVL_SET_W-1:0] mtr_set;
  wire [`LVL_WAYS-1:0] mtr_ways;
  wire [`LVL_READER_W-1:0] mtr_reader;
  wire rtr_next;
  wire rtr_valid;
  wire [`LVL_SET_W-1:0] rtr_set;
  wire [`LVL_WAY_W-1:0] rtr_way;
  wire rtr_gnt;
  wire [`LVL_TAG_COPIES*`LVL_TAG_WORD_W-1:0] rtr_words;
  wire [`LVL_MESI_W-1:0] rtr_state;
  wire rtw_valid;
  wire [`LVL_SET_W-1:0] rtw_set;
  wire [`LVL_WAY_W-1:0] rtw_way;
  wire [`LVL_TAG_W-1:0] rtw_tag;
  wire rtw_ready;
  wire rtw_dropped;
  wire evq_valid;
  wire evq_drop;
  wire [`LVL_SET_W-1:0] evq_set;
  wire [`LVL_WAY_W-1:0] evq_way;
  wire [`LVL_LINE_W-1:0] evq_line;
  wire evq_ready;
  wire [`LVL_KEEP_SLOTS-1:0] keep_valid;
  wire [`LVL_KEEP_SLOTS*`LVL_SET_W-1:0] keep_set;
  wire [`LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way;
  wire [`LVL_WAY_SLOTS-1:0] way_disable;
  wire [`LVL_END_W-1:0] ras_end;
  wire rev_valid;
  wire [`LVL_KIND_W-1:0] rev_kind;
  wire [`LVL_READER_W-1:0] rev_reader;
  wire [`LVL_SET_W-1:0] rev_set;
  wire [`LVL_WAY_W-1:0] rev_way;
  wire [`LVL_HALF_IDX_W-1:0] rev_half;
  wire [`LVL_SYND_W-1:0] rev_syndrome;
  wire [`LVL_TAG_COPIES-1:0] rev_copies;
  wire [`LVL_KINDS-1:0] rev_kinds;
  wire rev_overflow;
  wire [`LVL_EVENTS_W-1:0] rev_ce_count;
  wire [`LVL_EVENTS_W-1:0] rev_ue_count;
  wire inj_armed;
  wire inj_tag;
  wire [`LVL_HALF_IDX_W-1:0] inj_half;
  wire [`LVL_INJECT_COPY_W-1:0] inj_copy;
  wire [`LVL_TAG_WORD_W-1:0] inj_mask;
  wire inj_taken;

  // Slot 0 is miss handling, slots 1 and 2 are the L1D writes of the trace.
  assign snp_valid = {vis_valid, miss_snp_valid};
  assign snp_line = {vis_addr[2*`LVL_PA_W-1:`LVL_PA_W+`LVL_LINE_OFF_W],
                     vis_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W], miss_snp_line};
  assign snp_tid = {vis_tid, miss_snp_tid};
  assign snp_all = {2'b00, miss_snp_all};

  assign wk_valid = {st_wk_valid, dtlb_wk_valid, miss_wk_valid};
  assign wk_kind = {st_wk_kind, dtlb_wk_kind, miss_wk_kind};
  assign wk_id = {st_wk_id, dtlb_wk_id, miss_wk_id};
  assign wk_err = {st_wk_err, dtlb_wk_err, miss_wk_err};

  // STORE-VISIBILITY TRACE
  assign m_vis_valid = vis_valid;
  assign m_vis_tid = vis_tid;
  assign m_vis_addr = vis_addr;
  assign m_vis_mask = vis_mask;
  assign m_vis_data = vis_data;

  // THIRD TAG COPY REQUESTERS
  assign t3q_valid_all = {t3m_valid, t3q_valid, t3p_valid};
  assign t3q_set_all = {t3m_set, t3q_set, t3p_set};

  // PREFETCH
  // The miss pipe sees the reservations of four threads, those of absent
  // threads held clear.
  generate
    if (THREADS < `LVL_MAX_THREADS) begin : g_resv_pad
      assign resv_valid_all = {{(`LVL_MAX_THREADS - THREADS) {1'b0}}, resv_valid};
      assign resv_line_all = {{((`LVL_MAX_THREADS - THREADS) * `LVL_LINE_W) {1'b0}}, resv_line};
    end else begin : g_resv_all
      assign resv_valid_all = resv_valid;
      assign resv_line_all = resv_line;
    end
  endgenerate

  assign perf_pf_useful = {1'b0, pf_useful} + {1'b0, pfq_useful};

  // PERFORMANCE EVENTS
  reg [THREADS-1:0] squash_seen_reg;

  always @(posedge clk) begin
    if (rst) begin
      squash_seen_reg <= {THREADS{1'b0}};
    end else begin
      squash_seen_reg <= squash_valid;
    end
  end

  assign perf_squash = squash_valid & ~squash_seen_reg;
  assign perf_fill = fil_valid & fil_tag_we & ~fil_repair;
  assign perf_probe = s_l2prb_valid;

  lvl_core_if #(
      .THREADS(THREADS)
  ) u_core_if (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(s_disp_valid),
      .s_disp_tid(s_disp_tid),
      .s_disp_op(s_disp_op),
      .s_disp_size(s_disp_size),
      .s_disp_unsigned(s_disp_unsigned),
      .s_disp_amo(s_disp_amo),
      .s_disp_rob(s_disp_rob),
      .s_disp_pch(s_disp_pch),
      .m_disp_lq_id(m_disp_lq_id),
      .m_disp_sq_id(m_disp_sq_id),
      .m_disp_valid(disp_valid),
      .m_disp_tid(disp_tid),
      .m_disp_op(disp_op),
      .m_disp_size(disp_size),
      .m_disp_unsigned(disp_unsigned),
      .m_disp_amo(disp_amo),
      .m_disp_rob(disp_rob),
      .m_disp_pch(disp_pch),
      .s_alloc_lq_id(alloc_lq_id),
      .s_alloc_sq_id(alloc_sq_id),
      .s_rp_next(rp_next),
      .s_rtr_next(rtr_next),
      .m_ld_ready(m_ld_ready),
      .s_res_valid(res_valid),
      .s_res_tid(res_tid),
      .s_res_rob(res_rob),
      .s_res_data(res_data),
      .s_res_exc(res_exc),
      .s_res_cause(res_cause),
      .s_res_tval(res_tval),
      .s_res_busy(res_busy),
      .s_ares_valid(ares_valid),
      .s_ares_tid(ares_tid),
      .s_ares_rob(ares_rob),
      .s_ares_data(ares_data),
      .s_ares_exc(ares_exc),
      .s_ares_cause(ares_cause),
      .s_ares_tval(ares_tval),
      .m_ares_ready(ares_ready),
      .m_ldres_valid(m_ldres_valid),
      .m_ldres_tid(m_ldres_tid),
      .m_ldres_rob(m_ldres_rob),
      .m_ldres_data(m_ldres_data),
      .m_ldres_exc(m_ldres_exc),
      .m_ldres_cause(m_ldres_cause),
      .m_ldres_tval(m_ldres_tval),
      .s_swk_valid(swk_valid),
      .s_swk_tid(swk_tid),
      .s_swk_rob(swk_rob),
      .s_rpl_valid(rpl_valid),
      .s_rpl_tid(rpl_tid),
      .s_rpl_rob(rpl_rob),
      .m_wake_valid(m_wake_valid),
      .m_wake_tid(m_wake_tid),
      .m_wake_rob(m_wake_rob),
      .m_replay_valid(m_replay_valid),
      .m_replay_tid(m_replay_tid),
      .m_replay_rob(m_replay_rob),
      .s_stdone_valid(stdone_valid),
      .s_stdone_tid(stdone_tid),
      .s_stdone_rob(stdone_rob),
      .s_stdone_exc(stdone_exc),
      .s_stdone_cause(stdone_cause),
      .s_stdone_tval(stdone_tval),
      .m_stdone_valid(m_stdone_valid),
      .m_stdone_tid(m_stdone_tid),
      .m_stdone_rob(m_stdone_rob),
      .m_stdone_exc(m_stdone_exc),
      .m_stdone_cause(m_stdone_cause),
      .m_stdone_tval(m_stdone_tval),
      .s_squash_valid(squash_valid),
      .s_squash_rob(squash_rob),
      .m_squash_valid(m_squash_valid),
      .m_squash_rob(m_squash_rob),
      .s_started_valid(started_valid),
      .s_started_tid(started_tid),
      .s_started_rob(started_rob),
      .m_started_valid(m_started_valid),
      .m_started_tid(m_started_tid),
      .m_started_rob(m_started_rob),
      .s_commit_valid(s_commit_valid),
      .s_commit_tid(s_commit_tid),
      .s_commit_lq_valid(s_commit_lq_valid),
      .s_commit_lq_id(s_commit_lq_id),
      .s_commit_sq_count(s_commit_sq_count),
      .m_commit_valid(commit_valid),
      .m_commit_tid(commit_tid),
      .m_commit_lq_valid(commit_lq_valid),
      .m_commit_lq_id(commit_lq_id),
      .m_commit_sq_count(commit_sq_count),
      .s_flush_valid(s_flush_valid),
      .s_flush_tid(s_flush_tid),
      .s_flush_rob(s_flush_rob),
      .m_flush_valid(flush_valid),
      .m_flush_tid(flush_tid),
      .m_flush_rob(flush_rob)
  );

  lvl_alloc #(
      .THREADS(THREADS),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_alloc (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_tid(disp_tid),
      .s_disp_op(disp_op),
      .s_sq_head(sq_head),
      .s_sq_tail(sq_tail),
      .s_sq_tail_raw(sq_tail_raw),
      .s_lq_free_mask(lq_free_mask),
      .s_share_cap(share_cap),
      .s_active(s_active),
      .m_alloc_lq_id(alloc_lq_id),
      .m_alloc_sq_id(alloc_sq_id),
      .m_alloc_sq_tail(alloc_sq_tail),
      .m_disp_ready(m_disp_ready),
      .m_alloc_lq_count(alloc_lq_count),
      .m_alloc_refused(alloc_refused),
      .m_alloc_sq_part_base(alloc_sq_part_base),
      .m_alloc_sq_part_size(alloc_sq_part_size),
      .m_alloc_sq_part_end(alloc_sq_part_end),
      .m_alloc_sq_part_upd(alloc_sq_part_upd),
      .m_alloc_sq_parts(alloc_sq_parts)
  );

  lvl_share_ctrl #(
      .THREADS(THREADS),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_share_ctrl (
      .clk(clk),
      .rst(rst),
      .s_alloc_lq_count(alloc_lq_count),
      .s_alloc_refused(alloc_refused),
      .s_lq_miss_wait(lq_miss_wait),
      .s_active(s_active),
      .s_csr_share_thresh(csr_share_thresh),
      .m_share_cap(share_cap)
  );

  lvl_ld_pipe #(
      .PIPE(0)
  ) u_ld_pipe0 (
      .clk(clk),
      .rst(rst),
      .s_ld_valid(s_ld_valid[0]),
      .s_ld_lq_id(s_ld_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_ld_base(s_ld_base[0*`LVL_XLEN +: `LVL_XLEN]),
      .s_ld_offset(s_ld_offset[0*`LVL_OFF_W +: `LVL_OFF_W]),
      .m_rd_lq_id(rd_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_rd_tid(rd_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .s_rd_rob(rd_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .s_rd_op(rd_op[0*`LVL_OP_W +: `LVL_OP_W]),
      .s_rd_size(rd_size[0*`LVL_SIZE_W +: `LVL_SIZE_W]),
      .s_rd_unsigned(rd_unsigned[0]),
      .s_rd_sq_tail(rd_sq_tail[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rd_pred_valid(rd_pred_valid[0]),
      .s_rd_pred_pos(rd_pred_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rd_err(rd_err[0]),
      .s_rd_pch(rd_pch[0*`LVL_PCH_W +: `LVL_PCH_W]),
      .s_rp_valid(rp_valid[0]),
      .s_rp_lq_id(rp_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_rp_va(rp_va[0*`LVL_XLEN +: `LVL_XLEN]),
      .s_rp_pair(rp_pair[0]),
      .s_rp_tid(rp_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .s_rp_rob(rp_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .s_rp_op(rp_op[0*`LVL_OP_W +: `LVL_OP_W]),
      .s_rp_size(rp_size[0*`LVL_SIZE_W +: `LVL_SIZE_W]),
      .s_rp_unsigned(rp_unsigned[0]),
      .s_rp_sq_tail(rp_sq_tail[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rp_pred_valid(rp_pred_valid[0]),
      .s_rp_pred_pos(rp_pred_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rp_err(rp_err[0]),
      .s_rp_pch(rp_pch[0*`LVL_PCH_W +: `LVL_PCH_W]),
      .s_rp_trained(rp_trained[0]),
      .m_tlbq_valid(tlbq_valid[0]),
      .m_tlbq_tid(tlbq_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_tlbq_base(tlbq_base[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_offset(tlbq_offset[0*`LVL_OFF_W +: `LVL_OFF_W]),
      .m_tlbq_va(tlbq_va[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_store(tlbq_store[0]),
      .m_tlbq_kill(tlbq_kill[0]),
      .s_tlbr_hit(tlbr_hit[0]),
      .s_tlbr_pa(tlbr_pa[0*`LVL_PA_W +: `LVL_PA_W]),
      .s_tlbr_pgsz(tlbr_pgsz[0*`LVL_PGSZ_W +: `LVL_PGSZ_W]),
      .s_tlbr_miss(tlbr_miss[0]),
      .s_tlbr_walk_id(tlbr_walk_id[0*`LVL_WALK_ID_W +: `LVL_WALK_ID_W]),
      .s_tlbr_mq_full(tlbr_mq_full[0]),
      .s_tlbr_pf(tlbr_pf[0]),
      .s_tlbr_af(tlbr_af[0]),
      .m_fwdq_valid(fwdq_valid[0]),
      .m_fwdq_tid(fwdq_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_fwdq_idx(fwdq_idx[0*`LVL_VADDR_IDX_W +: `LVL_VADDR_IDX_W]),
      .m_fwdq_mask(fwdq_mask[0*`LVL_MASK_W +: `LVL_MASK_W]),
      .m_fwdq_tail(fwdq_tail[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_fwdq_pred_valid(fwdq_pred_valid[0]),
      .m_fwdq_pred_pos(fwdq_pred_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_fwdq_pa_hi(fwdq_pa_hi[0*`LVL_TAG_W +: `LVL_TAG_W]),
      .m_fwdq_kill(fwdq_kill[0]),
      .s_fwdr_hit(fwdr_hit[0]),
      .s_fwdr_data(fwdr_data[0*`LVL_XLEN +: `LVL_XLEN]),
      .s_fwdr_mask(fwdr_mask[0*`LVL_MASK_W +: `LVL_MASK_W]),
      .s_fwdr_pos(fwdr_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_fwdr_wait_data(fwdr_wait_data[0]),
      .s_fwdr_wait_drain(fwdr_wait_drain[0]),
      .s_fwdr_pred_wait(fwdr_pred_wait[0]),
      .s_fwdr_wait_pos(fwdr_wait_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_dcq_valid(dcq_valid[0]),
      .m_dcq_set(dcq_set[0*`LVL_SET_W +: `LVL_SET_W]),
      .m_dcq_bank(dcq_bank[0*`LVL_BANK_W +: `LVL_BANK_W]),
      .m_dcq_halves(dcq_halves[0*2 +: 2]),
      .m_dcq_word_va(dcq_word_va[0*`LVL_VADDR_IDX_W +: `LVL_VADDR_IDX_W]),
      .m_dcq_tag(dcq_tag[0*`LVL_TAG_W +: `LVL_TAG_W]),
      .s_dcr_gnt(dcr_gnt[0]),
      .s_dcr_hit(dcr_hit[0]),
      .s_dcr_rpl(dcr_rpl[0]),
      .s_dcr_data(dcr_data[0*`LVL_XLEN +: `LVL_XLEN]),
      .s_dcr_bad(ldt_bad[0*`LVL_WAYS +: `LVL_WAYS]),
      .s_dcr_way(dcr_way[0*`LVL_WAY_W +: `LVL_WAY_W]),
      .s_dcr_dirty(dcr_dirty[0]),
      .s_dcr_check(dcr_check[0*`LVL_BANK_HALVES*`LVL_CHECK_W +: `LVL_BANK_HALVES*`LVL_CHECK_W]),
      .m_mq_valid(mq_valid[0]),
      .m_mq_line(mq_line[0*`LVL_LINE_W +: `LVL_LINE_W]),
      .m_mq_set(mq_set[0*`LVL_SET_W +: `LVL_SET_W]),
      .m_mq_lq_id(mq_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_mq_tid(mq_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .s_mr_status(mr_status[0*2 +: 2]),
      .s_mr_id(mr_id[0*`LVL_MSHR_ID_W +: `LVL_MSHR_ID_W]),
      .s_mr_tag_bad(mr_tag_bad[0]),
      .m_lqw_valid(lqw_valid[0]),
      .m_lqw_lq_id(lqw_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_lqw_part(lqw_part[0]),
      .m_lqw_word(lqw_word[0*`LVL_WORD_W +: `LVL_WORD_W]),
      .m_lqw_mask(lqw_mask[0*`LVL_MASK_W +: `LVL_MASK_W]),
      .m_lqw_va(lqw_va[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_lqu_valid(lqu_valid[0]),
      .m_lqu_lq_id(lqu_lq_id[0*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_lqu_wait(lqu_wait[0*`LVL_WAIT_W +: `LVL_WAIT_W]),
      .m_lqu_wait_id(lqu_wait_id[0*`LVL_WAKE_ID_W +: `LVL_WAKE_ID_W]),
      .m_lqu_fwd_valid(lqu_fwd_valid[0]),
      .m_lqu_fwd_pos(lqu_fwd_pos[0*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_lqu_exc(lqu_exc[0]),
      .m_lqu_fwd_only(lqu_fwd_only[0]),
      .m_lqu_trained(lqu_trained[0]),
      .m_lqu_watch_valid(lqu_watch_valid),
      .m_lqu_watch_id(lqu_watch_id),
      .m_res_valid(res_valid[0]),
      .m_res_tid(res_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_res_rob(res_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_res_data(res_data[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_res_exc(res_exc[0]),
      .m_res_cause(res_cause[0*`LVL_EXC_W +: `LVL_EXC_W]),
      .m_res_tval(res_tval[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_res_busy(res_busy[0]),
      .m_swk_valid(swk_valid[0]),
      .m_swk_tid(swk_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_swk_rob(swk_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_rpl_valid(rpl_valid[0]),
      .m_rpl_tid(rpl_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_rpl_rob(rpl_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_lr_valid(lr_valid[0]),
      .m_lr_tid(lr_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_lr_rob(lr_rob[0*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_lr_line(lr_line[0*`LVL_LINE_W +: `LVL_LINE_W]),
      .m_pft_valid(pft_valid[0]),
      .m_pft_tid(pft_tid[0*`LVL_TID_W +: `LVL_TID_W]),
      .m_pft_pch(pft_pch[0*`LVL_PCH_W +: `LVL_PCH_W]),
      .m_pft_va(pft_va[0*`LVL_XLEN +: `LVL_XLEN]),
      .m_pft_page(pft_page[0*(`LVL_PA_W-12) +: `LVL_PA_W-12]),
      .m_pft_pgsz(pft_pgsz[0*`LVL_PGSZ_W +: `LVL_PGSZ_W]),
      .m_pft_alloc(pft_alloc[0]),
      .m_pr_valid(pr0_valid),
      .m_pr_data(pr0_data),
      .m_pr_ok(pr0_ok),
      .m_pr_exc(pr0_exc),
      .m_pr_tlb(pr0_tlb),
      .m_pr_wait(pr0_wait),
      .m_pr_wait_id(pr0_wait_id),
      .m_pr_cause(pr0_cause),
      .m_pr_tval(pr0_tval),
      .m_pr_fwd(pr0_fwd),
      .m_pr_fwd_pos(pr0_fwd_pos),
      .s_pr_valid(pr1_valid),
      .s_pr_data(pr1_data),
      .s_pr_ok(pr1_ok),
      .s_pr_exc(pr1_exc),
      .s_pr_tlb(pr1_tlb),
      .s_pr_wait(pr1_wait),
      .s_pr_wait_id(pr1_wait_id),
      .s_pr_cause(pr1_cause),
      .s_pr_tval(pr1_tval),
      .s_pr_fwd(pr1_fwd),
      .s_pr_fwd_pos(pr1_fwd_pos),
      .s_chk_valid(chk_valid),
      .s_chk_tid(chk_tid),
      .s_chk_sq_pos(chk_sq_pos),
      .s_chk_word(chk_word),
      .s_chk_mask(chk_mask),
      .s_snp_valid(snp_valid),
      .s_snp_line(snp_line),
      .s_snp_tid(snp_tid),
      .s_snp_all(snp_all),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_wk_err(wk_err),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_ras_end(ras_end),
      .m_lde_valid(lde_valid[0*`LVL_BANK_HALVES +: `LVL_BANK_HALVES]),
      .m_lde_uncorrectable(lde_uncorrectable[0*`LVL_BANK_HALVES +: `LVL_BANK_HALVES]),
      .m_lde_syndrome(lde_syndrome[0*`LVL_BANK_HALVES*`LVL_SYND_W +: `LVL_BANK_HALVES*`LVL_SYND_W]),
      .m_lde_set(lde_set[0*`LVL_SET_W +: `LVL_SET_W]),
      .m_lde_way(lde_way[0*`LVL_WAY_W +: `LVL_WAY_W]),
      .m_lde_bank(lde_bank[0*`LVL_BANK_W +: `LVL_BANK_W]),
      .m_ltr_valid(ltr_valid[0]),
      .m_ltr_set(ltr_set[0*`LVL_SET_W +: `LVL_SET_W]),
      .m_ltr_ways(ltr_ways[0*`LVL_WAYS +: `LVL_WAYS]),
      .s_csr_mmio_base(csr_mmio_base),
      .s_csr_mmio_mask(csr_mmio_mask),
      .s_csr_mmio_en(csr_mmio_en)
  );

  lvl_ld_pipe #(
      .PIPE(1)
  ) u_ld_pipe1 (
      .clk(clk),
      .rst(rst),
      .s_ld_valid(s_ld_valid[1]),
      .s_ld_lq_id(s_ld_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_ld_base(s_ld_base[1*`LVL_XLEN +: `LVL_XLEN]),
      .s_ld_offset(s_ld_offset[1*`LVL_OFF_W +: `LVL_OFF_W]),
      .m_rd_lq_id(rd_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_rd_tid(rd_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .s_rd_rob(rd_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .s_rd_op(rd_op[1*`LVL_OP_W +: `LVL_OP_W]),
      .s_rd_size(rd_size[1*`LVL_SIZE_W +: `LVL_SIZE_W]),
      .s_rd_unsigned(rd_unsigned[1]),
      .s_rd_sq_tail(rd_sq_tail[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rd_pred_valid(rd_pred_valid[1]),
      .s_rd_pred_pos(rd_pred_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rd_err(rd_err[1]),
      .s_rd_pch(rd_pch[1*`LVL_PCH_W +: `LVL_PCH_W]),
      .s_rp_valid(rp_valid[1]),
      .s_rp_lq_id(rp_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .s_rp_va(rp_va[1*`LVL_XLEN +: `LVL_XLEN]),
      .s_rp_pair(rp_pair[1]),
      .s_rp_tid(rp_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .s_rp_rob(rp_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .s_rp_op(rp_op[1*`LVL_OP_W +: `LVL_OP_W]),
      .s_rp_size(rp_size[1*`LVL_SIZE_W +: `LVL_SIZE_W]),
      .s_rp_unsigned(rp_unsigned[1]),
      .s_rp_sq_tail(rp_sq_tail[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rp_pred_valid(rp_pred_valid[1]),
      .s_rp_pred_pos(rp_pred_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_rp_err(rp_err[1]),
      .s_rp_pch(rp_pch[1*`LVL_PCH_W +: `LVL_PCH_W]),
      .s_rp_trained(rp_trained[1]),
      .m_tlbq_valid(tlbq_valid[1]),
      .m_tlbq_tid(tlbq_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_tlbq_base(tlbq_base[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_offset(tlbq_offset[1*`LVL_OFF_W +: `LVL_OFF_W]),
      .m_tlbq_va(tlbq_va[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_store(tlbq_store[1]),
      .m_tlbq_kill(tlbq_kill[1]),
      .s_tlbr_hit(tlbr_hit[1]),
      .s_tlbr_pa(tlbr_pa[1*`LVL_PA_W +: `LVL_PA_W]),
      .s_tlbr_pgsz(tlbr_pgsz[1*`LVL_PGSZ_W +: `LVL_PGSZ_W]),
      .s_tlbr_miss(tlbr_miss[1]),
      .s_tlbr_walk_id(tlbr_walk_id[1*`LVL_WALK_ID_W +: `LVL_WALK_ID_W]),
      .s_tlbr_mq_full(tlbr_mq_full[1]),
      .s_tlbr_pf(tlbr_pf[1]),
      .s_tlbr_af(tlbr_af[1]),
      .m_fwdq_valid(fwdq_valid[1]),
      .m_fwdq_tid(fwdq_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_fwdq_idx(fwdq_idx[1*`LVL_VADDR_IDX_W +: `LVL_VADDR_IDX_W]),
      .m_fwdq_mask(fwdq_mask[1*`LVL_MASK_W +: `LVL_MASK_W]),
      .m_fwdq_tail(fwdq_tail[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_fwdq_pred_valid(fwdq_pred_valid[1]),
      .m_fwdq_pred_pos(fwdq_pred_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_fwdq_pa_hi(fwdq_pa_hi[1*`LVL_TAG_W +: `LVL_TAG_W]),
      .m_fwdq_kill(fwdq_kill[1]),
      .s_fwdr_hit(fwdr_hit[1]),
      .s_fwdr_data(fwdr_data[1*`LVL_XLEN +: `LVL_XLEN]),
      .s_fwdr_mask(fwdr_mask[1*`LVL_MASK_W +: `LVL_MASK_W]),
      .s_fwdr_pos(fwdr_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .s_fwdr_wait_data(fwdr_wait_data[1]),
      .s_fwdr_wait_drain(fwdr_wait_drain[1]),
      .s_fwdr_pred_wait(fwdr_pred_wait[1]),
      .s_fwdr_wait_pos(fwdr_wait_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_dcq_valid(dcq_valid[1]),
      .m_dcq_set(dcq_set[1*`LVL_SET_W +: `LVL_SET_W]),
      .m_dcq_bank(dcq_bank[1*`LVL_BANK_W +: `LVL_BANK_W]),
      .m_dcq_halves(dcq_halves[1*2 +: 2]),
      .m_dcq_word_va(dcq_word_va[1*`LVL_VADDR_IDX_W +: `LVL_VADDR_IDX_W]),
      .m_dcq_tag(dcq_tag[1*`LVL_TAG_W +: `LVL_TAG_W]),
      .s_dcr_gnt(dcr_gnt[1]),
      .s_dcr_hit(dcr_hit[1]),
      .s_dcr_rpl(dcr_rpl[1]),
      .s_dcr_data(dcr_data[1*`LVL_XLEN +: `LVL_XLEN]),
      .s_dcr_bad(ldt_bad[1*`LVL_WAYS +: `LVL_WAYS]),
      .s_dcr_way(dcr_way[1*`LVL_WAY_W +: `LVL_WAY_W]),
      .s_dcr_dirty(dcr_dirty[1]),
      .s_dcr_check(dcr_check[1*`LVL_BANK_HALVES*`LVL_CHECK_W +: `LVL_BANK_HALVES*`LVL_CHECK_W]),
      .m_mq_valid(mq_valid[1]),
      .m_mq_line(mq_line[1*`LVL_LINE_W +: `LVL_LINE_W]),
      .m_mq_set(mq_set[1*`LVL_SET_W +: `LVL_SET_W]),
      .m_mq_lq_id(mq_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_mq_tid(mq_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .s_mr_status(mr_status[1*2 +: 2]),
      .s_mr_id(mr_id[1*`LVL_MSHR_ID_W +: `LVL_MSHR_ID_W]),
      .s_mr_tag_bad(mr_tag_bad[1]),
      .m_lqw_valid(lqw_valid[1]),
      .m_lqw_lq_id(lqw_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_lqw_part(lqw_part[1]),
      .m_lqw_word(lqw_word[1*`LVL_WORD_W +: `LVL_WORD_W]),
      .m_lqw_mask(lqw_mask[1*`LVL_MASK_W +: `LVL_MASK_W]),
      .m_lqw_va(lqw_va[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_lqu_valid(lqu_valid[1]),
      .m_lqu_lq_id(lqu_lq_id[1*`LVL_LQ_ID_W +: `LVL_LQ_ID_W]),
      .m_lqu_wait(lqu_wait[1*`LVL_WAIT_W +: `LVL_WAIT_W]),
      .m_lqu_wait_id(lqu_wait_id[1*`LVL_WAKE_ID_W +: `LVL_WAKE_ID_W]),
      .m_lqu_fwd_valid(lqu_fwd_valid[1]),
      .m_lqu_fwd_pos(lqu_fwd_pos[1*`LVL_SQ_POS_W +: `LVL_SQ_POS_W]),
      .m_lqu_exc(lqu_exc[1]),
      .m_lqu_fwd_only(lqu_fwd_only[1]),
      .m_lqu_trained(lqu_trained[1]),
      .m_lqu_watch_valid(pipe1_watch_valid),
      .m_lqu_watch_id(pipe1_watch_id),
      .m_res_valid(res_valid[1]),
      .m_res_tid(res_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_res_rob(res_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_res_data(res_data[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_res_exc(res_exc[1]),
      .m_res_cause(res_cause[1*`LVL_EXC_W +: `LVL_EXC_W]),
      .m_res_tval(res_tval[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_res_busy(res_busy[1]),
      .m_swk_valid(swk_valid[1]),
      .m_swk_tid(swk_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_swk_rob(swk_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_rpl_valid(rpl_valid[1]),
      .m_rpl_tid(rpl_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_rpl_rob(rpl_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_lr_valid(lr_valid[1]),
      .m_lr_tid(lr_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_lr_rob(lr_rob[1*`LVL_ROB_W +: `LVL_ROB_W]),
      .m_lr_line(lr_line[1*`LVL_LINE_W +: `LVL_LINE_W]),
      .m_pft_valid(pft_valid[1]),
      .m_pft_tid(pft_tid[1*`LVL_TID_W +: `LVL_TID_W]),
      .m_pft_pch(pft_pch[1*`LVL_PCH_W +: `LVL_PCH_W]),
      .m_pft_va(pft_va[1*`LVL_XLEN +: `LVL_XLEN]),
      .m_pft_page(pft_page[1*(`LVL_PA_W-12) +: `LVL_PA_W-12]),
      .m_pft_pgsz(pft_pgsz[1*`LVL_PGSZ_W +: `LVL_PGSZ_W]),
      .m_pft_alloc(pft_alloc[1]),
      .m_pr_valid(pr1_valid),
      .m_pr_data(pr1_data),
      .m_pr_ok(pr1_ok),
      .m_pr_exc(pr1_exc),
      .m_pr_tlb(pr1_tlb),
      .m_pr_wait(pr1_wait),
      .m_pr_wait_id(pr1_wait_id),
      .m_pr_cause(pr1_cause),
      .m_pr_tval(pr1_tval),
      .m_pr_fwd(pr1_fwd),
      .m_pr_fwd_pos(pr1_fwd_pos),
      .s_pr_valid(pr0_valid),
      .s_pr_data(pr0_data),
      .s_pr_ok(pr0_ok),
      .s_pr_exc(pr0_exc),
      .s_pr_tlb(pr0_tlb),
      .s_pr_wait(pr0_wait),
      .s_pr_wait_id(pr0_wait_id),
      .s_pr_cause(pr0_cause),
      .s_pr_tval(pr0_tval),
      .s_pr_fwd(pr0_fwd),
      .s_pr_fwd_pos(pr0_fwd_pos),
      .s_chk_valid(chk_valid),
      .s_chk_tid(chk_tid),
      .s_chk_sq_pos(chk_sq_pos),
      .s_chk_word(chk_word),
      .s_chk_mask(chk_mask),
      .s_snp_valid(snp_valid),
      .s_snp_line(snp_line),
      .s_snp_tid(snp_tid),
      .s_snp_all(snp_all),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_wk_err(wk_err),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_ras_end(ras_end),
      .m_lde_valid(lde_valid[1*`LVL_BANK_HALVES +: `LVL_BANK_HALVES]),
      .m_lde_uncorrectable(lde_uncorrectable[1*`LVL_BANK_HALVES +: `LVL_BANK_HALVES]),
      .m_lde_syndrome(lde_syndrome[1*`LVL_BANK_HALVES*`LVL_SYND_W +: `LVL_BANK_HALVES*`LVL_SYND_W]),
      .m_lde_set(lde_set[1*`LVL_SET_W +: `LVL_SET_W]),
      .m_lde_way(lde_way[1*`LVL_WAY_W +: `LVL_WAY_W]),
      .m_lde_bank(lde_bank[1*`LVL_BANK_W +: `LVL_BANK_W]),
      .m_ltr_valid(ltr_valid[1]),
      .m_ltr_set(ltr_set[1*`LVL_SET_W +: `LVL_SET_W]),
      .m_ltr_ways(ltr_ways[1*`LVL_WAYS +: `LVL_WAYS]),
      .s_csr_mmio_base(csr_mmio_base),
      .s_csr_mmio_mask(csr_mmio_mask),
      .s_csr_mmio_en(csr_mmio_en)
  );

  lvl_st_pipe #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_st_pipe (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_op(disp_op),
      .s_disp_rob(disp_rob),
      .s_alloc_sq_id(alloc_sq_id),
      .s_alloc_sq_tail(alloc_sq_tail),
      .s_sta_valid(s_sta_valid),
      .s_sta_sq_id(s_sta_sq_id),
      .s_sta_base(s_sta_base),
      .s_sta_offset(s_sta_offset),
      .m_sta_ready(m_sta_ready),
      .s_std_valid(s_std_valid),
      .s_std_sq_id(s_std_sq_id),
      .s_std_data(s_std_data),
      .m_std_ready(m_std_ready),
      .m_sqe_sq_id(sqe_sq_id),
      .s_sqe_tid(sqe_tid),
      .s_sqe_pos(sqe_pos),
      .s_sqe_op(sqe_op),
      .s_sqe_size(sqe_size),
      .s_sqe_pch(sqe_pch),
      .m_tlbq_valid(tlbq_valid[2]),
      .m_tlbq_tid(tlbq_tid[2*`LVL_TID_W +: `LVL_TID_W]),
      .m_tlbq_base(tlbq_base[2*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_offset(tlbq_offset[2*`LVL_OFF_W +: `LVL_OFF_W]),
      .m_tlbq_va(tlbq_va[2*`LVL_XLEN +: `LVL_XLEN]),
      .m_tlbq_store(tlbq_store[2]),
      .m_tlbq_kill(tlbq_kill[2]),
      .s_tlbr_hit(tlbr_hit[2]),
      .s_tlbr_pa(tlbr_pa[2*`LVL_PA_W +: `LVL_PA_W]),
      .s_tlbr_miss(tlbr_miss[2]),
      .s_tlbr_walk_id(tlbr_walk_id[2*`LVL_WALK_ID_W +: `LVL_WALK_ID_W]),
      .s_tlbr_mq_full(tlbr_mq_full[2]),
      .s_tlbr_pf(tlbr_pf[2]),
      .s_tlbr_af(tlbr_af[2]),
      .m_saw_valid(saw_valid),
      .m_saw_sq_id(saw_sq_id),
      .m_saw_part(saw_part),
      .m_saw_word(saw_word),
      .m_saw_mask(saw_mask),
      .m_saw_mmio(saw_mmio),
      .m_saw_exc(saw_exc),
      .m_saw_cause(saw_cause),
      .m_saw_tval(saw_tval),
      .m_saw_last(saw_last),
      .m_chk_valid(chk_valid),
      .m_chk_tid(chk_tid),
      .m_chk_sq_pos(chk_sq_pos),
      .m_chk_word(chk_word),
      .m_chk_mask(chk_mask),
      .m_chk_pch(chk_pch),
      .m_pf_valid(pf_valid),
      .m_pf_line(pf_line),
      .m_sdw_valid(sdw_valid),
      .m_sdw_sq_id(sdw_sq_id),
      .m_sdw_data(sdw_data),
      .m_wk_valid(st_wk_valid),
      .m_wk_kind(st_wk_kind),
      .m_wk_id(st_wk_id),
      .m_wk_err(st_wk_err),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_csr_mmio_base(csr_mmio_base),
      .s_csr_mmio_mask(csr_mmio_mask),
      .s_csr_mmio_en(csr_mmio_en)
  );

  lvl_dtlb #(
      .THREADS(THREADS)
  ) u_dtlb (
      .clk(clk),
      .rst(rst),
      .s_tlbq_valid(tlbq_valid),
      .s_tlbq_tid(tlbq_tid),
      .s_tlbq_base(tlbq_base),
      .s_tlbq_offset(tlbq_offset),
      .s_tlbq_va(tlbq_va),
      .s_tlbq_store(tlbq_store),
      .s_tlbq_kill(tlbq_kill),
      .m_tlbr_hit(tlbr_hit),
      .m_tlbr_pa(tlbr_pa),
      .m_tlbr_pgsz(tlbr_pgsz),
      .m_tlbr_miss(tlbr_miss),
      .m_tlbr_walk_id(tlbr_walk_id),
      .m_tlbr_mq_full(tlbr_mq_full),
      .m_tlbr_pf(tlbr_pf),
      .m_tlbr_af(tlbr_af),
      .s_satp_mode(s_satp_mode),
      .s_satp_asid(s_satp_asid),
      .s_satp_ppn(s_satp_ppn),
      .s_priv(s_priv),
      .s_sum(s_sum),
      .s_mxr(s_mxr),
      .s_sfence_valid(s_sfence_valid),
      .s_sfence_tid(s_sfence_tid),
      .s_sfence_asid(s_sfence_asid),
      .s_sfence_vaddr(s_sfence_vaddr),
      .s_sfence_all_asid(s_sfence_all_asid),
      .s_sfence_all_addr(s_sfence_all_addr),
      .m_walk_valid(m_walk_valid),
      .m_walk_id(m_walk_id),
      .m_walk_tid(m_walk_tid),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_mode(m_walk_mode),
      .m_walk_asid(m_walk_asid),
      .m_walk_root(m_walk_root),
      .s_walk_ready(s_walk_ready),
      .s_walkres_valid(s_walkres_valid),
      .s_walkres_id(s_walkres_id),
      .s_walkres_ppn(s_walkres_ppn),
      .s_walkres_size(s_walkres_size),
      .s_walkres_perm(s_walkres_perm),
      .s_walkres_fault(s_walkres_fault),
      .s_walkres_error(s_walkres_error),
      .m_wk_valid(dtlb_wk_valid),
      .m_wk_kind(dtlb_wk_kind),
      .m_wk_id(dtlb_wk_id),
      .m_wk_err(dtlb_wk_err)
  );

  lvl_lq #(
      .THREADS(THREADS),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_lq (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_tid(disp_tid),
      .s_disp_op(disp_op),
      .s_disp_size(disp_size),
      .s_disp_unsigned(disp_unsigned),
      .s_disp_rob(disp_rob),
      .s_disp_pch(disp_pch),
      .s_alloc_lq_id(alloc_lq_id),
      .s_alloc_sq_tail(alloc_sq_tail),
      .s_mdp_valid(mdp_valid),
      .s_mdp_lq_id(mdp_lq_id),
      .s_mdp_pred_valid(mdp_pred_valid),
      .s_mdp_pred_pos(mdp_pred_pos),
      .s_rd_lq_id(rd_lq_id),
      .m_rd_tid(rd_tid),
      .m_rd_rob(rd_rob),
      .m_rd_op(rd_op),
      .m_rd_size(rd_size),
      .m_rd_unsigned(rd_unsigned),
      .m_rd_sq_tail(rd_sq_tail),
      .m_rd_pred_valid(rd_pred_valid),
      .m_rd_pred_pos(rd_pred_pos),
      .m_rd_err(rd_err),
      .m_rd_pch(rd_pch),
      .m_rp_next(rp_next),
      .m_rp_valid(rp_valid),
      .m_rp_lq_id(rp_lq_id),
      .m_rp_va(rp_va),
      .m_rp_pair(rp_pair),
      .m_rp_tid(rp_tid),
      .m_rp_rob(rp_rob),
      .m_rp_op(rp_op),
      .m_rp_size(rp_size),
      .m_rp_unsigned(rp_unsigned),
      .m_rp_sq_tail(rp_sq_tail),
      .m_rp_pred_valid(rp_pred_valid),
      .m_rp_pred_pos(rp_pred_pos),
      .m_rp_err(rp_err),
      .m_rp_pch(rp_pch),
      .m_rp_trained(rp_trained),
      .s_lqw_valid(lqw_valid),
      .s_lqw_lq_id(lqw_lq_id),
      .s_lqw_part(lqw_part),
      .s_lqw_word(lqw_word),
      .s_lqw_mask(lqw_mask),
      .s_lqw_va(lqw_va),
      .s_lqu_valid(lqu_valid),
      .s_lqu_lq_id(lqu_lq_id),
      .s_lqu_wait(lqu_wait),
      .s_lqu_wait_id(lqu_wait_id),
      .s_lqu_fwd_valid(lqu_fwd_valid),
      .s_lqu_fwd_pos(lqu_fwd_pos),
      .s_lqu_fwd_only(lqu_fwd_only),
      .s_lqu_exc(lqu_exc),
      .s_lqu_trained(lqu_trained),
      .s_lqu_watch_valid(lqu_watch_valid),
      .s_lqu_watch_id(lqu_watch_id),
      .s_chk_valid(chk_valid),
      .s_chk_tid(chk_tid),
      .s_chk_sq_pos(chk_sq_pos),
      .s_chk_word(chk_word),
      .s_chk_mask(chk_mask),
      .s_chk_pch(chk_pch),
      .s_snp_valid(snp_valid),
      .s_snp_line(snp_line),
      .s_snp_tid(snp_tid),
      .s_snp_all(snp_all),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_wk_err(wk_err),
      .s_ras_end(ras_end),
      .s_rtr_next(rtr_next),
      .s_commit_valid(commit_valid),
      .s_commit_tid(commit_tid),
      .s_commit_lq_valid(commit_lq_valid),
      .s_commit_lq_id(commit_lq_id),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_started_valid(started_valid),
      .s_started_tid(started_tid),
      .s_started_rob(started_rob),
      .s_ares_valid(ares_valid),
      .s_ares_ready(ares_ready),
      .s_ares_tid(ares_tid),
      .s_ares_rob(ares_rob),
      .s_sq_head(sq_head),
      .s_sq_tail(sq_tail),
      .s_turn_valid(s_turn_valid),
      .s_turn_rob(s_turn_rob),
      .m_lq_free_mask(lq_free_mask),
      .m_lq_miss_wait(lq_miss_wait),
      .m_squash_valid(squash_valid),
      .m_squash_rob(squash_rob),
      .m_train_valid(train_valid),
      .m_train_tid(train_tid),
      .m_train_ld_pch(train_ld_pch),
      .m_train_st_pch(train_st_pch),
      .m_mw_valid(mw_valid),
      .m_mw_lq_id(mw_lq_id),
      .m_mw_line(mw_line),
      .m_mw_set(mw_set),
      .s_mg_valid(mg_valid),
      .s_mg_lq_id(mg_lq_id),
      .s_mg_mshr_id(mg_mshr_id),
      .m_mm_valid(mm_valid),
      .m_mm_lq_id(mm_lq_id),
      .m_mm_tid(mm_tid),
      .m_mm_rob(mm_rob),
      .m_mm_pa(mm_pa),
      .m_mm_va(mm_va),
      .m_mm_size(mm_size),
      .m_mm_unsigned(mm_unsigned),
      .s_mm_ready(mm_ready)
  );

  lvl_sq #(
      .THREADS(THREADS),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_sq (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_tid(disp_tid),
      .s_disp_op(disp_op),
      .s_disp_size(disp_size),
      .s_disp_amo(disp_amo),
      .s_disp_rob(disp_rob),
      .s_disp_pch(disp_pch),
      .s_alloc_sq_id(alloc_sq_id),
      .s_alloc_sq_part_base(alloc_sq_part_base),
      .s_alloc_sq_part_size(alloc_sq_part_size),
      .s_alloc_sq_part_end(alloc_sq_part_end),
      .s_alloc_sq_part_upd(alloc_sq_part_upd),
      .m_sq_head(sq_head),
      .m_sq_tail(sq_tail),
      .m_sq_tail_raw(sq_tail_raw),
      .s_sqe_sq_id(sqe_sq_id),
      .m_sqe_tid(sqe_tid),
      .m_sqe_pos(sqe_pos),
      .m_sqe_op(sqe_op),
      .m_sqe_size(sqe_size),
      .m_sqe_pch(sqe_pch),
      .s_saw_valid(saw_valid),
      .s_saw_sq_id(saw_sq_id),
      .s_saw_part(saw_part),
      .s_saw_word(saw_word),
      .s_saw_mask(saw_mask),
      .s_saw_mmio(saw_mmio),
      .s_saw_exc(saw_exc),
      .s_saw_cause(saw_cause),
      .s_saw_tval(saw_tval),
      .s_saw_last(saw_last),
      .s_sdw_valid(sdw_valid),
      .s_sdw_sq_id(sdw_sq_id),
      .s_sdw_data(sdw_data),
      .s_commit_valid(commit_valid),
      .s_commit_tid(commit_tid),
      .s_commit_sq_count(commit_sq_count),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_turn_valid(s_turn_valid),
      .s_turn_rob(s_turn_rob),
      .s_fwdq_valid(fwdq_valid),
      .s_fwdq_tid(fwdq_tid),
      .s_fwdq_idx(fwdq_idx),
      .s_fwdq_mask(fwdq_mask),
      .s_fwdq_tail(fwdq_tail),
      .s_fwdq_pred_valid(fwdq_pred_valid),
      .s_fwdq_pred_pos(fwdq_pred_pos),
      .s_fwdq_pa_hi(fwdq_pa_hi),
      .s_fwdq_kill(fwdq_kill),
      .m_fwdr_hit(fwdr_hit),
      .m_fwdr_data(fwdr_data),
      .m_fwdr_mask(fwdr_mask),
      .m_fwdr_pos(fwdr_pos),
      .m_fwdr_wait_data(fwdr_wait_data),
      .m_fwdr_wait_drain(fwdr_wait_drain),
      .m_fwdr_pred_wait(fwdr_pred_wait),
      .m_fwdr_wait_pos(fwdr_wait_pos),
      .m_stdone_valid(stdone_valid),
      .m_stdone_tid(stdone_tid),
      .m_stdone_rob(stdone_rob),
      .m_stdone_exc(stdone_exc),
      .m_stdone_cause(stdone_cause),
      .m_stdone_tval(stdone_tval),
      .m_t3q_valid(t3q_valid),
      .m_t3q_set(t3q_set),
      .s_t3_gnt(t3_gnt[1]),
      .s_t3r_tags(t3r_tags),
      .s_t3r_state(t3r_state),
      .s_t3r_bad(t3r_bad),
      .m_drb_rd_halves(drb_rd_halves),
      .m_drb_wr_halves(drb_wr_halves),
      .m_drb_urgent(drb_urgent),
      .s_drg_gnt(drg_gnt),
      .m_drb_set(drb_set),
      .m_drb_way(drb_way),
      .m_drb_wdata(drb_wdata),
      .m_drb_check(drb_check),
      .m_drb_wr_use(drb_wr_use),
      .m_drb_bank_set(drb_bank_set),
      .m_drb_bank_way(drb_bank_way),
      .s_drr_data(drr_data),
      .s_drr_check(drr_check),
      .m_dsw_valid(dsw_valid),
      .m_dsw_set(dsw_set),
      .m_dsw_way(dsw_way),
      .m_own_valid(own_valid),
      .m_own_line(own_line),
      .m_own_set(own_set),
      .m_own_tid(own_tid),
      .s_own_status(own_status),
      .s_own_id(own_id),
      .s_own_tag_bad(own_tag_bad),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_wk_err(wk_err),
      .m_lk_valid(lk_valid),
      .m_lk_line(lk_line),
      .m_lk_set(lk_set),
      .m_lk_way(lk_way),
      .m_vis_valid(vis_valid),
      .m_vis_tid(vis_tid),
      .m_vis_addr(vis_addr),
      .m_vis_mask(vis_mask),
      .m_vis_data(vis_data),
      .m_ucw_valid(ucw_valid),
      .m_ucw_addr(ucw_addr),
      .m_ucw_size(ucw_size),
      .m_ucw_mask(ucw_mask),
      .m_ucw_data(ucw_data),
      .s_ucw_ready(ucw_ready),
      .s_ucw_rsp_valid(ucw_rsp_valid),
      .s_ucw_rsp_error(ucw_rsp_error),
      .m_alu_func(alu_func),
      .m_alu_size(alu_size),
      .m_alu_old(alu_old),
      .m_alu_opnd(alu_opnd),
      .s_alu_new(alu_new),
      .m_scq_valid(scq_valid),
      .m_scq_tid(scq_tid),
      .m_scq_line(scq_line),
      .m_scq_rob(scq_rob),
      .s_sc_ok(sc_ok),
      .m_amores_valid(amores_valid),
      .m_amores_tid(amores_tid),
      .m_amores_rob(amores_rob),
      .m_amores_data(amores_data),
      .m_amores_exc(amores_exc),
      .m_amores_cause(amores_cause),
      .m_amores_tval(amores_tval),
      .s_amores_ready(amores_ready),
      .m_sqst_valid(sqst_valid),
      .m_sqst_tid(sqst_tid),
      .m_sqst_rob(sqst_rob),
      .m_st_err_set(st_err_set),
      .s_ras_end(ras_end),
      .s_mnt_valid(mnt_valid),
      .s_mnt_set(mnt_set),
      .s_mnt_way(mnt_way),
      .s_mnt_half(mnt_half),
      .s_mnt_urgent(mnt_urgent),
      .s_mnt_reserved(mnt_reserved),
      .m_mnd_valid(mnd_valid),
      .m_mnd_action(mnd_action),
      .m_mnd_syndrome(mnd_syndrome),
      .m_mnd_line(mnd_line),
      .s_mnd_ready(mnd_ready),
      .m_dde_valid(dde_valid),
      .m_dde_uncorrectable(dde_uncorrectable),
      .m_dde_poison(dde_poison),
      .m_dde_syndrome(dde_syndrome),
      .m_dde_set(dde_set),
      .m_dde_way(dde_way),
      .m_dde_line(dde_line),
      .m_dde_reader(dde_reader),
      .m_dtr_valid(dtr_valid),
      .m_dtr_set(dtr_set),
      .m_dtr_ways(dtr_ways),
      .m_dtr_reader(dtr_reader)
  );

  lvl_mdp #(
      .THREADS(THREADS)
  ) u_mdp (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_tid(disp_tid),
      .s_disp_op(disp_op),
      .s_disp_pch(disp_pch),
      .s_alloc_lq_id(alloc_lq_id),
      .s_alloc_sq_tail(alloc_sq_tail),
      .m_mdp_valid(mdp_valid),
      .m_mdp_lq_id(mdp_lq_id),
      .m_mdp_pred_valid(mdp_pred_valid),
      .m_mdp_pred_pos(mdp_pred_pos),
      .s_train_valid(train_valid),
      .s_train_tid(train_tid),
      .s_train_ld_pch(train_ld_pch),
      .s_train_st_pch(train_st_pch),
      .s_csr_mdp_interval(csr_mdp_interval),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid)
  );

  lvl_dcache u_dcache (
      .clk(clk),
      .rst(rst),
      .s_dcq_valid(dcq_valid),
      .s_dcq_set(dcq_set),
      .s_dcq_bank(dcq_bank),
      .s_dcq_halves(dcq_halves),
      .s_dcq_word_va(dcq_word_va),
      .m_dcr_gnt(dcr_gnt),
      .s_dcq_tag(dcq_tag),
      .m_dcr_hit(dcr_hit),
      .m_dcr_rpl(dcr_rpl),
      .m_ldt_tags(ldt_tags),
      .m_ldt_state(ldt_state),
      .m_ldt_plru(ldt_plru),
      .m_ldt_skip(ldt_skip),
      .m_ldt_bad(ldt_bad),
      .m_dcr_way(dcr_way),
      .m_dcr_dirty(dcr_dirty),
      .m_dcr_data(dcr_data),
      .m_dcr_check(dcr_check),
      .s_t3q_valid(t3q_valid_all),
      .s_t3q_set(t3q_set_all),
      .s_t3m_pf(t3m_pf),
      .m_t3_gnt(t3_gnt),
      .m_t3r_tags(t3r_tags),
      .m_t3r_state(t3r_state),
      .m_t3r_plru(t3r_plru),
      .m_t3r_bad(t3r_bad),
      .s_rtr_valid(rtr_valid),
      .s_rtr_set(rtr_set),
      .s_rtr_way(rtr_way),
      .m_rtr_gnt(rtr_gnt),
      .m_rtr_words(rtr_words),
      .m_rtr_state(rtr_state),
      .s_drb_rd_halves(drb_rd_halves),
      .s_drb_wr_halves(drb_wr_halves),
      .s_drb_urgent(drb_urgent),
      .m_drg_gnt(drg_gnt),
      .s_drb_set(drb_set),
      .s_drb_way(drb_way),
      .s_drb_wdata(drb_wdata),
      .s_drb_check(drb_check),
      .s_drb_wr_use(drb_wr_use),
      .s_drb_bank_set(drb_bank_set),
      .s_drb_bank_way(drb_bank_way),
      .m_drr_data(drr_data),
      .m_drr_check(drr_check),
      .s_dsw_valid(dsw_valid),
      .s_dsw_set(dsw_set),
      .s_dsw_way(dsw_way),
      .s_fbw_valid(fbw_valid),
      .s_fbw_part(fbw_part),
      .s_fbw_set(fbw_set),
      .s_fbw_way(fbw_way),
      .s_fbw_data(fbw_data),
      .s_fbw_check(fbw_check),
      .s_fil_valid(fil_valid),
      .s_fil_tag_we(fil_tag_we),
      .s_fil_set(fil_set),
      .s_fil_way(fil_way),
      .s_fil_tag(fil_tag),
      .s_fil_state(fil_state),
      .s_fil_pf(fil_pf),
      .s_fil_repair(fil_repair),
      .s_fil_parity(fil_parity),
      .s_fil_flip(fil_flip),
      .s_fil_flip_copies(fil_flip_copies),
      .s_mrd_valid(mrd_valid),
      .s_mrd_part(mrd_part),
      .s_mrd_set(mrd_set),
      .s_mrd_way(mrd_way),
      .m_mrd_gnt(mrd_gnt),
      .m_mrr_data(mrr_data),
      .m_mrr_check(mrr_check),
      .s_vic_valid(vic_valid),
      .s_vic_set(vic_set),
      .s_vic_way(vic_way),
      .s_psw_valid(psw_valid),
      .s_psw_set(psw_set),
      .s_psw_way(psw_way),
      .s_psw_state(psw_state),
      .m_pf_useful(pf_useful)
  );

  lvl_ras u_ras (
      .clk(clk),
      .rst(rst),
      .s_lde_valid(lde_valid),
      .s_lde_uncorrectable(lde_uncorrectable),
      .s_lde_syndrome(lde_syndrome),
      .s_lde_set(lde_set),
      .s_lde_way(lde_way),
      .s_lde_bank(lde_bank),
      .s_ltr_valid(ltr_valid),
      .s_ltr_set(ltr_set),
      .s_ltr_ways(ltr_ways),
      .s_dde_valid(dde_valid),
      .s_dde_uncorrectable(dde_uncorrectable),
      .s_dde_poison(dde_poison),
      .s_dde_syndrome(dde_syndrome),
      .s_dde_set(dde_set),
      .s_dde_way(dde_way),
      .s_dde_line(dde_line),
      .s_dde_reader(dde_reader),
      .s_dtr_valid(dtr_valid),
      .s_dtr_set(dtr_set),
      .s_dtr_ways(dtr_ways),
      .s_dtr_reader(dtr_reader),
      .m_mnt_valid(mnt_valid),
      .m_mnt_set(mnt_set),
      .m_mnt_way(mnt_way),
      .m_mnt_half(mnt_half),
      .m_mnt_urgent(mnt_urgent),
      .s_mnd_valid(mnd_valid),
      .s_mnd_action(mnd_action),
      .s_mnd_syndrome(mnd_syndrome),
      .s_mnd_line(mnd_line),
      .m_mnd_ready(mnd_ready),
      .s_mde_valid(mde_valid),
      .s_mde_uncorrectable(mde_uncorrectable),
      .s_mde_syndrome(mde_syndrome),
      .s_mde_set(mde_set),
      .s_mde_way(mde_way),
      .s_mde_part(mde_part),
      .s_mde_reader(mde_reader),
      .s_mde_request(mde_request),
      .s_mtr_valid(mtr_valid),
      .s_mtr_set(mtr_set),
      .s_mtr_ways(mtr_ways),
      .s_mtr_reader(mtr_reader),
      .m_rtr_next(rtr_next),
      .m_rtr_valid(rtr_valid),
      .m_rtr_set(rtr_set),
      .m_rtr_way(rtr_way),
      .s_rtr_gnt(rtr_gnt),
      .s_rtr_words(rtr_words),
      .s_rtr_state(rtr_state),
      .m_rtw_valid(rtw_valid),
      .m_rtw_set(rtw_set),
      .m_rtw_way(rtw_way),
      .m_rtw_tag(rtw_tag),
      .s_rtw_ready(rtw_ready),
      .s_rtw_dropped(rtw_dropped),
      .m_evq_valid(evq_valid),
      .m_evq_drop(evq_drop),
      .m_evq_set(evq_set),
      .m_evq_way(evq_way),
      .m_evq_line(evq_line),
      .s_evq_ready(evq_ready),
      .m_keep_valid(keep_valid),
      .m_keep_set(keep_set),
      .m_keep_way(keep_way),
      .m_way_disable(way_disable),
      .m_ras_end(ras_end),
      .m_rev_valid(rev_valid),
      .m_rev_kind(rev_kind),
      .m_rev_reader(rev_reader),
      .m_rev_set(rev_set),
      .m_rev_way(rev_way),
      .m_rev_half(rev_half),
      .m_rev_syndrome(rev_syndrome),
      .m_rev_copies(rev_copies),
      .m_rev_kinds(rev_kinds),
      .m_rev_overflow(rev_overflow),
      .m_rev_ce_count(rev_ce_count),
      .m_rev_ue_count(rev_ue_count)
  );

  lvl_miss #(
      .THREADS(THREADS),
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_miss (
      .clk(clk),
      .rst(rst),
      .s_mq_valid(mq_valid),
      .s_mq_line(mq_line),
      .s_mq_set(mq_set),
      .s_mq_lq_id(mq_lq_id),
      .s_mq_tid(mq_tid),
      .m_mr_status(mr_status),
      .m_mr_id(mr_id),
      .s_ldt_bad(ldt_bad),
      .m_mr_tag_bad(mr_tag_bad),
      .s_ldt_tags(ldt_tags),
      .s_ldt_state(ldt_state),
      .s_ldt_plru(ldt_plru),
      .s_ldt_skip(ldt_skip),
      .s_mw_valid(mw_valid),
      .s_mw_lq_id(mw_lq_id),
      .s_mw_line(mw_line),
      .s_mw_set(mw_set),
      .m_mg_valid(mg_valid),
      .m_mg_lq_id(mg_lq_id),
      .m_mg_mshr_id(mg_mshr_id),
      .s_own_valid(own_valid),
      .s_own_line(own_line),
      .s_own_set(own_set),
      .s_own_tid(own_tid),
      .m_own_status(own_status),
      .m_own_id(own_id),
      .m_own_tag_bad(own_tag_bad),
      .s_pf_valid(pf_valid),
      .s_pf_line(pf_line),
      .s_pfq_valid(pfq_valid),
      .s_pfq_line(pfq_line),
      .m_pfq_ready(pfq_ready),
      .s_pfq_cancel(pfq_cancel),
      .s_pfq_reserve(csr_pf_reserve),
      .s_mmio_base(csr_mmio_base),
      .s_mmio_mask(csr_mmio_mask),
      .s_mmio_en(csr_mmio_en),
      .s_resv_valid(resv_valid_all),
      .s_resv_line(resv_line_all),
      .m_pfq_sent(pfq_sent),
      .m_pfq_useful(pfq_useful),
      .s_ucw_valid(ucw_valid),
      .s_ucw_addr(ucw_addr),
      .s_ucw_size(ucw_size),
      .s_ucw_mask(ucw_mask),
      .s_ucw_data(ucw_data),
      .m_ucw_ready(ucw_ready),
      .m_ucw_rsp_valid(ucw_rsp_valid),
      .m_ucw_rsp_error(ucw_rsp_error),
      .s_ucr_valid(ucr_valid),
      .s_ucr_addr(ucr_addr),
      .s_ucr_size(ucr_size),
      .m_ucr_ready(ucr_ready),
      .m_ucr_rsp_valid(ucr_rsp_valid),
      .m_ucr_rsp_data(ucr_rsp_data),
      .m_ucr_rsp_error(ucr_rsp_error),
      .s_lk_valid(lk_valid),
      .s_lk_line(lk_line),
      .s_lk_set(lk_set),
      .s_lk_way(lk_way),
      .m_l2req_valid(m_l2req_valid),
      .m_l2req_op(m_l2req_op),
      .m_l2req_id(m_l2req_id),
      .m_l2req_addr(m_l2req_addr),
      .m_l2req_size(m_l2req_size),
      .m_l2req_mask(m_l2req_mask),
      .m_l2req_data(m_l2req_data),
      .m_l2req_beat(m_l2req_beat),
      .m_l2req_last(m_l2req_last),
      .m_l2req_poison(m_l2req_poison),
      .s_l2req_credit(s_l2req_credit),
      .s_l2rsp_valid(s_l2rsp_valid),
      .s_l2rsp_op(s_l2rsp_op),
      .s_l2rsp_id(s_l2rsp_id),
      .s_l2rsp_state(s_l2rsp_state),
      .s_l2rsp_data(s_l2rsp_data),
      .s_l2rsp_beat(s_l2rsp_beat),
      .s_l2rsp_error(s_l2rsp_error),
      .s_l2prb_valid(s_l2prb_valid),
      .s_l2prb_addr(s_l2prb_addr),
      .s_l2prb_op(s_l2prb_op),
      .m_l2prb_credit(m_l2prb_credit),
      .m_wk_valid(miss_wk_valid),
      .m_wk_kind(miss_wk_kind),
      .m_wk_id(miss_wk_id),
      .m_wk_err(miss_wk_err),
      .m_snp_valid(miss_snp_valid),
      .m_snp_line(miss_snp_line),
      .m_snp_tid(miss_snp_tid),
      .m_snp_all(miss_snp_all),
      .m_t3p_valid(t3p_valid),
      .m_t3p_set(t3p_set),
      .m_t3m_valid(t3m_valid),
      .m_t3m_pf(t3m_pf),
      .m_t3m_set(t3m_set),
      .s_t3_gnt(t3_gnt),
      .s_t3r_tags(t3r_tags),
      .s_t3r_state(t3r_state),
      .s_t3r_plru(t3r_plru),
      .s_t3r_bad(t3r_bad),
      .m_fbw_valid(fbw_valid),
      .m_fbw_part(fbw_part),
      .m_fbw_set(fbw_set),
      .m_fbw_way(fbw_way),
      .m_fbw_data(fbw_data),
      .m_fbw_check(fbw_check),
      .m_fil_valid(fil_valid),
      .m_fil_tag_we(fil_tag_we),
      .m_fil_set(fil_set),
      .m_fil_way(fil_way),
      .m_fil_tag(fil_tag),
      .m_fil_state(fil_state),
      .m_fil_pf(fil_pf),
      .m_fil_repair(fil_repair),
      .m_fil_parity(fil_parity),
      .m_fil_flip(fil_flip),
      .m_fil_flip_copies(fil_flip_copies),
      .m_mrd_valid(mrd_valid),
      .m_mrd_part(mrd_part),
      .m_mrd_set(mrd_set),
      .m_mrd_way(mrd_way),
      .s_mrd_gnt(mrd_gnt),
      .s_mrr_data(mrr_data),
      .s_mrr_check(mrr_check),
      .m_vic_valid(vic_valid),
      .m_vic_set(vic_set),
      .m_vic_way(vic_way),
      .m_psw_valid(psw_valid),
      .m_psw_set(psw_set),
      .m_psw_way(psw_way),
      .m_psw_state(psw_state),
      .m_mde_valid(mde_valid),
      .m_mde_uncorrectable(mde_uncorrectable),
      .m_mde_syndrome(mde_syndrome),
      .m_mde_set(mde_set),
      .m_mde_way(mde_way),
      .m_mde_part(mde_part),
      .m_mde_reader(mde_reader),
      .m_mde_request(mde_request),
      .m_mtr_valid(mtr_valid),
      .m_mtr_set(mtr_set),
      .m_mtr_ways(mtr_ways),
      .m_mtr_reader(mtr_reader),
      .s_rtw_valid(rtw_valid),
      .s_rtw_set(rtw_set),
      .s_rtw_way(rtw_way),
      .s_rtw_tag(rtw_tag),
      .m_rtw_ready(rtw_ready),
      .m_rtw_dropped(rtw_dropped),
      .s_evq_valid(evq_valid),
      .s_evq_drop(evq_drop),
      .s_evq_set(evq_set),
      .s_evq_way(evq_way),
      .s_evq_line(evq_line),
      .m_evq_ready(evq_ready),
      .s_mnd_valid(mnd_valid),
      .s_mnd_line(mnd_line),
      .s_mnt_set(mnt_set),
      .s_mnt_way(mnt_way),
      .m_mnt_reserved(mnt_reserved),
      .s_keep_valid(keep_valid),
      .s_keep_set(keep_set),
      .s_keep_way(keep_way),
      .s_way_disable(way_disable),
      .s_ras_end(ras_end),
      .s_inj_armed(inj_armed),
      .s_inj_tag(inj_tag),
      .s_inj_half(inj_half),
      .s_inj_copy(inj_copy),
      .s_inj_mask(inj_mask),
      .m_inj_taken(inj_taken)
  );

  lvl_amo #(
      .THREADS(THREADS)
  ) u_amo (
      .clk(clk),
      .rst(rst),
      .s_lr_valid(lr_valid),
      .s_lr_tid(lr_tid),
      .s_lr_line(lr_line),
      .s_lr_rob(lr_rob),
      .s_snp_valid(snp_valid),
      .s_snp_line(snp_line),
      .s_snp_tid(snp_tid),
      .s_snp_all(snp_all),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_turn_valid(s_turn_valid),
      .s_turn_rob(s_turn_rob),
      .m_resv_valid(resv_valid),
      .m_resv_line(resv_line),
      .s_scq_valid(scq_valid),
      .s_scq_tid(scq_tid),
      .s_scq_line(scq_line),
      .s_scq_rob(scq_rob),
      .m_sc_ok(sc_ok),
      .s_alu_func(alu_func),
      .s_alu_size(alu_size),
      .s_alu_old(alu_old),
      .s_alu_opnd(alu_opnd),
      .m_alu_new(alu_new),
      .s_amores_valid(amores_valid),
      .s_amores_tid(amores_tid),
      .s_amores_rob(amores_rob),
      .s_amores_data(amores_data),
      .s_amores_exc(amores_exc),
      .s_amores_cause(amores_cause),
      .s_amores_tval(amores_tval),
      .m_amores_ready(amores_ready),
      .s_sqst_valid(sqst_valid),
      .s_sqst_tid(sqst_tid),
      .s_sqst_rob(sqst_rob),
      .s_mm_valid(mm_valid),
      .s_mm_lq_id(mm_lq_id),
      .s_mm_tid(mm_tid),
      .s_mm_rob(mm_rob),
      .s_mm_pa(mm_pa),
      .s_mm_size(mm_size),
      .s_mm_unsigned(mm_unsigned),
      .s_mm_va(mm_va),
      .m_mm_ready(mm_ready),
      .m_ucr_valid(ucr_valid),
      .m_ucr_addr(ucr_addr),
      .m_ucr_size(ucr_size),
      .s_ucr_ready(ucr_ready),
      .s_ucr_rsp_valid(ucr_rsp_valid),
      .s_ucr_rsp_data(ucr_rsp_data),
      .s_ucr_rsp_error(ucr_rsp_error),
      .m_started_valid(started_valid),
      .m_started_tid(started_tid),
      .m_started_rob(started_rob),
      .m_ares_valid(ares_valid),
      .m_ares_tid(ares_tid),
      .m_ares_rob(ares_rob),
      .m_ares_data(ares_data),
      .m_ares_exc(ares_exc),
      .m_ares_cause(ares_cause),
      .m_ares_tval(ares_tval),
      .s_ares_ready(ares_ready)
  );

  lvl_pf #(
      .THREADS(THREADS)
  ) u_pf (
      .clk(clk),
      .rst(rst),
      .s_pft_valid(pft_valid),
      .s_pft_tid(pft_tid),
      .s_pft_pch(pft_pch),
      .s_pft_va(pft_va),
      .s_pft_page(pft_page),
      .s_pft_pgsz(pft_pgsz),
      .s_pft_alloc(pft_alloc),
      .s_active(s_active),
      .s_csr_pf_ctrl(csr_pf_ctrl),
      .s_csr_pf_clear(csr_pf_clear),
      .s_csr_mmio_base(csr_mmio_base),
      .s_csr_mmio_mask(csr_mmio_mask),
      .s_csr_mmio_en(csr_mmio_en),
      .s_csr_mmio_write(csr_mmio_write),
      .m_pfq_valid(pfq_valid),
      .m_pfq_line(pfq_line),
      .s_pfq_ready(pfq_ready),
      .m_pfq_cancel(pfq_cancel)
  );

  lvl_csr #(
      .THREADS(THREADS),
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .s_csr_valid(s_csr_valid),
      .s_csr_write(s_csr_write),
      .s_csr_addr(s_csr_addr),
      .s_csr_wdata(s_csr_wdata),
      .m_csr_ready(m_csr_ready),
      .m_csr_rvalid(m_csr_rvalid),
      .m_csr_rdata(m_csr_rdata),
      .m_csr_mmio_base(csr_mmio_base),
      .m_csr_mmio_mask(csr_mmio_mask),
      .m_csr_mmio_en(csr_mmio_en),
      .m_csr_share_thresh(csr_share_thresh),
      .m_csr_mdp_interval(csr_mdp_interval),
      .m_csr_mmio_write(csr_mmio_write),
      .m_csr_pf_ctrl(csr_pf_ctrl),
      .m_csr_pf_clear(csr_pf_clear),
      .m_csr_pf_reserve(csr_pf_reserve),
      .s_active(s_active),
      .s_alloc_sq_parts(alloc_sq_parts),
      .s_share_cap(share_cap),
      .s_alloc_lq_count(alloc_lq_count),
      .s_st_err_set(st_err_set),
      .m_st_error(m_st_error),
      .s_perf_loads(res_valid),
      .s_perf_stores(vis_valid),
      .s_perf_replays(rpl_valid),
      .s_perf_squashes(perf_squash),
      .s_perf_fills(perf_fill),
      .s_perf_probes(perf_probe),
      .s_perf_pf_gets(pfq_sent),
      .s_perf_pf_useful(perf_pf_useful),
      .s_rev_valid(rev_valid),
      .s_rev_kind(rev_kind),
      .s_rev_reader(rev_reader),
      .s_rev_set(rev_set),
      .s_rev_way(rev_way),
      .s_rev_half(rev_half),
      .s_rev_syndrome(rev_syndrome),
      .s_rev_copies(rev_copies),
      .s_rev_kinds(rev_kinds),
      .s_rev_overflow(rev_overflow),
      .s_rev_ce_count(rev_ce_count),
      .s_rev_ue_count(rev_ue_count),
      .m_ras_irq(m_ras_irq),
      .m_inj_armed(inj_armed),
      .m_inj_tag(inj_tag),
      .m_inj_half(inj_half),
      .m_inj_copy(inj_copy),
      .m_inj_mask(inj_mask),
      .s_inj_taken(inj_taken)
  );

endmodule

`default_nettype wire
