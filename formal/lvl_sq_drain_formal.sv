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
    input logic [           `LVL_WAY_W-1:0] watch_way_in,

    // maintenance queue head and the error unit's group end
    input logic                                   mnt_new,
    input logic [                 `LVL_SET_W-1:0] mnt_set_in,
    input logic [                 `LVL_WAY_W-1:0] mnt_way_in,
    input logic [            `LVL_HALF_IDX_W-1:0] mnt_half_in,
    input logic                                   mnt_urgent_in,
    input logic                                   mnd_go,
    input logic                                   mnt_reserved,
    input logic [`LVL_HALVES*`LVL_CHECK_W-1:0] drr_check_in,

    // drain registers, tied to their nets by the proof script
    input logic [           6*4-1:0] probe_state,
    input logic [  6*`LVL_TID_W-1:0] probe_tid,
    input logic [           6*2-1:0] probe_kind,
    input logic [ 6*`LVL_LINE_W-1:0] probe_line,
    input logic [           6*3-1:0] probe_count,
    input logic [           6*3-1:0] probe_wptr,
    input logic [             6-1:0] probe_pair,
    input logic [             6-1:0] probe_drop,
    input logic [         6*4*3-1:0] probe_bank,
    input logic [         6*4*8-1:0] probe_mask,
    input logic [        6*4*64-1:0] probe_data,
    input logic [6*4*`LVL_SQ_ID_W-1:0] probe_idx,
    input logic [           6*4-1:0] probe_last,
    input logic [           6*6-1:0] probe_older,
    input logic [6*`LVL_SQ_POS_W-1:0] probe_start,
    input logic [             6-1:0] probe_start_part,
    input logic [             6-1:0] probe_fresh,
    input logic [         6*4*8-1:0] probe_cmask,
    input logic [2*`LVL_SQ_POS_W-1:0] probe_dptr,
    input logic [               2-1:0] probe_dpart,
    input logic [               2-1:0] probe_tdrop,
    input logic [               2-1:0] probe_uc_state,
    input logic [               2-1:0] probe_w1_free,
    input logic [               2-1:0] probe_w1_mnt,
    input logic [   2*`LVL_HALVES-1:0] probe_w1_use,
    input logic                        probe_mnt_wait,
    input logic                        probe_kill
);

  localparam T = 2;
  localparam N = 8;
  localparam PART = 4;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam IDS = 1 << ID_W;  // entry numbers, to which the drain's entry inputs are padded
  localparam TIDS = 1 << `LVL_TID_W;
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
  logic own_valid;
  logic [`LVL_SET_W-1:0] t3q_set;
  logic [6*`LVL_WAY_W-1:0] lk_way;
  logic mnd_valid;
  logic [`LVL_HALVES*`LVL_CHECK_W-1:0] drr_check;

  // Check bits are free in a maintenance group's read and clean in merge reads
  // of store groups, whose data the model leaves at zero.
  localparam [1:0] K_MAINT = 2'd3;
  logic maint_read;
  always_comb begin
    maint_read = 1'b0;
    for (int s = 0; s < 6; s++)
      if (probe_state[s*4+:4] == 4'd5 && probe_kind[s*2+:2] == K_MAINT) maint_read = 1'b1;
  end
  assign drr_check = maint_read ? drr_check_in : '0;

  // ---------------------------------------------------------------------------
  // MAINTENANCE QUEUE HEAD
  // ---------------------------------------------------------------------------
  // The head stays put until the group end pops it. The end phase waits a free
  // number of cycles for the line's eviction before it answers with ready, and
  // the end pulse follows the pop by one cycle.
  localparam [1:0] M_RUN = 2'd0;
  localparam [1:0] M_WAIT = 2'd1;
  localparam [1:0] M_READY = 2'd2;
  logic head_valid_reg;
  logic [`LVL_SET_W-1:0] head_set_reg;
  logic [`LVL_WAY_W-1:0] head_way_reg;
  logic [`LVL_HALF_IDX_W-1:0] head_half_reg;
  logic head_urgent_reg;
  logic [1:0] mphase_reg;
  logic mnt_end_reg;
  logic mnt_pop;
  assign mnt_pop = mnd_valid && mphase_reg == M_READY;

  always_ff @(posedge clk) begin
    if (init) begin
      head_valid_reg <= 1'b0;
      head_urgent_reg <= 1'b0;
      mphase_reg <= M_RUN;
      mnt_end_reg <= 1'b0;
    end else begin
      mnt_end_reg <= mnt_pop;
      if (!head_valid_reg || mnt_pop) begin
        head_valid_reg <= mnt_new;
        head_set_reg <= mnt_set_in;
        head_way_reg <= mnt_way_in;
        head_half_reg <= mnt_half_in;
        head_urgent_reg <= 1'b0;
      end else if (mnt_urgent_in) begin
        head_urgent_reg <= 1'b1;
      end
      case (mphase_reg)
        M_RUN: if (mnd_valid) mphase_reg <= mnd_go ? M_READY : M_WAIT;
        M_WAIT: if (mnd_go) mphase_reg <= M_READY;
        default: if (mnt_pop) mphase_reg <= M_RUN;
      endcase
    end
  end

  lvl_sq_drain u_drain (
      .clk             (clk),
      .rst             (init),
      .s_part_base     ({ID_W'(PART), ID_W'(0)}),
      .s_part_size     ({7'(PART), 7'(PART)}),
      .s_part_end      ({POS_W'(2 * PART), POS_W'(PART)}),
      .s_part_reset    ({T{init_after}}),
      .s_part_free     ((TIDS * 7)'(part_free_reg)),
      .s_turn_valid    (2'b00),
      .s_turn_rob      ('0),
      .s_flush_valid   (flush_valid),
      .s_flush_tid     ({1'b0, flush_tid}),
      .s_ent_valid     (IDS'(valid_reg)),
      .s_ent_wrap      (IDS'(wrap_reg)),
      .s_ent_tid       ((IDS * `LVL_TID_W)'(ent_tid)),
      .s_ent_op        ((IDS * `LVL_OP_W)'(ent_op)),
      .s_ent_size      ((IDS * `LVL_SIZE_W)'(size_reg)),
      .s_ent_amo       ('0),
      .s_ent_rob       ((IDS * `LVL_ROB_W)'(ent_rob)),
      .s_ent_committed (IDS'(ent_committed)),
      .s_ent_started   ('0),
      .s_ent_split     ('0),
      .s_ent_addr_done (IDS'(part0_reg)),
      .s_ent_data_ready(IDS'(ready_reg)),
      .s_ent_mmio      ('0),
      .s_ent_err       ('0),
      .s_ent_word0     ((IDS * `LVL_WORD_W)'(ent_word0)),
      .s_ent_word1     ('0),
      .s_ent_mask0     ((IDS * `LVL_MASK_W)'(mask_reg)),
      .s_ent_mask1     ('0),
      .s_ent_offset    ((IDS * 3)'(offset_reg)),
      .s_ent_data      ((IDS * `LVL_XLEN)'(ent_data)),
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
      .m_t3q_set       (t3q_set),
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
      .m_own_valid     (own_valid),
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
      .m_lk_way        (lk_way),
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
      .m_st_err_set    (),
      .s_t3r_bad       ('0),
      .s_drr_check     (drr_check),
      .s_own_tag_bad   ('0),
      .s_ras_end       ({1'b0, mnt_end_reg}),
      .s_mnt_valid     (head_valid_reg),
      .s_mnt_set       (head_set_reg),
      .s_mnt_way       (head_way_reg),
      .s_mnt_half      (head_half_reg),
      .s_mnt_urgent    (head_urgent_reg),
      .s_mnt_reserved  (mnt_reserved),
      .s_mnd_ready     (mphase_reg == M_READY),
      .m_drb_check     (),
      .m_mnd_valid     (mnd_valid),
      .m_mnd_action    (),
      .m_mnd_syndrome  (),
      .m_mnd_line      (),
      .m_dde_valid     (),
      .m_dde_uncorrectable(),
      .m_dde_poison    (),
      .m_dde_syndrome  (),
      .m_dde_set       (),
      .m_dde_way       (),
      .m_dde_line      (),
      .m_dde_reader    (),
      .m_dtr_valid     (),
      .m_dtr_set       (),
      .m_dtr_ways      (),
      .m_dtr_reader    ()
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

  // set of the tag read answered in this cycle
  logic [`LVL_SET_W-1:0] t3q_set_reg;
  always_ff @(posedge clk) t3q_set_reg <= t3q_set;

  // A clean recovery evicts its line under the maintenance group's own lock,
  // so only store groups keep the watched line unique.
  logic unique_reg;
  logic [LINE_W-1:0] watch_full;
  logic watch_locked;
  assign watch_full = word_of({watch_line, 3'd0}) >> 3;
  always_comb begin
    watch_locked = 1'b0;
    for (int s = 0; s < 6; s++)
      if (lk_valid[s] && probe_kind[s*2+:2] != K_MAINT && lk_line[s*LINE_W+:LINE_W] == watch_full) watch_locked = 1'b1;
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
        automatic logic [2:0] span = 3'(2'(2'(e % PART) - head_ring[commit_tid][1:0]));
        if (commit_valid && thread_of(e) == int'(commit_tid) && span >= uncommitted_from[commit_tid]
            && 4'(span) < 4'(uncommitted_from[commit_tid]) + 4'(commit_count))
          assume (part0_reg[e] && ready_reg[e]);
      end
      assume (!flush_valid || (flush_at <= count[flush_tid] && 4'(flush_at) >= 4'(uncommitted_from[flush_tid])
              + ((commit_valid && commit_tid == flush_tid) ? 4'(commit_count) : 4'd0)));
      assume ((drg_gnt & ~(drb_rd_halves | drb_wr_halves)) == '0);

      // the watched line sits in the watched way only, with the modelled state
      for (int j = 0; j < `LVL_WAYS; j++) begin
        if (t3q_set_reg == watch_full[`LVL_SET_W-1:0] && t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] == watch_full[LINE_W-1:`LVL_SET_W]) begin
          assume (j == int'(watch_way));
          assume ((t3r_state[j*2+:2] == `LVL_MESI_E || t3r_state[j*2+:2] == `LVL_MESI_M) == unique_reg);
        end
      end

      // A locked line stays in the way its group found, because victim
      // choice keeps off locked ways.
      for (int s = 0; s < 6; s++) begin
        if (lk_valid[s] && probe_state[s*4+:4] != 4'd2 && probe_state[s*4+:4] != 4'd10 && t3q_set_reg == lk_line[s*LINE_W+:`LVL_SET_W])
          for (int j = 0; j < `LVL_WAYS; j++)
            if (t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] == lk_line[s*LINE_W+`LVL_SET_W+:`LVL_TAG_W])
              assume (j == int'(lk_way[s*`LVL_WAY_W+:`LVL_WAY_W]));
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
          automatic logic [2:0] span = 3'(2'(2'(e % PART) - head_ring[flush_tid][1:0]));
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
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // The drain's slots, pointers and write stage against the model, checked
  // beside the properties so that the proof is inductive. Every store still
  // owed to the L1D sits in exactly one slot unit, in the order of the slots'
  // ages, between the next record of its thread and the drain pointer.
  localparam SLOTS = 6;
  localparam UNITS = 4;
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LOOK = 4'd1;
  localparam [3:0] S_TAG = 4'd2;
  localparam [3:0] S_RDREQ = 4'd3;
  localparam [3:0] S_RD1 = 4'd4;
  localparam [3:0] S_RD2 = 4'd5;
  localparam [3:0] S_WRITE = 4'd7;
  localparam [3:0] S_LAST = 4'd8;
  localparam [3:0] S_MEND = 4'd10;

  // Records of each thread in this cycle and drain pointer distances
  logic [2:0] rec_count[T];
  logic [2:0] dptr_dist[T];
  always_comb begin
    for (int t = 0; t < T; t++) begin
      rec_count[t] = '0;
      for (int r = 0; r < 2; r++)
        if (vis_valid[r] && vis_tid[r*`LVL_TID_W+:`LVL_TID_W] == `LVL_TID_W'(t)) rec_count[t] = rec_count[t] + 3'd1;
      dptr_dist[t] = {probe_dptr[t*POS_W+ID_W], probe_dptr[t*POS_W+:2]} - vis_reg[t];
    end
  end

  // Slot fields
  logic [3:0] sl_state[SLOTS];
  logic sl_thread[SLOTS];
  logic [2:0] sl_count[SLOTS];
  logic [2:0] sl_wptr[SLOTS];
  logic [2:0] sl_end[SLOTS];  // distance of the slot's end from the next record
  logic [LINE_W-1:0] sl_line[SLOTS];
  logic [POS_W-1:0] sl_start[SLOTS];
  logic [SLOTS-1:0] sl_store;
  logic [SLOTS-1:0] sl_maint;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      sl_state[s] = probe_state[s*4+:4];
      sl_store[s] = sl_state[s] != S_IDLE && probe_kind[s*2+:2] != K_MAINT;
      sl_maint[s] = sl_state[s] != S_IDLE && probe_kind[s*2+:2] == K_MAINT;
      sl_thread[s] = probe_tid[s*`LVL_TID_W];
      sl_count[s] = probe_count[s*3+:3];
      sl_wptr[s] = probe_wptr[s*3+:3];
      sl_line[s] = probe_line[s*LINE_W+:LINE_W];
      sl_start[s] = probe_start[s*POS_W+:POS_W];
      sl_end[s] = {sl_start[s][ID_W], sl_start[s][1:0]} + sl_count[s] - vis_reg[sl_thread[s]];
    end
  end

  // A slot's first unit still owed follows the end of another slot of its
  // thread or is the next record, and the drain pointer follows the youngest
  // slot, so the owed units cover every position up to the pointer.
  logic [2:0] sl_first[SLOTS];
  logic [SLOTS-1:0] follows;
  logic [T-1:0] pointer_ok;
  always_comb begin
    for (int s = 0; s < SLOTS; s++)
      sl_first[s] = {sl_start[s][ID_W], sl_start[s][1:0]} + sl_wptr[s] - vis_reg[sl_thread[s]];
    for (int s = 0; s < SLOTS; s++) begin
      follows[s] = sl_first[s] == rec_count[sl_thread[s]];
      for (int i = 0; i < SLOTS; i++)
        if (i != s && sl_store[i] && sl_thread[i] == sl_thread[s] && sl_end[i] == sl_first[s])
          follows[s] = 1'b1;
    end
    for (int t = 0; t < T; t++) begin
      pointer_ok[t] = dptr_dist[t] == rec_count[t];
      for (int i = 0; i < SLOTS; i++)
        if (sl_store[i] && sl_state[i] != S_LAST && sl_thread[i] == 1'(t) && sl_end[i] == dptr_dist[t])
          pointer_ok[t] = 1'b1;
    end
  end

  // Each proof task asserts one group of checks in the cycle it checks and
  // assumes that every check held in the cycle before, so the tasks together
  // show that the conjunction of all checks is 1-inductive. Group 0 asserts
  // them all.
`ifdef GROUP
`define CHECK(group, cond) begin ok = ok && (cond); if ((group) == `GROUP || `GROUP == 0) assert (cond); end
`else
`define CHECK(group, cond) begin ok = ok && (cond); end
`endif

  logic control_ok;
  logic data_ok;
  logic property_ok;

  always_comb begin
    automatic logic ok = 1'b1;
    if (!init && init_after) begin
      `CHECK(1, probe_state == '0);
      `CHECK(1, probe_fresh == '0);
      `CHECK(1, vis_valid == '0);
      `CHECK(1, valid_reg == '0);
      `CHECK(1, !unique_reg);
      `CHECK(1, probe_uc_state == '0);
      for (int t = 0; t < T; t++) `CHECK(1, vis_reg[t] == '0 && commit_reg[t] == '0 && tail_reg[t] == '0);
      `CHECK(8, !head_valid_reg && mphase_reg == M_RUN && !mnt_end_reg && !probe_mnt_wait);
      `CHECK(8, probe_w1_use == '0);
    end else if (!init) begin
      automatic int in_tag = 0;
      automatic int in_rd1 = 0;
      automatic int in_rd2 = 0;
      automatic int in_fresh = 0;

      // queue pointers
      `CHECK(1, probe_uc_state == '0);
      `CHECK(1, probe_dpart == '0);
      `CHECK(1, probe_tdrop == '0);
      `CHECK(1, free == recorded);
      `CHECK(1, probe_w1_free == vis_valid);
      // merge reads of store groups are clean
      `CHECK(1, !probe_kill && !probe_mnt_wait);
      for (int t = 0; t < T; t++) begin
        `CHECK(1, head[t*POS_W+2+:4] == 4'(t));
        `CHECK(1, head_ring[t] == vis_reg[t]);
        `CHECK(1, probe_dptr[t*POS_W+2+:4] == 4'(t));
        `CHECK(1, rec_count[t] <= dptr_dist[t]);
        `CHECK(1, dptr_dist[t] <= uncommitted_from[t]);
        `CHECK(1, uncommitted_from[t] <= count[t]);
        `CHECK(2, pointer_ok[t]);
      end

      // model entries
      for (int e = 0; e < N; e++) begin
        automatic int t = thread_of(e);
        automatic logic [2:0] span = 3'(2'(2'(e % PART) - vis_reg[t][1:0]));
        automatic logic [2:0] ring = vis_reg[t] + span;
        `CHECK(3, valid_reg[e] == (span < count[t]));
        `CHECK(3, lag_reg[e] == '0);
        if (valid_reg[e]) begin
          `CHECK(3, wrap_reg[e] == ring[2]);
          `CHECK(3, !seen_reg[e]);
          if (span < uncommitted_from[t]) `CHECK(3, part0_reg[e] && ready_reg[e]);
        end
      end

      // slots
      for (int s = 0; s < SLOTS; s++) begin
        automatic int t = sl_thread[s];
        automatic logic [3:0] st = sl_state[s];
        if (!sl_maint[s]) `CHECK(4, st <= S_RD2 || st == S_WRITE || st == S_LAST);
        if (probe_fresh[s]) `CHECK(4, st == S_LOOK);
        if (st == S_TAG) in_tag++;
        if (st == S_RD1) in_rd1++;
        if (st == S_RD2) in_rd2++;
        if (probe_fresh[s]) in_fresh++;
        if (sl_store[s]) begin
          `CHECK(4, probe_tid[s*`LVL_TID_W+1] == 1'b0);
          `CHECK(4, probe_kind[s*2+:2] == 2'd0 && !probe_pair[s] && !probe_drop[s] && !probe_start_part[s]);
          `CHECK(4, sl_count[s] >= 3'd1 && sl_count[s] <= 3'(UNITS));
          `CHECK(4, sl_start[s][2+:4] == 4'(t));
          if (st == S_TAG) `CHECK(4, t3q_set_reg == sl_line[s][`LVL_SET_W-1:0]);
          if (st <= S_RD2) `CHECK(4, sl_wptr[s] == '0);
          if (st == S_WRITE) `CHECK(4, sl_wptr[s] < sl_count[s]);
          if (st == S_LAST) `CHECK(4, sl_wptr[s] == sl_count[s] && sl_end[s] >= 3'd1 && sl_end[s] <= rec_count[t]);
          if (st != S_LAST) `CHECK(4, sl_first[s] >= rec_count[t] && sl_end[s] > sl_first[s] && sl_end[s] <= dptr_dist[t]);
          if (st != S_LAST && sl_wptr[s] != '0) `CHECK(2, sl_first[s] == rec_count[t]);
          if (st != S_LAST) `CHECK(2, follows[s]);
          for (int u = 0; u < UNITS; u++) begin
            if (3'(u) < sl_count[s]) begin
              `CHECK(4, probe_idx[(s*UNITS+u)*ID_W+:ID_W] == {4'(t), 2'(sl_start[s][1:0] + 2'(u))});
              `CHECK(4, probe_last[s*UNITS+u]);
            end
          end
          for (int j = 0; j < SLOTS; j++) begin
            if (j != s && sl_store[j] && sl_thread[j] == sl_thread[s]) begin
              `CHECK(5, sl_end[s] != sl_end[j]);
              `CHECK(5, probe_older[s*SLOTS+j] == (sl_end[s] < sl_end[j]));
              if (probe_older[s*SLOTS+j]) `CHECK(5, sl_end[s] <= sl_first[j]);
              if (probe_older[s*SLOTS+j] && st <= S_TAG) `CHECK(5, sl_state[j] == S_LOOK);
            end
            // groups of two threads are unordered
            if (j != s && sl_store[j] && sl_thread[j] != sl_thread[s]) `CHECK(5, !probe_older[s*SLOTS+j]);
          end
        end
      end
      `CHECK(4, in_tag <= 1 && in_rd1 <= 1 && in_rd2 <= 1 && in_fresh <= 1);

      // maintenance group against the queue head
      begin
        automatic int in_maint = 0;
        automatic int in_mend = 0;
        for (int s = 0; s < SLOTS; s++) begin
          automatic logic [3:0] st = sl_state[s];
          if (sl_maint[s]) begin
            in_maint++;
            if (st == S_MEND) in_mend++;
            `CHECK(8, st <= S_RD2 || st == S_WRITE || st == S_MEND);
            `CHECK(8, head_valid_reg && !mnt_end_reg);
            `CHECK(8, sl_line[s][`LVL_SET_W-1:0] == head_set_reg);
            `CHECK(8, lk_way[s*`LVL_WAY_W+:`LVL_WAY_W] == head_way_reg);
            `CHECK(8, sl_count[s] == 3'd1 && !probe_pair[s] && !probe_drop[s] && probe_last[s*UNITS+:UNITS] == '0);
            `CHECK(8, sl_wptr[s] == ((st == S_MEND) ? sl_wptr[s] & 3'd1 : 3'd0));
            `CHECK(8, probe_bank[s*UNITS*3+:3] == head_half_reg[3:1]);
            `CHECK(8, probe_mask[s*UNITS*8+:8] == (head_half_reg[0] ? 8'hf0 : 8'h0f));
            if (st == S_TAG) `CHECK(8, t3q_set_reg == head_set_reg);
            if (st != S_MEND) `CHECK(8, mphase_reg == M_RUN);
            for (int j = 0; j < SLOTS; j++) `CHECK(8, !probe_older[s*SLOTS+j] && !probe_older[j*SLOTS+s]);

            // no store group holds the line under the maintenance lock
            for (int j = 0; j < SLOTS; j++)
              if (st != S_LOOK && st != S_TAG && sl_store[j] && sl_state[j] != S_LOOK)
                `CHECK(8, lk_line[j*LINE_W+:LINE_W] != lk_line[s*LINE_W+:LINE_W]);
          end
        end
        `CHECK(8, in_maint <= 1);
        `CHECK(8, mphase_reg <= M_READY);
        if (mphase_reg != M_RUN) `CHECK(8, in_mend == 1);
        for (int r = 0; r < 2; r++)
          if (probe_w1_mnt[r] && probe_w1_use[r*`LVL_HALVES+:`LVL_HALVES] != '0) `CHECK(8, in_mend == 1 && probe_w1_use[r*`LVL_HALVES+:`LVL_HALVES] == `LVL_HALVES'(1) << head_half_reg);
        `CHECK(8, probe_w1_mnt != 2'b11);
      end
    end
    control_ok = ok;
  end

  // Every store still owed to the L1D sits in its slot with the model's line,
  // bank, mask and data, and a group past its lookup of the watched line
  // holds it unique.
  always_comb begin
    automatic logic ok = 1'b1;
    if (!init && !init_after) begin
      for (int e = 0; e < N; e++)
        if (valid_reg[e] && ready_reg[e]) `CHECK(6, dgen_reg[e*2+:2] == gen_reg[e*2+:2]);

      for (int s = 0; s < SLOTS; s++) begin
        automatic logic [3:0] st = sl_state[s];
        if (sl_store[s]) begin
          if (st >= S_RDREQ && sl_line[s] == watch_full) `CHECK(6, unique_reg);
          for (int u = 0; u < UNITS; u++) begin
            automatic int e = probe_idx[(s*UNITS+u)*ID_W+:ID_W];
            automatic logic [7:0] mask = probe_mask[(s*UNITS+u)*8+:8];
            if (3'(u) < sl_count[s]) begin
              if (3'(u) >= sl_wptr[s]) begin
                `CHECK(6, sl_line[s] == LINE_W'(ent_word0[e*WORD_W+:WORD_W] >> 3));
                `CHECK(6, probe_bank[(s*UNITS+u)*3+:3] == addr_reg[e*6+:3]);
                `CHECK(6, mask == mask_reg[e*8+:8]);
                if (!probe_fresh[s])
                  for (int b = 0; b < 8; b++)
                    if (mask[b]) `CHECK(6, probe_data[(s*UNITS+u)*64+b*8+:8] == tag_of(e, gen_reg[e*2+:2]));
              end
              if (!probe_fresh[s] && st <= S_RD2) `CHECK(6, (probe_cmask[(s*UNITS+u)*8+:8] & mask) == mask);
            end
          end
        end
      end
    end
    data_ok = ok;
  end

  // ---------------------------------------------------------------------------
  // MAINTENANCE WRITE AGAINST STORE WRITES
  // ---------------------------------------------------------------------------
  // A store write of the maintenance group's half after the group passed D2
  // would be lost under the group's write of the data it read. A group in D2
  // beside a store group of its way is sent back to the queue head.
  logic maint_locked;
  logic [LINE_W-1:0] maint_line;
  logic store_locked;
  logic store_hit;
  logic maint_write;
  always_comb begin
    maint_locked = 1'b0;
    maint_line = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (sl_maint[s] && sl_state[s] != S_LOOK && sl_state[s] != S_TAG) begin
        maint_locked = 1'b1;
        maint_line = lk_line[s*LINE_W+:LINE_W];
      end
    end
    store_locked = 1'b0;
    for (int s = 0; s < SLOTS; s++)
      if (sl_store[s] && sl_state[s] != S_LOOK && lk_line[s*LINE_W+:LINE_W] == maint_line) store_locked = 1'b1;
    store_hit = 1'b0;
    for (int r = 0; r < 2; r++) begin
      automatic logic [2:0] bank = vis_addr[r*`LVL_PA_W+3+:3];
      automatic logic [7:0] mask = vis_mask[r*8+:8];
      automatic logic [`LVL_HALVES-1:0] halves = (`LVL_HALVES'(mask[3:0] != 4'd0) << {bank, 1'b0})
          | (`LVL_HALVES'(mask[7:4] != 4'd0) << {bank, 1'b1});
      if (vis_valid[r] && vis_addr[r*`LVL_PA_W+6+:LINE_W] == maint_line && halves[head_half_reg]) store_hit = 1'b1;
    end
    maint_write = 1'b0;
    for (int r = 0; r < 2; r++)
      if (probe_w1_mnt[r] && probe_w1_use[r*`LVL_HALVES+:`LVL_HALVES] != '0) maint_write = 1'b1;
  end

  logic overwritten_reg;
  always_ff @(posedge clk) begin
    if (init || !maint_locked) overwritten_reg <= 1'b0;
    else if (store_hit) overwritten_reg <= 1'b1;
  end

`ifdef COVER
  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  // The first store of a group that missed and was cancelled, and the watched
  // line after its unique state was taken away
  logic missed_reg;
  logic [ID_W-1:0] missed_entry_reg;
  logic regained_reg;
  always_ff @(posedge clk) begin
    if (init) begin
      missed_reg   <= 1'b0;
      regained_reg <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (own_valid && sl_state[s] == S_TAG) begin
          missed_reg <= 1'b1;
          missed_entry_reg <= {4'(sl_thread[s]), sl_start[s][1:0]};
        end
      end
      if (unique_reg && line_drop && !watch_locked) regained_reg <= 1'b1;
    end
  end

  logic [1:0] rec_watch;
  always_comb begin
    for (int r = 0; r < 2; r++) rec_watch[r] = vis_valid[r] && vis_addr[r*`LVL_PA_W+6+:LINE_W] == watch_full;
  end

  logic any_merge;
  logic any_long;
  always_comb begin
    any_merge = 1'b0;
    any_long  = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (sl_state[s] == S_RD2) any_merge = 1'b1;
      if (sl_state[s] == S_LAST && sl_count[s] >= 3'd3) any_long = 1'b1;
    end
  end

  always_comb begin
    if (!init) begin
      cover (vis_valid == 2'b11 && vis_tid[0+:`LVL_TID_W] == vis_tid[`LVL_TID_W+:`LVL_TID_W]);
      cover (vis_valid == 2'b11 && vis_tid[0+:`LVL_TID_W] != vis_tid[`LVL_TID_W+:`LVL_TID_W]);
      cover (missed_reg && recorded[missed_entry_reg[2:0]]);
      cover (rec_watch != 2'b00 && regained_reg);
      cover (any_merge);
      cover (any_long);
      cover (maint_write);
      cover (maint_write && vis_valid != 2'b00);
      cover (mnt_pop && !maint_write);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  always_comb begin
    automatic logic ok = 1'b1;
    if (!init) begin
      `CHECK(7, !(maint_locked && (store_hit || overwritten_reg)));
      if (maint_write) `CHECK(7, maint_locked && !store_locked);
      `CHECK(7, vis_ok == 2'b11);
      `CHECK(7, vis_unique == 2'b11);
      for (int e = 0; e < N; e++) begin
        if (free[e]) `CHECK(7, valid_reg[e] && (seen_reg[e] || recorded[e]));
        `CHECK(7, lag_reg[e] <= 3'(LAG));
      end
      for (int t = 0; t < T; t++) `CHECK(7, 4'(count[t]) <= 4'(PART));
    end
    property_ok = ok;
  end

`ifdef GROUP
  logic checked_reg = 1'b1;
  always_ff @(posedge clk) checked_reg <= control_ok && data_ok && property_ok;
  always_comb assume (checked_reg);
`endif

endmodule
