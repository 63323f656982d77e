`include "lvl_defs.vh"

module lvl_miss_cov #(
    parameter MSHR_ENTRIES = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   s_l2prb_valid,
    input logic [                  `LVL_PA_W-1:0] s_l2prb_addr,
    input logic [               MSHR_ENTRIES-1:0] mshr_valid,
    input logic [             MSHR_ENTRIES*2-1:0] mshr_phase,
    input logic [   MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input logic [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    input logic [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    input logic                                   free,
    input logic                                   ack_ok,
    input logic                                   req_ok,
    input logic                                   send_ack,
    input logic                                   send_req,
    input logic                                   ack_valid,
    input logic                                   req_want,
    input logic [               MSHR_ENTRIES-1:0] mshr_mark,
    input logic                                   pf_v1,
    input logic [                           14:0] pf_drop,
    input logic                                   pf_alloc,
    input logic [               MSHR_ENTRIES-1:0] pf_join0,
    input logic [               MSHR_ENTRIES-1:0] pf_join1,
    input logic [               MSHR_ENTRIES-1:0] pf_join_wait,
    input logic                                   pf_grant_error,

    // ERROR PROTECTION
    input logic [            `LVL_BEAT_HALVES-1:0] mde_valid,
    input logic [            `LVL_BEAT_HALVES-1:0] mde_uncorrectable,
    input logic [               `LVL_READER_W-1:0] mde_reader,
    input logic                                    mde_request,
    input logic                                    poison_beat,
    input logic [                `LVL_L2REQ_W-1:0] poison_op,
    input logic                                    poison_from_wb,
    input logic                                    evict_done,
    input logic [                             3:0] evict_kind,
    input logic                                    evict_wait,
    input logic                                    repair_ready,
    input logic                                    repair_dropped,
    input logic                                    repair_wait,
    input logic                                    inj_taken,
    input logic                                    inj_tag,
    input logic [             `LVL_HALF_IDX_W-1:0] inj_half,
    input logic [          `LVL_INJECT_COPY_W-1:0] inj_copy,
    input logic                                    probe_tag_bad,
    input logic                                    probe_waits,
    input logic [                             3:0] v1_bad_kind,
    input logic [                             1:0] load_bad,
    input logic                                    victim_kept,
    input logic                                    evict_void,
    input logic                                    evict_lock_wait,
    input logic                                    evict_group_lock,
    input logic                                    repair_gone_at_write,
    input logic                                    own_tag_bad
);

  localparam int LINE_W = `LVL_LINE_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PROBE AGAINST MSHR AND WRITEBACK STATE
  wire [LINE_W-1:0] probe_line = s_l2prb_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W];
  logic [3:0] probe_phase;
  logic [3:0] probe_wb;
  always_comb begin
    probe_phase = '0;
    probe_wb    = '0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_valid[i] && mshr_line[i*LINE_W+:LINE_W] == probe_line) probe_phase[mshr_phase[i*2+:2]] = 1'b1;
    end
    for (int i = 0; i < `LVL_WB_ENTRIES; i++)
    if (wb_line[i*LINE_W+:LINE_W] == probe_line) probe_wb[wb_state[i*2+:2]] = 1'b1;
  end

  c_probe_mshr_victim: cover property (s_l2prb_valid && probe_phase[0]);
  c_probe_mshr_wb: cover property (s_l2prb_valid && probe_phase[1]);
  c_probe_mshr_ready: cover property (s_l2prb_valid && probe_phase[2]);
  c_probe_mshr_sent: cover property (s_l2prb_valid && probe_phase[3]);
  c_probe_wb_read: cover property (s_l2prb_valid && probe_wb[1]);
  c_probe_wb_data: cover property (s_l2prb_valid && probe_wb[2]);
  c_probe_wb_addr: cover property (s_l2prb_valid && probe_wb[3]);

  // PREFETCH REQUESTS
  // pf_drop holds the reasons in the order of the labels below.
  logic probe_marked;
  always_comb begin
    probe_marked = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_valid[i] && mshr_mark[i] && mshr_line[i*LINE_W+:LINE_W] == probe_line) probe_marked = 1'b1;
    end
  end

  c_pf_drop_present: cover property (pf_v1 && pf_drop[0]);
  c_pf_drop_mshr: cover property (pf_v1 && pf_drop[1]);
  c_pf_drop_fill: cover property (pf_v1 && pf_drop[2]);
  c_pf_drop_writeback: cover property (pf_v1 && pf_drop[3]);
  c_pf_drop_no_victim: cover property (pf_v1 && pf_drop[4]);
  c_pf_drop_dirty: cover property (pf_v1 && pf_drop[5]);
  c_pf_drop_reservation: cover property (pf_v1 && pf_drop[6]);
  c_pf_drop_reserve: cover property (pf_v1 && pf_drop[7]);
  c_pf_drop_waiter: cover property (pf_v1 && pf_drop[8]);
  c_pf_drop_wb_entries: cover property (pf_v1 && pf_drop[9]);
  c_pf_drop_credits: cover property (pf_v1 && pf_drop[10]);
  c_pf_drop_mmio: cover property (pf_v1 && pf_drop[11]);
  c_pf_drop_cancel: cover property (pf_v1 && pf_drop[12]);
  c_pf_drop_side_busy: cover property (pf_v1 && pf_drop[13]);
  c_pf_drop_channel_busy: cover property (pf_v1 && pf_drop[14]);
  c_pf_alloc: cover property (pf_alloc);
  c_pf_join_pipe0: cover property (|(mshr_mark & pf_join0));
  c_pf_join_pipe1: cover property (|(mshr_mark & pf_join1));
  c_pf_probe_marked: cover property (s_l2prb_valid && probe_marked);
  c_pf_grant_error: cover property (pf_grant_error);

  // ERROR PROTECTION
  // evict_kind holds an eviction's outcome (already I, silent, writeback,
  // lost tag) and v1_bad_kind the miss-pipe lookup that met bad parity
  // (entry, waiting load, ownership prefetch, prefetch request).
  wire mde_probe = mde_reader == `LVL_READER_PROBE;
  c_victim_corrected: cover property (!mde_probe && |(mde_valid & ~mde_uncorrectable));
  c_victim_uncorrectable: cover property (!mde_probe && |(mde_valid & mde_uncorrectable));
  c_probe_corrected: cover property (mde_probe && |(mde_valid & ~mde_uncorrectable));
  c_probe_uncorrectable: cover property (mde_probe && |(mde_valid & mde_uncorrectable));
  c_probe_to_s_scrub: cover property (mde_probe && mde_request && |(mde_valid & ~mde_uncorrectable));
  c_probe_to_s_recovery: cover property (mde_probe && mde_request && |(mde_valid & mde_uncorrectable));
  c_poison_putm: cover property (poison_beat && poison_op == `LVL_L2REQ_PUTM);
  c_poison_probe_ack: cover property (poison_beat && poison_op == `LVL_L2REQ_PROBE_ACK_DATA && !poison_from_wb);
  c_poison_probe_ack_wb: cover property (poison_beat && poison_op == `LVL_L2REQ_PROBE_ACK_DATA && poison_from_wb);
  c_evict_idle: cover property (evict_done && evict_kind[0]);
  c_evict_silent: cover property (evict_done && evict_kind[1]);
  c_evict_writeback: cover property (evict_done && evict_kind[2]);
  c_evict_lost_tag: cover property (evict_done && evict_kind[3]);
  c_evict_wait: cover property (evict_wait);
  c_evict_recovery_refilled: cover property (evict_done && evict_void);
  c_evict_waits_drain_lock: cover property (evict_lock_wait);
  c_evict_past_group_lock: cover property (evict_done && evict_group_lock && !evict_void);
  c_repair_invalidated_at_write: cover property (repair_ready && repair_gone_at_write);
  c_own_tag_bad: cover property (own_tag_bad);
  c_repair_written: cover property (repair_ready && !repair_dropped);
  c_repair_dropped: cover property (repair_ready && repair_dropped);
  c_repair_fill_slot: cover property (repair_wait);
  c_inject_beat0: cover property (inj_taken && !inj_tag && !inj_half[3]);
  c_inject_beat1: cover property (inj_taken && !inj_tag && inj_half[3]);
  c_inject_tag_copy: cover property (inj_taken && inj_tag && inj_copy != `LVL_INJECT_COPY_ALL);
  c_inject_tag_all: cover property (inj_taken && inj_tag && inj_copy == `LVL_INJECT_COPY_ALL);
  c_probe_tag_bad: cover property (probe_tag_bad);
  c_probe_waits_repair: cover property (probe_waits);
  c_miss_tag_bad_entry: cover property (v1_bad_kind[0]);
  c_miss_tag_bad_load: cover property (v1_bad_kind[1]);
  c_miss_tag_bad_own_prefetch: cover property (v1_bad_kind[2]);
  c_miss_tag_bad_prefetch: cover property (v1_bad_kind[3]);
  c_load_tag_bad: cover property (|load_bad);
  c_victim_kept_way: cover property (victim_kept);

  // L2 REQUEST CLASSES AND CREDITS
  c_l2_req_sent: cover property (send_req);
  c_l2_req_no_credit: cover property (free && req_want && !req_ok);
  c_l2_ack_sent: cover property (send_ack);

endmodule

bind lvl_miss lvl_miss_cov #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_lvl_miss_cov (
    .clk          (clk),
    .rst          (rst),
    .s_l2prb_valid(s_l2prb_valid),
    .s_l2prb_addr (s_l2prb_addr),
    .mshr_valid   (u_mshr.valid_reg),
    .mshr_phase   (u_mshr.phase_reg),
    .mshr_line    (u_mshr.line_reg),
    .wb_state     (wb_state),
    .wb_line      (wb_line),
    .free         (u_chan.free),
    .ack_ok       (u_chan.ack_ok),
    .req_ok       (u_chan.req_ok),
    .send_ack     (u_chan.send_ack),
    .send_req     (u_chan.send_req),
    .ack_valid    (u_chan.ack_valid || (|u_chan.gack_pend_reg)),
    .req_want     (u_chan.putm_found || (|u_chan.mshr_ready) || u_chan.new_valid ||
                   u_chan.ucr_pend_reg || u_chan.ucw_pend_reg),
    .mshr_mark    (u_mshr.mark_reg),
    .pf_v1        (u_mshr.u_pipe.v1_pfq_reg),
    .pf_drop      ({u_mshr.side_pfq && u_mshr.allocs && u_mshr.pfq_fit && !u_mshr.new_room,
                    u_mshr.side_own,
                    u_mshr.u_pipe.pfq_cancelled,
                    u_mshr.u_pipe.pfq_mmio,
                    u_mshr.u_pipe.pfq_credit_low,
                    u_mshr.u_pipe.pfq_wb_low,
                    u_mshr.u_pipe.pfq_waiter,
                    u_mshr.u_pipe.pfq_reserve_low,
                    u_mshr.u_pipe.pfq_reserved,
                    u_mshr.u_pipe.pfq_dirty,
                    u_mshr.u_pipe.pfq_no_victim,
                    u_mshr.side_pfq && u_mshr.wbs,
                    u_mshr.side_pfq && u_mshr.u_cam.g_side[1].fill_hit[`LVL_MSHR_ID_W],
                    u_mshr.side_pfq && u_mshr.attachs,
                    u_mshr.u_pipe.pfq_present}),
    .pf_alloc     (u_mshr.pfq_alloc),
    .pf_join0     (u_mshr.join0),
    .pf_join1     (u_mshr.join1),
    .pf_join_wait (u_mshr.joins),
    .pf_grant_error(u_fill.rsp_grant && u_fill.rsp_beat && u_fill.err_any && u_fill.grant_pf),
    .mde_valid    (m_mde_valid),
    .mde_uncorrectable(m_mde_uncorrectable),
    .mde_reader   (m_mde_reader),
    .mde_request  (m_mde_request),
    .poison_beat  (m_l2req_valid && m_l2req_poison),
    .poison_op    (m_l2req_op),
    .poison_from_wb(u_probe.ack_from_wb_reg),
    .evict_done   (m_evq_ready),
    .evict_kind   ({s_evq_drop && !u_probe.evict_idle,
                    u_probe.evict_wb && !u_probe.evict_idle,
                    !s_evq_drop && !u_probe.evict_wb && !u_probe.evict_idle && !u_probe.evict_void,
                    u_probe.evict_idle}),
    .evict_wait   (u_probe.evict_p1 && !u_probe.evict_done),
    .repair_ready (m_rtw_ready),
    .repair_dropped(m_rtw_dropped),
    .repair_wait  (s_rtw_valid && !u_fill.rep_valid_reg && !u_fill.rep_take),
    .inj_taken    (m_inj_taken),
    .inj_tag      (s_inj_tag),
    .inj_half     (s_inj_half),
    .inj_copy     (s_inj_copy),
    .probe_tag_bad(u_probe.mtr_valid),
    .probe_waits  (u_probe.wait_repair_reg && u_probe.fifo_valid_reg[0]),
    .v1_bad_kind  ({u_mshr.v1_bad && u_mshr.u_pipe.v1_pfq_reg,
                    u_mshr.v1_bad && u_mshr.v1_pf,
                    u_mshr.v1_bad && u_mshr.v1_load,
                    u_mshr.v1_bad && u_mshr.u_pipe.v1_entry}),
    .load_bad     (u_mshr.mq_bad & s_mq_valid),
    .victim_kept  (u_mshr.u_pipe.v1_valid_reg && (|(u_mshr.u_pipe.u_victim.kept &
                   ~u_mshr.u_pipe.u_victim.exclude))),
    .evict_void   (u_probe.evict_void && !u_probe.evict_idle),
    .evict_lock_wait(s_evq_valid && u_probe.evict_wait_lock),
    .evict_group_lock(evq_group_lock && u_probe.evict_locked),
    .repair_gone_at_write(m_rtw_ready && !u_fill.rep_drop_reg && m_rtw_dropped),
    .own_tag_bad  (m_own_tag_bad)
);
