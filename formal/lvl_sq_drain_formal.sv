// Formal harness of the store queue drain over a model of the queue entries and the L1D.
`include "lvl_defs.vh"

module lvl_sq_drain_formal (
    input logic clk,

    // queue events
    input logic [2:0] disp_count,
    input logic       disp_tid,
    input logic [7:0] disp_size,
    input logic       saw_valid,
    input logic [2:0] saw_entry,
    input logic [5:0] saw_addr,
    input logic [2:0] saw_offset,
    input logic       sdw_valid,
    input logic [2:0] sdw_entry,
    input logic       commit_valid,
    input logic       commit_tid,
    input logic [2:0] commit_count,
    input logic       flush_valid,
    input logic       flush_tid,
    input logic [2:0] flush_at,

    // L1D, bank arbiter and miss unit
    input logic                             t3_gnt,
    input logic [            `LVL_WAYS-1:0] t3r_tag_bit,
    input logic [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state,
    input logic [          `LVL_HALVES-1:0] drg_gnt,
    input logic [                      1:0] own_status,
    input logic [      `LVL_MSHR_ID_W-1:0] own_id,
    input logic                             wk_valid,
    input logic [          `LVL_WAKE_W-1:0] wk_kind,
    input logic [       `LVL_WAKE_ID_W-1:0] wk_id,
    input logic                             line_drop,
    input logic                             line_take,
    input logic [                      2:0] watch_line_in,
    input logic [           `LVL_WAY_W-1:0] watch_way_in
);

  localparam T = 2;
  localparam N = 8;
  localparam PART = 4;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam LAG = 2;  // cycles from a store's record to its removal

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // the queue restarts its pointers in the first cycle after reset
  logic init_after = 1'b1;
  always_ff @(posedge clk) init_after <= init;

  // ---------------------------------------------------------------------------
  // ENTRY MODEL
  // ---------------------------------------------------------------------------
  // Per thread, ring positions modulo eight of the next store to become
  // visible, the oldest uncommitted store and the next free entry.
  logic [2:0] vis_reg[T];
  logic [2:0] commit_reg[T];
  logic [2:0] tail_reg[T];
  logic [N-1:0] valid_reg;
  logic [N-1:0] wrap_reg;
  logic [N-1:0] part0_reg;
  logic [N-1:0] ready_reg;
  logic [N-1:0] seen_reg;  // its record has been seen
  logic [N*2-1:0] size_reg;
  logic [N*6-1:0] addr_reg;
  logic [N*8-1:0] mask_reg;
  logic [N*3-1:0] offset_reg;
  logic [N*2-1:0] gen_reg;
  logic [N*2-1:0] dgen_reg;

  function automatic int thread_of(input int e);
    return e / PART;
  endfunction

  function automatic int entry_of(input int t, input [2:0] ring);
    return t * PART + int'(ring[1:0]);
  endfunction

  function automatic [7:0] tag_of(input int e, input [1:0] gen);
    return {3'(e), gen, 3'b101};
  endfunction

  // address bits: {tag bit, two set bits, three word bits}
  function automatic [WORD_W-1:0] word_of(input [5:0] addr);
    return {{(WORD_W - 10) {1'b0}}, addr[5], 4'd0, addr[4:3], addr[2:0]};
  endfunction

  function automatic [2:0] first_byte(input [7:0] mask);
    for (int b = 0; b < 8; b++) if (mask[b]) return 3'(b);
    return 3'd0;
  endfunction

  logic [T*POS_W-1:0] head;
  logic [2:0] head_ring[T];
  logic [2:0] count[T];
  logic [2:0] uncommitted_from[T];
  always_comb begin
    for (int t = 0; t < T; t++) begin
      head_ring[t] = {head[t*POS_W+ID_W], 2'(head[t*POS_W+:ID_W] - ID_W'(t * PART))};
      count[t] = tail_reg[t] - head_ring[t];
      uncommitted_from[t] = commit_reg[t] - head_ring[t];
    end
  end

  logic [N*`LVL_TID_W-1:0] ent_tid;
  logic [N*`LVL_OP_W-1:0] ent_op;
  logic [N*`LVL_ROB_W-1:0] ent_rob;
  logic [N-1:0] ent_committed;
  logic [N*WORD_W-1:0] ent_word0;
  logic [N*`LVL_XLEN-1:0] ent_data;
  always_comb begin
    for (int e = 0; e < N; e++) begin
      automatic logic [1:0] span = 2'(e % PART) - head_ring[thread_of(e)][1:0];
      ent_tid[e*`LVL_TID_W+:`LVL_TID_W] = `LVL_TID_W'(thread_of(e));
      ent_op[e*`LVL_OP_W+:`LVL_OP_W] = `LVL_OP_STORE;
      ent_rob[e*`LVL_ROB_W+:`LVL_ROB_W] = `LVL_ROB_W'(e);
      ent_committed[e] = valid_reg[e] && {1'b0, span} < uncommitted_from[thread_of(e)];
      ent_word0[e*WORD_W+:WORD_W] = word_of(addr_reg[e*6+:6]);
      ent_data[e*64+:64] = {8{tag_of(e, dgen_reg[e*2+:2])}};
    end
  end

  // The tags read from the third copy differ only in the one tag bit that
  // model addresses use, and merge reads return zero: the checks look only at
  // bytes that stores write.
  logic [`LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags;
  always_comb begin
    for (int j = 0; j < `LVL_WAYS; j++) t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] = `LVL_TAG_W'(t3r_tag_bit[j]);
  end

  logic [T*7-1:0] part_free_reg;
  always_ff @(posedge clk) begin
    for (int t = 0; t < T; t++) part_free_reg[t*7+:7] <= 7'(PART) - 7'(count[t]);
  end

  // ---------------------------------------------------------------------------
  // THE DRAIN
  // ---------------------------------------------------------------------------
  logic [N-1:0] free;
  logic [N-1:0] start;
  logic [1:0] vis_valid;
  logic [2*`LVL_TID_W-1:0] vis_tid;
  logic [2*`LVL_PA_W-1:0] vis_addr;
  logic [2*`LVL_MASK_W-1:0] vis_mask;
  logic [2*`LVL_XLEN-1:0] vis_data;
  logic [`LVL_HALVES-1:0] drb_rd_halves;
  logic [`LVL_HALVES-1:0] drb_wr_halves;
  logic [6-1:0] lk_valid;
  logic [6*LINE_W-1:0] lk_line;

  lvl_sq_drain u_drain (
      .clk             (clk),
      .rst             (init),
      .s_part_base     ({ID_W'(PART), ID_W'(0)}),
      .s_part_size     ({7'(PART), 7'(PART)}),
      .s_part_end      ({POS_W'(2 * PART), POS_W'(PART)}),
      .s_part_reset    ({T{init_after}}),
      .s_part_free     (part_free_reg),
      .s_turn_valid    (2'b00),
      .s_turn_rob      ('0),
      .s_flush_valid   (flush_valid),
      .s_flush_tid     ({1'b0, flush_tid}),
      .s_ent_valid     (valid_reg),
      .s_ent_wrap      (wrap_reg),
      .s_ent_tid       (ent_tid),
      .s_ent_op        (ent_op),
      .s_ent_size      (size_reg),
      .s_ent_amo       ('0),
      .s_ent_rob       (ent_rob),
      .s_ent_committed (ent_committed),
      .s_ent_started   ('0),
      .s_ent_split     ('0),
      .s_ent_addr_done (part0_reg),
      .s_ent_data_ready(ready_reg),
      .s_ent_mmio      ('0),
      .s_ent_err       ('0),
      .s_ent_word0     (ent_word0),
      .s_ent_word1     ('0),
      .s_ent_mask0     (mask_reg),
      .s_ent_mask1     ('0),
      .s_ent_offset    (offset_reg),
      .s_ent_data      (ent_data),
      .m_head          (head),
      .m_free          (free),
      .m_start         (start),
      .m_ahead_set     (),
      .m_res_valid     (),
      .m_res_tid       (),
      .m_res_rob       (),
      .m_res_data      (),
      .m_res_exc       (),
      .m_t3q_valid     (),
      .m_t3q_set       (),
      .s_t3_gnt        (t3_gnt),
      .s_t3r_tags      (t3r_tags),
      .s_t3r_state     (t3r_state),
      .m_drb_rd_halves (drb_rd_halves),
      .m_drb_wr_halves (drb_wr_halves),
      .m_drb_urgent    (),
      .s_drg_gnt       (drg_gnt),
      .m_drb_set       (),
      .m_drb_way       (),
      .m_drb_wdata     (),
      .m_drb_wr_use    (),
      .m_drb_bank_set  (),
      .m_drb_bank_way  (),
      .s_drr_data      ('0),
      .m_dsw_valid     (),
      .m_dsw_set       (),
      .m_dsw_way       (),
      .m_own_valid     (),
      .m_own_line      (),
      .m_own_set       (),
      .m_own_tid       (),
      .s_own_status    (own_status),
      .s_own_id        (own_id),
      .s_wk_valid      (wk_valid),
      .s_wk_kind       (wk_kind),
      .s_wk_id         (wk_id),
      .s_wk_err        (1'b0),
      .m_lk_valid      (lk_valid),
      .m_lk_line       (lk_line),
      .m_lk_set        (),
      .m_lk_way        (),
      .m_vis_valid     (vis_valid),
      .m_vis_tid       (vis_tid),
      .m_vis_addr      (vis_addr),
      .m_vis_mask      (vis_mask),
      .m_vis_data      (vis_data),
      .m_ucw_valid     (),
      .m_ucw_addr      (),
      .m_ucw_size      (),
      .m_ucw_mask      (),
      .m_ucw_data      (),
      .s_ucw_ready     (1'b0),
      .s_ucw_rsp_valid (1'b0),
      .s_ucw_rsp_error (1'b0),
      .m_alu_func      (),
      .m_alu_size      (),
      .m_alu_old       (),
      .m_alu_opnd      (),
      .s_alu_new       ('0),
      .m_scq_valid     (),
      .m_scq_tid       (),
      .m_scq_line      (),
      .m_scq_rob       (),
      .s_sc_ok         (1'b0),
      .m_sqst_valid    (),
      .m_sqst_tid      (),
      .m_sqst_rob      (),
      .m_st_err_set    ()
  );

  // ---------------------------------------------------------------------------
  // L1D MODEL OF ONE LINE
  // ---------------------------------------------------------------------------
  // One line and one way are chosen freely. The line lives only in that way,
  // its state is unique or not, and a probe or an eviction may take the
  // unique state away only while no drain group holds the line. The lock
  // counts from D1, in the cycle it is taken, before the group knows its way.
  // The choice is sampled in the reset cycle and held, because read_slang
  // ignores the anyconst attribute and an undriven net gets a free value at
  // every use.
  logic [2:0] watch_line;
  logic [`LVL_WAY_W-1:0] watch_way;
  always_ff @(posedge clk) begin
    if (init) begin
      watch_line <= watch_line_in;
      watch_way  <= watch_way_in;
    end
  end

  logic unique_reg;
  logic [LINE_W-1:0] watch_full;
  logic watch_locked;
  assign watch_full = word_of({watch_line, 3'd0}) >> 3;
  always_comb begin
    watch_locked = 1'b0;
    for (int s = 0; s < 6; s++)
      if (lk_valid[s] && lk_line[s*LINE_W+:LINE_W] == watch_full) watch_locked = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (init) unique_reg <= 1'b0;
    else if (line_drop && !watch_locked) unique_reg <= 1'b0;
    else if (line_take) unique_reg <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  logic [7:0] saw_mask;
  always_comb begin
    case (size_reg[saw_entry*2+:2])
      2'd0: saw_mask = 8'h01 << saw_offset;
      2'd1: saw_mask = 8'h03 << {saw_offset[2:1], 1'b0};
      2'd2: saw_mask = 8'h0f << {saw_offset[2], 2'b00};
      default: saw_mask = 8'hff;
    endcase
  end

  logic [2:0] flush_ring;
  assign flush_ring = head_ring[flush_tid] + flush_at;

  always_comb begin
    if (!init) begin
      assume (4'(count[disp_tid]) + 4'(disp_count) <= 4'(PART));
      assume (!(flush_valid && flush_tid == disp_tid && disp_count != 3'd0));
      assume (!saw_valid || (valid_reg[saw_entry] && !part0_reg[saw_entry]));
      assume (!sdw_valid || (valid_reg[sdw_entry] && !ready_reg[sdw_entry]));
      assume (!commit_valid || 4'(uncommitted_from[commit_tid]) + 4'(commit_count) <= 4'(count[commit_tid]));
      for (int e = 0; e < N; e++) begin
        automatic logic [2:0] span = 3'(2'(e % PART) - head_ring[commit_tid][1:0]);
        if (commit_valid && thread_of(e) == int'(commit_tid) && span >= uncommitted_from[commit_tid]
            && 4'(span) < 4'(uncommitted_from[commit_tid]) + 4'(commit_count))
          assume (part0_reg[e] && ready_reg[e]);
      end
      assume (!flush_valid || (flush_at <= count[flush_tid] && 4'(flush_at) >= 4'(uncommitted_from[flush_tid])
              + ((commit_valid && commit_tid == flush_tid) ? 4'(commit_count) : 4'd0)));
      assume ((drg_gnt & ~(drb_rd_halves | drb_wr_halves)) == '0);

      // the watched line sits in the watched way only, with the modelled state
      for (int j = 0; j < `LVL_WAYS; j++) begin
        if (t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] == watch_full[LINE_W-1:`LVL_SET_W]) begin
          assume (j == int'(watch_way));
          assume ((t3r_state[j*2+:2] == `LVL_MESI_E || t3r_state[j*2+:2] == `LVL_MESI_M) == unique_reg);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL UPDATE
  // ---------------------------------------------------------------------------
  logic [2:0] vis_next[T];
  logic [1:0] vis_ok;
  logic [1:0] vis_unique;
  logic [N-1:0] recorded;
  always_comb begin
    recorded = '0;
    for (int t = 0; t < T; t++) vis_next[t] = vis_reg[t];
    for (int r = 0; r < 2; r++) begin
      vis_ok[r] = 1'b1;
      vis_unique[r] = 1'b1;
      if (vis_valid[r]) begin
        automatic int t = vis_tid[r*`LVL_TID_W+:`LVL_TID_W];
        automatic int e = entry_of(t, vis_next[t]);
        recorded[e] = 1'b1;
        vis_ok[r] = t < T && valid_reg[e] && ent_committed[e] && !seen_reg[e]
            && vis_addr[r*`LVL_PA_W+3+:WORD_W] == ent_word0[e*WORD_W+:WORD_W]
            && vis_mask[r*8+:8] == mask_reg[e*8+:8];
        for (int b = 0; b < 8; b++)
          if (vis_mask[r*8+b]) vis_ok[r] = vis_ok[r] && vis_data[r*64+b*8+:8] == tag_of(e, gen_reg[e*2+:2]);
        vis_next[t] = vis_next[t] + 3'd1;
        vis_unique[r] = vis_addr[r*`LVL_PA_W+6+:LINE_W] != watch_full || unique_reg;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      for (int t = 0; t < T; t++) begin
        vis_reg[t] <= 3'd0;
        commit_reg[t] <= 3'd0;
        tail_reg[t] <= 3'd0;
      end
      valid_reg <= '0;
      seen_reg <= '0;
    end else begin
      for (int t = 0; t < T; t++) vis_reg[t] <= vis_next[t];
      seen_reg <= seen_reg | recorded;
      valid_reg <= valid_reg & ~free;
      if (disp_count != 3'd0) begin
        tail_reg[disp_tid] <= tail_reg[disp_tid] + disp_count;
        for (int k = 0; k < 4; k++) begin
          if (3'(k) < disp_count) begin
            automatic logic [2:0] ring = tail_reg[disp_tid] + 3'(k);
            automatic int e = entry_of(disp_tid, ring);
            valid_reg[e] <= 1'b1;
            wrap_reg[e] <= ring[2];
            part0_reg[e] <= 1'b0;
            ready_reg[e] <= 1'b0;
            seen_reg[e] <= 1'b0;
            size_reg[e*2+:2] <= disp_size[k*2+:2];
            gen_reg[e*2+:2] <= gen_reg[e*2+:2] + 2'd1;
          end
        end
      end
      if (commit_valid) commit_reg[commit_tid] <= commit_reg[commit_tid] + commit_count;
      if (flush_valid) begin
        tail_reg[flush_tid] <= flush_ring;
        for (int e = 0; e < N; e++) begin
          automatic logic [2:0] span = 3'(2'(e % PART) - head_ring[flush_tid][1:0]);
          if (thread_of(e) == int'(flush_tid) && span >= flush_at) valid_reg[e] <= 1'b0;
        end
      end
      if (saw_valid) begin
        part0_reg[saw_entry] <= 1'b1;
        addr_reg[saw_entry*6+:6] <= saw_addr;
        mask_reg[saw_entry*8+:8] <= saw_mask;
        offset_reg[saw_entry*3+:3] <= first_byte(saw_mask);
      end
      if (sdw_valid) begin
        ready_reg[sdw_entry] <= 1'b1;
        dgen_reg[sdw_entry*2+:2] <= gen_reg[sdw_entry*2+:2];
      end
    end
  end

  // a recorded store leaves the queue within LAG cycles
  logic [2:0] lag_reg[N];
  always_ff @(posedge clk) begin
    for (int e = 0; e < N; e++) begin
      if (init || !valid_reg[e] || free[e] || !seen_reg[e]) lag_reg[e] <= '0;
      else lag_reg[e] <= lag_reg[e] + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init) begin
`ifdef ORDER
      assert (vis_ok == 2'b11);
`endif
`ifdef UNIQUE
      assert (vis_unique == 2'b11);
`endif
`ifdef NOLOSS
      for (int e = 0; e < N; e++) begin
        if (free[e]) assert (valid_reg[e] && (seen_reg[e] || recorded[e]));
        assert (lag_reg[e] <= 3'(LAG));
      end
      for (int t = 0; t < T; t++) assert (4'(count[t]) <= 4'(PART));
`endif
    end
  end

endmodule
