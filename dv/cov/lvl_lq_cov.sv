`include "lvl_defs.vh"

module lvl_lq_cov #(
    parameter LQ_ENTRIES = 72
) (
    input logic                      clk,
    input logic                      rst,
    input logic [               1:0] s_lqu_valid,
    input logic [ 2*`LVL_WAIT_W-1:0] s_lqu_wait,
    input logic                      m_mm_valid,
    input logic                      s_mm_ready,
    input logic                      s_rtr_next,
    input logic [    LQ_ENTRIES-1:0] ent_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // WAIT REASONS OF A LOAD
  // Loads read a locked line like any other, so no pipe sets the LOCK reason
  // and it has no point.
  logic [15:0] waits;
  always_comb begin
    waits = '0;
    for (int p = 0; p < 2; p++) if (s_lqu_valid[p]) waits[s_lqu_wait[p*`LVL_WAIT_W+:`LVL_WAIT_W]] = 1'b1;
  end

  c_wait_tlb: cover property (waits[`LVL_WAIT_TLB]);
  c_wait_tlb_any: cover property (waits[`LVL_WAIT_TLB_ANY]);
  c_wait_miss: cover property (waits[`LVL_WAIT_MISS]);
  c_wait_mshr_full: cover property (waits[`LVL_WAIT_MSHR_FULL]);
  c_wait_st_data: cover property (waits[`LVL_WAIT_ST_DATA]);
  c_wait_st_drain: cover property (waits[`LVL_WAIT_ST_DRAIN]);
  c_wait_st_addr: cover property (waits[`LVL_WAIT_ST_ADDR]);
  c_wait_turn: cover property (waits[`LVL_WAIT_TURN]);
  c_wait_wb: cover property (waits[`LVL_WAIT_WB]);
  c_wait_pair: cover property (waits[`LVL_WAIT_PAIR]);
  c_wait_done: cover property (waits[`LVL_WAIT_DONE]);
  c_wait_maint: cover property (waits[`LVL_WAIT_MAINT]);
  c_wait_repair: cover property (waits[`LVL_WAIT_REPAIR]);

  // REPLAY HELD FOR A TAG REPAIR READ
  c_repair_read_hold: cover property (s_rtr_next && |ent_ready);

  // MMIO LOAD
  c_mmio_load: cover property (m_mm_valid && s_mm_ready);

endmodule

// Squash causes are told apart inside each entry. Snoop port 0 carries the
// probes and evictions of the miss unit, ports 1 and 2 the L1D writes.
module lvl_lq_entry_cov (
    input logic                      clk,
    input logic                      rst,
    input logic                      chk_hit,
    input logic                      snoop_squash,
    input logic                      m_cand,
    input logic [               2:0] s_snp_valid,
    input logic [3*`LVL_LINE_W-1:0] s_snp_line,
    input logic [ 3*`LVL_TID_W-1:0] s_snp_tid,
    input logic [               2:0] s_snp_all,
    input logic [    `LVL_TID_W-1:0] tid_reg,
    input logic [               1:0] pa_valid_reg,
    input logic [   `LVL_LINE_W-1:0] line0,
    input logic [   `LVL_LINE_W-1:0] line1,
    input logic [    `LVL_END_W-1:0] s_ras_end,
    input logic                      valid_reg,
    input logic                      waiting,
    input logic [   `LVL_WAIT_W:0] wait_reg,
    input logic                      lqu_hit,
    input logic [  `LVL_WAIT_W-1:0] lqu_wait,
    input logic [               1:0] watch_end,
    input logic [               1:0] watch_fill_err,
    input logic [               1:0] fill_err_set
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic [2:0] port_hit;
  always_comb begin
    for (int s = 0; s < 3; s++) begin
      automatic logic [`LVL_LINE_W-1:0] line = s_snp_line[s*`LVL_LINE_W+:`LVL_LINE_W];
      port_hit[s] = s_snp_valid[s] && (s_snp_all[s] || s_snp_tid[s*`LVL_TID_W+:`LVL_TID_W] != tid_reg) &&
          (pa_valid_reg[0] && line0 == line || pa_valid_reg[1] && line1 == line);
    end
  end

  // SQUASH CAUSES
  c_squash_store_addr: cover property (m_cand && chk_hit);
  c_squash_snoop: cover property (m_cand && snoop_squash);
  c_squash_probe_evict: cover property (m_cand && snoop_squash && port_hit[0]);
  c_squash_sibling_write: cover property (m_cand && snoop_squash && |port_hit[2:1]);

  // END EVENTS
  // The wait of this cycle is the one a pipe writes, else the stored one.
  wire [`LVL_WAIT_W:0] cur_wait = lqu_hit ? {1'b0, lqu_wait} : wait_reg;
  c_end_wake_maint: cover property (valid_reg && waiting &&
                                    cur_wait == {1'b0, `LVL_WAIT_MAINT} && s_ras_end[`LVL_END_MAINT]);
  c_end_wake_repair: cover property (valid_reg && waiting &&
                                     cur_wait == {1'b0, `LVL_WAIT_REPAIR} && s_ras_end[`LVL_END_REPAIR]);

  // FAILED FILL SEEN ONLY BY THE MISS WATCH OF A PAIR
  c_watch_fill_error: cover property (valid_reg && |(watch_end & watch_fill_err) && !(|fill_err_set));

endmodule

bind lvl_lq lvl_lq_cov #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_lvl_lq_cov (
    .*
);
bind lvl_lq_entry lvl_lq_entry_cov u_lvl_lq_entry_cov (.*);
