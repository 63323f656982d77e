`include "lvl_defs.vh"

// Forwarding outcomes are told apart in the LS3 flags of the forwarding unit.
module lvl_sq_fwd_cov (
    input logic clk,
    input logic rst,
    input logic ls3_valid_reg,
    input logic sel_any,
    input logic sel_amosc,
    input logic sel_split,
    input logic ls3_sel_cover_reg,
    input logic fence_wait,
    input logic m_fwdr_hit,
    input logic m_fwdr_wait_data,
    input logic m_fwdr_wait_drain,
    input logic m_fwdr_pred_wait
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire partial = ls3_valid_reg && sel_any && !sel_amosc && !sel_split && !ls3_sel_cover_reg;

  // FORWARDING
  // A partial cover is forwarded when the store's bytes merge with the cache
  // line, and refused when another older store overlaps the rest of the load.
  c_fwd_full: cover property (m_fwdr_hit && ls3_sel_cover_reg);
  c_fwd_wait_data: cover property (m_fwdr_wait_data);
  c_fwd_partial_taken: cover property (partial && !m_fwdr_wait_drain && !m_fwdr_wait_data && !m_fwdr_pred_wait);
  c_fwd_refused_overlap: cover property (partial && m_fwdr_wait_drain);
  c_fwd_refused_amo_sc: cover property (ls3_valid_reg && sel_any && sel_amosc && m_fwdr_wait_drain);
  c_fwd_refused_split: cover property (ls3_valid_reg && sel_any && sel_split && !sel_amosc && m_fwdr_wait_drain);
  c_fwd_fence: cover property (ls3_valid_reg && !sel_any && fence_wait && m_fwdr_wait_drain);
  c_fwd_predicted: cover property (m_fwdr_pred_wait);

endmodule

bind lvl_sq_fwd lvl_sq_fwd_cov u_lvl_sq_fwd_cov (.*);

// Error cases of the drain groups are told apart at D2 and D3 of the group unit.
module lvl_sq_group_cov (
    input logic                    clk,
    input logic                    rst,
    input logic [ `LVL_HALVES-1:0] m_dde_valid,
    input logic [ `LVL_HALVES-1:0] m_dde_uncorrectable,
    input logic [ `LVL_HALVES-1:0] m_dde_poison,
    input logic [`LVL_READER_W-1:0] m_dde_reader,
    input logic [ `LVL_HALVES-1:0] read_lost,
    input logic                    rd2_user,
    input logic [             1:0] rd2_kind,
    input logic                    rd2_dirty,
    input logic                    kill_next,
    input logic                    amo_fault,
    input logic                    rd2_dsw,
    input logic                    tag_bad,
    input logic                    tag_mnt,
    input logic [`LVL_READER_W-1:0] m_dtr_reader,
    input logic                    m_mnd_valid,
    input logic                    s_mnd_ready,
    input logic [`LVL_MAINT_W-1:0] m_mnd_action,
    input logic [ `LVL_SYND_W-1:0] m_mnd_syndrome,
    input logic [             5:0] sl_mnt,
    input logic [             5:0] look_ok,
    input logic                    m_t3q_valid,
    input logic                    store_beside_maint,  // a store write takes record 0 beside a scrub
    input logic [            6*4-1:0] fl_state,
    input logic [6*`LVL_LINE_W-1:0] fl_line,
    input logic [ 6*`LVL_WAY_W-1:0] fl_way,
    input logic [             5:0] sl_locked,
    input logic                    look_valid,
    input logic [             2:0] look_slot,
    input logic                    s_t3_gnt,
    input logic                    tag_mnt_locked,
    input logic                    rd2_mnt,
    input logic                    mnt_reserved
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  wire store_read = rd2_user && rd2_kind == 2'd0;
  wire amo_read = rd2_user && rd2_kind == 2'd1;
  wire corrected = (m_dde_valid & ~m_dde_uncorrectable) != '0;
  wire mnd_end = m_mnd_valid && s_mnd_ready;

  // READERS
  c_store_corrected: cover property (store_read && corrected);
  c_store_stop: cover property (store_read && kill_next);
  c_store_poison_write: cover property (store_read && m_dde_poison != '0);
  c_store_into_poisoned: cover property (store_read && (read_lost & ~m_dde_uncorrectable) != '0);
  c_amo_corrected: cover property (amo_read && corrected && m_dde_reader == `LVL_READER_AMO);
  c_amo_stop: cover property (amo_read && kill_next);
  c_amo_fault_uncorrectable: cover property (amo_read && amo_fault && m_dde_uncorrectable != '0);
  c_amo_fault_poisoned: cover property (amo_read && amo_fault && m_dde_uncorrectable == '0);
  c_state_after_read: cover property (rd2_dsw);

  // TAG PARITY
  c_parity_drain: cover property (tag_bad && !tag_mnt && m_dtr_reader == `LVL_READER_DRAIN);
  c_parity_amo: cover property (tag_bad && m_dtr_reader == `LVL_READER_AMO);
  c_parity_maintenance: cover property (tag_bad && tag_mnt);

  // MAINTENANCE OUTCOMES
  c_mnt_clean: cover property (mnd_end && m_mnd_action == `LVL_MAINT_NONE && m_mnd_syndrome == '0);
  c_mnt_poisoned: cover property (mnd_end && m_mnd_action == `LVL_MAINT_NONE &&
                                  m_mnd_syndrome == `LVL_SYND_POISON);
  c_mnt_scrub: cover property (mnd_end && m_mnd_action == `LVL_MAINT_SCRUB);
  c_mnt_clean_recovery: cover property (mnd_end && m_mnd_action == `LVL_MAINT_CLEAN);
  c_mnt_dirty_recovery: cover property (mnd_end && m_mnd_action == `LVL_MAINT_DIRTY);
  c_mnt_end_held: cover property (m_mnd_valid && !s_mnd_ready);
  c_mnt_waits_for_lock: cover property ((sl_mnt & ~look_ok) != '0 && m_t3q_valid);
  c_store_beside_maint: cover property (store_beside_maint);

  // A maintenance group in D1 beside a lock of another line in its set, and its lookup taken
  logic mnt_other_line;
  logic mnt_looked;
  always_comb begin
    mnt_other_line = 1'b0;
    mnt_looked = 1'b0;
    for (int s = 0; s < 6; s++) begin
      if (sl_mnt[s] && fl_state[s*4+:4] == 4'd1) begin
        if (look_valid && look_slot == 3'(s) && s_t3_gnt) mnt_looked = 1'b1;
        for (int j = 0; j < 6; j++) begin
          if (j != s && sl_locked[j] && fl_state[j*4+:4] != 4'd9 &&
              fl_line[j*`LVL_LINE_W+:`LVL_SET_W] == fl_line[s*`LVL_LINE_W+:`LVL_SET_W] &&
              fl_way[j*`LVL_WAY_W+:`LVL_WAY_W] != fl_way[s*`LVL_WAY_W+:`LVL_WAY_W])
            mnt_other_line = 1'b1;
        end
      end
    end
  end
  c_mnt_beside_set_lock: cover property (mnt_other_line);
  c_mnt_passes_set_lock: cover property (mnt_other_line && mnt_looked);
  c_mnt_way_locked_in_d2: cover property (tag_mnt_locked);
  c_mnt_reserved_end: cover property (rd2_mnt && mnt_reserved);

endmodule

bind lvl_sq_group lvl_sq_group_cov u_lvl_sq_group_cov (
    .read_lost(u_read.read_lost),
    .rd2_kind (u_read.rd2_kind),
    .rd2_dirty(u_read.rd2_dirty),
    .look_ok  (u_lookup.look_ok),
    .tag_mnt_locked(u_lookup.tag_mnt_locked),
    .rd2_mnt  (u_read.rd2_mnt),
    .store_beside_maint(u_write.a_behind),
    .*
);

// Maintenance picks and the drain's error waits are told apart in the thread state.
module lvl_sq_drain_cov #(
    parameter THREADS = 4
) (
    input logic                   clk,
    input logic                   rst,
    input logic                   d0_mnt,
    input logic                   s_mnt_urgent,
    input logic                   pick_valid,
    input logic                   mnt_repair,
    input logic                   mnt_wait_reg,
    input logic [THREADS*3-1:0]   wait_reg,
    input logic [THREADS*3-1:0]   wait_next,
    input logic                   s_own_tag_bad,
    input logic                   own_pending_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  logic maint_wake;
  logic repair_wake;
  always_comb begin
    maint_wake  = 1'b0;
    repair_wake = 1'b0;
    for (int t = 0; t < THREADS; t++) begin
      if (wait_reg[t*3+:3] == 3'd5 && wait_next[t*3+:3] == 3'd0) maint_wake = 1'b1;
      if (wait_reg[t*3+:3] == 3'd6 && wait_next[t*3+:3] == 3'd0) repair_wake = 1'b1;
    end
  end

  c_mnt_pick_idle: cover property (d0_mnt && !s_mnt_urgent);
  c_mnt_pick_urgent: cover property (d0_mnt && s_mnt_urgent);
  c_mnt_repair_wait: cover property (mnt_repair);
  c_mnt_repair_retry: cover property (mnt_wait_reg ##1 !mnt_wait_reg);
  c_drain_maint_wake: cover property (maint_wake);
  c_drain_repair_wake: cover property (repair_wake);
  c_own_tag_bad: cover property (own_pending_reg && s_own_tag_bad);

endmodule

bind lvl_sq_drain lvl_sq_drain_cov #(.THREADS(THREADS)) u_lvl_sq_drain_cov (.*);
