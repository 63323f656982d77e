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

  wire refused = ls3_valid_reg && sel_any && !m_fwdr_wait_data;

  // FORWARDING
  c_fwd_full: cover property (m_fwdr_hit);
  c_fwd_wait_data: cover property (m_fwdr_wait_data);
  c_fwd_partial: cover property (refused && !sel_amosc && !sel_split && !ls3_sel_cover_reg);
  c_fwd_refused_amo_sc: cover property (refused && sel_amosc);
  c_fwd_refused_split: cover property (refused && sel_split && !sel_amosc);
  c_fwd_fence: cover property (ls3_valid_reg && !sel_any && fence_wait && m_fwdr_wait_drain);
  c_fwd_predicted: cover property (m_fwdr_pred_wait);

endmodule

bind lvl_sq_fwd lvl_sq_fwd_cov u_lvl_sq_fwd_cov (.*);
