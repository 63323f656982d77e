// Assertions on the dependence predictor's prediction, training and clears.
`include "lvl_defs.vh"

module lvl_mdp_chk #(
    parameter THREADS = 4
) (
    input logic clk,
    input logic rst,

    input logic [                `LVL_DISP_W-1:0] s_disp_valid,
    input logic [                `LVL_DISP_W-1:0] d1_load_reg,
    input logic [                `LVL_DISP_W-1:0] m_mdp_valid,
    input logic [                `LVL_DISP_W-1:0] m_mdp_pred_valid,
    input logic                                   clear,
    input logic                                   s_train_valid,
    input logic [                 `LVL_TID_W-1:0] s_train_tid,
    input logic [                 `LVL_PCH_W-1:0] s_train_ld_pch,
    input logic [                 `LVL_PCH_W-1:0] s_train_st_pch,
    input logic [            (1<<`LVL_PCH_W)-1:0] ssit_valid_reg,
    input logic [ (1<<`LVL_PCH_W)*`LVL_TID_W-1:0] ssit_tid_reg,
    input logic [(1<<`LVL_PCH_W)*`LVL_SSID_W-1:0] ssit_id_reg,
    input logic                                   s_flush_valid,
    input logic [                 `LVL_TID_W-1:0] s_flush_tid,
    input logic [   THREADS*(1<<`LVL_SSID_W)-1:0] lfst_valid_reg
);

  localparam TID_W = `LVL_TID_W;
  localparam SSID_W = `LVL_SSID_W;
  localparam SETS = 1 << SSID_W;

  // LAST TRAINING AND FLUSH
  logic trained_reg;
  logic [`LVL_PCH_W-1:0] trained_ld_reg;
  logic [`LVL_PCH_W-1:0] trained_st_reg;
  logic [TID_W-1:0] trained_tid_reg;
  logic flushed_reg;
  logic [TID_W-1:0] flushed_tid_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      trained_reg <= 1'b0;
      flushed_reg <= 1'b0;
    end else begin
      trained_reg <= s_train_valid && !clear;
      flushed_reg <= s_flush_valid && !clear;
    end
    trained_ld_reg  <= s_train_ld_pch;
    trained_st_reg  <= s_train_st_pch;
    trained_tid_reg <= s_train_tid;
    flushed_tid_reg <= s_flush_tid & (THREADS - 1);
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // PREDICTION
  a_echo_valid :
  assert property (##1 m_mdp_valid == $past(s_disp_valid));
  a_loads_only :
  assert property ((m_mdp_pred_valid & ~d1_load_reg) == '0);
  a_clear_forgets :
  assert property (clear |=> m_mdp_pred_valid == '0);

  // TRAINING
  a_train_merges :
  assert property (trained_reg |-> ssit_valid_reg[trained_ld_reg] && ssit_valid_reg[trained_st_reg]
      && ssit_tid_reg[trained_ld_reg*TID_W+:TID_W] == trained_tid_reg
      && ssit_id_reg[trained_ld_reg*SSID_W+:SSID_W] == ssit_id_reg[trained_st_reg*SSID_W+:SSID_W]);

  // CLEARS
  a_clear_empties :
  assert property (clear |=> ssit_valid_reg == '0 && lfst_valid_reg == '0);
  a_flush_empties :
  assert property (flushed_reg |-> lfst_valid_reg[flushed_tid_reg*SETS+:SETS] == '0);

endmodule

bind lvl_mdp lvl_mdp_chk #(.THREADS(THREADS)) u_mdp_chk (.*);
