// Every allocated LQ entry is freed exactly once.
`include "lvl_defs.vh"

module lvl_lq_free_chk #(
    parameter LQ_ENTRIES = 72
) (
    input logic clk,
    input logic rst,

    input logic [               3:0] s_disp_valid,
    input logic [     4*`LVL_OP_W-1:0] s_disp_op,
    input logic [ 4*`LVL_LQ_ID_W-1:0] s_alloc_lq_id,
    input logic [      LQ_ENTRIES-1:0] m_lq_free_mask
);

  localparam ID_W = `LVL_LQ_ID_W;

  logic [LQ_ENTRIES-1:0] busy_reg;
  logic [LQ_ENTRIES-1:0] taken;
  always_comb begin
    taken = '0;
    for (int k = 0; k < 4; k++) begin
      automatic logic [`LVL_OP_W-1:0] op = s_disp_op[k*`LVL_OP_W+:`LVL_OP_W];
      if (s_disp_valid[k] && op != `LVL_OP_STORE && op != `LVL_OP_FENCE)
        taken[s_alloc_lq_id[k*ID_W+:ID_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) busy_reg <= '0;
    else busy_reg <= (busy_reg & ~m_lq_free_mask) | taken;
  end

  a_lq_free_once :
  assert property (@(posedge clk) disable iff (rst) (m_lq_free_mask & ~busy_reg) == '0);
  a_lq_alloc_free :
  assert property (@(posedge clk) disable iff (rst) (taken & busy_reg & ~m_lq_free_mask) == '0);

endmodule

bind lvl_lq lvl_lq_free_chk #(.LQ_ENTRIES(LQ_ENTRIES)) u_lq_free_chk (.*);
