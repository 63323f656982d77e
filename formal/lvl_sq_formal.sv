// Formal harness of the store queue at two threads and eight entries.
`include "lvl_defs.vh"

module lvl_sq_formal (
    input logic clk,

    // dispatch
    input logic [                3:0] disp_valid,
    input logic                       disp_tid,
    input logic [    4*`LVL_OP_W-1:0] disp_op,
    input logic [  4*`LVL_SIZE_W-1:0] disp_size,
    input logic [   4*`LVL_PCH_W-1:0] disp_pch,

    // store address and data
    input logic                       saw_valid,
    input logic [   `LVL_SQ_ID_W-1:0] saw_sq_id,
    input logic [    `LVL_WORD_W-1:0] saw_word,
    input logic [                2:0] saw_offset,
    input logic                       sdw_valid,
    input logic [   `LVL_SQ_ID_W-1:0] sdw_sq_id,

    // commit and flush
    input logic                       commit_valid,
    input logic                       commit_tid,
    input logic [                2:0] commit_count,
    input logic                       flush_valid,
    input logic                       flush_tid,
    input logic [                2:0] flush_at,

    // forwarding queries
    input logic [                1:0] fwdq_valid,
    input logic [                1:0] fwdq_tid,
    input logic [2*`LVL_VADDR_IDX_W-1:0] fwdq_idx,
    input logic [  2*`LVL_MASK_W-1:0] fwdq_mask,
    input logic [                5:0] fwdq_age,
    input logic [   2*`LVL_TAG_W-1:0] fwdq_pa_hi,
    input logic [                1:0] fwdq_kill,

    // L1D, bank arbiter and miss unit
    input logic                       t3_gnt,
    input logic [`LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags,
    input logic [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state,
    input logic [    `LVL_HALVES-1:0] drg_gnt,
    input logic [ `LVL_HALVES*32-1:0] drr_data,
    input logic [                1:0] own_status,
    input logic [ `LVL_MSHR_ID_W-1:0] own_id,
    input logic [                3:0] wk_valid,
    input logic [  4*`LVL_WAKE_W-1:0] wk_kind,
    input logic [4*`LVL_WAKE_ID_W-1:0] wk_id,
    input logic [     `LVL_SQ_ID_W-1:0] sqe_sq_id,
    input logic [        `LVL_XLEN-1:0] alu_new,
    input logic                       sc_ok,
    input logic                       amores_ready,
    input logic                       ucw_ready
);

  localparam T = 2;
  localparam N = 8;
  localparam PART = 4;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam LAG = 4;  // cycles from a store's record to the head passing it

  // RESET
  logic init = 1'b1;
  logic rst;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst = init;

  // ---------------------------------------------------------------------------
  // SHADOW QUEUE
  // ---------------------------------------------------------------------------
  // Per thread, the ring position of the oldest store not yet visible (head),
  // of the oldest uncommitted store (commit) and of the next free entry (tail),
  // counted modulo eight over the thread's four entries.
  logic [2:0] head_reg[T];
  logic [2:0] commit_reg[T];
  logic [2:0] tail_reg[T];
  logic [ROB_W-1:0] rob_reg[T];
  logic [6:0] serial_reg[T];
  logic [7:0] tag_reg[N];  // data byte of each store: thread and serial
  logic [ROB_W-1:0] erob_reg[N];
  logic [1:0] esize_reg[N];
  logic [N-1:0] addr_reg;
  logic [N-1:0] data_reg;
  logic [N-1:0] done_reg;

  function automatic [ID_W-1:0] index_of(input int t, input [2:0] ring);
    return ID_W'(t * PART) + ID_W'(ring[1:0]);
  endfunction

  function automatic [POS_W-1:0] pos_of(input int t, input [2:0] ring);
    return {ring[2], index_of(t, ring)};
  endfunction

  function automatic int thread_of(input int e);
    return e / PART;
  endfunction

  // distance of entry e from its thread's head, and whether it is in the queue
  function automatic [1:0] dist_of(input int e, input [2:0] head);
    return 2'(e % PART) - head[1:0];
  endfunction

  logic [2:0] count[T];
  logic [2:0] uncommitted_from[T];
  logic [N-1:0] live;
  logic [N-1:0] committed;
  always_comb begin
    for (int t = 0; t < T; t++) count[t] = tail_reg[t] - head_reg[t];
    for (int t = 0; t < T; t++) uncommitted_from[t] = commit_reg[t] - head_reg[t];
    for (int e = 0; e < N; e++) begin
      live[e] = {1'b0, dist_of(e, head_reg[thread_of(e)])} < count[thread_of(e)];
      committed[e] = {1'b0, dist_of(e, head_reg[thread_of(e)])} < uncommitted_from[thread_of(e)];
    end
  end

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  logic [3:0] slot_store;
  logic [2:0] store_count;
  logic [2:0] slot_ring[4];
  logic [4*ROB_W-1:0] disp_rob;
  logic [4*`LVL_SQ_ID_W-1:0] alloc_sq_id;
  logic [2:0] slot_total;
  always_comb begin
    store_count = 3'd0;
    slot_total  = 3'd0;
    for (int k = 0; k < 4; k++) begin
      slot_store[k] = disp_valid[k] && disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE;
      slot_ring[k] = tail_reg[disp_tid] + store_count;
      alloc_sq_id[k*ID_W+:ID_W] = index_of(disp_tid, slot_ring[k]);
      disp_rob[k*ROB_W+:ROB_W] = rob_reg[disp_tid] + ROB_W'(k);
      store_count = store_count + {2'd0, slot_store[k]};
      slot_total = slot_total + {2'd0, disp_valid[k]};
    end
  end

  logic [2*`LVL_SQ_POS_W-1:0] fwdq_tail;

  // flush: kills the thread's stores from ring position flush_ring on
  logic [2:0] flush_ring;
  logic [ROB_W-1:0] flush_rob;
  assign flush_ring = head_reg[flush_tid] + flush_at;
  assign flush_rob = (flush_ring == tail_reg[flush_tid]) ? rob_reg[flush_tid]
      : erob_reg[index_of(flush_tid, flush_ring)];

  // forwarding: the load's SQ position lies between the oldest uncommitted
  // store of its thread and the tail
  logic [2:0] query_ring[2];
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      query_ring[p] = commit_reg[fwdq_tid[p]] + fwdq_age[p*3+:3];
      fwdq_tail[p*POS_W+:POS_W] = pos_of(fwdq_tid[p], query_ring[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // THE STORE QUEUE
  // ---------------------------------------------------------------------------
  logic [T*ID_W-1:0] part_base;
  logic [T*7-1:0] part_size;
  assign part_base = {ID_W'(PART), ID_W'(0)};
  assign part_size = {7'(PART), 7'(PART)};

  logic [T*POS_W-1:0] sq_head;
  logic [T*POS_W-1:0] sq_tail;
  logic [T*7-1:0] sq_free;
  logic [1:0] fwdr_hit;
  logic [2*`LVL_XLEN-1:0] fwdr_data;
  logic stdone_valid;
  logic [`LVL_TID_W-1:0] stdone_tid;
  logic [ROB_W-1:0] stdone_rob;
  logic stdone_exc;
  logic [`LVL_HALVES-1:0] drb_rd_halves;
  logic [`LVL_HALVES-1:0] drb_wr_halves;
  logic [1:0] vis_valid;
  logic [2*`LVL_TID_W-1:0] vis_tid;
  logic [2*`LVL_MASK_W-1:0] vis_mask;
  logic [2*`LVL_XLEN-1:0] vis_data;
  logic [2*`LVL_TID_W-1:0] fwdq_tid_full;
  logic [`LVL_XLEN-1:0] sdw_data;
  logic [`LVL_MASK_W-1:0] saw_mask;
  logic [T*ROB_W-1:0] turn_rob;

  assign fwdq_tid_full = {1'b0, fwdq_tid[1], 1'b0, fwdq_tid[0]};
  assign sdw_data = {8{tag_reg[sdw_sq_id[2:0]]}};
  assign turn_rob = '0;

  lvl_sq u_sq (
      .clk                 (clk),
      .rst                 (rst),
      .s_disp_valid        (disp_valid),
      .s_disp_tid          ({1'b0, disp_tid}),
      .s_disp_op           (disp_op),
      .s_disp_size         (disp_size),
      .s_disp_amo          ('0),
      .s_disp_rob          (disp_rob),
      .s_disp_pch          (disp_pch),
      .s_alloc_sq_id       (alloc_sq_id),
      .s_alloc_sq_part_base(part_base),
      .s_alloc_sq_part_size(part_size),
      .s_alloc_sq_part_upd (2'b00),
      .m_sq_head           (sq_head),
      .m_sq_tail           (sq_tail),
      .m_sq_free           (sq_free),
      .s_sqe_sq_id         (sqe_sq_id),
      .m_sqe_tid           (),
      .m_sqe_pos           (),
      .m_sqe_op            (),
      .m_sqe_size          (),
      .m_sqe_pch           (),
      .s_saw_valid         (saw_valid),
      .s_saw_sq_id         (saw_sq_id),
      .s_saw_part          (1'b0),
      .s_saw_word          (saw_word),
      .s_saw_mask          (saw_mask),
      .s_saw_mmio          (1'b0),
      .s_saw_exc           (1'b0),
      .s_saw_cause         ('0),
      .s_saw_tval          ('0),
      .s_saw_last          (1'b1),
      .s_sdw_valid         (sdw_valid),
      .s_sdw_sq_id         (sdw_sq_id),
      .s_sdw_data          (sdw_data),
      .s_commit_valid      (commit_valid),
      .s_commit_tid        ({1'b0, commit_tid}),
      .s_commit_sq_count   (commit_count),
      .s_flush_valid       (flush_valid),
      .s_flush_tid         ({1'b0, flush_tid}),
      .s_flush_rob         (flush_rob),
      .s_turn_valid        (2'b00),
      .s_turn_rob          (turn_rob),
      .s_fwdq_valid        (fwdq_valid),
      .s_fwdq_tid          (fwdq_tid_full),
      .s_fwdq_idx          (fwdq_idx),
      .s_fwdq_mask         (fwdq_mask),
      .s_fwdq_tail         (fwdq_tail),
      .s_fwdq_pred_valid   (2'b00),
      .s_fwdq_pred_pos     ('0),
      .s_fwdq_pa_hi        (fwdq_pa_hi),
      .s_fwdq_kill         (fwdq_kill),
      .m_fwdr_hit          (fwdr_hit),
      .m_fwdr_data         (fwdr_data),
      .m_fwdr_pos          (),
      .m_fwdr_wait_data    (),
      .m_fwdr_wait_drain   (),
      .m_fwdr_pred_wait    (),
      .m_fwdr_wait_pos     (),
      .m_stdone_valid      (stdone_valid),
      .m_stdone_tid        (stdone_tid),
      .m_stdone_rob        (stdone_rob),
      .m_stdone_exc        (stdone_exc),
      .m_stdone_cause      (),
      .m_stdone_tval       (),
      .m_t3q_valid         (),
      .m_t3q_set           (),
      .s_t3_gnt            (t3_gnt),
      .s_t3r_tags          (t3r_tags),
      .s_t3r_state         (t3r_state),
      .m_drb_rd_halves     (drb_rd_halves),
      .m_drb_wr_halves     (drb_wr_halves),
      .m_drb_urgent        (),
      .s_drg_gnt           (drg_gnt),
      .m_drb_set           (),
      .m_drb_way           (),
      .m_drb_wdata         (),
      .m_drb_wr_use        (),
      .m_drb_bank_set      (),
      .m_drb_bank_way      (),
      .s_drr_data          (drr_data),
      .m_dsw_valid         (),
      .m_dsw_set           (),
      .m_dsw_way           (),
      .m_own_valid         (),
      .m_own_line          (),
      .m_own_set           (),
      .m_own_tid           (),
      .s_own_status        (own_status),
      .s_own_id            (own_id),
      .s_wk_valid          (wk_valid),
      .s_wk_kind           (wk_kind),
      .s_wk_id             (wk_id),
      .s_wk_err            (4'b0000),
      .m_lk_valid          (),
      .m_lk_line           (),
      .m_lk_set            (),
      .m_lk_way            (),
      .m_lk_way_valid      (),
      .m_vis_valid         (vis_valid),
      .m_vis_tid           (vis_tid),
      .m_vis_addr          (),
      .m_vis_mask          (vis_mask),
      .m_vis_data          (vis_data),
      .m_ucw_valid         (),
      .m_ucw_addr          (),
      .m_ucw_size          (),
      .m_ucw_mask          (),
      .m_ucw_data          (),
      .s_ucw_ready         (ucw_ready),
      .s_ucw_rsp_valid     (1'b0),
      .s_ucw_rsp_error     (1'b0),
      .m_alu_func          (),
      .m_alu_size          (),
      .m_alu_old           (),
      .m_alu_opnd          (),
      .s_alu_new           (alu_new),
      .m_scq_valid         (),
      .m_scq_tid           (),
      .m_scq_line          (),
      .m_scq_rob           (),
      .s_sc_ok             (sc_ok),
      .m_amores_valid      (),
      .m_amores_tid        (),
      .m_amores_rob        (),
      .m_amores_data       (),
      .m_amores_exc        (),
      .m_amores_cause      (),
      .m_amores_tval       (),
      .s_amores_ready      (amores_ready),
      .m_sqst_valid        (),
      .m_sqst_tid          (),
      .m_sqst_rob          (),
      .m_st_err_set        ()
  );

  // tail and head of the queue against the shadow
  logic [2:0] rtl_count[T];
  logic [2:0] lag_reg[T];
  always_comb begin
    for (int t = 0; t < T; t++) begin
      rtl_count[t] = {sq_tail[t*POS_W+ID_W], sq_tail[t*POS_W+:2]} - {sq_head[t*POS_W+ID_W], sq_head[t*POS_W+:2]};
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // store address: aligned, one part, to an entry that has none yet
  always_comb begin
    case (esize_reg[saw_sq_id[2:0]])
      2'd0: saw_mask = 8'h01 << saw_offset;
      2'd1: saw_mask = 8'h03 << {saw_offset[2:1], 1'b0};
      2'd2: saw_mask = 8'h0f << {saw_offset[2], 2'b00};
      default: saw_mask = 8'hff;
    endcase
  end

  // queries in flight, LS1 to LS3
  logic [2:0] q_valid_reg[2];
  logic [2:0] q_tid_reg[2];
  logic [8:0] q_ring_reg[2];
  logic [3*N-1:0] q_older_reg[2];
  logic [3*N*8-1:0] q_tags_reg[2];
  logic [3*8-1:0] q_mask_reg[2];
  logic [N-1:0] q_older[2];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int e = 0; e < N; e++) begin
        q_older[p][e] = thread_of(e) == int'(fwdq_tid[p]) && live[e]
            && {1'b0, dist_of(e, head_reg[thread_of(e)])} < 3'(query_ring[p] - head_reg[thread_of(e)]);
      end
    end
  end

  always_comb begin
    if (!init) begin
      // dispatch: slots contiguous, loads and stores only, room in the partition
      assume (disp_valid == 4'b0000 || disp_valid == 4'b0001 || disp_valid == 4'b0011
              || disp_valid == 4'b0111 || disp_valid == 4'b1111);
      for (int k = 0; k < 4; k++)
        assume (!disp_valid[k] || disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_LOAD
                || disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE);
      assume (4'(rtl_count[disp_tid]) + 4'(store_count) <= 4'(PART));
      assume (!(flush_valid && flush_tid == disp_tid && disp_valid != 4'b0000));

      // store address and data once per live entry
      assume (!saw_valid || (live[saw_sq_id[2:0]] && !addr_reg[saw_sq_id[2:0]] && saw_sq_id < ID_W'(N)));
      assume (!sdw_valid || (live[sdw_sq_id[2:0]] && !data_reg[sdw_sq_id[2:0]] && sdw_sq_id < ID_W'(N)));

      // commit completed stores in order, flush only uncommitted ones
      assume (!commit_valid || commit_count <= 3'd4);
      for (int e = 0; e < N; e++) begin
        if (commit_valid && thread_of(e) == int'(commit_tid)
            && {1'b0, 2'(dist_of(e, head_reg[commit_tid]) - uncommitted_from[commit_tid][1:0])} < commit_count
            && {1'b0, dist_of(e, head_reg[commit_tid])} >= uncommitted_from[commit_tid])
          assume (live[e] && done_reg[e]);
      end
      assume (!commit_valid || 4'(uncommitted_from[commit_tid]) + 4'(commit_count) <= 4'(count[commit_tid]));
      assume (!flush_valid || (flush_at <= count[flush_tid] && 4'(flush_at) >= 4'(uncommitted_from[flush_tid])
              + ((commit_valid && commit_tid == flush_tid) ? 4'(commit_count) : 4'd0)));

      // a load's SQ position stays behind the stores its thread has not committed
      for (int p = 0; p < 2; p++) begin
        assume (!fwdq_valid[p] || 4'(uncommitted_from[fwdq_tid[p]]) + 4'(fwdq_age[p*3+:3]) <= 4'(count[fwdq_tid[p]]));
        if (fwdq_valid[p] && commit_valid && commit_tid == fwdq_tid[p])
          assume (4'(uncommitted_from[commit_tid]) + 4'(commit_count)
                  <= 4'(3'(query_ring[p] - head_reg[commit_tid])));
        for (int s = 0; s < 3; s++) begin
          if (q_valid_reg[p][s] && commit_valid && commit_tid == q_tid_reg[p][s])
            assume (4'(uncommitted_from[commit_tid]) + 4'(commit_count)
                    <= 4'(3'(q_ring_reg[p][s*3+:3] - head_reg[commit_tid])));
        end
      end

      // bank grants only for requested halves, no fill error
      assume ((drg_gnt & ~(drb_rd_halves | drb_wr_halves)) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // SHADOW UPDATE
  // ---------------------------------------------------------------------------
  logic [2:0] head_next[T];
  logic [1:0] vis_ok;
  logic [N-1:0] done_hit;
  always_comb begin
    for (int t = 0; t < T; t++) head_next[t] = head_reg[t];
    for (int r = 0; r < 2; r++) begin
      vis_ok[r] = 1'b1;
      if (vis_valid[r]) begin
        automatic int t = vis_tid[r*`LVL_TID_W+:`LVL_TID_W];
        automatic int e = index_of(t, head_next[t]);
        vis_ok[r] = t < T && 3'(head_next[t] - head_reg[t]) < uncommitted_from[t];
        for (int b = 0; b < 8; b++)
          if (vis_mask[r*8+b]) vis_ok[r] = vis_ok[r] && vis_data[r*64+b*8+:8] == tag_reg[e];
        head_next[t] = head_next[t] + 3'd1;
      end
    end
    for (int e = 0; e < N; e++)
      done_hit[e] = stdone_valid && stdone_tid == `LVL_TID_W'(thread_of(e)) && live[e]
          && erob_reg[e] == stdone_rob;
  end

  always_ff @(posedge clk) begin
    if (init) begin
      for (int t = 0; t < T; t++) begin
        head_reg[t] <= 3'd0;
        commit_reg[t] <= 3'd0;
        tail_reg[t] <= 3'd0;
        rob_reg[t] <= '0;
        serial_reg[t] <= '0;
      end
      addr_reg <= '0;
      data_reg <= '0;
      done_reg <= '0;
    end else begin
      for (int t = 0; t < T; t++) head_reg[t] <= head_next[t];
      if (disp_valid != 4'b0000) begin
        tail_reg[disp_tid] <= tail_reg[disp_tid] + store_count;
        rob_reg[disp_tid] <= rob_reg[disp_tid] + ROB_W'(slot_total);
        serial_reg[disp_tid] <= serial_reg[disp_tid] + 7'(store_count);
        for (int k = 0; k < 4; k++) begin
          if (slot_store[k]) begin
            automatic int e = index_of(disp_tid, slot_ring[k]);
            tag_reg[e] <= {disp_tid, 7'(serial_reg[disp_tid] + 7'(k))};
            erob_reg[e] <= disp_rob[k*ROB_W+:ROB_W];
            esize_reg[e] <= disp_size[k*`LVL_SIZE_W+:`LVL_SIZE_W];
            addr_reg[e] <= 1'b0;
            data_reg[e] <= 1'b0;
            done_reg[e] <= 1'b0;
          end
        end
      end
      if (saw_valid) addr_reg[saw_sq_id[2:0]] <= 1'b1;
      if (sdw_valid) data_reg[sdw_sq_id[2:0]] <= 1'b1;
      for (int e = 0; e < N; e++) if (done_hit[e]) done_reg[e] <= 1'b1;
      if (commit_valid) commit_reg[commit_tid] <= commit_reg[commit_tid] + commit_count;
      if (flush_valid) begin
        tail_reg[flush_tid] <= flush_ring;
        rob_reg[flush_tid]  <= flush_rob;
      end
    end
  end

  // query pipeline
  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (init) q_valid_reg[p] <= '0;
      else begin
        q_valid_reg[p] <= {q_valid_reg[p][1] && !fwdq_kill[p], q_valid_reg[p][0], fwdq_valid[p]};
        // a flush at or before the load's position kills the load
        for (int s = 0; s < 3; s++) begin
          if (flush_valid && flush_tid == q_tid_reg[p][s]
              && 3'(flush_ring - head_reg[flush_tid]) < 3'(q_ring_reg[p][s*3+:3] - head_reg[flush_tid])) begin
            if (s == 0) q_valid_reg[p][1] <= 1'b0;
            if (s == 1) q_valid_reg[p][2] <= 1'b0;
          end
        end
        if (flush_valid && flush_tid == fwdq_tid[p]
            && 3'(flush_ring - head_reg[flush_tid]) < 3'(query_ring[p] - head_reg[flush_tid]))
          q_valid_reg[p][0] <= 1'b0;
      end
      q_tid_reg[p] <= {q_tid_reg[p][1:0], fwdq_tid[p]};
      q_ring_reg[p] <= {q_ring_reg[p][5:0], query_ring[p]};
      q_older_reg[p] <= {q_older_reg[p][2*N-1:0], q_older[p]};
      q_mask_reg[p] <= {q_mask_reg[p][15:0], fwdq_mask[p*8+:8]};
      for (int e = 0; e < N; e++) q_tags_reg[p][e*8+:8] <= tag_reg[e];
      q_tags_reg[p][3*N*8-1:N*8] <= q_tags_reg[p][2*N*8-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // own-thread forwarding: every forwarded byte is one older store's tag of the load's thread
  logic [1:0] fwd_ok;
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      fwd_ok[p] = 1'b0;
      for (int e = 0; e < N; e++) begin
        if (q_older_reg[p][2*N+e]) begin
          automatic logic match = 1'b1;
          for (int b = 0; b < 8; b++)
            if (q_mask_reg[p][16+b])
              match = match && fwdr_data[p*64+b*8+:8] == q_tags_reg[p][2*N*8+e*8+:8];
          if (match) fwd_ok[p] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < T; t++) begin
      if (init) lag_reg[t] <= '0;
      else lag_reg[t] <= (rtl_count[t] != count[t]) ? lag_reg[t] + 3'd1 : 3'd0;
    end
  end

  always_comb begin
    if (!init) begin
`ifdef FWD
      for (int p = 0; p < 2; p++) if (q_valid_reg[p][2] && fwdr_hit[p]) assert (fwd_ok[p]);
`endif
`ifdef ORDER
      assert (vis_ok == 2'b11);
`endif
`ifdef NOLOSS
      for (int t = 0; t < T; t++) begin
        assert (sq_tail[t*POS_W+:POS_W] == pos_of(t, tail_reg[t]));
        assert (rtl_count[t] >= count[t]);
        assert (lag_reg[t] <= 3'(LAG));
      end
      if (stdone_valid) assert (!stdone_exc && |done_hit && (done_hit & done_reg) == '0);
`endif
    end
  end

endmodule
