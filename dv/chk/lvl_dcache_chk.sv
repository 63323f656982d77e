`include "lvl_defs.vh"

module lvl_dcache_chk (
    input logic                             clk,
    input logic                             rst,
    input logic [                      1:0] s_dcq_valid,
    input logic [                      1:0] m_dcr_gnt,
    input logic [                      1:0] m_dcr_hit,
    input logic [                      1:0] m_dcr_rpl,
    input logic [                      2:0] s_t3q_valid,
    input logic [                      2:0] m_t3_gnt,
    input logic [          `LVL_HALVES-1:0] s_drb_rd_halves,
    input logic [          `LVL_HALVES-1:0] s_drb_wr_halves,
    input logic [          `LVL_HALVES-1:0] m_drg_gnt,
    input logic                             s_fbw_valid,
    input logic                             s_mrd_valid,
    input logic                             m_mrd_gnt,
    input logic                             s_fil_valid,
    input logic                             s_fil_tag_we,
    input logic [           `LVL_SET_W-1:0] s_fil_set,
    input logic [           `LVL_WAY_W-1:0] s_fil_way,
    input logic                             s_vic_valid,
    input logic [           `LVL_SET_W-1:0] s_vic_set,
    input logic [           `LVL_WAY_W-1:0] s_vic_way,
    input logic                             s_psw_valid,
    input logic [           `LVL_SET_W-1:0] s_psw_set,
    input logic [           `LVL_WAY_W-1:0] s_psw_way,
    input logic                             s_dsw_valid,
    input logic [           `LVL_SET_W-1:0] s_dsw_set,
    input logic [           `LVL_WAY_W-1:0] s_dsw_way,
    input logic [          `LVL_HALVES-1:0] own_fill,
    input logic [          `LVL_HALVES-1:0] own_mrd,
    input logic [          `LVL_HALVES-1:0] own_drain_rd,
    input logic [          `LVL_HALVES-1:0] own_drain_wr,
    input logic [          `LVL_HALVES-1:0] own_ld0,
    input logic [          `LVL_HALVES-1:0] own_ld1,
    input logic [          `LVL_HALVES-1:0] shared_ld1,
    input logic [`LVL_WAYS*`LVL_MESI_W-1:0] line_state     [`LVL_SETS],
    input logic [            `LVL_WAYS-1:0] line_pf        [`LVL_SETS]
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // KNOWN CONTROL
  a_known :
  assert property (!$isunknown(
      {m_dcr_gnt, m_t3_gnt, m_drg_gnt, m_mrd_gnt, m_dcr_rpl, s_fil_valid}
  ));

  // GRANTS GO ONLY TO REQUESTERS
  a_load_gnt_requested :
  assert property ((m_dcr_gnt & ~s_dcq_valid) == 2'b00);
  a_t3_gnt_requested :
  assert property ((m_t3_gnt & ~s_t3q_valid) == 3'b000);
  a_t3_gnt_onehot :
  assert property ($onehot0(m_t3_gnt));
  a_drain_gnt_requested :
  assert property ((m_drg_gnt & ~(s_drb_rd_halves | s_drb_wr_halves)) == '0);
  a_mrd_gnt_requested :
  assert property (m_mrd_gnt |-> s_mrd_valid);

  // ONE ACCESS PER BANK HALF
  a_half_owner :
  assert property ((own_fill & (own_mrd | own_drain_rd | own_drain_wr | own_ld0 | own_ld1)) == '0 &&
                   (own_mrd & (own_drain_rd | own_drain_wr | own_ld0 | own_ld1)) == '0 &&
                   ((own_drain_rd | own_drain_wr) & (own_ld0 | own_ld1)) == '0 &&
                   (own_drain_rd & own_drain_wr) == '0 && (own_ld0 & own_ld1) == '0);

  // A fill write is never refused, so its beats need no retry.
  a_fill_always_granted :
  assert property (s_fbw_valid |-> own_fill != '0);

  // TAG WRITE CYCLES
  // Load reads go on beside a tag write, but the third copy is not read.
  a_no_read_on_tag_write :
  assert property (s_fil_valid && s_fil_tag_we |-> m_t3_gnt == 3'b000);

  // A replay is reported only for a hit, so a miss is always requested
  a_rpl_on_hit :
  assert property ((m_dcr_rpl & ~m_dcr_hit) == 2'b00);

  // A load granted without its bank reads no half and replays on a hit
  a_no_half_without_bank0 :
  assert property (m_dcr_gnt[0] && own_ld0 == '0 && s_dcq_valid[0] |=> !m_dcr_hit[0] || m_dcr_rpl[0]);
  a_no_half_without_bank1 :
  assert property (m_dcr_gnt[1] && (own_ld1 | shared_ld1) == '0 && s_dcq_valid[1] |=>
                   !m_dcr_hit[1] || m_dcr_rpl[1]);

  // STATE WRITERS NEVER MEET ON ONE WAY
  a_fill_victim :
  assert property (s_fil_valid && s_vic_valid |-> {s_fil_set, s_fil_way} != {s_vic_set, s_vic_way});
  a_fill_probe :
  assert property (s_fil_valid && s_psw_valid |-> {s_fil_set, s_fil_way} != {s_psw_set, s_psw_way});
  a_fill_drain :
  assert property (s_fil_valid && s_dsw_valid |-> {s_fil_set, s_fil_way} != {s_dsw_set, s_dsw_way});
  a_victim_probe :
  assert property (s_vic_valid && s_psw_valid |-> {s_vic_set, s_vic_way} != {s_psw_set, s_psw_way});
  a_victim_drain :
  assert property (s_vic_valid && s_dsw_valid |-> {s_vic_set, s_vic_way} != {s_dsw_set, s_dsw_way});
  a_probe_drain :
  assert property (s_psw_valid && s_dsw_valid |-> {s_psw_set, s_psw_way} != {s_dsw_set, s_dsw_way});

  // PREFETCHED BITS
  logic pf_on_invalid;
  always_comb begin
    pf_on_invalid = 1'b0;
    for (int set = 0; set < `LVL_SETS; set++) begin
      for (int way = 0; way < `LVL_WAYS; way++) begin
        if (line_pf[set][way] && line_state[set][way*`LVL_MESI_W+:`LVL_MESI_W] == `LVL_MESI_I) begin
          pf_on_invalid = 1'b1;
        end
      end
    end
  end

  a_pf_valid_line :
  assert property (!pf_on_invalid);

endmodule

bind lvl_dcache lvl_dcache_chk u_lvl_dcache_chk (
    .clk            (clk),
    .rst            (rst),
    .s_dcq_valid    (s_dcq_valid),
    .m_dcr_gnt      (m_dcr_gnt),
    .m_dcr_hit      (m_dcr_hit),
    .m_dcr_rpl      (m_dcr_rpl),
    .s_t3q_valid    (s_t3q_valid),
    .m_t3_gnt       (m_t3_gnt),
    .s_drb_rd_halves(s_drb_rd_halves),
    .s_drb_wr_halves(s_drb_wr_halves),
    .m_drg_gnt      (m_drg_gnt),
    .s_fbw_valid    (s_fbw_valid),
    .s_mrd_valid    (s_mrd_valid),
    .m_mrd_gnt      (m_mrd_gnt),
    .s_fil_valid    (s_fil_valid),
    .s_fil_tag_we   (s_fil_tag_we),
    .s_fil_set      (s_fil_set),
    .s_fil_way      (s_fil_way),
    .s_vic_valid    (s_vic_valid),
    .s_vic_set      (s_vic_set),
    .s_vic_way      (s_vic_way),
    .s_psw_valid    (s_psw_valid),
    .s_psw_set      (s_psw_set),
    .s_psw_way      (s_psw_way),
    .s_dsw_valid    (s_dsw_valid),
    .s_dsw_set      (s_dsw_set),
    .s_dsw_way      (s_dsw_way),
    .own_fill       (own_fill),
    .own_mrd        (own_mrd),
    .own_drain_rd   (own_drain_rd),
    .own_drain_wr   (own_drain_wr),
    .own_ld0        (own_ld0),
    .own_ld1        (own_ld1),
    .shared_ld1     (shared_ld1),
    .line_state     (u_state.state_reg),
    .line_pf        (u_state.pf_reg)
);
