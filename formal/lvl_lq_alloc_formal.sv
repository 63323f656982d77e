// Formal harness of LQ allocation: the allocator and the load queue at two threads and eight entries.
`include "lvl_defs.vh"

module lvl_lq_alloc_formal (
    input logic clk,

    input logic       disp_go,
    input logic       disp_tid,
    input logic [2:0] disp_loads,
    input logic [7:0] cap,
    input logic       commit_valid,
    input logic       commit_tid,
    input logic [3:0] commit_pick,
    input logic [11:0] commit_entry,
    input logic       flush_valid,
    input logic       flush_tid,
    input logic       flush_none,
    input logic [2:0] flush_entry,
    input logic [7:0] free_pick,
    input logic       lqu_watch_valid,
    input logic [`LVL_WAKE_ID_W-1:0] lqu_watch_id
);

  localparam T = 2;
  localparam N = 8;
  localparam F = 4;  // cycles an LQ entry may stay allocated
  localparam BOUND = 2 * F + 8;
  localparam G = `LVL_LQ_GUARANTEE_OF(N, T);
  localparam ROB_W = `LVL_ROB_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // ---------------------------------------------------------------------------
  // SHADOW OF THE ALLOCATED ENTRIES
  // ---------------------------------------------------------------------------
  logic [N-1:0] used_reg;
  logic [N-1:0] owner_reg;
  logic [N*ROB_W-1:0] rob_reg;
  logic [N*3-1:0] age_reg;
  logic [ROB_W-1:0] next_rob_reg[T];
  logic [N-1:0] retire;

  // ---------------------------------------------------------------------------
  // DISPATCH, COMMIT AND FLUSH
  // ---------------------------------------------------------------------------
  logic [3:0] disp_valid;
  logic [4*`LVL_OP_W-1:0] disp_op;
  logic [4*ROB_W-1:0] disp_rob;
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      disp_valid[k] = disp_go && 3'(k) < disp_loads;
      disp_op[k*`LVL_OP_W+:`LVL_OP_W] = `LVL_OP_LOAD;
      disp_rob[k*ROB_W+:ROB_W] = next_rob_reg[disp_tid] + ROB_W'(k);
    end
  end

  logic [3:0] commit_lq_valid;
  logic [4*LQ_ID_W-1:0] commit_lq_id;
  always_comb begin
    for (int s = 0; s < 4; s++) begin
      commit_lq_valid[s] = commit_valid && commit_pick[s];
      commit_lq_id[s*LQ_ID_W+:LQ_ID_W] = LQ_ID_W'(commit_entry[s*3+:3]);
    end
  end

  logic [ROB_W-1:0] flush_rob;
  assign flush_rob = flush_none ? next_rob_reg[flush_tid] : rob_reg[flush_entry*ROB_W+:ROB_W];

  // ---------------------------------------------------------------------------
  // THE UNITS
  // ---------------------------------------------------------------------------
  logic [4*LQ_ID_W-1:0] alloc_lq_id;
  logic [T-1:0] disp_ready;
  logic [T*8-1:0] lq_count;
  logic [N-1:0] lq_free_mask;
  logic [T*8-1:0] share_cap;
  logic [T*`LVL_SQ_POS_W-1:0] sq_ptr;
  assign share_cap = {cap, cap};
  assign sq_ptr = '0;

  lvl_alloc #(
      .THREADS   (T),
      .LQ_ENTRIES(N),
      .SQ_ENTRIES(8)
  ) u_alloc (
      .clk                 (clk),
      .rst                 (init),
      .s_disp_valid        (disp_valid),
      .s_disp_tid          ({1'b0, disp_tid}),
      .s_disp_op           (disp_op),
      .s_sq_head           (sq_ptr),
      .s_sq_tail           (sq_ptr),
      .s_sq_tail_raw       (sq_ptr),
      .s_lq_free_mask      (lq_free_mask),
      .s_share_cap         (share_cap),
      .s_active            (2'b11),
      .m_alloc_lq_id       (alloc_lq_id),
      .m_alloc_sq_id       (),
      .m_alloc_sq_tail     (),
      .m_disp_ready        (disp_ready),
      .m_alloc_lq_count    (lq_count),
      .m_alloc_refused     (),
      .m_alloc_sq_part_base(),
      .m_alloc_sq_part_size(),
      .m_alloc_sq_part_end (),
      .m_alloc_sq_part_upd (),
      .m_alloc_sq_parts    ()
  );

`ifdef NOLOSS
  lvl_lq #(
      .THREADS   (T),
      .LQ_ENTRIES(N)
  ) u_lq (
      .clk              (clk),
      .rst              (init),
      .s_disp_valid     (disp_valid),
      .s_disp_tid       ({1'b0, disp_tid}),
      .s_disp_op        (disp_op),
      .s_disp_size      ('0),
      .s_disp_unsigned  ('0),
      .s_disp_rob       (disp_rob),
      .s_disp_pch       ('0),
      .s_alloc_lq_id    (alloc_lq_id),
      .s_alloc_sq_tail  ('0),
      .s_mdp_valid      ('0),
      .s_mdp_lq_id      ('0),
      .s_mdp_pred_valid ('0),
      .s_mdp_pred_pos   ('0),
      .s_rd_lq_id       ('0),
      .m_rd_tid         (),
      .m_rd_rob         (),
      .m_rd_op          (),
      .m_rd_size        (),
      .m_rd_unsigned    (),
      .m_rd_sq_tail     (),
      .m_rd_pred_valid  (),
      .m_rd_pred_pos    (),
      .m_rd_err         (),
      .m_rp_next        (),
      .m_rp_valid       (),
      .m_rp_lq_id       (),
      .m_rp_va          (),
      .m_rp_pair        (),
      .m_rp_tid         (),
      .m_rp_rob         (),
      .m_rp_op          (),
      .m_rp_size        (),
      .m_rp_unsigned    (),
      .m_rp_sq_tail     (),
      .m_rp_pred_valid  (),
      .m_rp_pred_pos    (),
      .m_rp_err         (),
      .s_lqw_valid      ('0),
      .s_lqw_lq_id      ('0),
      .s_lqw_part       ('0),
      .s_lqw_word       ('0),
      .s_lqw_mask       ('0),
      .s_lqw_va         ('0),
      .s_lqu_valid      ('0),
      .s_lqu_lq_id      ('0),
      .s_lqu_wait       ('0),
      .s_lqu_wait_id    ('0),
      .s_lqu_fwd_valid  ('0),
      .s_lqu_fwd_pos    ('0),
      .s_lqu_fwd_only   ('0),
      .s_lqu_exc        ('0),
      .s_lqu_watch_valid(lqu_watch_valid),
      .s_lqu_watch_id   (lqu_watch_id),
      .s_chk_valid      (1'b0),
      .s_chk_tid        ('0),
      .s_chk_sq_pos     ('0),
      .s_chk_word       ('0),
      .s_chk_mask       ('0),
      .s_chk_pch        ('0),
      .s_snp_valid      ('0),
      .s_snp_line       ('0),
      .s_snp_tid        ('0),
      .s_snp_all        ('0),
      .s_wk_valid       ('0),
      .s_wk_kind        ('0),
      .s_wk_id          ('0),
      .s_wk_err         ('0),
      .s_commit_valid   (commit_valid),
      .s_commit_tid     ({1'b0, commit_tid}),
      .s_commit_lq_valid(commit_lq_valid),
      .s_commit_lq_id   (commit_lq_id),
      .s_flush_valid    (flush_valid),
      .s_flush_tid      ({1'b0, flush_tid}),
      .s_flush_rob      (flush_rob),
      .s_started_valid  (1'b0),
      .s_started_tid    ('0),
      .s_started_rob    ('0),
      .s_ares_valid     (1'b0),
      .s_ares_ready     (1'b0),
      .s_ares_tid       ('0),
      .s_ares_rob       ('0),
      .s_sq_head        (sq_ptr),
      .s_sq_tail        (sq_ptr),
      .s_turn_valid     ('0),
      .s_turn_rob       ('0),
      .m_lq_free_mask   (lq_free_mask),
      .m_lq_miss_wait   (),
      .m_squash_valid   (),
      .m_squash_rob     (),
      .m_train_valid    (),
      .m_train_tid      (),
      .m_train_ld_pch   (),
      .m_train_st_pch   (),
      .m_mw_valid       (),
      .m_mw_lq_id       (),
      .m_mw_line        (),
      .m_mw_set         (),
      .s_mg_valid       (1'b0),
      .s_mg_lq_id       ('0),
      .s_mg_mshr_id     ('0),
      .m_mm_valid       (),
      .m_mm_lq_id       (),
      .m_mm_tid         (),
      .m_mm_rob         (),
      .m_mm_pa          (),
      .m_mm_va          (),
      .m_mm_size        (),
      .m_mm_unsigned    (),
      .s_mm_ready       (1'b0),
      .s_ras_end        ('0),
      .s_rtr_next       ('0)
  );
`else
  // The queue frees an entry in the cycle after its commit or flush.
  always_ff @(posedge clk) lq_free_mask <= init ? '0 : retire;
`endif

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------
  // entries the core retires or flushes this cycle
  logic [N-1:0] taken;
  logic disp_dup;
  always_comb begin
`ifdef NOLOSS
    retire = '0;
    for (int s = 0; s < 4; s++)
      if (commit_lq_valid[s]) retire[commit_lq_id[s*LQ_ID_W+:3]] = 1'b1;
    for (int e = 0; e < N; e++) begin
      if (flush_valid && used_reg[e] && owner_reg[e] == flush_tid
          && `LVL_ROB_YOUNGER_EQ(rob_reg[e*ROB_W+:ROB_W], flush_rob))
        retire[e] = 1'b1;
    end
`else
    // The bound does not depend on which loads retire, so any held entries
    // may be freed and no ROB IDs are kept.
    retire = free_pick & used_reg;
`endif

    taken = '0;
    disp_dup = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (disp_valid[k]) begin
        automatic logic [LQ_ID_W-1:0] id = alloc_lq_id[k*LQ_ID_W+:LQ_ID_W];
        if (id >= LQ_ID_W'(N) || used_reg[id[2:0]] || taken[id[2:0]]) disp_dup = 1'b1;
        taken[id[2:0]] = 1'b1;
      end
    end
  end

  // A free reaches the allocator's counts three cycles after the retirement.
  logic [N-1:0] retire_reg;
  logic [N-1:0] retire_late_reg;
  logic [N-1:0] retire_last_reg;
  logic [T-1:0] ready_reg;
  always_ff @(posedge clk) begin
    if (init) begin
      used_reg <= '0;
      retire_reg <= '0;
      retire_late_reg <= '0;
      retire_last_reg <= '0;
      for (int t = 0; t < T; t++) next_rob_reg[t] <= '0;
    end else begin
      used_reg <= (used_reg & ~retire) | taken;
      retire_reg <= retire;
      retire_late_reg <= retire_reg;
      retire_last_reg <= retire_late_reg;
      for (int e = 0; e < N; e++) begin
        age_reg[e*3+:3] <= taken[e] ? 3'd0 : age_reg[e*3+:3] + 3'(used_reg[e] && age_reg[e*3+:3] != 3'd7);
        if (taken[e]) owner_reg[e] <= disp_tid;
      end
      for (int k = 0; k < 4; k++) begin
        if (disp_valid[k]) rob_reg[alloc_lq_id[k*LQ_ID_W+:3]*ROB_W+:ROB_W] <= disp_rob[k*ROB_W+:ROB_W];
      end
      if (disp_go) next_rob_reg[disp_tid] <= next_rob_reg[disp_tid] + ROB_W'(disp_loads);
      if (flush_valid) next_rob_reg[flush_tid] <= flush_rob;
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init) begin
      // dispatch only while ready, never beside a flush of the thread
      assume (!disp_go || (disp_ready[disp_tid] && disp_loads != 3'd0 && disp_loads <= 3'd4));

      // caps never below the guarantee
      assume (cap >= 8'(G));

      // every entry is freed within F cycles
      for (int e = 0; e < N; e++) if (used_reg[e] && age_reg[e*3+:3] >= 3'(F - 2)) assume (retire[e]);

`ifdef NOLOSS
      assume (!(disp_go && flush_valid && flush_tid == disp_tid));

      // commit distinct live entries of the thread, older than a flush in the same cycle
      for (int s = 0; s < 4; s++) begin
        if (commit_lq_valid[s]) begin
          automatic int e = commit_lq_id[s*LQ_ID_W+:3];
          assume (used_reg[e] && owner_reg[e] == commit_tid);
          if (flush_valid && flush_tid == commit_tid)
            assume (!`LVL_ROB_YOUNGER_EQ(rob_reg[e*ROB_W+:ROB_W], flush_rob));
          for (int r = 0; r < s; r++)
            if (commit_lq_valid[r]) assume (commit_lq_id[r*LQ_ID_W+:3] != commit_lq_id[s*LQ_ID_W+:3]);
        end
      end
      assume (flush_none || (used_reg[flush_entry] && owner_reg[flush_entry] == flush_tid));
`endif
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic [4:0] held_reg[T];
  always_ff @(posedge clk) begin
    for (int t = 0; t < T; t++) begin
      if (init || disp_ready[t]) held_reg[t] <= '0;
      else if (held_reg[t] != 5'd31) held_reg[t] <= held_reg[t] + 5'd1;
    end
  end

  logic [3:0] shadow_count[T];
  always_comb begin
    for (int t = 0; t < T; t++) begin
      shadow_count[t] = '0;
      for (int e = 0; e < N; e++)
        if ((used_reg[e] || retire_reg[e] || retire_late_reg[e] || retire_last_reg[e]) && owner_reg[e] == t) shadow_count[t] += 4'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // Every entry is in exactly one place: held by a load, in the free mask,
  // in the allocator's freed stage, in its free list or in a pick slot. The
  // counts follow the entries held up to the stage where a free reaches
  // them. These are asserted beside the properties, which makes the proofs
  // inductive.
  logic [N-1:0] in_pick;
  logic pick_ok;
  logic [3:0] last_count[T];
  logic [3:0] pool_count;
  always_comb begin
    in_pick = '0;
    pick_ok = 1'b1;
    for (int j = 0; j < 4; j++) begin
      automatic logic [LQ_ID_W-1:0] id = u_alloc.pick_id_reg[j*LQ_ID_W+:LQ_ID_W];
      if (u_alloc.pick_valid_reg[j]) begin
        if (id >= LQ_ID_W'(N) || id[1:0] != 2'(j)) pick_ok = 1'b0;
        in_pick[id[2:0]] = 1'b1;
      end
    end

    pool_count = '0;
    for (int e = 0; e < N; e++) begin
      if (u_alloc.free_reg[e] || in_pick[e]) pool_count += 4'd1;
      if (retire_last_reg[e]) pool_count -= 4'd1;
    end
    for (int t = 0; t < T; t++) begin
      last_count[t] = '0;
      for (int e = 0; e < N; e++) begin
        if (owner_reg[e] == t && retire_last_reg[e]) last_count[t] += 4'd1;
      end
    end
  end

  always_comb begin
    if (!init) begin
      assert (pick_ok);
      for (int e = 0; e < N; e++) begin
        assert (3'(used_reg[e]) + 3'(retire_reg[e]) + 3'(retire_late_reg[e]) + 3'(u_alloc.free_reg[e]) + 3'(in_pick[e]) == 3'd1);
        assert (!retire_last_reg[e] || u_alloc.free_reg[e]);
        if (used_reg[e] || retire_reg[e] || retire_late_reg[e] || retire_last_reg[e])
          assert (u_alloc.owner_reg[e*`LVL_TID_W+:`LVL_TID_W] == `LVL_TID_W'(owner_reg[e]));
        if (used_reg[e]) assert (age_reg[e*3+:3] <= 3'(F - 2));
      end
      for (int t = 0; t < T; t++) begin
        assert (u_alloc.count_reg[t*8+:8] == 8'(shadow_count[t]));
        assert (u_alloc.released_reg[t*8+:8] == 8'(last_count[t]));
      end
      assert (u_alloc.freed_reg == retire_late_reg);
      assert (u_alloc.free_count_reg == 8'(pool_count));
    end
  end

`ifdef NOLOSS
  // The queue's entries hold what the model holds.
  logic [N-1:0] lq_valid;
  logic [N-1:0] lq_match;
  for (genvar e = 0; e < N; e++) begin : g_lq
    assign lq_valid[e] = u_lq.g_entry[e].u_entry.valid_reg;
    assign lq_match[e] = u_lq.g_entry[e].u_entry.tid_reg == `LVL_TID_W'(owner_reg[e])
        && u_lq.g_entry[e].u_entry.rob_reg == rob_reg[e*ROB_W+:ROB_W];
  end

  // Each entry keeps its thread twice, as a number and one-hot.
  logic [N-1:0] lq_thread_ok;
  for (genvar e = 0; e < N; e++) begin : g_thread
    logic [T-1:0] bit_ok;
    for (genvar k = 0; k < T; k++) begin : g_bit
      assign bit_ok[k] = u_lq.g_entry[e].u_entry.thread_reg[k] ==
          (u_lq.g_entry[e].u_entry.tid_reg == `LVL_TID_W'(k));
    end
    assign lq_thread_ok[e] = &bit_ok;
  end

  always_comb begin
    if (!init) begin
      assert (lq_valid == used_reg);
      assert (&lq_thread_ok);
      for (int e = 0; e < N; e++) if (used_reg[e]) assert (lq_match[e]);
    end
  end
`endif

`ifdef BOUND
  // A held thread dispatches nothing, so its entries age as fast as its held
  // count grows, and after five held cycles it has none left. A thread is
  // ready only with no entry, so it holds at most one group, one entry in
  // each bank, and every bank keeps a free entry for the other thread.
  logic [T*4-1:0] bank_used;
  logic bank_ok;
  always_comb begin
    bank_ok = 1'b1;
    bank_used = '0;
    for (int e = 0; e < N; e++) begin
      if (used_reg[e] || retire_reg[e] || retire_late_reg[e] || retire_last_reg[e]) begin
        if (bank_used[owner_reg[e]*4+e%4]) bank_ok = 1'b0;
        bank_used[owner_reg[e]*4+e%4] = 1'b1;
      end
    end
  end

  always_comb begin
    if (!init) begin
      assert (bank_ok);
      assert (u_alloc.part_upd_reg == '0);
      assert (u_alloc.moving == '0);
      for (int t = 0; t < T; t++) begin
        assert (shadow_count[t] <= 4'(G));
        if (u_alloc.ready_reg[t]) assert (shadow_count[t] == '0);
        if (held_reg[t] >= 5'd7) assert (u_alloc.ready_reg[t]);
        assert (held_reg[t] <= 5'd7);
        for (int e = 0; e < N; e++) begin
          if (owner_reg[e] == t) begin
            if (used_reg[e]) assert (held_reg[t] <= 5'(age_reg[e*3+:3]));
            if (retire_reg[e]) assert (held_reg[t] <= 5'd3);
            if (retire_late_reg[e]) assert (held_reg[t] <= 5'd4);
            if (retire_last_reg[e]) assert (held_reg[t] <= 5'd5);
          end
        end
      end
    end
  end
`endif

  always_comb begin
    if (!init) begin
`ifdef NOLOSS
      assert (!disp_dup);
      assert (lq_free_mask == retire_reg);
      for (int t = 0; t < T; t++) assert (lq_count[t*8+:8] == 8'(shadow_count[t]));
`endif
`ifdef BOUND
      for (int t = 0; t < T; t++) assert (held_reg[t] <= 5'(BOUND));
`endif
    end
  end

endmodule
