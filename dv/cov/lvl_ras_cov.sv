`include "lvl_defs.vh"

module lvl_ras_cov (
    input logic                                      clk,
    input logic                                      rst,
    input logic [          2*`LVL_BANK_HALVES-1:0] lde_valid,
    input logic [          2*`LVL_BANK_HALVES-1:0] lde_uncorrectable,
    input logic [                `LVL_HALVES-1:0] dde_valid,
    input logic [                `LVL_HALVES-1:0] dde_uncorrectable,
    input logic [                `LVL_HALVES-1:0] dde_poison,
    input logic [              `LVL_READER_W-1:0] dde_reader,
    input logic [           `LVL_BEAT_HALVES-1:0] mde_valid,
    input logic [           `LVL_BEAT_HALVES-1:0] mde_uncorrectable,
    input logic [              `LVL_READER_W-1:0] mde_reader,
    input logic                                      mreq_any,
    input logic                                      mq_full,
    input logic                                      mq_dup,
    input logic                                      rreq_any,
    input logic                                      rq_full,
    input logic                                      rq_dup,
    input logic                                      m_mnt_urgent,
    input logic                                      s_mnd_valid,
    input logic                                      m_mnd_ready,
    input logic [               `LVL_MAINT_W-1:0] mnd_action,
    input logic [                            2:0] rphase,
    input logic                                      read_idle,
    input logic                                      read_lost,
    input logic                                      majority_bad,
    input logic [            `LVL_TAG_COPIES-1:0] copy_bad,
    input logic [                `LVL_MESI_W-1:0] s_rtr_state,
    input logic                                      m_rtr_valid,
    input logic                                      s_rtr_gnt,
    input logic                                      s_rtw_ready,
    input logic                                      s_rtw_dropped,
    input logic                                      qerr_valid,
    input logic                                      qerr_retire,
    input logic                                      qerr_fatal,
    input logic                                      qerr_clean,
    input logic [              `LVL_KINDS-1:0] rev_kinds,
    input logic                                      derr_retire,
    input logic                                      derr_fatal,
    input logic [                            1:0] evq_owner,
    input logic                                      s_evq_ready,
    input logic                                      disable_now,
    input logic                                      m_rev_valid,
    input logic                                      m_rev_overflow,
    input logic [                `LVL_KIND_W-1:0] m_rev_kind
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  localparam logic [2:0] R_DECIDE = 3'd3;

  // READERS
  c_load0_corrected: cover property (|(lde_valid[1:0] & ~lde_uncorrectable[1:0]));
  c_load0_uncorrectable: cover property (|(lde_valid[1:0] & lde_uncorrectable[1:0]));
  c_load1_corrected: cover property (|(lde_valid[3:2] & ~lde_uncorrectable[3:2]));
  c_load1_uncorrectable: cover property (|(lde_valid[3:2] & lde_uncorrectable[3:2]));
  c_drain_corrected: cover property (dde_reader == `LVL_READER_DRAIN && |(dde_valid & ~dde_uncorrectable));
  c_drain_uncorrectable: cover property (dde_reader == `LVL_READER_DRAIN &&
                                         |(dde_valid & dde_uncorrectable & ~dde_poison));
  c_drain_poison: cover property (|(dde_valid & dde_poison));
  c_amo_corrected: cover property (dde_reader == `LVL_READER_AMO && |(dde_valid & ~dde_uncorrectable));
  c_amo_uncorrectable: cover property (dde_reader == `LVL_READER_AMO && |(dde_valid & dde_uncorrectable));
  c_victim_corrected: cover property (mde_reader == `LVL_READER_VICTIM && |(mde_valid & ~mde_uncorrectable));
  c_victim_uncorrectable: cover property (mde_reader == `LVL_READER_VICTIM && |(mde_valid & mde_uncorrectable));
  c_probe_corrected: cover property (mde_reader == `LVL_READER_PROBE && |(mde_valid & ~mde_uncorrectable));
  c_probe_uncorrectable: cover property (mde_reader == `LVL_READER_PROBE && |(mde_valid & mde_uncorrectable));

  // QUEUE DROPS
  c_maint_full_drop: cover property (mreq_any && mq_full);
  c_maint_duplicate_drop: cover property (mreq_any && !mq_full && mq_dup);
  c_repair_full_drop: cover property (rreq_any && rq_full);
  c_repair_duplicate_drop: cover property (rreq_any && !rq_full && rq_dup);
  c_maint_urgent: cover property (m_mnt_urgent);

  // MAINTENANCE OUTCOMES
  wire group_end = s_mnd_valid && m_mnd_ready;
  c_maint_none: cover property (group_end && mnd_action == `LVL_MAINT_NONE);
  c_maint_scrub: cover property (group_end && mnd_action == `LVL_MAINT_SCRUB);
  c_maint_clean: cover property (group_end && mnd_action == `LVL_MAINT_CLEAN);
  c_maint_dirty: cover property (group_end && mnd_action == `LVL_MAINT_DIRTY);

  // REPAIR SOURCES
  wire decide = rphase == R_DECIDE && !read_idle;
  c_repair_majority: cover property (decide && !majority_bad);
  c_repair_copy0: cover property (decide && majority_bad && !copy_bad[0]);
  c_repair_copy1: cover property (decide && majority_bad && copy_bad[0] && !copy_bad[1]);
  c_repair_copy2: cover property (decide && majority_bad && copy_bad[1:0] == 2'b11 && !copy_bad[2]);
  c_repair_lost_clean: cover property (decide && read_lost && s_rtr_state != `LVL_MESI_M);
  c_repair_lost_dirty: cover property (decide && read_lost && s_rtr_state == `LVL_MESI_M);
  c_repair_nothing: cover property (rphase == R_DECIDE && read_idle);
  c_repair_not_granted: cover property (m_rtr_valid && !s_rtr_gnt);
  c_repair_dropped: cover property (s_rtw_ready && s_rtw_dropped);

  // HISTORY AND RETIREMENT
  c_retire_queue: cover property (qerr_valid && qerr_retire);
  c_retire_drain: cover property (derr_retire);
  c_retire_limit: cover property (qerr_fatal || derr_fatal);
  c_retire_clean_recovery: cover property (qerr_valid && qerr_retire && qerr_clean);
  c_way_disabled: cover property (disable_now);
  c_evict_lost: cover property (evq_owner == 2'd1 && s_evq_ready);
  c_evict_clean: cover property (evq_owner == 2'd2 && s_evq_ready);
  c_evict_retire: cover property (evq_owner == 2'd3 && s_evq_ready);

  // EVENTS
  c_event_overflow: cover property (m_rev_valid && m_rev_overflow);
  c_event_fatal: cover property (m_rev_valid && m_rev_kind == `LVL_KIND_FATAL);
  c_event_retired: cover property (m_rev_valid && m_rev_kind == `LVL_KIND_WAY_RETIRED);
  c_event_retired_and_poisoned: cover property (rev_kinds[`LVL_KIND_WAY_RETIRED] &&
                                                rev_kinds[`LVL_KIND_POISONED]);

endmodule

// Error injection and interrupts of the register block.
module lvl_ras_regs_cov (
    input logic                                clk,
    input logic                                rst,
    input logic                                inject_write,
    input logic [                      63:0] s_csr_wdata,
    input logic                                inj_armed_reg,
    input logic                                s_inj_taken,
    input logic [                       1:0] m_ras_irq,
    input logic                                ce_write,
    input logic [`LVL_RAS_COUNT_W-1:0] ras_ce_count_reg,
    input logic [`LVL_RAS_COUNT_W-1:0] ras_ue_count_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire arm = inject_write && s_csr_wdata[`LVL_INJECT_ARM];
  wire tag = s_csr_wdata[`LVL_INJECT_TAG];
  wire [1:0] copy = s_csr_wdata[`LVL_INJECT_COPY_LSB+:`LVL_INJECT_COPY_W];
  wire two = s_csr_wdata[`LVL_INJECT_TWO];

  // INJECTION
  c_inject_data_one: cover property (arm && !tag && !two);
  c_inject_data_two: cover property (arm && !tag && two);
  c_inject_tag_copy0: cover property (arm && tag && copy == 2'd0);
  c_inject_tag_copy1: cover property (arm && tag && copy == 2'd1);
  c_inject_tag_copy2: cover property (arm && tag && copy == 2'd2);
  c_inject_tag_all: cover property (arm && tag && copy == 2'd3);
  c_inject_taken: cover property (s_inj_taken);
  c_inject_disarm: cover property (inject_write && !s_csr_wdata[`LVL_INJECT_ARM] && inj_armed_reg);

  // INTERRUPTS AND COUNTERS
  c_irq_error: cover property (m_ras_irq[0]);
  c_irq_fatal: cover property (m_ras_irq[1]);
  c_count_saturated: cover property (&ras_ce_count_reg || &ras_ue_count_reg);
  c_count_clear: cover property (ce_write && ras_ce_count_reg != '0);

endmodule

bind lvl_ras lvl_ras_cov u_lvl_ras_cov (
    .clk              (clk),
    .rst              (rst),
    .lde_valid        (lde_valid_reg),
    .lde_uncorrectable(lde_uncorrectable_reg),
    .dde_valid        (dde_valid_reg),
    .dde_uncorrectable(dde_uncorrectable_reg),
    .dde_poison       (dde_poison_reg),
    .dde_reader       (dde_reader_reg),
    .mde_valid        (mde_valid_reg),
    .mde_uncorrectable(mde_uncorrectable_reg),
    .mde_reader       (mde_reader_reg),
    .mreq_any         (u_queue.mreq_any),
    .mq_full          (u_queue.mq_full),
    .mq_dup           (u_queue.mq_dup),
    .rreq_any         (u_queue.rreq_any),
    .rq_full          (u_queue.rq_full),
    .rq_dup           (u_queue.rq_dup),
    .m_mnt_urgent     (m_mnt_urgent),
    .s_mnd_valid      (s_mnd_valid),
    .m_mnd_ready      (m_mnd_ready),
    .mnd_action       (u_queue.mnd_action_reg),
    .rphase           (u_queue.rphase_reg),
    .read_idle        (u_queue.read_idle),
    .read_lost        (u_queue.read_lost),
    .majority_bad     (u_queue.majority_bad),
    .copy_bad         (u_queue.copy_bad),
    .s_rtr_state      (s_rtr_state),
    .m_rtr_valid      (m_rtr_valid),
    .s_rtr_gnt        (s_rtr_gnt),
    .s_rtw_ready      (s_rtw_ready),
    .s_rtw_dropped    (s_rtw_dropped),
    .qerr_valid       (qerr_valid),
    .qerr_retire      (qerr_retire),
    .qerr_fatal       (qerr_fatal),
    .qerr_clean       (qerr_clean),
    .rev_kinds        (m_rev_kinds),
    .derr_retire      (derr_retire),
    .derr_fatal       (derr_fatal),
    .evq_owner        (u_history.owner_reg),
    .s_evq_ready      (s_evq_ready),
    .disable_now      (u_history.disable_now),
    .m_rev_valid      (m_rev_valid),
    .m_rev_overflow   (m_rev_overflow),
    .m_rev_kind       (m_rev_kind)
);

bind lvl_csr lvl_ras_regs_cov u_lvl_ras_regs_cov (
    .clk             (clk),
    .rst             (rst),
    .inject_write    (inject_write),
    .s_csr_wdata     (s_csr_wdata),
    .inj_armed_reg   (inj_armed_reg),
    .s_inj_taken     (s_inj_taken),
    .m_ras_irq       (m_ras_irq),
    .ce_write        (ce_write),
    .ras_ce_count_reg(ras_ce_count_reg),
    .ras_ue_count_reg(ras_ue_count_reg)
);
