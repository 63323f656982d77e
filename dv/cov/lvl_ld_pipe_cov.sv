`include "lvl_defs.vh"

module lvl_ld_pipe_cov #(
    parameter PIPE = 0
) (
    input logic clk,
    input logic rst,
    input logic m_pft_valid,
    input logic m_pft_alloc,
    input logic ls3_pair_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PREFETCH TRAINING
  c_pft_pipe0: cover property (PIPE == 0 && m_pft_valid);
  c_pft_pipe1: cover property (PIPE == 1 && m_pft_valid);
  c_pft_alloc: cover property (m_pft_valid && m_pft_alloc);
  c_pft_pair: cover property (m_pft_valid && $past(ls3_pair_reg));

endmodule

bind lvl_ld_pipe lvl_ld_pipe_cov #(
    .PIPE(PIPE)
) u_lvl_ld_pipe_cov (
    .clk         (clk),
    .rst         (rst),
    .m_pft_valid (m_pft_valid),
    .m_pft_alloc (m_pft_alloc),
    .ls3_pair_reg(u_ls3.ls3_pair_reg)
);
