// Maintenance groups keep their line and handshake, and the drain's error reports and stops agree.
`include "lvl_defs.vh"

module lvl_sq_error_chk #(
    parameter SLOTS = 6
) (
    input logic clk,
    input logic rst,

    input logic                     m_mnd_valid,
    input logic                     s_mnd_ready,
    input logic [ `LVL_MAINT_W-1:0] m_mnd_action,
    input logic [  `LVL_SYND_W-1:0] m_mnd_syndrome,
    input logic [  `LVL_LINE_W-1:0] m_mnd_line,
    input logic [            6-1:0] m_lk_valid,
    input logic [6*`LVL_LINE_W-1:0] m_lk_line,
    input logic [        SLOTS-1:0] sl_mnt,

    input logic [`LVL_HALVES-1:0] m_dde_valid,
    input logic [`LVL_HALVES-1:0] m_dde_uncorrectable,
    input logic [`LVL_HALVES-1:0] m_dde_poison,
    input logic                   m_dtr_valid,
    input logic [  `LVL_WAYS-1:0] m_dtr_ways,

    input logic tag_dsw,
    input logic rd2_dsw,
    input logic kill_reg,
    input logic kill_next,
    input logic amo_fault
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // MAINTENANCE GROUP
  a_one_maintenance :
  assert property ($countones(sl_mnt) <= 1);

  a_mnd_hold :
  assert property (m_mnd_valid && !s_mnd_ready |=> m_mnd_valid && $stable(
      m_mnd_action
  ) && $stable(
      m_mnd_syndrome
  ) && $stable(
      m_mnd_line
  ));

  // The group holds its line locked until the queue takes its end.
  logic mnd_locked;
  always_comb begin
    mnd_locked = 1'b0;
    for (int s = 0; s < 6; s++)
    if (m_lk_valid[s] && m_lk_line[s*`LVL_LINE_W+:`LVL_LINE_W] == m_mnd_line) mnd_locked = 1'b1;
  end
  a_mnd_locked :
  assert property (m_mnd_valid |-> mnd_locked);

  // REPORTS
  a_dde_nested :
  assert property ((m_dde_poison & ~m_dde_uncorrectable) == '0 &&
                   (m_dde_uncorrectable & ~m_dde_valid) == '0);
  a_dtr_ways :
  assert property (m_dtr_valid |-> m_dtr_ways != '0);

  // STOPS AND STATE WRITES
  // The state write of a group deferred to D3 never meets one from D2.
  a_dsw_single :
  assert property (!(tag_dsw && rd2_dsw));
  a_stop_no_state :
  assert property (kill_next |-> !rd2_dsw);
  a_fault_no_stop :
  assert property (!(kill_next && amo_fault));

endmodule

bind lvl_sq_group lvl_sq_error_chk u_lvl_sq_error_chk (.*);
