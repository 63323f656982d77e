`include "lvl_defs.vh"

module lvl_dcache_cov (
    input logic                   clk,
    input logic                   rst,
    input logic [            1:0] seen_pf,
    input logic                   s_vic_valid,
    input logic [ `LVL_SET_W-1:0] s_vic_set,
    input logic [ `LVL_WAY_W-1:0] s_vic_way,
    input logic                   s_psw_valid,
    input logic [ `LVL_SET_W-1:0] s_psw_set,
    input logic [ `LVL_WAY_W-1:0] s_psw_way,
    input logic [`LVL_MESI_W-1:0] s_psw_state,
    input logic [  `LVL_WAYS-1:0] line_pf    [`LVL_SETS]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PREFETCHED BIT CLEARS
  c_pf_clear_load: cover property (seen_pf != 2'b00);
  c_pf_clear_evict: cover property (s_vic_valid && line_pf[s_vic_set][s_vic_way]);
  c_pf_clear_probe: cover property (s_psw_valid && s_psw_state == `LVL_MESI_I && line_pf[s_psw_set][s_psw_way]);

endmodule

bind lvl_dcache lvl_dcache_cov u_lvl_dcache_cov (
    .clk        (clk),
    .rst        (rst),
    .seen_pf    (u_state.seen_pf),
    .s_vic_valid(s_vic_valid),
    .s_vic_set  (s_vic_set),
    .s_vic_way  (s_vic_way),
    .s_psw_valid(s_psw_valid),
    .s_psw_set  (s_psw_set),
    .s_psw_way  (s_psw_way),
    .s_psw_state(s_psw_state),
    .line_pf    (u_state.pf_reg)
);
