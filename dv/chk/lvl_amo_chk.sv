// Atomics unit checker: result queue, uncached read and reservation rules.
`include "lvl_defs.vh"

module lvl_amo_chk #(
    parameter THREADS = 4
) (
    input logic clk,
    input logic rst,

    input logic                          m_ares_valid,
    input logic                          s_ares_ready,
    input logic [        `LVL_TID_W-1:0] m_ares_tid,
    input logic [        `LVL_ROB_W-1:0] m_ares_rob,
    input logic [         `LVL_XLEN-1:0] m_ares_data,
    input logic [                   3:0] count_reg,
    input logic                          s_amores_valid,
    input logic                          m_ucr_valid,
    input logic                          s_ucr_ready,
    input logic [         `LVL_PA_W-1:0] m_ucr_addr,
    input logic                          s_ucr_rsp_valid,
    input logic [                   1:0] mm_state_reg,
    input logic                          s_mm_valid,
    input logic                          m_mm_ready,
    input logic                          s_flush_valid,
    input logic [        `LVL_TID_W-1:0] s_flush_tid,
    input logic [        `LVL_ROB_W-1:0] s_flush_rob,
    input logic [           THREADS-1:0] resv_valid_reg,
    input logic [           THREADS-1:0] resv_done_reg,
    input logic [THREADS*`LVL_ROB_W-1:0] resv_rob_reg,
    input logic [           THREADS-1:0] lr_take,
    input logic                          s_scq_valid,
    input logic [        `LVL_TID_W-1:0] s_scq_tid,
    input logic                          m_sc_ok,
    input logic                          m_started_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // RESULT QUEUE
  a_ares_hold :
  assert property (m_ares_valid && !s_ares_ready |=> m_ares_valid && $stable(
      m_ares_tid
  ) && $stable(
      m_ares_rob
  ) && $stable(
      m_ares_data
  ))
  else $error("atomic result changed before the core took it");

  a_depth :
  assert property (count_reg <= 4'd8)
  else $error("atomic result queue overflow");

  a_amores_room :
  assert property (s_amores_valid |-> count_reg < 4'd8)
  else $error("atomic result arrives at a full queue");

  // UNCACHED READ
  a_ucr_hold :
  assert property (m_ucr_valid && !s_ucr_ready |=> m_ucr_valid && $stable(m_ucr_addr))
  else $error("uncached read dropped before it was taken");

  a_one_mmio :
  assert property (s_mm_valid && m_mm_ready |-> mm_state_reg == 2'd0)
  else $error("second MMIO load accepted");

  a_rsp_expected :
  assert property (s_ucr_rsp_valid |-> mm_state_reg == 2'd3)
  else $error("uncached read response without a request");

  a_started_before_read :
  assert property ($rose(m_ucr_valid) |-> m_started_valid)
  else $error("uncached read leaves before its start was reported");

  // RESERVATIONS
  a_flush_clears :
  assert property (s_flush_valid && !lr_take[s_flush_tid] && !resv_done_reg[s_flush_tid] &&
  `LVL_ROB_YOUNGER_EQ(resv_rob_reg[s_flush_tid*`LVL_ROB_W+:`LVL_ROB_W], s_flush_rob)
  |=> !resv_valid_reg[$past(
      s_flush_tid
  )])
  else $error("flush of the reserving LR leaves the reservation");

  a_sc_needs_reservation :
  assert property (s_scq_valid && m_sc_ok |-> resv_valid_reg[s_scq_tid])
  else $error("SC succeeds without a reservation");

  a_sc_clears :
  assert property (s_scq_valid && m_sc_ok && !lr_take[s_scq_tid] |=> !resv_valid_reg[$past(
      s_scq_tid
  )])
  else $error("successful SC leaves the reservation");

  // RESET
  // No valid is driven during reset, so the started report stays low in the
  // cycle after rst was sampled high.
  a_started_quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) $past(rst) |-> !m_started_valid)
  else $error("started reported during reset");

  c_mmio :
  cover property (s_ucr_rsp_valid);
  c_full :
  cover property (count_reg >= 4'd4);

endmodule

bind lvl_amo lvl_amo_chk #(.THREADS(THREADS)) u_lvl_amo_chk (.*);
