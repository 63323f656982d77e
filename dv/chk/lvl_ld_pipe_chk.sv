`include "lvl_defs.vh"

module lvl_ld_pipe_chk #(
    parameter PIPE = 0
) (
    input logic clk,
    input logic rst,

    input logic                   s_ld_valid,
    input logic                   s_rp_valid,
    input logic                   s_rp_pair,
    input logic                   m_tlbq_valid,
    input logic                   m_tlbq_kill,
    input logic                   s_tlbr_hit,
    input logic                   s_tlbr_miss,
    input logic                   m_fwdq_valid,
    input logic                   m_fwdq_kill,
    input logic                   m_dcq_valid,
    input logic                   m_mq_valid,
    input logic [            1:0] s_mr_status,
    input logic                   m_lqw_valid,
    input logic                   m_lqu_valid,
    input logic                   m_lqu_fwd_only,
    input logic [`LVL_WAIT_W-1:0] m_lqu_wait,
    input logic                   m_lqu_exc,
    input logic                   m_lqu_trained,
    input logic                   m_res_valid,
    input logic                   m_res_exc,
    input logic                   m_res_busy,
    input logic                   m_swk_valid,
    input logic                   m_rpl_valid,
    input logic                   m_lr_valid,
    input logic                   m_pr_valid,
    input logic                   s_pr_valid,
    input logic                   m_pft_valid,
    input logic                   m_pft_alloc,
    input logic                   ls1_valid_reg,
    input logic                   ls1_req_reg,
    input logic                   ls1_alive,
    input logic                   ls2_valid_reg,
    input logic                   ls2_alive,
    input logic                   ls2_fwd_req_reg,
    input logic                   ls2_part1_reg,
    input logic                   ls3_valid_reg,
    input logic                   ls3_alive,
    input logic                   ls3_decides,
    input logic                   ls3_pair_reg,
    input logic                   ls3_part1_reg,
    input logic [  `LVL_OP_W-1:0] ls3_op_reg,
    input logic                   ls3_mmio_reg,
    input logic                   ls3_trained_reg,

    input logic [       `LVL_WAYS-1:0] s_dcr_bad,
    input logic                        s_mr_tag_bad,
    input logic [      `LVL_END_W-1:0] s_ras_end,
    input logic [`LVL_BANK_HALVES-1:0] m_lde_valid,
    input logic                        m_ltr_valid,
    input logic [      `LVL_EXC_W-1:0] m_res_cause,
    input logic [       `LVL_XLEN-1:0] m_res_tval,
    input logic                        m_pr_ok,
    input logic                        ls3_tag_bad,
    input logic                        ls3_translated,
    input logic                        ls3_hit_reg,
    input logic                        data_lost,
    input logic                        data_refetch,
    input logic [       `LVL_XLEN-1:0] ls3_va_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // ISSUE
  // The registered ready keeps the core off a cycle that the LQ replay takes
  a_issue_not_on_replay :
  assert property (!(s_ld_valid && s_rp_valid));

  // VALIDS ARE KNOWN
  a_known :
  assert property (!$isunknown(
      {
        m_tlbq_valid,
        m_fwdq_valid,
        m_dcq_valid,
        m_mq_valid,
        m_lqw_valid,
        m_lqu_valid,
        m_lqu_fwd_only,
        m_res_valid,
        m_swk_valid,
        m_rpl_valid,
        m_lr_valid,
        m_pr_valid,
        m_fwdq_kill,
        m_tlbq_kill
      }
  ));

  a_reset_clears :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> !ls1_valid_reg && !ls2_valid_reg &&
                   !ls3_valid_reg && !m_swk_valid && !m_rpl_valid);

  // REQUEST PORTS
  a_tlb_answer :
  assert property (ls1_req_reg && ls1_alive |-> !(s_tlbr_hit && s_tlbr_miss));

  a_miss_needs_pa :
  assert property (m_mq_valid |-> s_tlbr_hit && ls1_alive);

  a_fwd_kill_has_request :
  assert property (m_fwdq_kill |-> ls2_fwd_req_reg);

  a_requests_together :
  assert property (m_tlbq_valid == m_fwdq_valid && m_fwdq_valid == m_dcq_valid);

  // WAKEUP, RESULT AND REPLAY
  // Every woken load that is not flushed returns a result or a replay
  a_wake_then_outcome :
  assert property (m_swk_valid && ls2_alive |=> ls3_valid_reg && !ls3_part1_reg);

  a_wake_not_part1 :
  assert property (m_swk_valid |-> !ls2_part1_reg);

  a_result_or_replay :
  assert property (ls3_decides |=> m_rpl_valid != $past(m_res_valid));

  a_no_orphan_replay :
  assert property (m_rpl_valid |-> $past(ls3_decides));

  a_result_in_ls3 :
  assert property (m_res_valid |-> ls3_decides && m_res_busy);

  // LQ STATUS
  a_done_is_result :
  assert property (m_lqu_valid |-> ((m_lqu_wait == `LVL_WAIT_DONE) == m_res_valid));

  a_exc_is_done :
  assert property (m_lqu_valid && m_lqu_exc |-> m_lqu_wait == `LVL_WAIT_DONE && m_res_exc);

  a_one_update :
  assert property (!(m_lqu_valid && m_lqu_fwd_only));

  a_part1_silent :
  assert property (ls3_part1_reg |-> !m_res_valid && !m_lqu_valid && !m_lr_valid);

  a_lr_has_result :
  assert property (m_lr_valid |-> m_res_valid && !m_res_exc);

  // PAIRS
  // Both parts travel together, so the partner is in LS3 in the same cycle
  a_pair_partner :
  assert property (ls3_alive && ls3_pair_reg |-> s_pr_valid);

  a_pair_export :
  assert property (m_pr_valid == (ls3_alive && ls3_pair_reg));

  // PREFETCH TRAINING
  // A record follows the status update of a cacheable load that performed
  // without an exception or waits for a fill, on its first such pass.
  a_pft_load_only :
  assert property (m_pft_valid |-> $past(
      m_lqu_valid && !m_lqu_exc && (ls3_op_reg == `LVL_OP_LOAD) && !ls3_mmio_reg && !ls3_trained_reg
  ));

  a_pft_outcome :
  assert property (m_pft_valid |-> $past(
      (m_lqu_wait == `LVL_WAIT_DONE) || (m_lqu_wait == `LVL_WAIT_MISS) ||
          (m_lqu_wait == `LVL_WAIT_MSHR_FULL)
  ));

  // The flag names a pass whose LS1 miss request was answered with a new MSHR
  a_pft_alloc :
  assert property (m_pft_valid |-> m_pft_alloc == ($past(
      m_mq_valid, 3
  ) && $past(
      s_mr_status, 2
  ) == 2'd1));

  // The LQ entry is marked trained exactly when a record is made, and stays so
  a_trained_with_record :
  assert property (m_lqu_valid && !ls3_trained_reg |=> m_pft_valid == $past(m_lqu_trained));

  a_trained_kept :
  assert property (m_lqu_valid && ls3_trained_reg |-> m_lqu_trained);

  a_pft_known :
  assert property (!$isunknown(m_pft_valid) && !(m_lqu_valid && $isunknown(m_lqu_trained)));

  // TAG PARITY
  // A pass whose set had bad parity in its copy uses none of its data, asks
  // for no MSHR and reports no data error.
  a_tag_bad_no_data :
  assert property (ls3_alive && ls3_tag_bad && ls3_translated && !ls3_mmio_reg |->
                   !(m_res_valid && !m_res_exc) && !(m_pr_valid && m_pr_ok));

  a_tag_bad_no_mshr :
  assert property (m_mq_valid && (|s_dcr_bad) |=> s_mr_tag_bad);

  a_tag_bad_no_reports :
  assert property (m_ltr_valid |-> m_lde_valid == '0);

  // DATA ERRORS
  // No lost or uncorrectable half that the part takes from the L1D reaches a
  // result, and a lost half of a single load faults with its own address.
  a_error_data_unused :
  assert property ((m_res_valid && !m_res_exc) || (m_pr_valid && m_pr_ok) |->
                   !(ls3_hit_reg && (data_lost || data_refetch)));

  a_lost_fault :
  assert property (ls3_decides && !ls3_pair_reg && m_res_valid && m_res_exc && ls3_hit_reg &&
                   ls3_translated && !ls3_mmio_reg && data_lost |->
                   m_res_cause == `LVL_EXC_LD_ACCESS && m_res_tval == ls3_va_reg);

  a_reports_from_hits :
  assert property (m_lde_valid != '0 |-> ls3_valid_reg && ls3_hit_reg && ls3_translated &&
                   !ls3_mmio_reg);

  // END EVENTS
  // An end of the awaited kind in LS0 to LS3 already turned the wait into a replay
  a_end_not_recorded :
  assert property (m_lqu_valid |->
                   !(m_lqu_wait == `LVL_WAIT_MAINT && s_ras_end[`LVL_END_MAINT]) &&
                   !(m_lqu_wait == `LVL_WAIT_REPAIR && s_ras_end[`LVL_END_REPAIR]));

endmodule

bind lvl_ld_pipe lvl_ld_pipe_chk #(
    .PIPE(PIPE)
) u_ld_pipe_chk (
    .clk            (clk),
    .rst            (rst),
    .s_ld_valid     (s_ld_valid),
    .s_rp_valid     (s_rp_valid),
    .s_rp_pair      (s_rp_pair),
    .m_tlbq_valid   (m_tlbq_valid),
    .m_tlbq_kill    (m_tlbq_kill),
    .s_tlbr_hit     (s_tlbr_hit),
    .s_tlbr_miss    (s_tlbr_miss),
    .m_fwdq_valid   (m_fwdq_valid),
    .m_fwdq_kill    (m_fwdq_kill),
    .m_dcq_valid    (m_dcq_valid),
    .m_mq_valid     (m_mq_valid),
    .s_mr_status    (s_mr_status),
    .m_lqw_valid    (m_lqw_valid),
    .m_lqu_valid    (m_lqu_valid),
    .m_lqu_fwd_only (m_lqu_fwd_only),
    .m_lqu_wait     (m_lqu_wait),
    .m_lqu_exc      (m_lqu_exc),
    .m_res_valid    (m_res_valid),
    .m_res_exc      (m_res_exc),
    .m_res_busy     (m_res_busy),
    .m_swk_valid    (m_swk_valid),
    .m_rpl_valid    (m_rpl_valid),
    .m_lr_valid     (m_lr_valid),
    .m_pr_valid     (m_pr_valid),
    .s_pr_valid     (s_pr_valid),
    .m_lqu_trained  (m_lqu_trained),
    .m_pft_valid    (m_pft_valid),
    .m_pft_alloc    (m_pft_alloc),
    .ls1_valid_reg  (u_access.ls1_valid_reg),
    .ls1_req_reg    (u_access.ls1_req_reg),
    .ls1_alive      (u_access.ls1_alive),
    .ls2_valid_reg  (u_access.ls2_valid_reg),
    .ls2_alive      (ls2_alive),
    .ls2_fwd_req_reg(u_access.ls2_fwd_req_reg),
    .ls2_part1_reg  (u_access.ls2_part1_reg),
    .ls3_valid_reg  (u_ls3.ls3_valid_reg),
    .ls3_alive      (u_ls3.ls3_alive),
    .ls3_decides    (u_ls3.ls3_decides),
    .ls3_pair_reg   (u_ls3.ls3_pair_reg),
    .ls3_part1_reg  (u_ls3.ls3_part1_reg),
    .ls3_op_reg     (u_ls3.ls3_op_reg),
    .ls3_mmio_reg   (u_ls3.ls3_mmio_reg),
    .ls3_trained_reg(u_ls3.ls3_trained_reg),
    .s_dcr_bad      (s_dcr_bad),
    .s_mr_tag_bad   (s_mr_tag_bad),
    .s_ras_end      (s_ras_end),
    .m_lde_valid    (m_lde_valid),
    .m_ltr_valid    (m_ltr_valid),
    .m_res_cause    (m_res_cause),
    .m_res_tval     (m_res_tval),
    .m_pr_ok        (m_pr_ok),
    .ls3_tag_bad    (u_ls3.u_status.ls3_tag_bad),
    .ls3_translated (u_ls3.u_status.ls3_translated),
    .ls3_hit_reg    (u_ls3.ls3_hit_reg),
    .data_lost      (u_ls3.u_status.data_lost),
    .data_refetch   (u_ls3.u_status.data_refetch),
    .ls3_va_reg     (u_ls3.ls3_va_reg)
);
