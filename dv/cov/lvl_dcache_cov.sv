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
    input logic [  `LVL_WAYS-1:0] line_pf    [`LVL_SETS],

    // ERROR PROTECTION
    input logic                       s_fil_valid,
    input logic                       s_fil_tag_we,
    input logic                       s_fil_repair,
    input logic [`LVL_TAG_COPIES-1:0] s_fil_flip_copies,
    input logic                       s_rtr_valid,
    input logic                       m_rtr_gnt,
    input logic [                2:0] s_t3q_valid,
    input logic [    2*`LVL_WAYS-1:0] m_ldt_bad,
    input logic [      `LVL_WAYS-1:0] m_t3r_bad,
    input logic [                1:0] ls1_valid,
    input logic [                1:0] ld_unknown,
    input logic                       wr_last,
    input logic                       wr_repair
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PREFETCHED BIT CLEARS
  c_pf_clear_load :
  cover property (seen_pf != 2'b00);
  c_pf_clear_evict :
  cover property (s_vic_valid && line_pf[s_vic_set][s_vic_way]);
  c_pf_clear_probe :
  cover property (s_psw_valid && s_psw_state == `LVL_MESI_I && line_pf[s_psw_set][s_psw_way]);

  // TAG PARITY
  c_ld0_bad :
  cover property (m_ldt_bad[0+:`LVL_WAYS] != '0);
  c_ld1_bad :
  cover property (m_ldt_bad[`LVL_WAYS+:`LVL_WAYS] != '0);
  c_ld_bad_two_ways :
  cover property (!$onehot0(m_ldt_bad[0+:`LVL_WAYS]) || !$onehot0(m_ldt_bad[`LVL_WAYS+:`LVL_WAYS]));
  c_t3_bad :
  cover property (m_t3r_bad != '0);
  c_fill_flip :
  cover property (s_fil_valid && s_fil_tag_we && !s_fil_repair && s_fil_flip_copies != '0);

  // TAG REPAIR
  c_repair_read :
  cover property (m_rtr_gnt);
  c_repair_read_after_probe :
  cover property (s_rtr_valid && s_t3q_valid[0]);
  c_repair_read_after_fill :
  cover property (s_rtr_valid && s_fil_valid && s_fil_tag_we && !s_fil_repair);
  c_repair_read_before_drain :
  cover property (m_rtr_gnt && s_t3q_valid[1]);
  c_repair_write :
  cover property (s_fil_valid && s_fil_repair);
  c_repair_write_load :
  cover property (wr_last && wr_repair && ls1_valid != 2'b00);
  c_repair_write_replay :
  cover property (wr_last && wr_repair && (ld_unknown & ls1_valid) != 2'b00);

endmodule

bind lvl_dcache lvl_dcache_cov u_lvl_dcache_cov (
    .clk              (clk),
    .rst              (rst),
    .seen_pf          (u_state.seen_pf),
    .s_vic_valid      (s_vic_valid),
    .s_vic_set        (s_vic_set),
    .s_vic_way        (s_vic_way),
    .s_psw_valid      (s_psw_valid),
    .s_psw_set        (s_psw_set),
    .s_psw_way        (s_psw_way),
    .s_psw_state      (s_psw_state),
    .line_pf          (u_state.pf_reg),
    .s_fil_valid      (s_fil_valid),
    .s_fil_tag_we     (s_fil_tag_we),
    .s_fil_repair     (s_fil_repair),
    .s_fil_flip_copies(s_fil_flip_copies),
    .s_rtr_valid      (s_rtr_valid),
    .m_rtr_gnt        (m_rtr_gnt),
    .s_t3q_valid      (s_t3q_valid),
    .m_ldt_bad        (m_ldt_bad),
    .m_t3r_bad        (m_t3r_bad),
    .ls1_valid        (ls1_valid_reg),
    .ld_unknown       (ld_unknown),
    .wr_last          (wr_last_reg),
    .wr_repair        (wr_repair_reg)
);
