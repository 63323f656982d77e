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
    input logic [          `LVL_MESI_W-1:0] s_psw_state,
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
    input logic [            `LVL_WAYS-1:0] line_pf        [`LVL_SETS],

    // ERROR PROTECTION
    input logic                                s_fil_repair,
    input logic                                s_rtr_valid,
    input logic                                m_rtr_gnt,
    input logic [             2*`LVL_WAYS-1:0] m_ldt_bad,
    input logic [ 2*`LVL_WAYS*`LVL_MESI_W-1:0] m_ldt_state,
    input logic [               `LVL_WAYS-1:0] m_t3r_bad,
    input logic [   `LVL_WAYS*`LVL_MESI_W-1:0] m_t3r_state,
    input logic [                         1:0] ls1_valid,
    input logic [                         1:0] ld_hit,
    input logic [              `LVL_SET_W-1:0] ls1_set     [2],
    input logic                                wr_last,
    input logic                                wr_repair,
    input logic [              `LVL_SET_W-1:0] wr_set,
    input logic [              `LVL_WAY_W-1:0] wr_way,
    input logic [             `LVL_HALVES-1:0] bank_we,
    input logic [`LVL_HALVES*`LVL_CHECK_W-1:0] bank_wcheck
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
  // A repair writes only the tag, so a probe or a drain may write the same
  // way's state beside it. A way in the repair queue is never a victim.
  a_fill_victim :
  assert property (s_fil_valid && s_vic_valid |-> {s_fil_set, s_fil_way} != {s_vic_set, s_vic_way});
  a_fill_probe :
  assert property (s_fil_valid && !s_fil_repair && s_psw_valid |-> {s_fil_set, s_fil_way} != {s_psw_set, s_psw_way});
  a_fill_drain :
  assert property (s_fil_valid && !s_fil_repair && s_dsw_valid |-> {s_fil_set, s_fil_way} != {s_dsw_set, s_dsw_way});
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

  function automatic logic [`LVL_WAYS-1:0] valid_ways(
      input logic [`LVL_WAYS*`LVL_MESI_W-1:0] state);
    for (int way = 0; way < `LVL_WAYS; way++) begin
      valid_ways[way] = state[way*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I;
    end
  endfunction

  wire tag_write = s_fil_valid && s_fil_tag_we;

  a_protection_known :
  assert property (!$isunknown({m_ldt_bad, m_t3r_bad, m_rtr_gnt, s_fil_repair}));

  // TAG WORDS WRITTEN BEFORE USE
  // Parity is checked only in valid ways, which is sound only while every
  // valid way has had its tag word written since reset.
  logic [`LVL_WAYS-1:0] tag_written[`LVL_SETS];
  logic valid_unwritten;

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int set = 0; set < `LVL_SETS; set++) tag_written[set] <= '0;
    end else if (tag_write) begin
      tag_written[s_fil_set][s_fil_way] <= 1'b1;
    end
  end

  always_comb begin
    valid_unwritten = 1'b0;
    for (int set = 0; set < `LVL_SETS; set++) begin
      if ((valid_ways(line_state[set]) & ~tag_written[set]) != '0) valid_unwritten = 1'b1;
    end
  end

  a_valid_tag_written :
  assert property (!valid_unwritten);

  // PARITY ONLY OF VALID WAYS THAT WERE READ
  for (genvar pipe = 0; pipe < 2; pipe++) begin : g_pipe
    wire [`LVL_WAYS-1:0] bad = m_ldt_bad[pipe*`LVL_WAYS+:`LVL_WAYS];

    a_ld_bad_valid :
    assert property ((bad & ~valid_ways(
        m_ldt_state[pipe*`LVL_WAYS*`LVL_MESI_W+:`LVL_WAYS*`LVL_MESI_W]
    )) == '0);
    a_ld_bad_issued :
    assert property (!ls1_valid[pipe] |-> bad == '0);
    a_ld_bad_not_skipped :
    assert property (wr_last |-> !bad[wr_way]);

    // A load of the repaired set that no other way serves replays.
    a_repair_same_set :
    assert property (ls1_valid[pipe] && wr_last && wr_repair && ls1_set[pipe] == wr_set && !ld_hit[pipe] |->
                     m_dcr_rpl[pipe]);
  end

  a_t3_bad_valid :
  assert property ((m_t3r_bad & ~valid_ways(m_t3r_state)) == '0);

  // TAG REPAIR READ
  // The repair unit clears the load issue slot, and the third copy goes to
  // the repair only when no tag write or probe holds it.
  a_repair_read_no_issue :
  assert property (s_rtr_valid |-> s_dcq_valid == 2'b00);
  a_repair_read_gnt :
  assert property (m_rtr_gnt == (s_rtr_valid && !tag_write && !s_t3q_valid[0]));
  a_repair_read_port :
  assert property (m_rtr_gnt |-> m_t3_gnt == 3'b000);

  // TAG REPAIR WRITE
  a_repair_tag_write :
  assert property (s_fil_valid && s_fil_repair |-> s_fil_tag_we);
  a_repair_valid_way :
  assert property (s_fil_valid && s_fil_repair |->
                   line_state[s_fil_set][s_fil_way*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I);

  // state of the repaired way after the write cycle
  logic [`LVL_MESI_W-1:0] repair_state;
  always_ff @(posedge clk) begin
    if (s_psw_valid && ({s_psw_set, s_psw_way} == {s_fil_set, s_fil_way})) begin
      repair_state <= s_psw_state;
    end else if (s_dsw_valid && ({s_dsw_set, s_dsw_way} == {s_fil_set, s_fil_way})) begin
      repair_state <= `LVL_MESI_M;
    end else begin
      repair_state <= line_state[s_fil_set][s_fil_way*`LVL_MESI_W+:`LVL_MESI_W];
    end
  end

  a_repair_keeps_state :
  assert property (s_fil_valid && s_fil_repair |=> line_state[$past(
      s_fil_set
  )][$past(
      s_fil_way
  )*`LVL_MESI_W+:`LVL_MESI_W] == repair_state);

  // FULL WORDS WRITTEN
  for (genvar half = 0; half < `LVL_HALVES; half++) begin : g_half
    a_check_written_known :
    assert property (bank_we[half] |-> !$isunknown(bank_wcheck[half*`LVL_CHECK_W+:`LVL_CHECK_W]));
  end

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
    .s_psw_state    (s_psw_state),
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
    .line_pf        (u_state.pf_reg),
    .s_fil_repair   (s_fil_repair),
    .s_rtr_valid    (s_rtr_valid),
    .m_rtr_gnt      (m_rtr_gnt),
    .m_ldt_bad      (m_ldt_bad),
    .m_ldt_state    (m_ldt_state),
    .m_t3r_bad      (m_t3r_bad),
    .m_t3r_state    (m_t3r_state),
    .ls1_valid      (ls1_valid_reg),
    .ld_hit         (ld_hit),
    .ls1_set        (ls1_set_reg),
    .wr_last        (wr_last_reg),
    .wr_repair      (wr_repair_reg),
    .wr_set         (wr_set_reg),
    .wr_way         (wr_way_reg),
    .bank_we        (bank_we),
    .bank_wcheck    (bank_wcheck)
);
