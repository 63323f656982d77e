// Load queue: shared entry pool, ordering checks, squash requests and replay.
`include "lvl_defs.vh"

module lvl_lq #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input clk,
    input rst,

    // DISPATCH
    input [                3:0] s_disp_valid,
    input [     `LVL_TID_W-1:0] s_disp_tid,
    input [    4*`LVL_OP_W-1:0] s_disp_op,
    input [  4*`LVL_SIZE_W-1:0] s_disp_size,
    input [                3:0] s_disp_unsigned,
    input [   4*`LVL_ROB_W-1:0] s_disp_rob,
    input [   4*`LVL_PCH_W-1:0] s_disp_pch,
    input [ 4*`LVL_LQ_ID_W-1:0] s_alloc_lq_id,
    input [4*`LVL_SQ_POS_W-1:0] s_alloc_sq_tail,

    // PREDICTOR, CYCLE AFTER DISPATCH
    input [                3:0] s_mdp_valid,
    input [ 4*`LVL_LQ_ID_W-1:0] s_mdp_lq_id,
    input [                3:0] s_mdp_pred_valid,
    input [4*`LVL_SQ_POS_W-1:0] s_mdp_pred_pos,

    // ENTRY READ FOR CORE ISSUES, PER PIPE
    input  [ 2*`LVL_LQ_ID_W-1:0] s_rd_lq_id,
    output [   2*`LVL_TID_W-1:0] m_rd_tid,
    output [   2*`LVL_ROB_W-1:0] m_rd_rob,
    output [    2*`LVL_OP_W-1:0] m_rd_op,
    output [  2*`LVL_SIZE_W-1:0] m_rd_size,
    output [                1:0] m_rd_unsigned,
    output [2*`LVL_SQ_POS_W-1:0] m_rd_sq_tail,
    output [                1:0] m_rd_pred_valid,
    output [2*`LVL_SQ_POS_W-1:0] m_rd_pred_pos,
    output [                1:0] m_rd_err,
    output [   2*`LVL_PCH_W-1:0] m_rd_pch,

    // REPLAY, PER PIPE
    output [                1:0] m_rp_next,
    output [                1:0] m_rp_valid,
    output [ 2*`LVL_LQ_ID_W-1:0] m_rp_lq_id,
    output [    2*`LVL_XLEN-1:0] m_rp_va,
    output [                1:0] m_rp_pair,
    output [   2*`LVL_TID_W-1:0] m_rp_tid,
    output [   2*`LVL_ROB_W-1:0] m_rp_rob,
    output [    2*`LVL_OP_W-1:0] m_rp_op,
    output [  2*`LVL_SIZE_W-1:0] m_rp_size,
    output [                1:0] m_rp_unsigned,
    output [2*`LVL_SQ_POS_W-1:0] m_rp_sq_tail,
    output [                1:0] m_rp_pred_valid,
    output [2*`LVL_SQ_POS_W-1:0] m_rp_pred_pos,
    output [                1:0] m_rp_err,
    output [   2*`LVL_PCH_W-1:0] m_rp_pch,
    output [                1:0] m_rp_trained,

    // LS1 ADDRESS WRITE, PER PIPE
    input [               1:0] s_lqw_valid,
    input [2*`LVL_LQ_ID_W-1:0] s_lqw_lq_id,
    input [               1:0] s_lqw_part,
    input [ 2*`LVL_WORD_W-1:0] s_lqw_word,
    input [ 2*`LVL_MASK_W-1:0] s_lqw_mask,
    input [   2*`LVL_XLEN-1:0] s_lqw_va,

    // LS3 STATUS UPDATE, PER PIPE
    input [                 1:0] s_lqu_valid,
    input [  2*`LVL_LQ_ID_W-1:0] s_lqu_lq_id,
    input [   2*`LVL_WAIT_W-1:0] s_lqu_wait,
    input [2*`LVL_WAKE_ID_W-1:0] s_lqu_wait_id,
    input [                 1:0] s_lqu_fwd_valid,
    input [ 2*`LVL_SQ_POS_W-1:0] s_lqu_fwd_pos,
    input [                 1:0] s_lqu_fwd_only,
    input [                 1:0] s_lqu_exc,
    input [                 1:0] s_lqu_trained,
    input                        s_lqu_watch_valid,  // pipe 0 only
    input [  `LVL_WAKE_ID_W-1:0] s_lqu_watch_id,

    // STORE-ADDRESS CHECK
    input                     s_chk_valid,
    input [   `LVL_TID_W-1:0] s_chk_tid,
    input [`LVL_SQ_POS_W-1:0] s_chk_sq_pos,
    input [  `LVL_WORD_W-1:0] s_chk_word,
    input [  `LVL_MASK_W-1:0] s_chk_mask,
    input [   `LVL_PCH_W-1:0] s_chk_pch,

    // SNOOP
    input [              2:0] s_snp_valid,
    input [3*`LVL_LINE_W-1:0] s_snp_line,
    input [ 3*`LVL_TID_W-1:0] s_snp_tid,
    input [              2:0] s_snp_all,

    // WAKE
    input [                 3:0] s_wk_valid,
    input [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input [                 3:0] s_wk_err,
    input [      `LVL_END_W-1:0] s_ras_end,

    // TAG REPAIR READ, no replay in the next cycle
    input s_rtr_next,

    // COMMIT, FLUSH, STARTED
    input                      s_commit_valid,
    input [    `LVL_TID_W-1:0] s_commit_tid,
    input [               3:0] s_commit_lq_valid,
    input [4*`LVL_LQ_ID_W-1:0] s_commit_lq_id,
    input                      s_flush_valid,
    input [    `LVL_TID_W-1:0] s_flush_tid,
    input [    `LVL_ROB_W-1:0] s_flush_rob,
    input                      s_started_valid,
    input [    `LVL_TID_W-1:0] s_started_tid,
    input [    `LVL_ROB_W-1:0] s_started_rob,

    // AMO, SC AND MMIO RESULTS TO THE CORE
    input                  s_ares_valid,
    input                  s_ares_ready,
    input [`LVL_TID_W-1:0] s_ares_tid,
    input [`LVL_ROB_W-1:0] s_ares_rob,

    // STORE QUEUE POINTERS AND TURN
    input [THREADS*`LVL_SQ_POS_W-1:0] s_sq_head,
    input [THREADS*`LVL_SQ_POS_W-1:0] s_sq_tail,
    input [              THREADS-1:0] s_turn_valid,
    input [   THREADS*`LVL_ROB_W-1:0] s_turn_rob,

    // ALLOCATION AND SHARE CONTROL
    output [LQ_ENTRIES-1:0] m_lq_free_mask,
    output [   THREADS-1:0] m_lq_miss_wait,

    // SQUASH REQUESTS
    output [           THREADS-1:0] m_squash_valid,
    output [THREADS*`LVL_ROB_W-1:0] m_squash_rob,

    // PREDICTOR TRAINING
    output                  m_train_valid,
    output [`LVL_TID_W-1:0] m_train_tid,
    output [`LVL_PCH_W-1:0] m_train_ld_pch,
    output [`LVL_PCH_W-1:0] m_train_st_pch,

    // MSHR WAIT AND GRANT
    output                      m_mw_valid,
    output [  `LVL_LQ_ID_W-1:0] m_mw_lq_id,
    output [   `LVL_LINE_W-1:0] m_mw_line,
    output [    `LVL_SET_W-1:0] m_mw_set,
    input                       s_mg_valid,
    input  [  `LVL_LQ_ID_W-1:0] s_mg_lq_id,
    input  [`LVL_MSHR_ID_W-1:0] s_mg_mshr_id,

    // MMIO LOAD
    output                    m_mm_valid,
    output [`LVL_LQ_ID_W-1:0] m_mm_lq_id,
    output [  `LVL_TID_W-1:0] m_mm_tid,
    output [  `LVL_ROB_W-1:0] m_mm_rob,
    output [   `LVL_PA_W-1:0] m_mm_pa,
    output [   `LVL_XLEN-1:0] m_mm_va,
    output [ `LVL_SIZE_W-1:0] m_mm_size,
    output                    m_mm_unsigned,
    input                     s_mm_ready
);

  localparam N = LQ_ENTRIES;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam OP_W = `LVL_OP_W;
  localparam SIZE_W = `LVL_SIZE_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam XLEN = `LVL_XLEN;

  // Entry record carried by the read and replay buses
  localparam REC_W = TID_W + ROB_W + OP_W + SIZE_W + 1 + POS_W + 1 + POS_W + 2;
  localparam PICK_W = REC_W + LQ_ID_W;

  integer                i;
  integer                j;
  integer                s;
  integer                t;

  // ENTRY VECTORS
  wire    [       N-1:0] ent_valid;
  wire    [ N*TID_W-1:0] ent_tid;
  wire    [ N*ROB_W-1:0] ent_rob;
  wire    [ N*REC_W-1:0] ent_rec;
  wire    [  N*XLEN-1:0] ent_va;
  wire    [N*WORD_W-1:0] ent_word;
  wire    [ N*PCH_W-1:0] ent_pch;
  wire    [N*SIZE_W-1:0] ent_size;
  wire    [       N-1:0] ent_unsigned;
  wire    [       N-1:0] ent_ready;
  wire    [       N-1:0] ent_pair;
  wire    [       N-1:0] ent_unperf;
  wire    [       N-1:0] ent_cand;
  wire    [       N-1:0] ent_chk_cand;
  wire    [       N-1:0] ent_full_wait;
  wire    [N*LINE_W-1:0] ent_full_line;
  wire    [       N-1:0] ent_turn_ready;
  wire    [       N-1:0] ent_miss_wait;
  wire    [       N-1:0] ent_free;
  wire    [       N-1:0] ent_trained;
  wire    [N*PICK_W-1:0] ent_pick;

  // DISPATCH DECODE
  reg     [     4*N-1:0] alloc_slot;
  reg     [         3:0] slot_load;
  reg     [    OP_W-1:0] slot_op;

  always @* begin
    for (s = 0; s < 4; s = s + 1) begin
      slot_op = s_disp_op[s*OP_W+:OP_W];
      slot_load[s] = s_disp_valid[s] && (slot_op == `LVL_OP_LOAD || slot_op == `LVL_OP_LR);
      for (i = 0; i < N; i = i + 1) begin
        alloc_slot[s*N+i] = s_disp_valid[s] && s_alloc_lq_id[s*LQ_ID_W+:LQ_ID_W] == i[LQ_ID_W-1:0] &&
            (slot_op == `LVL_OP_LOAD || slot_op == `LVL_OP_LR ||
             slot_op == `LVL_OP_SC || slot_op == `LVL_OP_AMO);
      end
    end
  end

  // PREDICTION WRITE IN THE CYCLE AFTER DISPATCH
  reg [3:0] load_d1_reg;

  always @(posedge clk) begin
    if (rst) load_d1_reg <= 4'b0000;
    else load_d1_reg <= slot_load;
  end

  wire [        3:0] pred_slot = load_d1_reg & s_mdp_valid;

  reg  [      N-1:0] pred_write;
  reg  [      N-1:0] pred_valid;
  reg  [N*POS_W-1:0] pred_pos;

  always @* begin
    pred_write = {N{1'b0}};
    pred_valid = {N{1'b0}};
    pred_pos   = {N * POS_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      for (s = 0; s < 4; s = s + 1) begin
        if (pred_slot[s] && s_mdp_lq_id[s*LQ_ID_W+:LQ_ID_W] == i[LQ_ID_W-1:0]) begin
          pred_write[i] = 1'b1;
          pred_valid[i] = s_mdp_pred_valid[s];
          pred_pos[i*POS_W+:POS_W] = s_mdp_pred_pos[s*POS_W+:POS_W];
        end
      end
    end
  end

  // PARTITION MOVES
  // A partition that is empty and empty again at another position was
  // repartitioned, so the thread's entries take the new tail.
  reg [THREADS*POS_W-1:0] head_prev_reg;
  reg [THREADS*POS_W-1:0] tail_prev_reg;
  reg [      THREADS-1:0] sq_moved;

  always @(posedge clk) begin
    if (rst) begin
      head_prev_reg <= {THREADS * POS_W{1'b0}};
      tail_prev_reg <= {THREADS * POS_W{1'b0}};
    end else begin
      head_prev_reg <= s_sq_head;
      tail_prev_reg <= s_sq_tail;
    end
  end

  always @* begin
    for (t = 0; t < THREADS; t = t + 1) begin
      sq_moved[t] = head_prev_reg[t*POS_W+:POS_W] == tail_prev_reg[t*POS_W+:POS_W] &&
          s_sq_head[t*POS_W+:POS_W] == s_sq_tail[t*POS_W+:POS_W] &&
          s_sq_head[t*POS_W+:POS_W] != head_prev_reg[t*POS_W+:POS_W];
    end
  end

  // PICKS
  wire [N-1:0] pick0;
  wire [N-1:0] pick1;
  wire [1:0] pick_valid;
  wire pick_pair;
  wire [N-1:0] pick_any = (pick_valid[0] ? pick0 : {N{1'b0}}) | (pick_valid[1] ? pick1 : {N{1'b0}});

  reg [N-1:0] older_unperf;
  wire ares_taken = s_ares_valid && s_ares_ready;

  // REQUESTS TO THE ENTRIES
  wire [THREADS-1:0] squash_pending;
  wire [THREADS*ROB_W-1:0] squash_rob;
  wire [N-1:0] mm_start;

  // ENTRIES
  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_entry
      wire [   OP_W-1:0] op;
      wire [ SIZE_W-1:0] size;
      wire               unsigned_flag;
      wire [  POS_W-1:0] sq_tail;
      wire               pred_valid_flag;
      wire [  POS_W-1:0] pred_pos_field;
      wire [  PCH_W-1:0] pch;
      wire [        1:0] err;
      wire [LQ_ID_W-1:0] id = e;

      lvl_lq_entry #(
          .THREADS(THREADS),
          .INDEX  (e)
      ) u_entry (
          .clk(clk),
          .rst(rst),
          .s_disp_valid(s_disp_valid),
          .s_disp_tid(s_disp_tid),
          .s_disp_op(s_disp_op),
          .s_disp_size(s_disp_size),
          .s_disp_unsigned(s_disp_unsigned),
          .s_disp_rob(s_disp_rob),
          .s_disp_pch(s_disp_pch),
          .s_alloc_lq_id(s_alloc_lq_id),
          .s_alloc_sq_tail(s_alloc_sq_tail),
          .s_pred_write(pred_write[e]),
          .s_pred_valid(pred_valid[e]),
          .s_pred_pos(pred_pos[e*POS_W+:POS_W]),
          .s_lqw_valid(s_lqw_valid),
          .s_lqw_lq_id(s_lqw_lq_id),
          .s_lqw_part(s_lqw_part),
          .s_lqw_word(s_lqw_word),
          .s_lqw_mask(s_lqw_mask),
          .s_lqw_va(s_lqw_va),
          .s_lqu_valid(s_lqu_valid),
          .s_lqu_lq_id(s_lqu_lq_id),
          .s_lqu_wait(s_lqu_wait),
          .s_lqu_wait_id(s_lqu_wait_id),
          .s_lqu_fwd_valid(s_lqu_fwd_valid),
          .s_lqu_fwd_pos(s_lqu_fwd_pos),
          .s_lqu_fwd_only(s_lqu_fwd_only),
          .s_lqu_exc(s_lqu_exc),
          .s_lqu_trained(s_lqu_trained),
          .s_lqu_watch_valid(s_lqu_watch_valid),
          .s_lqu_watch_id(s_lqu_watch_id),
          .s_chk_valid(s_chk_valid),
          .s_chk_tid(s_chk_tid),
          .s_chk_sq_pos(s_chk_sq_pos),
          .s_chk_word(s_chk_word),
          .s_chk_mask(s_chk_mask),
          .s_snp_valid(s_snp_valid),
          .s_snp_line(s_snp_line),
          .s_snp_tid(s_snp_tid),
          .s_snp_all(s_snp_all),
          .s_wk_valid(s_wk_valid),
          .s_wk_kind(s_wk_kind),
          .s_wk_id(s_wk_id),
          .s_wk_err(s_wk_err),
          .s_ras_end(s_ras_end),
          .s_commit_valid(s_commit_valid),
          .s_commit_tid(s_commit_tid),
          .s_commit_lq_valid(s_commit_lq_valid),
          .s_commit_lq_id(s_commit_lq_id),
          .s_flush_valid(s_flush_valid),
          .s_flush_tid(s_flush_tid),
          .s_flush_rob(s_flush_rob),
          .s_started_valid(s_started_valid),
          .s_started_tid(s_started_tid),
          .s_started_rob(s_started_rob),
          .s_ares_valid(ares_taken),
          .s_ares_tid(s_ares_tid),
          .s_ares_rob(s_ares_rob),
          .s_sq_head(s_sq_head),
          .s_sq_tail(s_sq_tail),
          .s_sq_moved(sq_moved),
          .s_turn_valid(s_turn_valid),
          .s_turn_rob(s_turn_rob),
          .s_pick(pick_any[e]),
          .s_older_unperf(older_unperf[e]),
          .s_squash_pending(squash_pending),
          .s_squash_rob(squash_rob),
          .s_mg_valid(s_mg_valid),
          .s_mg_lq_id(s_mg_lq_id),
          .s_mg_mshr_id(s_mg_mshr_id),
          .s_mm_start(mm_start[e]),
          .m_valid(ent_valid[e]),
          .m_tid(ent_tid[e*TID_W+:TID_W]),
          .m_rob(ent_rob[e*ROB_W+:ROB_W]),
          .m_op(op),
          .m_size(size),
          .m_unsigned(unsigned_flag),
          .m_sq_tail(sq_tail),
          .m_pred_valid(pred_valid_flag),
          .m_pred_pos(pred_pos_field),
          .m_pch(pch),
          .m_err(err),
          .m_trained(ent_trained[e]),
          .m_va(ent_va[e*XLEN+:XLEN]),
          .m_word(ent_word[e*WORD_W+:WORD_W]),
          .m_ready(ent_ready[e]),
          .m_pair(ent_pair[e]),
          .m_unperf(ent_unperf[e]),
          .m_cand(ent_cand[e]),
          .m_chk_cand(ent_chk_cand[e]),
          .m_full_wait(ent_full_wait[e]),
          .m_full_line(ent_full_line[e*LINE_W+:LINE_W]),
          .m_turn_ready(ent_turn_ready[e]),
          .m_miss_wait(ent_miss_wait[e]),
          .m_free(ent_free[e])
      );

      assign ent_rec[e*REC_W+:REC_W] = {
        err,
        pred_pos_field,
        pred_valid_flag,
        sq_tail,
        unsigned_flag,
        size,
        op,
        ent_rob[e*ROB_W+:ROB_W],
        ent_tid[e*TID_W+:TID_W]
      };
      assign ent_pick[e*PICK_W+:PICK_W] = {ent_rec[e*REC_W+:REC_W], id};
      assign ent_pch[e*PCH_W+:PCH_W] = pch;
      assign ent_size[e*SIZE_W+:SIZE_W] = size;
      assign ent_unsigned[e] = unsigned_flag;
    end
  endgenerate

  // AGE MATRIX
  wire [N*N-1:0] older;

  lvl_lq_age #(
      .LQ_ENTRIES(N)
  ) u_age (
      .clk(clk),
      .rst(rst),
      .s_alloc(alloc_slot),
      .s_valid(ent_valid),
      .m_older(older)
  );

  // Same-thread view of the matrix, for every per-thread order question
  reg [N*N-1:0] older_same;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      for (j = 0; j < N; j = j + 1) begin
        older_same[i*N+j] = older[i*N+j] && ent_tid[i*TID_W+:TID_W] == ent_tid[j*TID_W+:TID_W];
      end
    end
  end

  // OLDER UNPERFORMED LOAD
  always @* begin
    for (i = 0; i < N; i = i + 1) older_unperf[i] = |(older_same[i*N+:N] & ent_unperf);
  end

  // SQUASH, TRAINING, MSHR WAIT AND MMIO REQUESTS
  lvl_lq_requests #(
      .THREADS   (THREADS),
      .LQ_ENTRIES(N)
  ) u_requests (
      .clk(clk),
      .rst(rst),
      .s_older(older),
      .s_older_same(older_same),
      .s_cand(ent_cand),
      .s_chk_cand(ent_chk_cand),
      .s_full_wait(ent_full_wait),
      .s_mg_valid(s_mg_valid),
      .s_mg_lq_id(s_mg_lq_id),
      .s_full_line(ent_full_line),
      .s_turn_ready(ent_turn_ready),
      .s_tid(ent_tid),
      .s_rob(ent_rob),
      .s_pch(ent_pch),
      .s_word(ent_word),
      .s_va(ent_va),
      .s_size(ent_size),
      .s_unsigned(ent_unsigned),
      .s_chk_tid(s_chk_tid),
      .s_chk_pch(s_chk_pch),
      .s_flush_valid(s_flush_valid),
      .s_flush_tid(s_flush_tid),
      .s_flush_rob(s_flush_rob),
      .m_squash_pending(squash_pending),
      .m_squash_valid(m_squash_valid),
      .m_squash_rob(squash_rob),
      .m_train_valid(m_train_valid),
      .m_train_tid(m_train_tid),
      .m_train_ld_pch(m_train_ld_pch),
      .m_train_st_pch(m_train_st_pch),
      .m_mw_valid(m_mw_valid),
      .m_mw_lq_id(m_mw_lq_id),
      .m_mw_line(m_mw_line),
      .m_mw_set(m_mw_set),
      .m_mm_valid(m_mm_valid),
      .m_mm_lq_id(m_mm_lq_id),
      .m_mm_tid(m_mm_tid),
      .m_mm_rob(m_mm_rob),
      .m_mm_pa(m_mm_pa),
      .m_mm_va(m_mm_va),
      .m_mm_size(m_mm_size),
      .m_mm_unsigned(m_mm_unsigned),
      .s_mm_ready(s_mm_ready),
      .m_mm_start(mm_start)
  );

  // REPLAY PICKER
  generate
    if (1) begin : g_pick_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = PICK_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_va_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = XLEN;
      `include "lvl_select.vh"
    end
  endgenerate

  lvl_lq_pick #(
      .LQ_ENTRIES(N)
  ) u_pick (
      .s_ready(ent_ready & {N{!s_rtr_next}}),
      .s_pair (ent_pair),
      .s_older(older),
      .m_pick0(pick0),
      .m_pick1(pick1),
      .m_valid(pick_valid),
      .m_pair (pick_pair)
  );

  reg [          1:0] rp_valid_reg;
  reg [          1:0] rp_pair_reg;
  reg [2*LQ_ID_W-1:0] rp_lq_id_reg;
  reg [   2*XLEN-1:0] rp_va_reg;
  reg [  2*REC_W-1:0] rp_rec_reg;
  reg [2*LQ_ID_W-1:0] pick_id;
  reg [   2*XLEN-1:0] pick_va;
  reg [  2*REC_W-1:0] pick_rec;

  always @* begin
    {pick_rec[0+:REC_W], pick_id[0+:LQ_ID_W]} = g_pick_select.select_onehot(pick0, ent_pick);
    {pick_rec[REC_W+:REC_W], pick_id[LQ_ID_W+:LQ_ID_W]} =
        g_pick_select.select_onehot(pick1, ent_pick);
    pick_va[0+:XLEN] = g_va_select.select_onehot(pick0, ent_va);
    pick_va[XLEN+:XLEN] = g_va_select.select_onehot(pick1, ent_va);
  end

  always @(posedge clk) begin
    if (rst) begin
      rp_valid_reg <= 2'b00;
      rp_pair_reg <= 2'b00;
      rp_lq_id_reg <= {2 * LQ_ID_W{1'b0}};
      rp_va_reg <= {2 * XLEN{1'b0}};
      rp_rec_reg <= {2 * REC_W{1'b0}};
    end else begin
      rp_valid_reg <= pick_valid;
      rp_pair_reg <= {2{pick_pair}};
      rp_lq_id_reg <= pick_id;
      rp_va_reg <= pick_va;
      rp_rec_reg <= pick_rec;
    end
  end

  // REPLAY PREFETCH FIELDS
  // The PC hash and trained bit of a replay are read by its registered ID in
  // the replay cycle, not selected with the record, so that the pick vectors,
  // which start the longest path of the design, drive no more loads. Neither
  // field of a picked entry can change before that cycle.
  reg [2*PCH_W-1:0] rp_pch;
  reg [        1:0] rp_trained;
  reg [LQ_ID_W-1:0] rp_id;

  always @* begin
    for (j = 0; j < 2; j = j + 1) begin
      rp_id = rp_lq_id_reg[j*LQ_ID_W+:LQ_ID_W];
      rp_pch[j*PCH_W+:PCH_W] = {PCH_W{1'b0}};
      rp_trained[j] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (rp_id == i[LQ_ID_W-1:0]) begin
          rp_pch[j*PCH_W+:PCH_W] = ent_pch[i*PCH_W+:PCH_W];
          rp_trained[j] = ent_trained[i];
        end
      end
    end
  end

  // FREE MASK AND MISS WAIT
  reg [      N-1:0] free_mask_reg;
  reg [THREADS-1:0] miss_wait_reg;
  reg [THREADS-1:0] miss_wait;

  always @* begin
    miss_wait = {THREADS{1'b0}};
    for (t = 0; t < THREADS; t = t + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (ent_miss_wait[i] && ent_tid[i*TID_W+:TID_W] == t[TID_W-1:0]) miss_wait[t] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      free_mask_reg <= {N{1'b0}};
      miss_wait_reg <= {THREADS{1'b0}};
    end else begin
      free_mask_reg <= ent_free;
      miss_wait_reg <= miss_wait;
    end
  end

  // ENTRY READ
  // The prediction arrives in the cycle after dispatch, which is also the
  // first cycle in which the core may issue the load, so it is bypassed.
  reg [2*REC_W-1:0] rd_rec;
  reg [LQ_ID_W-1:0] rd_id;
  reg [  REC_W-1:0] rec;
  reg [2*PCH_W-1:0] rd_pch;

  always @* begin
    for (j = 0; j < 2; j = j + 1) begin
      rd_id = s_rd_lq_id[j*LQ_ID_W+:LQ_ID_W];
      rec = {REC_W{1'b0}};
      rd_pch[j*PCH_W+:PCH_W] = {PCH_W{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (rd_id == i[LQ_ID_W-1:0]) begin
          rec = ent_rec[i*REC_W+:REC_W];
          rd_pch[j*PCH_W+:PCH_W] = ent_pch[i*PCH_W+:PCH_W];
        end
      end
      for (s = 0; s < 4; s = s + 1) begin
        if (pred_slot[s] && s_mdp_lq_id[s*LQ_ID_W+:LQ_ID_W] == rd_id) begin
          rec[TID_W+ROB_W+OP_W+SIZE_W+1+POS_W] = s_mdp_pred_valid[s];
          rec[TID_W+ROB_W+OP_W+SIZE_W+1+POS_W+1+:POS_W] = s_mdp_pred_pos[s*POS_W+:POS_W];
        end
      end
      rd_rec[j*REC_W+:REC_W] = rec;
    end
  end

  // OUTPUT UNPACK
  // A pass of a pair takes the failed-fill flag of its own part, and every
  // other pass takes both.
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pipe
      wire [1:0] rd_err;
      wire [1:0] rp_err;

      assign m_rd_err[p] = |rd_err;
      assign m_rp_err[p] = rp_pair_reg[p] ? rp_err[p] : |rp_err;

      assign {rd_err,
              m_rd_pred_pos[p*POS_W+:POS_W],
              m_rd_pred_valid[p],
              m_rd_sq_tail[p*POS_W+:POS_W],
              m_rd_unsigned[p],
              m_rd_size[p*SIZE_W+:SIZE_W],
              m_rd_op[p*OP_W+:OP_W],
              m_rd_rob[p*ROB_W+:ROB_W],
              m_rd_tid[p*TID_W+:TID_W]} = rd_rec[p*REC_W+:REC_W];
      assign {rp_err,
              m_rp_pred_pos[p*POS_W+:POS_W],
              m_rp_pred_valid[p],
              m_rp_sq_tail[p*POS_W+:POS_W],
              m_rp_unsigned[p],
              m_rp_size[p*SIZE_W+:SIZE_W],
              m_rp_op[p*OP_W+:OP_W],
              m_rp_rob[p*ROB_W+:ROB_W],
              m_rp_tid[p*TID_W+:TID_W]} = rp_rec_reg[p*REC_W+:REC_W];
    end
  endgenerate

  assign m_rp_next = pick_valid;
  assign m_rp_valid = rp_valid_reg;
  assign m_rp_lq_id = rp_lq_id_reg;
  assign m_rp_va = rp_va_reg;
  assign m_rp_pair = rp_pair_reg;
  assign m_rd_pch = rd_pch;
  assign m_rp_pch = rp_pch;
  assign m_rp_trained = rp_trained;

  assign m_lq_free_mask = free_mask_reg;
  assign m_lq_miss_wait = miss_wait_reg;

  assign m_squash_rob = squash_rob;

endmodule
