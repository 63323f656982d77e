`include "lvl_defs.vh"

module lvl_ld_pipe_cov #(
    parameter PIPE = 0
) (
    input logic clk,
    input logic rst,
    input logic m_pft_valid,
    input logic m_pft_alloc,
    input logic ls3_pair_reg,

    input logic                        m_res_valid,
    input logic                        m_res_exc,
    input logic                        m_lqu_valid,
    input logic [     `LVL_WAIT_W-1:0] m_lqu_wait,
    input logic [`LVL_BANK_HALVES-1:0] m_lde_valid,
    input logic [`LVL_BANK_HALVES-1:0] m_lde_uncorrectable,
    input logic                        m_ltr_valid,
    input logic                        m_pr_valid,
    input logic                        ls3_decides,
    input logic [       `LVL_OP_W-1:0] ls3_op_reg,
    input logic                        ls3_hit_reg,
    input logic                        ls3_tag_bad,
    input logic                        ls3_dirty_reg,
    input logic                        data_lost,
    input logic                        data_refetch,
    input logic [`LVL_BANK_HALVES-1:0] half_taken,
    input logic [`LVL_BANK_HALVES-1:0] ls3_poisoned_reg,
    input logic [     `LVL_WAIT_W-1:0] raw_wait,
    input logic [     `LVL_WAIT_W-1:0] own_wait
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PREFETCH TRAINING
  c_pft_pipe0: cover property (PIPE == 0 && m_pft_valid);
  c_pft_pipe1: cover property (PIPE == 1 && m_pft_valid);
  c_pft_alloc: cover property (m_pft_valid && m_pft_alloc);
  c_pft_pair: cover property (m_pft_valid && $past(ls3_pair_reg));

  // DATA ERRORS
  wire taken_error = ls3_hit_reg && (data_lost || data_refetch);

  c_corrected_result: cover property (m_res_valid && !m_res_exc && |(m_lde_valid & ~m_lde_uncorrectable));
  c_untaken_uncorrectable: cover property (m_res_valid && !m_res_exc && |(m_lde_valid & m_lde_uncorrectable));
  c_refetch_wait: cover property (m_lqu_valid && m_lqu_wait == `LVL_WAIT_MAINT);
  c_dirty_fault: cover property (m_res_valid && m_res_exc && ls3_hit_reg && ls3_dirty_reg && data_lost);
  c_poison_fault: cover property (m_res_valid && m_res_exc && ls3_hit_reg && |(half_taken & ls3_poisoned_reg));
  c_pair_error: cover property (m_pr_valid && (taken_error || ls3_tag_bad));
  c_lr_error: cover property (ls3_decides && ls3_op_reg == `LVL_OP_LR && (taken_error || ls3_tag_bad));

  // TAG PARITY AND END EVENTS
  c_tag_bad: cover property (m_ltr_valid);
  c_repair_wait: cover property (m_lqu_valid && m_lqu_wait == `LVL_WAIT_REPAIR);
  // The pass's own maintenance or repair wait ended while it was in flight.
  c_end_in_flight: cover property (ls3_decides && own_wait == `LVL_WAIT_NONE &&
                                   (raw_wait == `LVL_WAIT_MAINT || raw_wait == `LVL_WAIT_REPAIR));

endmodule

bind lvl_ld_pipe lvl_ld_pipe_cov #(
    .PIPE(PIPE)
) u_lvl_ld_pipe_cov (
    .clk         (clk),
    .rst         (rst),
    .m_pft_valid (m_pft_valid),
    .m_pft_alloc (m_pft_alloc),
    .ls3_pair_reg(u_ls3.ls3_pair_reg),
    .m_res_valid(m_res_valid),
    .m_res_exc(m_res_exc),
    .m_lqu_valid(m_lqu_valid),
    .m_lqu_wait(m_lqu_wait),
    .m_lde_valid(m_lde_valid),
    .m_lde_uncorrectable(m_lde_uncorrectable),
    .m_ltr_valid(m_ltr_valid),
    .m_pr_valid(m_pr_valid),
    .ls3_decides(u_ls3.ls3_decides),
    .ls3_op_reg(u_ls3.ls3_op_reg),
    .ls3_hit_reg(u_ls3.ls3_hit_reg),
    .ls3_tag_bad(u_ls3.u_status.ls3_tag_bad),
    .ls3_dirty_reg(u_ls3.ls3_dirty_reg),
    .data_lost(u_ls3.u_status.data_lost),
    .data_refetch(u_ls3.u_status.data_refetch),
    .half_taken(u_ls3.u_status.half_taken),
    .ls3_poisoned_reg(u_ls3.ls3_poisoned_reg),
    .raw_wait(u_ls3.u_status.raw_wait),
    .own_wait(u_ls3.u_status.m_own_wait)
);
