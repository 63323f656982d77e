`include "lvl_defs.vh"

module lvl_ras_chk (
    input logic                                           clk,
    input logic                                           rst,
    // queues
    input logic [               `LVL_MAINT_ENTRIES-1:0] mq_valid,
    input logic [    `LVL_MAINT_ENTRIES*`LVL_SET_W-1:0] mq_set,
    input logic [    `LVL_MAINT_ENTRIES*`LVL_WAY_W-1:0] mq_way,
    input logic [`LVL_MAINT_ENTRIES*`LVL_HALF_IDX_W-1:0] mq_half,
    input logic [              `LVL_REPAIR_ENTRIES-1:0] rq_valid,
    input logic [   `LVL_REPAIR_ENTRIES*`LVL_SET_W-1:0] rq_set,
    input logic [   `LVL_REPAIR_ENTRIES*`LVL_WAY_W-1:0] rq_way,
    input logic                                           rq_push,
    input logic                                           rq_pop,
    input logic                                           mq_push,
    input logic                                           mq_pop,
    // history and retirement
    input logic [             `LVL_HISTORY_ENTRIES-1:0] hist_valid,
    input logic [`LVL_HISTORY_ENTRIES*(`LVL_SET_W+`LVL_WAY_W)-1:0] hist_pair,
    input logic                                           retire_valid,
    // ports
    input logic                                           m_mnt_valid,
    input logic [                     `LVL_SET_W-1:0] m_mnt_set,
    input logic [                     `LVL_WAY_W-1:0] m_mnt_way,
    input logic [                `LVL_HALF_IDX_W-1:0] m_mnt_half,
    input logic                                           m_mnt_urgent,
    input logic                                           s_mnd_valid,
    input logic [                   `LVL_MAINT_W-1:0] s_mnd_action,
    input logic [                    `LVL_LINE_W-1:0] s_mnd_line,
    input logic                                           m_mnd_ready,
    input logic                                           m_rtr_next,
    input logic                                           m_rtr_valid,
    input logic [                     `LVL_SET_W-1:0] m_rtr_set,
    input logic [                     `LVL_WAY_W-1:0] m_rtr_way,
    input logic                                           m_rtw_valid,
    input logic [                     `LVL_SET_W-1:0] m_rtw_set,
    input logic [                     `LVL_WAY_W-1:0] m_rtw_way,
    input logic [                     `LVL_TAG_W-1:0] m_rtw_tag,
    input logic                                           s_rtw_ready,
    input logic                                           s_rtw_dropped,
    input logic                                           m_evq_valid,
    input logic                                           m_evq_drop,
    input logic [                     `LVL_SET_W-1:0] m_evq_set,
    input logic [                     `LVL_WAY_W-1:0] m_evq_way,
    input logic [                    `LVL_LINE_W-1:0] m_evq_line,
    input logic                                           s_evq_ready,
    input logic [                 `LVL_KEEP_SLOTS-1:0] m_keep_valid,
    input logic [      `LVL_KEEP_SLOTS*`LVL_SET_W-1:0] m_keep_set,
    input logic [      `LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] m_keep_way,
    input logic [                  `LVL_WAY_SLOTS-1:0] m_way_disable,
    input logic [                     `LVL_END_W-1:0] m_ras_end,
    input logic                                           m_rev_valid,
    input logic [                    `LVL_KIND_W-1:0] m_rev_kind,
    input logic [                      `LVL_KINDS-1:0] m_rev_kinds,
    input logic                                           m_rev_overflow,
    input logic [                  `LVL_EVENTS_W-1:0] m_rev_ce_count,
    input logic [                  `LVL_EVENTS_W-1:0] m_rev_ue_count
);

  localparam int SET_W = `LVL_SET_W;
  localparam int WAY_W = `LVL_WAY_W;
  localparam int HALF_W = `LVL_HALF_IDX_W;
  localparam int PAIR_W = SET_W + WAY_W;
  localparam int WAYS = `LVL_WAYS;
  localparam int SETS = `LVL_WAY_SLOTS / WAYS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // QUEUE SHAPE
  a_mq_packed :
  assert property (mq_valid[1] |-> mq_valid[0]);
  a_rq_packed :
  assert property (rq_valid[1] |-> rq_valid[0]);
  a_mq_unique :
  assert property (&mq_valid |-> {mq_set[0+:SET_W], mq_way[0+:WAY_W], mq_half[0+:HALF_W]} !=
                                 {mq_set[SET_W+:SET_W], mq_way[WAY_W+:WAY_W], mq_half[HALF_W+:HALF_W]});
  a_rq_unique :
  assert property (&rq_valid |-> {rq_set[0+:SET_W], rq_way[0+:WAY_W]} !=
                                 {rq_set[SET_W+:SET_W], rq_way[WAY_W+:WAY_W]});
  a_mq_no_push_full :
  assert property (&mq_valid |-> !mq_push);
  a_rq_no_push_full :
  assert property (&rq_valid |-> !rq_push);
  a_mq_pop_head :
  assert property (mq_pop |-> mq_valid[0]);
  a_rq_pop_head :
  assert property (rq_pop |-> rq_valid[0]);

  // MAINTENANCE HANDSHAKE
  a_mnt_head :
  assert property (m_mnt_valid == mq_valid[0]);
  a_mnt_urgent_valid :
  assert property (m_mnt_urgent |-> m_mnt_valid);
  a_mnt_stable :
  assert property (m_mnt_valid && !mq_pop |=> m_mnt_valid && $stable(
      {m_mnt_set, m_mnt_way, m_mnt_half}
  ));
  a_mnd_for_head :
  assert property (s_mnd_valid |-> m_mnt_valid);
  a_mnd_held :
  assert property (s_mnd_valid && !m_mnd_ready |=> s_mnd_valid && $stable(
      {s_mnd_action, s_mnd_line}
  ));
  a_mnd_ready_valid :
  assert property (m_mnd_ready |-> s_mnd_valid);
  a_end_maint :
  assert property (m_ras_end[`LVL_END_MAINT] == $past(s_mnd_valid && m_mnd_ready));

  // REPAIR READ AND WRITE
  a_rtr_after_next :
  assert property (m_rtr_next |=> m_rtr_valid);
  a_rtr_needs_next :
  assert property (m_rtr_valid |-> $past(m_rtr_next));
  a_rtr_head :
  assert property (m_rtr_valid |-> rq_valid[0]);
  a_rtr_stable :
  assert property (m_rtr_next |=> $stable({m_rtr_set, m_rtr_way}));
  a_rtw_held :
  assert property (m_rtw_valid && !s_rtw_ready |=> m_rtw_valid && $stable(
      {m_rtw_set, m_rtw_way, m_rtw_tag}
  ));
  a_rtw_ready_valid :
  assert property (s_rtw_ready |-> m_rtw_valid);
  // rtw_dropped has a value only with rtw_ready.
  a_rtw_dropped_known :
  assert property (s_rtw_ready |-> !$isunknown(s_rtw_dropped));
  a_rtw_head :
  assert property (m_rtw_valid |-> rq_valid[0]);
  a_end_repair :
  assert property (m_ras_end[`LVL_END_REPAIR] == $past(rq_pop));

  // EVICTION PORT
  a_evq_held :
  assert property (m_evq_valid && !s_evq_ready |=> m_evq_valid && $stable(
      {m_evq_drop, m_evq_set, m_evq_way, m_evq_line}
  ));
  a_evq_ready_valid :
  assert property (s_evq_ready |-> m_evq_valid);
  a_evq_line_set :
  assert property (m_evq_valid |-> m_evq_line[SET_W-1:0] == m_evq_set);

  // VICTIM CHOICE
  // Every repair entry is kept, and so is the retirement until its way is
  // disabled.
  a_keep_repair :
  assert property (m_keep_valid[1:0] == rq_valid);
  a_keep_retire :
  assert property (m_keep_valid[2] == retire_valid);
  a_keep_not_disabled :
  assert property (m_keep_valid[2] |-> !m_way_disable[{m_keep_set[2*SET_W+:SET_W], m_keep_way[2*WAY_W+:WAY_W]}]);
  // The miss unit holds no way after a silent eviction, so a retired way must
  // go from kept to disabled with no cycle between.
  a_retire_handoff :
  assert property ($fell(m_keep_valid[2]) |-> m_way_disable[$past(
      {m_keep_set[2*SET_W+:SET_W], m_keep_way[2*WAY_W+:WAY_W]}
  )]);

  // HISTORY AND DISABLE FLOPS
  logic hist_unique;
  logic disable_limit_ok;

  always_comb begin
    hist_unique = 1'b1;
    for (int i = 0; i < `LVL_HISTORY_ENTRIES; i++) begin
      for (int j = i + 1; j < `LVL_HISTORY_ENTRIES; j++) begin
        if (hist_valid[i] && hist_valid[j] && hist_pair[i*PAIR_W+:PAIR_W] == hist_pair[j*PAIR_W+:PAIR_W])
          hist_unique = 1'b0;
      end
    end
    disable_limit_ok = 1'b1;
    for (int s = 0; s < SETS; s++) begin
      if ($countones(m_way_disable[s*WAYS+:WAYS]) > `LVL_RETIRE_MAX) disable_limit_ok = 1'b0;
    end
  end

  a_hist_packed :
  assert property ((hist_valid & (hist_valid + 1'b1)) == '0);
  a_hist_unique :
  assert property (hist_unique);
  a_disable_sticky :
  assert property (($past(m_way_disable) & ~m_way_disable) == '0);
  a_disable_one_per_cycle :
  assert property ($countones(m_way_disable ^ $past(m_way_disable)) <= 1);
  a_disable_limit :
  assert property (disable_limit_ok);

  // EVENTS
  wire [`LVL_EVENTS_W:0] event_count = m_rev_ce_count + m_rev_ue_count;

  a_rev_count :
  assert property (m_rev_valid == (event_count != 0));
  a_rev_overflow :
  assert property (m_rev_overflow == (event_count > 1));
  a_rev_kind_pending :
  assert property (m_rev_valid |-> m_rev_kinds[m_rev_kind]);
  a_rev_kinds_valid :
  assert property (m_rev_kinds != '0 |-> m_rev_valid);
  a_rev_kind_first :
  assert property (m_rev_valid && m_rev_kinds[`LVL_KIND_FATAL] |-> m_rev_kind == `LVL_KIND_FATAL);

endmodule

// Register side of the error events.
module lvl_ras_regs_chk (
    input logic                     clk,
    input logic                     rst,
    input logic [              1:0] m_ras_irq,
    input logic [   `LVL_KINDS-1:0] ras_pending_reg,
    input logic [   `LVL_KINDS-1:0] ras_enable,
    input logic                     ras_valid_reg,
    input logic                     ras_overflow_reg,
    input logic                     inj_armed_reg,
    input logic                     s_inj_taken,
    input logic                     s_rev_valid,
    input logic                     s_rev_overflow
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  a_irq_fatal :
  assert property (m_ras_irq[1] == ras_pending_reg[`LVL_KIND_FATAL]);
  a_irq_enabled :
  assert property (##1 m_ras_irq[0] == |(ras_pending_reg & $past(ras_enable)));
  a_fatal_enabled :
  assert property (ras_enable[`LVL_KIND_FATAL]);
  a_overflow_after_event :
  assert property (s_rev_valid && s_rev_overflow |=> ras_overflow_reg);
  a_record_after_event :
  assert property (s_rev_valid |=> ras_valid_reg);
  a_taken_armed :
  assert property (s_inj_taken |-> inj_armed_reg);

endmodule

bind lvl_ras lvl_ras_chk u_lvl_ras_chk (
    .clk            (clk),
    .rst            (rst),
    .mq_valid       (u_queue.mq_valid_reg),
    .mq_set         (u_queue.mq_set_reg),
    .mq_way         (u_queue.mq_way_reg),
    .mq_half        (u_queue.mq_half_reg),
    .rq_valid       (u_queue.rq_valid_reg),
    .rq_set         (u_queue.rq_set_reg),
    .rq_way         (u_queue.rq_way_reg),
    .rq_push        (u_queue.rq_push),
    .rq_pop         (u_queue.rq_pop),
    .mq_push        (u_queue.mq_push),
    .mq_pop         (u_queue.mq_pop),
    .hist_valid     (u_history.hist_valid_reg),
    .hist_pair      (u_history.hist_pair_reg),
    .retire_valid   (u_history.retire_valid_reg),
    .m_mnt_valid    (m_mnt_valid),
    .m_mnt_set      (m_mnt_set),
    .m_mnt_way      (m_mnt_way),
    .m_mnt_half     (m_mnt_half),
    .m_mnt_urgent   (m_mnt_urgent),
    .s_mnd_valid    (s_mnd_valid),
    .s_mnd_action   (s_mnd_action),
    .s_mnd_line     (s_mnd_line),
    .m_mnd_ready    (m_mnd_ready),
    .m_rtr_next     (m_rtr_next),
    .m_rtr_valid    (m_rtr_valid),
    .m_rtr_set      (m_rtr_set),
    .m_rtr_way      (m_rtr_way),
    .m_rtw_valid    (m_rtw_valid),
    .m_rtw_set      (m_rtw_set),
    .m_rtw_way      (m_rtw_way),
    .m_rtw_tag      (m_rtw_tag),
    .s_rtw_ready    (s_rtw_ready),
    .s_rtw_dropped  (s_rtw_dropped),
    .m_evq_valid    (m_evq_valid),
    .m_evq_drop     (m_evq_drop),
    .m_evq_set      (m_evq_set),
    .m_evq_way      (m_evq_way),
    .m_evq_line     (m_evq_line),
    .s_evq_ready    (s_evq_ready),
    .m_keep_valid   (m_keep_valid),
    .m_keep_set     (m_keep_set),
    .m_keep_way     (m_keep_way),
    .m_way_disable  (m_way_disable),
    .m_ras_end      (m_ras_end),
    .m_rev_valid    (m_rev_valid),
    .m_rev_kind     (m_rev_kind),
    .m_rev_kinds    (m_rev_kinds),
    .m_rev_overflow (m_rev_overflow),
    .m_rev_ce_count (m_rev_ce_count),
    .m_rev_ue_count (m_rev_ue_count)
);

bind lvl_csr lvl_ras_regs_chk u_lvl_ras_regs_chk (
    .clk             (clk),
    .rst             (rst),
    .m_ras_irq       (m_ras_irq),
    .ras_pending_reg (ras_pending_reg),
    .ras_enable      (ras_enable),
    .ras_valid_reg   (ras_valid_reg),
    .ras_overflow_reg(ras_overflow_reg),
    .inj_armed_reg   (inj_armed_reg),
    .s_inj_taken     (s_inj_taken),
    .s_rev_valid     (s_rev_valid),
    .s_rev_overflow  (s_rev_overflow)
);
