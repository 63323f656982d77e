// Bound assertions of the load queue.
`include "lvl_defs.vh"

module lvl_lq_chk #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input clk,
    input rst,

    input [4*LQ_ENTRIES-1:0] alloc_slot,
    input [LQ_ENTRIES-1:0] ent_valid,
    input [LQ_ENTRIES-1:0] ent_free,
    input [LQ_ENTRIES-1:0] ent_trained,
    input [LQ_ENTRIES*`LVL_TID_W-1:0] ent_tid,
    input [LQ_ENTRIES*LQ_ENTRIES-1:0] older,
    input [LQ_ENTRIES-1:0] pick_any,

    input [               1:0] m_rp_next,
    input [               1:0] m_rp_valid,
    input                      s_rtr_next,
    input [               1:0] m_rp_pair,
    input [2*`LVL_LQ_ID_W-1:0] m_rp_lq_id,

    input [               1:0] s_lqu_valid,
    input [2*`LVL_LQ_ID_W-1:0] s_lqu_lq_id,
    input [               1:0] s_lqu_fwd_only,
    input                      s_lqu_watch_valid,

    input [               3:0] s_mdp_valid,
    input [4*`LVL_LQ_ID_W-1:0] s_mdp_lq_id,
    input [               3:0] load_d1_reg,

    input                      s_commit_valid,
    input [    `LVL_TID_W-1:0] s_commit_tid,
    input [               3:0] s_commit_lq_valid,
    input [4*`LVL_LQ_ID_W-1:0] s_commit_lq_id,

    input                    m_mm_valid,
    input [`LVL_LQ_ID_W-1:0] m_mm_lq_id,
    input                    m_mw_valid,
    input [`LVL_LQ_ID_W-1:0] m_mw_lq_id,
    input [  LQ_ENTRIES-1:0] m_lq_free_mask
);

  localparam N = LQ_ENTRIES;
  localparam TID_W = `LVL_TID_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;

  // INVARIANT HELPERS
  // Vectors are passed as arguments so that the properties see sampled values
  function automatic bit age_consistent(input bit [N-1:0] ent_valid, input bit [N*N-1:0] older);
    for (int i = 0; i < N; i++) begin
      if (ent_valid[i] && older[i*N+i]) return 0;
      for (int j = i + 1; j < N; j++) begin
        if (ent_valid[i] && ent_valid[j] && (older[i*N+j] == older[j*N+i])) return 0;
      end
    end
    return 1;
  endfunction

  wire [N-1:0] alloc_any = alloc_slot[0+:N] | alloc_slot[N+:N] | alloc_slot[2*N+:N] |
      alloc_slot[3*N+:N];
  wire [N-1:0] alloc_overlap = (alloc_slot[0+:N] & alloc_slot[N+:N]) |
      ((alloc_slot[0+:N] | alloc_slot[N+:N]) & alloc_slot[2*N+:N]) |
      ((alloc_slot[0+:N] | alloc_slot[N+:N] | alloc_slot[2*N+:N]) & alloc_slot[3*N+:N]);

  wire [LQ_ID_W-1:0] rp_id0 = m_rp_lq_id[0+:LQ_ID_W];
  wire [LQ_ID_W-1:0] rp_id1 = m_rp_lq_id[LQ_ID_W+:LQ_ID_W];

  // ALLOCATION AND FREE
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (rst) (alloc_any & ent_valid) == 0);
  a_alloc_distinct :
  assert property (@(posedge clk) disable iff (rst) alloc_overlap == 0);
  a_free_was_valid :
  assert property (@(posedge clk) disable iff (rst) (ent_free & ~ent_valid) == 0);
  a_free_mask :
  assert property (@(posedge clk) disable iff (rst) ##1 m_lq_free_mask == $past(ent_free));
  a_trained_valid :
  assert property (@(posedge clk) disable iff (rst) (ent_trained & ~ent_valid) == 0);
  a_trained_alloc :
  assert property (@(posedge clk) disable iff (rst) ##1 (ent_trained & $past(alloc_any)) == 0);
  a_age_matrix :
  assert property (@(posedge clk) disable iff (rst) age_consistent(ent_valid, older));

  // COMMIT NAMES LIVE ENTRIES OF ITS THREAD
  generate
    for (genvar s = 0; s < 4; s++) begin : g_commit
      wire [LQ_ID_W-1:0] id = s_commit_lq_id[s*LQ_ID_W+:LQ_ID_W];
      a_commit_entry :
      assert property (@(posedge clk) disable iff (rst)
          s_commit_valid && s_commit_lq_valid[s] |->
          ent_valid[id] && ent_tid[id*TID_W+:TID_W] == s_commit_tid);
    end
  endgenerate

  // PREDICTION ECHO
  generate
    for (genvar s = 0; s < 4; s++) begin : g_mdp
      a_mdp_echo :
      assert property (@(posedge clk) disable iff (rst) load_d1_reg[s] |-> s_mdp_valid[s]);
    end
  endgenerate

  // REPLAY BUS
  generate
    for (genvar p = 0; p < 2; p++) begin : g_rp
      a_rp_follows_next :
      assert property (@(posedge clk) disable iff (rst) m_rp_next[p] |=> m_rp_valid[p]);
      a_rp_only_after_next :
      assert property (@(posedge clk) disable iff (rst) !m_rp_next[p] |=> !m_rp_valid[p]);
      a_rp_entry_valid :
      assert property (@(posedge clk) disable iff (rst)
          m_rp_valid[p] |-> ent_valid[m_rp_lq_id[p*LQ_ID_W+:LQ_ID_W]]);
      a_lqu_entry_valid :
      assert property (@(posedge clk) disable iff (rst)
          s_lqu_valid[p] |-> ent_valid[s_lqu_lq_id[p*LQ_ID_W+:LQ_ID_W]]);
    end
  endgenerate

  // A watch comes with pipe 0's status of a pair, whose part 1 reports from pipe 1
  a_watch_with_status :
  assert property (@(posedge clk) disable iff (rst)
      s_lqu_watch_valid |-> s_lqu_valid[0] && s_lqu_fwd_only[1] &&
      s_lqu_lq_id[LQ_ID_W+:LQ_ID_W] == s_lqu_lq_id[0+:LQ_ID_W]);

  a_rp_pair_both :
  assert property (@(posedge clk) disable iff (rst)
      m_rp_pair[0] |-> m_rp_valid == 2'b11 && m_rp_pair[1] && rp_id0 == rp_id1);
  a_rp_distinct :
  assert property (@(posedge clk) disable iff (rst)
      m_rp_valid == 2'b11 && !m_rp_pair[0] |-> rp_id0 != rp_id1);
  // No replay enters a pipe in the cycle in which a tag repair reads the load copies
  a_rp_not_on_repair_read :
  assert property (@(posedge clk) disable iff (rst) s_rtr_next |-> m_rp_next == 2'b00);

  a_pick_not_freed :
  assert property (@(posedge clk) disable iff (rst) (pick_any & ent_free) == 0);

  // MMIO AND MSHR WAIT
  logic [N-1:0] free_prev;
  always_ff @(posedge clk) free_prev <= ent_free;

  a_mm_entry_valid :
  assert property (@(posedge clk) disable iff (rst) m_mm_valid |-> ent_valid[m_mm_lq_id]);
  a_mw_entry_valid :
  assert property (@(posedge clk) disable iff (rst)
      m_mw_valid |-> ent_valid[m_mw_lq_id] || free_prev[m_mw_lq_id]);

endmodule

bind lvl_lq lvl_lq_chk #(
    .THREADS   (THREADS),
    .LQ_ENTRIES(LQ_ENTRIES)
) u_lq_chk (
    .clk(clk),
    .rst(rst),
    .alloc_slot(alloc_slot),
    .ent_valid(ent_valid),
    .ent_free(ent_free),
    .ent_trained(ent_trained),
    .ent_tid(ent_tid),
    .older(older),
    .pick_any(pick_any),
    .m_rp_next(m_rp_next),
    .m_rp_valid(m_rp_valid),
    .s_rtr_next(s_rtr_next),
    .m_rp_pair(m_rp_pair),
    .m_rp_lq_id(m_rp_lq_id),
    .s_lqu_valid(s_lqu_valid),
    .s_lqu_lq_id(s_lqu_lq_id),
    .s_lqu_fwd_only(s_lqu_fwd_only),
    .s_lqu_watch_valid(s_lqu_watch_valid),
    .s_mdp_valid(s_mdp_valid),
    .s_mdp_lq_id(s_mdp_lq_id),
    .load_d1_reg(load_d1_reg),
    .s_commit_valid(s_commit_valid),
    .s_commit_tid(s_commit_tid),
    .s_commit_lq_valid(s_commit_lq_valid),
    .s_commit_lq_id(s_commit_lq_id),
    .m_mm_valid(m_mm_valid),
    .m_mm_lq_id(m_mm_lq_id),
    .m_mw_valid(m_mw_valid),
    .m_mw_lq_id(m_mw_lq_id),
    .m_lq_free_mask(m_lq_free_mask)
);

// Bound assertions of the load queue requests.
module lvl_lq_requests_chk #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input clk,
    input rst,

    input [           LQ_ENTRIES-1:0] squash_sel,
    input [LQ_ENTRIES*`LVL_TID_W-1:0] s_tid,

    input                  s_flush_valid,
    input [`LVL_TID_W-1:0] s_flush_tid,
    input [`LVL_ROB_W-1:0] s_flush_rob,

    input [           THREADS-1:0] m_squash_valid,
    input [THREADS*`LVL_ROB_W-1:0] m_squash_rob,

    input                    m_mm_valid,
    input                    s_mm_ready,
    input [`LVL_LQ_ID_W-1:0] m_mm_lq_id,
    input                    mm_kill
);

  localparam N = LQ_ENTRIES;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;

  wire [N*TID_W-1:0] ent_tid = s_tid;

  function automatic bit one_squash_per_thread(input bit [N-1:0] squash_sel,
                                               input bit [N*TID_W-1:0] ent_tid);
    for (int t = 0; t < THREADS; t++) begin
      int count = 0;
      for (int i = 0; i < N; i++) begin
        if (squash_sel[i] && ent_tid[i*TID_W+:TID_W] == t) count++;
      end
      if (count > 1) return 0;
    end
    return 1;
  endfunction

  function automatic bit thread_selected(input int t, input bit [N-1:0] squash_sel,
                                         input bit [N*TID_W-1:0] ent_tid);
    for (int i = 0; i < N; i++) begin
      if (squash_sel[i] && ent_tid[i*TID_W+:TID_W] == t) return 1;
    end
    return 0;
  endfunction

  // SQUASH REQUESTS
  a_one_squash_per_thread :
  assert property (@(posedge clk) disable iff (rst) one_squash_per_thread(squash_sel, ent_tid));

  generate
    for (genvar t = 0; t < THREADS; t++) begin : g_squash
      wire [ROB_W-1:0] rob = m_squash_rob[t*ROB_W+:ROB_W];
      wire flush_clears = s_flush_valid && s_flush_tid == t &&
      `LVL_ROB_YOUNGER_EQ(rob, s_flush_rob)
      ;

      logic keep_prev;
      logic clear_prev;
      logic [ROB_W-1:0] rob_prev;
      always_ff @(posedge clk) begin
        keep_prev <= !rst && m_squash_valid[t] && !flush_clears;
        clear_prev <= !rst && m_squash_valid[t] && flush_clears && !thread_selected(
            t, squash_sel, ent_tid
        );
        rob_prev <= rob;
      end

      a_squash_held :
      assert property (@(posedge clk) disable iff (rst) keep_prev |-> m_squash_valid[t]);
      a_squash_older_only :
      assert property (@(posedge clk) disable iff (rst) keep_prev |->
      `LVL_ROB_YOUNGER_EQ(rob_prev, rob)
      );
      a_squash_cleared :
      assert property (@(posedge clk) disable iff (rst) clear_prev |-> !m_squash_valid[t]);
    end
  endgenerate

  // MMIO OFFER
  a_mm_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_mm_valid && !s_mm_ready |=> (m_mm_valid || mm_kill) && $stable(
      m_mm_lq_id
  ));
endmodule

bind lvl_lq_requests lvl_lq_requests_chk #(
    .THREADS   (THREADS),
    .LQ_ENTRIES(LQ_ENTRIES)
) u_requests_chk (
    .clk(clk),
    .rst(rst),
    .squash_sel(squash_sel),
    .s_tid(s_tid),
    .s_flush_valid(s_flush_valid),
    .s_flush_tid(s_flush_tid),
    .s_flush_rob(s_flush_rob),
    .m_squash_valid(m_squash_valid),
    .m_squash_rob(m_squash_rob),
    .m_mm_valid(m_mm_valid),
    .s_mm_ready(s_mm_ready),
    .m_mm_lq_id(m_mm_lq_id),
    .mm_kill(mm_kill)
);

// Bound assertions of one load queue entry's error waits and miss watch.
module lvl_lq_entry_chk #(
    parameter STATE_W = 5
) (
    input clk,
    input rst,

    input                   valid_reg,
    input                   free,
    input                   alloc_hit,
    input                   lqu_hit,
    input [`LVL_WAIT_W-1:0] lqu_wait,
    input [    STATE_W-1:0] wait_reg,
    input [ `LVL_END_W-1:0] s_ras_end,

    input       split_reg,
    input [1:0] err_reg,
    input [1:0] watch_valid_reg,
    input [1:0] watch_end,
    input [1:0] watch_fill_err,
    input [1:0] watch_set,
    input       new_end,
    input       new_err
);

  localparam [STATE_W-1:0] MAINT = {1'b0, `LVL_WAIT_MAINT};
  localparam [STATE_W-1:0] REPAIR = {1'b0, `LVL_WAIT_REPAIR};
  localparam [STATE_W-1:0] NONE = {1'b0, `LVL_WAIT_NONE};

  wire stays = valid_reg && !free && !alloc_hit;

  // END EVENTS WAKE THEIR OWN WAITS
  a_maint_wake :
  assert property (@(posedge clk) disable iff (rst)
      stays && !lqu_hit && wait_reg == MAINT && s_ras_end[`LVL_END_MAINT] |=> wait_reg == NONE);
  a_repair_wake :
  assert property (@(posedge clk) disable iff (rst)
      stays && !lqu_hit && wait_reg == REPAIR && s_ras_end[`LVL_END_REPAIR] |=> wait_reg == NONE);
  a_maint_wake_recorded :
  assert property (@(posedge clk) disable iff (rst)
      stays && lqu_hit && lqu_wait == `LVL_WAIT_MAINT && s_ras_end[`LVL_END_MAINT] |=>
      wait_reg == NONE);
  a_repair_wake_recorded :
  assert property (@(posedge clk) disable iff (rst)
      stays && lqu_hit && lqu_wait == `LVL_WAIT_REPAIR && s_ras_end[`LVL_END_REPAIR] |=>
      wait_reg == NONE);

  // Only an end of its own kind, a snoop or a free ends an error wait
  a_maint_kept :
  assert property (@(posedge clk) disable iff (rst)
      stays && !lqu_hit && wait_reg == MAINT && !s_ras_end[`LVL_END_MAINT] |=>
      wait_reg == MAINT || wait_reg == NONE);
  a_repair_kept :
  assert property (@(posedge clk) disable iff (rst)
      stays && !lqu_hit && wait_reg == REPAIR && !s_ras_end[`LVL_END_REPAIR] |=>
      wait_reg == REPAIR || wait_reg == NONE);

  // MISS WATCH
  wire [1:0] watch_failed = watch_end & watch_fill_err;

  a_watch_pair :
  assert property (@(posedge clk) disable iff (rst) |watch_valid_reg |-> valid_reg && split_reg);
  a_watch_cleared :
  assert property (@(posedge clk) disable iff (rst) alloc_hit || free |=> watch_valid_reg == 2'b00);
  a_watch_ends :
  assert property (@(posedge clk) disable iff (rst)
      stays && |(watch_end & ~watch_set) |=>
      (watch_valid_reg & $past(watch_end & ~watch_set)) == 2'b00);
  a_watch_fail_marks :
  assert property (@(posedge clk) disable iff (rst)
      stays && |watch_failed |=> (err_reg & $past(watch_failed)) == $past(watch_failed));
  a_watch_new_fail_marks :
  assert property (@(posedge clk) disable iff (rst)
      stays && |watch_set && new_end && new_err |=>
      (err_reg & $past(watch_set)) == $past(watch_set) && (watch_valid_reg & $past(watch_set)) == 2'b00);

endmodule

bind lvl_lq_entry lvl_lq_entry_chk #(
    .STATE_W(STATE_W)
) u_lq_entry_chk (
    .clk      (clk),
    .rst      (rst),
    .valid_reg(valid_reg),
    .free     (free),
    .alloc_hit(alloc_hit),
    .lqu_hit  (lqu_hit),
    .lqu_wait (lqu_wait),
    .wait_reg (wait_reg),
    .s_ras_end(s_ras_end),
    .split_reg(split_reg),
    .err_reg(err_reg),
    .watch_valid_reg(watch_valid_reg),
    .watch_end(watch_end),
    .watch_fill_err(watch_fill_err),
    .watch_set(watch_set),
    .new_end(new_end),
    .new_err(new_err)
);
