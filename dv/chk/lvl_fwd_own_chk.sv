// Forwarding takes data only from an older store of the load's own thread.
`include "lvl_defs.vh"

module lvl_fwd_own_chk #(
    parameter SQ_ENTRIES = 48
) (
    input logic clk,
    input logic rst,

    input logic                                 s_fwdq_valid,
    input logic [               `LVL_TID_W-1:0] s_fwdq_tid,
    input logic [              `LVL_MASK_W-1:0] s_fwdq_mask,
    input logic [            `LVL_SQ_POS_W-1:0] s_fwdq_tail,
    input logic                                 s_fwdq_kill,
    input logic                                 m_fwdr_hit,
    input logic [              `LVL_MASK_W-1:0] m_fwdr_mask,
    input logic                                 m_fwdr_wait_data,
    input logic                                 m_fwdr_wait_drain,
    input logic                                 m_fwdr_pred_wait,
    input logic [                `LVL_XLEN-1:0] m_fwdr_data,
    input logic [        (1<<`LVL_SQ_ID_W)-1:0] s_ent_valid,
    input logic [        (1<<`LVL_SQ_ID_W)-1:0] s_ent_wrap,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_TID_W-1:0] s_ent_tid,
    input logic [     SQ_ENTRIES*`LVL_XLEN-1:0] s_ent_data
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;

  // CANDIDATES AT LS0
  // Stores of the load's thread in the queue and older than its position.
  logic [N-1:0] older;
  always_comb begin
    for (int e = 0; e < N; e++) begin
      automatic logic [`LVL_SQ_POS_W-1:0] pos = {s_ent_wrap[e], ID_W'(e)};
      older[e] = s_ent_valid[e] && s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W] == s_fwdq_tid
          && ((pos[ID_W] == s_fwdq_tail[ID_W]) ? pos[ID_W-1:0] < s_fwdq_tail[ID_W-1:0]
                                               : pos[ID_W-1:0] >= s_fwdq_tail[ID_W-1:0]);
    end
  end

  logic [2:0] valid_reg;
  logic [N-1:0] older_reg[3];
  logic [`LVL_MASK_W-1:0] mask_reg[3];
  always_ff @(posedge clk) begin
    if (rst) valid_reg <= '0;
    else valid_reg <= {valid_reg[1] && !s_fwdq_kill, valid_reg[0], s_fwdq_valid};
    older_reg[0] <= older;
    older_reg[1] <= older_reg[0];
    older_reg[2] <= older_reg[1];
    mask_reg[0]  <= s_fwdq_mask;
    mask_reg[1]  <= mask_reg[0];
    mask_reg[2]  <= mask_reg[1];
  end

  // LS3 RESULT
  // A hit takes every byte of the load, and a partial cover the bytes of the
  // selected store, the rest coming from the L1D.
  logic waiting;
  logic [`LVL_MASK_W-1:0] taken;
  logic own;
  always_comb begin
    waiting = m_fwdr_wait_data || m_fwdr_wait_drain || m_fwdr_pred_wait;
    taken = m_fwdr_hit ? mask_reg[2] : waiting ? '0 : m_fwdr_mask & mask_reg[2];
    own = 1'b0;
    for (int e = 0; e < N; e++) begin
      automatic logic same = older_reg[2][e];
      for (int b = 0; b < `LVL_MASK_W; b++)
        if (taken[b] && m_fwdr_data[b*8+:8] != s_ent_data[e*`LVL_XLEN+b*8+:8]) same = 1'b0;
      if (same) own = 1'b1;
    end
  end

  a_fwd_own_thread :
  assert property (@(posedge clk) disable iff (rst) valid_reg[2] && taken != '0 |-> own);

endmodule

bind lvl_sq_fwd lvl_fwd_own_chk #(.SQ_ENTRIES(SQ_ENTRIES)) u_fwd_own_chk (.*);
