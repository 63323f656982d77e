// The drain writes a line of the L1D only while the line is held E or M.
`include "lvl_defs.vh"

module lvl_write_unique_chk (
    input logic clk,
    input logic rst,

    input logic [               `LVL_HALVES-1:0] drain_wr,
    input logic [`LVL_BANKS*`LVL_SET_W-1:0] s_drb_bank_set,
    input logic [`LVL_BANKS*`LVL_WAY_W-1:0] s_drb_bank_way
);

  logic [`LVL_HALVES-1:0] held;
  always_comb begin
    for (int h = 0; h < `LVL_HALVES; h++) begin
      automatic logic [`LVL_SET_W-1:0] set = s_drb_bank_set[(h/2)*`LVL_SET_W+:`LVL_SET_W];
      automatic logic [`LVL_WAY_W-1:0] way = s_drb_bank_way[(h/2)*`LVL_WAY_W+:`LVL_WAY_W];
      automatic logic [`LVL_MESI_W-1:0] state = u_state.state_reg[set][way*`LVL_MESI_W+:`LVL_MESI_W];
      held[h] = state == `LVL_MESI_E || state == `LVL_MESI_M;
    end
  end

  a_write_unique :
  assert property (@(posedge clk) disable iff (rst) (drain_wr & ~held) == '0);

endmodule

bind lvl_dcache lvl_write_unique_chk u_write_unique_chk (.*);
