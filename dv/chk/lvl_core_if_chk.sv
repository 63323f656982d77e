`include "lvl_defs.vh"

module lvl_core_if_chk #(
    parameter THREADS = 4
) (
    input logic clk,
    input logic rst,

    input logic [             1:0] s_rp_next,
    input logic                    s_tagwr_next,
    input logic [             1:0] m_ld_ready,
    input logic [             1:0] s_res_valid,
    input logic [             1:0] s_res_busy,
    input logic                    s_ares_valid,
    input logic [  `LVL_ROB_W-1:0] s_ares_rob,
    input logic [  `LVL_TID_W-1:0] s_ares_tid,
    input logic                    m_ares_ready,
    input logic                    ares_take,
    input logic                    ares_port,
    input logic [             1:0] m_ldres_valid,
    input logic [2*`LVL_TID_W-1:0] m_ldres_tid,
    input logic [2*`LVL_ROB_W-1:0] m_ldres_rob,
    input logic [             1:0] m_wake_valid,
    input logic [             1:0] m_replay_valid,
    input logic                    s_flush_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // ISSUE READY
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> m_ld_ready == 2'b00);

  a_open_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) $fell(rst) |-> m_ld_ready == 2'b11);

  a_ready_follows_replay :
  assert property (s_rp_next[0] || s_tagwr_next |=> !m_ld_ready[0]);

  a_ready_follows_replay1 :
  assert property (s_rp_next[1] || s_tagwr_next |=> !m_ld_ready[1]);

  a_known :
  assert property (!$isunknown(
      {m_ld_ready, m_ares_ready, m_ldres_valid, m_wake_valid, m_replay_valid}
  ));

  // RESULT PORTS
  a_res_needs_busy0 :
  assert property (s_res_valid[0] |-> s_res_busy[0]);

  a_res_needs_busy1 :
  assert property (s_res_valid[1] |-> s_res_busy[1]);

  a_ares_free_port :
  assert property (ares_take |-> !s_res_valid[ares_port]);

  a_ares_held :
  assert property (s_ares_valid && !m_ares_ready |=> s_ares_valid && $stable(
      s_ares_rob
  ) && $stable(
      s_ares_tid
  ));

  a_result_known :
  assert property (m_ldres_valid[0] |-> !$isunknown(
      {m_ldres_tid[0+:`LVL_TID_W], m_ldres_rob[0+:`LVL_ROB_W]}
  ));

  // A woken load answers on its port two cycles later unless a flush came
  a_wake_answered0 :
  assert property (m_wake_valid[0] && !s_flush_valid ##1 !s_flush_valid |=>
                   m_ldres_valid[0] || m_replay_valid[0]);

  a_wake_answered1 :
  assert property (m_wake_valid[1] && !s_flush_valid ##1 !s_flush_valid |=>
                   m_ldres_valid[1] || m_replay_valid[1]);

endmodule

bind lvl_core_if lvl_core_if_chk #(
    .THREADS(THREADS)
) u_core_if_chk (
    .clk           (clk),
    .rst           (rst),
    .s_rp_next     (s_rp_next),
    .s_tagwr_next  (s_tagwr_next),
    .m_ld_ready    (m_ld_ready),
    .s_res_valid   (s_res_valid),
    .s_res_busy    (s_res_busy),
    .s_ares_valid  (s_ares_valid),
    .s_ares_rob    (s_ares_rob),
    .s_ares_tid    (s_ares_tid),
    .m_ares_ready  (m_ares_ready),
    .ares_take     (ares_take),
    .ares_port     (ares_port),
    .m_ldres_valid (m_ldres_valid),
    .m_ldres_tid   (m_ldres_tid),
    .m_ldres_rob   (m_ldres_rob),
    .m_wake_valid  (m_wake_valid),
    .m_replay_valid(m_replay_valid),
    .s_flush_valid (s_flush_valid)
);
