`include "lvl_defs.vh"

// Forwarding outcomes are told apart in the LS3 flags of the forwarding unit.
module lvl_sq_fwd_cov (
    input logic clk,
    input logic rst,
    input logic ls3_valid_reg,
    input logic sel_any,
    input logic sel_amosc,
    input logic sel_split,
    input logic ls3_sel_cover_reg,
    input logic fence_wait,
    input logic m_fwdr_hit,
    input logic m_fwdr_wait_data,
    input logic m_fwdr_wait_drain,
    input logic m_fwdr_pred_wait
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire partial = ls3_valid_reg && sel_any && !sel_amosc && !sel_split && !ls3_sel_cover_reg;

  // FORWARDING
  // A partial cover is forwarded when the store's bytes merge with the cache
  // line, and refused when another older store overlaps the rest of the load.
  c_fwd_full: cover property (m_fwdr_hit && ls3_sel_cover_reg);
  c_fwd_wait_data: cover property (m_fwdr_wait_data);
  c_fwd_partial_taken: cover property (partial && !m_fwdr_wait_drain && !m_fwdr_wait_data && !m_fwdr_pred_wait);
  c_fwd_refused_overlap: cover property (partial && m_fwdr_wait_drain);
  c_fwd_refused_amo_sc: cover property (ls3_valid_reg && sel_any && sel_amosc && m_fwdr_wait_drain);
  c_fwd_refused_split: cover property (ls3_valid_reg && sel_any && sel_split && !sel_amosc && m_fwdr_wait_drain);
  c_fwd_fence: cover property (ls3_valid_reg && !sel_any && fence_wait && m_fwdr_wait_drain);
  c_fwd_predicted: cover property (m_fwdr_pred_wait);

endmodule

bind lvl_sq_fwd lvl_sq_fwd_cov u_lvl_sq_fwd_cov (.*);
