`include "lvl_defs.vh"

module lvl_core_if_chk #(
    parameter THREADS = 4
) (
    input logic clk,
    input logic rst,

    input logic [             1:0] s_rp_next,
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
    input logic [2*`LVL_TID_W-1:0] m_wake_tid,
    input logic [2*`LVL_ROB_W-1:0] m_wake_rob,
    input logic [             1:0] m_replay_valid,
    input logic [2*`LVL_TID_W-1:0] m_replay_tid,
    input logic [2*`LVL_ROB_W-1:0] m_replay_rob,
    input logic                    m_stdone_valid,
    input logic [  `LVL_TID_W-1:0] m_stdone_tid,
    input logic [  `LVL_ROB_W-1:0] m_stdone_rob,
    input logic                    s_flush_valid,
    input logic [  `LVL_TID_W-1:0] s_flush_tid,
    input logic [  `LVL_ROB_W-1:0] s_flush_rob
);

  function automatic logic killed;
    input logic [`LVL_TID_W-1:0] tid;
    input logic [`LVL_ROB_W-1:0] rob;
    input logic [`LVL_TID_W-1:0] flush_tid;
    input logic [`LVL_ROB_W-1:0] flush_rob;
    logic younger;
    younger = `LVL_ROB_YOUNGER_EQ(rob, flush_rob);
    return tid == flush_tid && younger;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // ISSUE READY
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> m_ld_ready == 2'b00);

  a_open_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) $fell(rst) |-> m_ld_ready == 2'b11);

  a_ready_follows_replay :
  assert property (s_rp_next[0] |=> !m_ld_ready[0]);

  a_ready_follows_replay1 :
  assert property (s_rp_next[1] |=> !m_ld_ready[1]);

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

  // FLUSH
  // Nothing is returned for a killed ROB ID from the cycle after the flush
  logic                  flush_prev_valid;
  logic [`LVL_TID_W-1:0] flush_prev_tid;
  logic [`LVL_ROB_W-1:0] flush_prev_rob;

  always_ff @(posedge clk) begin
    flush_prev_valid <= !rst && s_flush_valid;
    flush_prev_tid   <= s_flush_tid;
    flush_prev_rob   <= s_flush_rob;
  end

  a_no_stdone_after_flush :
  assert property (!(flush_prev_valid && m_stdone_valid && killed(
      m_stdone_tid, m_stdone_rob, flush_prev_tid, flush_prev_rob
  )));

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      wire [`LVL_TID_W-1:0] res_tid = m_ldres_tid[p*`LVL_TID_W+:`LVL_TID_W];
      wire [`LVL_ROB_W-1:0] res_rob = m_ldres_rob[p*`LVL_ROB_W+:`LVL_ROB_W];
      wire [`LVL_TID_W-1:0] rpl_tid = m_replay_tid[p*`LVL_TID_W+:`LVL_TID_W];
      wire [`LVL_ROB_W-1:0] rpl_rob = m_replay_rob[p*`LVL_ROB_W+:`LVL_ROB_W];
      wire [`LVL_TID_W-1:0] wk_tid = m_wake_tid[p*`LVL_TID_W+:`LVL_TID_W];
      wire [`LVL_ROB_W-1:0] wk_rob = m_wake_rob[p*`LVL_ROB_W+:`LVL_ROB_W];

      a_no_result_after_flush :
      assert property (!(flush_prev_valid && m_ldres_valid[p] && killed(
          res_tid, res_rob, flush_prev_tid, flush_prev_rob
      )));

      a_no_replay_after_flush :
      assert property (!(flush_prev_valid && m_replay_valid[p] && killed(
          rpl_tid, rpl_rob, flush_prev_tid, flush_prev_rob
      )));

      a_no_wake_after_flush :
      assert property (!(flush_prev_valid && m_wake_valid[p] && killed(
          wk_tid, wk_rob, flush_prev_tid, flush_prev_rob
      )));
    end
  endgenerate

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
    .m_wake_tid    (m_wake_tid),
    .m_wake_rob    (m_wake_rob),
    .m_replay_valid(m_replay_valid),
    .m_replay_tid  (m_replay_tid),
    .m_replay_rob  (m_replay_rob),
    .m_stdone_valid(m_stdone_valid),
    .m_stdone_tid  (m_stdone_tid),
    .m_stdone_rob  (m_stdone_rob),
    .s_flush_valid (s_flush_valid),
    .s_flush_tid   (s_flush_tid),
    .s_flush_rob   (s_flush_rob)
);
