// Unit testbench of the load queue against the reference model.
`include "lvl_defs.vh"

module tb_lq;
  import lq_ref_pkg::*;

  parameter THREADS = 4;
  parameter LQ_ENTRIES = 72;

  localparam N = LQ_ENTRIES;
  localparam T = THREADS;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam WAIT_W = `LVL_WAIT_W;
  localparam WID_W = `LVL_WAKE_ID_W;
  localparam WAKE_W = `LVL_WAKE_W;
  localparam OP_W = `LVL_OP_W;
  localparam SIZE_W = `LVL_SIZE_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam XLEN = `LVL_XLEN;
  localparam PART = 12;  // SQ partition size per thread

  reg clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  reg                       rst;
  reg  [               3:0] disp_valid;
  reg  [         TID_W-1:0] disp_tid;
  reg  [        4*OP_W-1:0] disp_op;
  reg  [      4*SIZE_W-1:0] disp_size;
  reg  [               3:0] disp_unsigned;
  reg  [       4*ROB_W-1:0] disp_rob;
  reg  [       4*PCH_W-1:0] disp_pch;
  reg  [     4*LQ_ID_W-1:0] alloc_lq_id;
  reg  [       4*POS_W-1:0] alloc_sq_tail;
  reg  [               3:0] mdp_valid;
  reg  [     4*LQ_ID_W-1:0] mdp_lq_id;
  reg  [               3:0] mdp_pred_valid;
  reg  [       4*POS_W-1:0] mdp_pred_pos;
  reg  [     2*LQ_ID_W-1:0] rd_lq_id;
  wire [       2*TID_W-1:0] rd_tid;
  wire [       2*ROB_W-1:0] rd_rob;
  wire [        2*OP_W-1:0] rd_op;
  wire [      2*SIZE_W-1:0] rd_size;
  wire [               1:0] rd_unsigned;
  wire [       2*POS_W-1:0] rd_sq_tail;
  wire [               1:0] rd_pred_valid;
  wire [       2*POS_W-1:0] rd_pred_pos;
  wire [               1:0] rd_err;
  wire [       2*PCH_W-1:0] rd_pch;
  wire [               1:0] rp_next;
  wire [               1:0] rp_valid;
  wire [     2*LQ_ID_W-1:0] rp_lq_id;
  wire [        2*XLEN-1:0] rp_va;
  wire [               1:0] rp_pair;
  wire [       2*TID_W-1:0] rp_tid;
  wire [       2*ROB_W-1:0] rp_rob;
  wire [        2*OP_W-1:0] rp_op;
  wire [      2*SIZE_W-1:0] rp_size;
  wire [               1:0] rp_unsigned;
  wire [       2*POS_W-1:0] rp_sq_tail;
  wire [               1:0] rp_pred_valid;
  wire [       2*POS_W-1:0] rp_pred_pos;
  wire [               1:0] rp_err;
  wire [       2*PCH_W-1:0] rp_pch;
  wire [               1:0] rp_trained;
  reg  [               1:0] lqw_valid;
  reg  [     2*LQ_ID_W-1:0] lqw_lq_id;
  reg  [               1:0] lqw_part;
  reg  [      2*WORD_W-1:0] lqw_word;
  reg  [      2*MASK_W-1:0] lqw_mask;
  reg  [        2*XLEN-1:0] lqw_va;
  reg  [               1:0] lqu_valid;
  reg  [     2*LQ_ID_W-1:0] lqu_lq_id;
  reg  [      2*WAIT_W-1:0] lqu_wait;
  reg  [       2*WID_W-1:0] lqu_wait_id;
  reg  [               1:0] lqu_fwd_valid;
  reg  [       2*POS_W-1:0] lqu_fwd_pos;
  reg  [               1:0] lqu_fwd_only;
  reg  [               1:0] lqu_exc;
  reg  [               1:0] lqu_trained;
  reg                       lqu_watch_valid;
  reg  [         WID_W-1:0] lqu_watch_id;
  reg                       chk_valid;
  reg  [         TID_W-1:0] chk_tid;
  reg  [         POS_W-1:0] chk_sq_pos;
  reg  [        WORD_W-1:0] chk_word;
  reg  [        MASK_W-1:0] chk_mask;
  reg  [         PCH_W-1:0] chk_pch;
  reg  [               2:0] snp_valid;
  reg  [      3*LINE_W-1:0] snp_line;
  reg  [       3*TID_W-1:0] snp_tid;
  reg  [               2:0] snp_all;
  reg  [               3:0] wk_valid;
  reg  [      4*WAKE_W-1:0] wk_kind;
  reg  [       4*WID_W-1:0] wk_id;
  reg  [               3:0] wk_err;
  reg                       commit_valid;
  reg  [         TID_W-1:0] commit_tid;
  reg  [               3:0] commit_lq_valid;
  reg  [     4*LQ_ID_W-1:0] commit_lq_id;
  reg                       flush_valid;
  reg  [         TID_W-1:0] flush_tid;
  reg  [         ROB_W-1:0] flush_rob;
  reg                       started_valid;
  reg  [         TID_W-1:0] started_tid;
  reg  [         ROB_W-1:0] started_rob;
  reg                       ares_valid;
  reg                       ares_ready;
  reg  [         TID_W-1:0] ares_tid;
  reg  [         ROB_W-1:0] ares_rob;
  reg  [       T*POS_W-1:0] sq_head;
  reg  [       T*POS_W-1:0] sq_tail;
  reg  [             T-1:0] turn_valid;
  reg  [               1:0] ras_end;
  reg                       rtr_next;
  reg  [       T*ROB_W-1:0] turn_rob;
  wire [             N-1:0] lq_free_mask;
  wire [             T-1:0] lq_miss_wait;
  wire [             T-1:0] squash_valid;
  wire [       T*ROB_W-1:0] squash_rob;
  wire                      train_valid;
  wire [         TID_W-1:0] train_tid;
  wire [         PCH_W-1:0] train_ld_pch;
  wire [         PCH_W-1:0] train_st_pch;
  wire                      mw_valid;
  wire [       LQ_ID_W-1:0] mw_lq_id;
  wire [        LINE_W-1:0] mw_line;
  wire [    `LVL_SET_W-1:0] mw_set;
  reg                       mg_valid;
  reg  [       LQ_ID_W-1:0] mg_lq_id;
  reg  [`LVL_MSHR_ID_W-1:0] mg_mshr_id;
  wire                      mm_valid;
  wire [       LQ_ID_W-1:0] mm_lq_id;
  wire [         TID_W-1:0] mm_tid;
  wire [         ROB_W-1:0] mm_rob;
  wire [     `LVL_PA_W-1:0] mm_pa;
  wire [     `LVL_XLEN-1:0] mm_va;
  wire [        SIZE_W-1:0] mm_size;
  wire                      mm_unsigned;
  reg                       mm_ready;

  lvl_lq #(
      .THREADS   (THREADS),
      .LQ_ENTRIES(LQ_ENTRIES)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_disp_valid(disp_valid),
      .s_disp_tid(disp_tid),
      .s_disp_op(disp_op),
      .s_disp_size(disp_size),
      .s_disp_unsigned(disp_unsigned),
      .s_disp_rob(disp_rob),
      .s_disp_pch(disp_pch),
      .s_alloc_lq_id(alloc_lq_id),
      .s_alloc_sq_tail(alloc_sq_tail),
      .s_mdp_valid(mdp_valid),
      .s_mdp_lq_id(mdp_lq_id),
      .s_mdp_pred_valid(mdp_pred_valid),
      .s_mdp_pred_pos(mdp_pred_pos),
      .s_rd_lq_id(rd_lq_id),
      .m_rd_tid(rd_tid),
      .m_rd_rob(rd_rob),
      .m_rd_op(rd_op),
      .m_rd_size(rd_size),
      .m_rd_unsigned(rd_unsigned),
      .m_rd_sq_tail(rd_sq_tail),
      .m_rd_pred_valid(rd_pred_valid),
      .m_rd_pred_pos(rd_pred_pos),
      .m_rd_err(rd_err),
      .m_rd_pch(rd_pch),
      .m_rp_next(rp_next),
      .m_rp_valid(rp_valid),
      .m_rp_lq_id(rp_lq_id),
      .m_rp_va(rp_va),
      .m_rp_pair(rp_pair),
      .m_rp_tid(rp_tid),
      .m_rp_rob(rp_rob),
      .m_rp_op(rp_op),
      .m_rp_size(rp_size),
      .m_rp_unsigned(rp_unsigned),
      .m_rp_sq_tail(rp_sq_tail),
      .m_rp_pred_valid(rp_pred_valid),
      .m_rp_pred_pos(rp_pred_pos),
      .m_rp_err(rp_err),
      .m_rp_pch(rp_pch),
      .m_rp_trained(rp_trained),
      .s_lqw_valid(lqw_valid),
      .s_lqw_lq_id(lqw_lq_id),
      .s_lqw_part(lqw_part),
      .s_lqw_word(lqw_word),
      .s_lqw_mask(lqw_mask),
      .s_lqw_va(lqw_va),
      .s_lqu_valid(lqu_valid),
      .s_lqu_lq_id(lqu_lq_id),
      .s_lqu_wait(lqu_wait),
      .s_lqu_wait_id(lqu_wait_id),
      .s_lqu_fwd_valid(lqu_fwd_valid),
      .s_lqu_fwd_pos(lqu_fwd_pos),
      .s_lqu_fwd_only(lqu_fwd_only),
      .s_lqu_exc(lqu_exc),
      .s_lqu_trained(lqu_trained),
      .s_lqu_watch_valid(lqu_watch_valid),
      .s_lqu_watch_id(lqu_watch_id),
      .s_chk_valid(chk_valid),
      .s_chk_tid(chk_tid),
      .s_chk_sq_pos(chk_sq_pos),
      .s_chk_word(chk_word),
      .s_chk_mask(chk_mask),
      .s_chk_pch(chk_pch),
      .s_snp_valid(snp_valid),
      .s_snp_line(snp_line),
      .s_snp_tid(snp_tid),
      .s_snp_all(snp_all),
      .s_wk_valid(wk_valid),
      .s_wk_kind(wk_kind),
      .s_wk_id(wk_id),
      .s_wk_err(wk_err),
      .s_commit_valid(commit_valid),
      .s_commit_tid(commit_tid),
      .s_commit_lq_valid(commit_lq_valid),
      .s_commit_lq_id(commit_lq_id),
      .s_flush_valid(flush_valid),
      .s_flush_tid(flush_tid),
      .s_flush_rob(flush_rob),
      .s_started_valid(started_valid),
      .s_started_tid(started_tid),
      .s_started_rob(started_rob),
      .s_ares_valid(ares_valid),
      .s_ares_ready(ares_ready),
      .s_ares_tid(ares_tid),
      .s_ares_rob(ares_rob),
      .s_sq_head(sq_head),
      .s_sq_tail(sq_tail),
      .s_turn_valid(turn_valid),
      .s_turn_rob(turn_rob),
      .m_lq_free_mask(lq_free_mask),
      .m_lq_miss_wait(lq_miss_wait),
      .m_squash_valid(squash_valid),
      .m_squash_rob(squash_rob),
      .m_train_valid(train_valid),
      .m_train_tid(train_tid),
      .m_train_ld_pch(train_ld_pch),
      .m_train_st_pch(train_st_pch),
      .m_mw_valid(mw_valid),
      .m_mw_lq_id(mw_lq_id),
      .m_mw_line(mw_line),
      .m_mw_set(mw_set),
      .s_mg_valid(mg_valid),
      .s_mg_lq_id(mg_lq_id),
      .s_mg_mshr_id(mg_mshr_id),
      .m_mm_valid(mm_valid),
      .m_mm_lq_id(mm_lq_id),
      .m_mm_tid(mm_tid),
      .m_mm_rob(mm_rob),
      .m_mm_pa(mm_pa),
      .m_mm_va(mm_va),
      .m_mm_size(mm_size),
      .m_mm_unsigned(mm_unsigned),
      .s_mm_ready(mm_ready),
      .s_ras_end(ras_end),
      .s_rtr_next(rtr_next)
  );

  // ENVIRONMENT STATE
  // Program order per thread, for commit, turn, flush and the SQ pointers
  typedef struct {
    int     rob;
    int     op;
    int     lq_id;
    int     sq_pos;       // -1 without an SQ entry
    longint ready_at;     // stores and AMO results complete at this cycle
    bit     started;
    bit     result_sent;
  } uop_t;

  uop_t prog[T][$];
  int next_rob[T];
  int sq_head_pos[T];
  int sq_tail_pos[T];
  int sq_committed[T];  // committed and undrained stores, oldest first from the head

  // Per-entry plan of the addresses and of the special kinds
  longint plan_word[N];
  int plan_mask[N];
  bit plan_split[N];
  bit plan_mmio[N];
  longint plan_va[N];
  bit issued[N];
  int gen[N];

  // Scheduled pipe actions
  typedef struct {
    longint at;
    int kind;  // 0 address write, 1 status update
    int pipe;
    int id;
    int gen;
    bit pair;
  } pipe_op_t;

  pipe_op_t pipe_ops[$];

  int last_disp_ids[4];
  bit last_disp_any[4];
  int squash_seen[T];
  longint pool_line[8];

  // MODEL AND CYCLE INPUTS
  lq_ref ref_model;
  lq_in_t in;
  int errors = 0;
  longint cycle = 0;

  // Counters of what the run exercised
  int n_squash = 0;
  int n_replay = 0;
  int n_pair = 0;
  int n_train = 0;
  int n_trained_replay = 0;
  int n_mm = 0;
  int n_mw = 0;
  int n_end_wake = 0;
  int n_rtr_hold = 0;
  int n_ares = 0;
  bit ares_offer = 0;
  int n_commit = 0;
  int n_flush = 0;
  int n_reset = 0;
  int n_watch = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many mismatches");
  endtask

  // Clear the inputs of one cycle
  task automatic clear_in();
    in = '{default: 0};
    for (int t = 0; t < T; t++) begin
      in.sq_head[t] = sq_head_pos[t];
      in.sq_tail[t] = sq_tail_pos[t];
    end
  endtask

  // Drive the port registers from the input record
  task automatic drive();
    rst = in.rst;
    disp_tid = in.disp_tid[TID_W-1:0];
    for (int s = 0; s < 4; s++) begin
      disp_valid[s] = in.disp_valid[s];
      disp_op[s*OP_W+:OP_W] = in.disp_op[s][OP_W-1:0];
      disp_size[s*SIZE_W+:SIZE_W] = in.disp_size[s][SIZE_W-1:0];
      disp_unsigned[s] = in.disp_unsigned[s];
      disp_rob[s*ROB_W+:ROB_W] = in.disp_rob[s][ROB_W-1:0];
      disp_pch[s*PCH_W+:PCH_W] = in.disp_pch[s][PCH_W-1:0];
      alloc_lq_id[s*LQ_ID_W+:LQ_ID_W] = in.alloc_id[s][LQ_ID_W-1:0];
      alloc_sq_tail[s*POS_W+:POS_W] = in.alloc_tail[s][POS_W-1:0];
      mdp_valid[s] = in.mdp_valid[s];
      mdp_lq_id[s*LQ_ID_W+:LQ_ID_W] = in.mdp_id[s][LQ_ID_W-1:0];
      mdp_pred_valid[s] = in.mdp_pred_valid[s];
      mdp_pred_pos[s*POS_W+:POS_W] = in.mdp_pred_pos[s][POS_W-1:0];
      wk_valid[s] = in.wk_valid[s];
      wk_kind[s*WAKE_W+:WAKE_W] = in.wk_kind[s][WAKE_W-1:0];
      wk_id[s*WID_W+:WID_W] = in.wk_id[s][WID_W-1:0];
      wk_err[s] = in.wk_err[s];
      commit_lq_valid[s] = in.commit_lq_valid[s];
      commit_lq_id[s*LQ_ID_W+:LQ_ID_W] = in.commit_id[s][LQ_ID_W-1:0];
    end
    for (int p = 0; p < 2; p++) begin
      rd_lq_id[p*LQ_ID_W+:LQ_ID_W] = in.rd_id[p][LQ_ID_W-1:0];
      lqw_valid[p] = in.lqw_valid[p];
      lqw_lq_id[p*LQ_ID_W+:LQ_ID_W] = in.lqw_id[p][LQ_ID_W-1:0];
      lqw_part[p] = in.lqw_part[p][0];
      lqw_word[p*WORD_W+:WORD_W] = in.lqw_word[p][WORD_W-1:0];
      lqw_mask[p*MASK_W+:MASK_W] = in.lqw_mask[p][MASK_W-1:0];
      lqw_va[p*XLEN+:XLEN] = in.lqw_va[p];
      lqu_valid[p] = in.lqu_valid[p];
      lqu_lq_id[p*LQ_ID_W+:LQ_ID_W] = in.lqu_id[p][LQ_ID_W-1:0];
      lqu_wait[p*WAIT_W+:WAIT_W] = in.lqu_wait[p][WAIT_W-1:0];
      lqu_wait_id[p*WID_W+:WID_W] = in.lqu_wait_id[p][WID_W-1:0];
      lqu_fwd_valid[p] = in.lqu_fwd_valid[p];
      lqu_fwd_pos[p*POS_W+:POS_W] = in.lqu_fwd_pos[p][POS_W-1:0];
      lqu_fwd_only[p] = in.lqu_fwd_only[p];
      lqu_exc[p] = in.lqu_exc[p];
      lqu_trained[p] = in.lqu_trained[p];
    end
    lqu_watch_valid = in.lqu_watch_valid;
    lqu_watch_id = in.lqu_watch_id[WID_W-1:0];
    chk_valid = in.chk_valid;
    chk_tid = in.chk_tid[TID_W-1:0];
    chk_sq_pos = in.chk_pos[POS_W-1:0];
    chk_word = in.chk_word[WORD_W-1:0];
    chk_mask = in.chk_mask[MASK_W-1:0];
    chk_pch = in.chk_pch[PCH_W-1:0];
    for (int s = 0; s < 3; s++) begin
      snp_valid[s] = in.snp_valid[s];
      snp_line[s*LINE_W+:LINE_W] = in.snp_line[s][LINE_W-1:0];
      snp_tid[s*TID_W+:TID_W] = in.snp_tid[s][TID_W-1:0];
      snp_all[s] = in.snp_all[s];
    end
    commit_valid = in.commit_valid;
    commit_tid = in.commit_tid[TID_W-1:0];
    flush_valid = in.flush_valid;
    flush_tid = in.flush_tid[TID_W-1:0];
    flush_rob = in.flush_rob[ROB_W-1:0];
    started_valid = in.started_valid;
    started_tid = in.started_tid[TID_W-1:0];
    started_rob = in.started_rob[ROB_W-1:0];
    ares_valid = in.ares_fire || ares_offer;
    ares_ready = in.ares_fire;
    ares_tid = in.ares_tid[TID_W-1:0];
    ares_rob = in.ares_rob[ROB_W-1:0];
    for (int t = 0; t < T; t++) begin
      sq_head[t*POS_W+:POS_W] = in.sq_head[t][POS_W-1:0];
      sq_tail[t*POS_W+:POS_W] = in.sq_tail[t][POS_W-1:0];
      turn_valid[t] = in.turn_valid[t];
      turn_rob[t*ROB_W+:ROB_W] = in.turn_rob[t][ROB_W-1:0];
    end
    mg_valid   = in.mg_valid;
    mg_lq_id   = in.mg_id[LQ_ID_W-1:0];
    mg_mshr_id = in.mg_mshr[`LVL_MSHR_ID_W-1:0];
    mm_ready   = in.mm_ready;
    ras_end    = {in.ras_end[1], in.ras_end[0]};
    rtr_next   = in.rtr_next;
  endtask

  // COMPARISON WITH THE MODEL
  function automatic bit rec_equal(lq_rec_t r, int p, bit replay);
    if (replay) begin
      return rp_tid[p*TID_W+:TID_W] == r.tid && rp_rob[p*ROB_W+:ROB_W] == r.rob &&
          rp_op[p*OP_W+:OP_W] == r.op && rp_size[p*SIZE_W+:SIZE_W] == r.size &&
          rp_unsigned[p] == r.unsigned_flag && rp_sq_tail[p*POS_W+:POS_W] == r.sq_tail &&
          rp_pred_valid[p] == r.pred_valid &&
          (!r.pred_valid || rp_pred_pos[p*POS_W+:POS_W] == r.pred_pos) &&
          rp_err[p] == r.err && rp_pch[p*PCH_W+:PCH_W] == r.pch[PCH_W-1:0] &&
          rp_trained[p] == r.trained;
    end
    return rd_tid[p*TID_W+:TID_W] == r.tid && rd_rob[p*ROB_W+:ROB_W] == r.rob &&
        rd_op[p*OP_W+:OP_W] == r.op && rd_size[p*SIZE_W+:SIZE_W] == r.size &&
        rd_unsigned[p] == r.unsigned_flag && rd_sq_tail[p*POS_W+:POS_W] == r.sq_tail &&
        rd_pred_valid[p] == r.pred_valid &&
        (!r.pred_valid || rd_pred_pos[p*POS_W+:POS_W] == r.pred_pos) &&
        rd_err[p] == r.err && rd_pch[p*PCH_W+:PCH_W] == r.pch[PCH_W-1:0];
  endfunction

  // Registered outputs, checked before new inputs are driven
  task automatic check_registered();
    lq_out_t e = ref_model.out;
    for (int p = 0; p < 2; p++) begin
      if (rp_valid[p] !== e.rp_valid[p])
        fail($sformatf("rp_valid[%0d] %b, model %b", p, rp_valid[p], e.rp_valid[p]));
      else if (e.rp_valid[p]) begin
        if (rp_lq_id[p*LQ_ID_W+:LQ_ID_W] != e.rp_id[p] || rp_pair[p] != e.rp_pair[p])
          fail($sformatf(
               "replay %0d: id %0d pair %b, model %0d %b",
               p,
               rp_lq_id[p*LQ_ID_W+:LQ_ID_W],
               rp_pair[p],
               e.rp_id[p],
               e.rp_pair[p]
               ));
        if (rp_va[p*XLEN+:XLEN] != e.rp_va[p]) fail($sformatf("replay %0d va", p));
        if (!rec_equal(e.rp_rec[p], p, 1)) fail($sformatf("replay %0d fields", p));
      end
    end
    for (int t = 0; t < T; t++) begin
      if (squash_valid[t] !== e.squash_valid[t])
        fail($sformatf("squash_valid[%0d] %b, model %b", t, squash_valid[t], e.squash_valid[t]));
      else if (e.squash_valid[t] && squash_rob[t*ROB_W+:ROB_W] != e.squash_rob[t])
        fail($sformatf(
             "squash_rob[%0d] %0d, model %0d", t, squash_rob[t*ROB_W+:ROB_W], e.squash_rob[t]));
      if (lq_miss_wait[t] !== e.miss_wait[t]) fail($sformatf("miss_wait[%0d]", t));
    end
    for (int i = 0; i < N; i++)
      if (lq_free_mask[i] !== e.free_mask[i])
        fail($sformatf("free_mask[%0d] %b, model %b", i, lq_free_mask[i], e.free_mask[i]));
    if (train_valid !== e.train_valid)
      fail($sformatf("train_valid %b, model %b", train_valid, e.train_valid));
    else if (e.train_valid && (train_tid != e.train_tid || train_ld_pch != e.train_ld_pch ||
                               train_st_pch != e.train_st_pch))
      fail("train fields");
    if (mw_valid !== e.mw_valid) fail($sformatf("mw_valid %b, model %b", mw_valid, e.mw_valid));
    else if (e.mw_valid && (mw_lq_id != e.mw_id || mw_line != e.mw_line[LINE_W-1:0] ||
                            mw_set != e.mw_line[`LVL_SET_W-1:0]))
      fail($sformatf("mw id %0d, model %0d", mw_lq_id, e.mw_id));
  endtask

  // Combinational outputs, checked once this cycle's inputs have settled
  task automatic check_comb();
    int pick[2];
    bit pair;
    lq_rec_t r;
    bit offer;
    ref_model.picks(in, pick, pair);
    for (int p = 0; p < 2; p++) begin
      if (rp_next[p] !== (pick[p] >= 0))
        fail($sformatf("rp_next[%0d] %b, model %0d", p, rp_next[p], pick[p]));
      if (in.rd_id[p] < N && ref_model.ent[in.rd_id[p]].valid) begin
        r = ref_model.read(in.rd_id[p], in);
        if (!rec_equal(r, p, 0)) fail($sformatf("entry read %0d of id %0d", p, in.rd_id[p]));
      end
    end
    offer = ref_model.mm_offer(in);
    if (mm_valid !== offer) fail($sformatf("mm_valid %b, model %b", mm_valid, offer));
    else if (offer) begin
      if (mm_lq_id != ref_model.out.mm_id || mm_tid != ref_model.out.mm_tid ||
          mm_rob != ref_model.out.mm_rob || mm_pa != ref_model.out.mm_pa[`LVL_PA_W-1:0] ||
          mm_va != ref_model.out.mm_va ||
          mm_size != ref_model.out.mm_size || mm_unsigned != ref_model.out.mm_unsigned)
        fail("mm fields");
    end
  endtask

  function automatic int pos_add(int t, int pos, int n);
    int idx = (pos & 63) - t * PART;
    int wrap = (pos >> 6) & 1;
    for (int k = 0; k < n; k++) begin
      idx++;
      if (idx == PART) begin
        idx  = 0;
        wrap = wrap ^ 1;
      end
    end
    return (wrap << 6) | (t * PART + idx);
  endfunction

  function automatic int sq_count(int t);
    int n = 0;
    int p = sq_head_pos[t];
    while (p != sq_tail_pos[t] && n < 64) begin
      p = pos_add(t, p, 1);
      n++;
    end
    return n;
  endfunction

  task automatic env_reset();
    for (int t = 0; t < T; t++) begin
      prog[t].delete();
      next_rob[t] = $urandom_range(0, 255);
      sq_head_pos[t] = t * PART;
      sq_tail_pos[t] = t * PART;
      sq_committed[t] = 0;
      squash_seen[t] = 0;
    end
    pipe_ops.delete();
    for (int i = 0; i < N; i++) begin
      issued[i] = 0;
      gen[i]++;
    end
    for (int s = 0; s < 4; s++) begin
      last_disp_any[s] = 0;
    end
  endtask

  function automatic longint make_word(int line_index, int word_index);
    return (pool_line[line_index] << 3) | word_index;
  endfunction

  // PIPE EMULATION
  task automatic schedule_pass(int pipe, int id, bit pair);
    pipe_op_t op;
    op.id   = id;
    op.gen  = gen[id];
    op.pair = pair;
    op.pipe = pipe;
    op.kind = 0;
    op.at   = cycle + 1;
    pipe_ops.push_back(op);
    op.kind = 1;
    op.at   = cycle + 3;
    pipe_ops.push_back(op);
  endtask

  function automatic int older_store_pos(int t, int load_tail);
    int n = 0;
    int p = sq_head_pos[t];
    int options[$];
    while (p != load_tail && p != sq_tail_pos[t] && n < 64) begin
      options.push_back(p);
      p = pos_add(t, p, 1);
      n++;
    end
    if (options.size() == 0) return -1;
    return options[$urandom_range(0, options.size()-1)];
  endfunction

  task automatic emit_pipe_ops();
    for (int k = 0; k < pipe_ops.size(); k++) begin
      pipe_op_t op = pipe_ops[k];
      int id = op.id;
      int p = op.pipe;
      if (op.at != cycle) continue;
      if (!ref_model.ent[id].valid || gen[id] != op.gen) continue;
      if (op.kind == 0) begin
        bit miss = $urandom_range(0, 19) == 0;
        in.lqw_valid[p] = 1;
        in.lqw_id[p] = id;
        in.lqw_part[p] = op.pair ? p : 0;
        in.lqw_word[p] = (op.pair && p == 1) ? plan_word[id] + 1 : plan_word[id];
        in.lqw_mask[p] = miss ? 0 : plan_mask[id];
        in.lqw_va[p] = (op.pair && p == 1) ? 0 : plan_va[id];
      end else begin
        int t = ref_model.ent[id].tid;
        int tail = ref_model.ent[id].sq_tail;
        int fwd = older_store_pos(t, tail);
        int w;
        int wid = 0;
        if (op.pair && p == 1) begin
          in.lqu_fwd_only[p] = 1;
          in.lqu_id[p] = id;
          in.lqu_fwd_valid[p] = fwd >= 0 && $urandom_range(0, 2) == 0;
          in.lqu_fwd_pos[p] = fwd >= 0 ? fwd : 0;
          continue;
        end
        if (plan_mmio[id]) w = `LVL_WAIT_TURN;
        else if (plan_split[id] && !op.pair) w = `LVL_WAIT_PAIR;
        else begin
          int r = $urandom_range(0, 99);
          if (r < 55) w = `LVL_WAIT_DONE;
          else if (r < 62) w = `LVL_WAIT_NONE;
          else if (r < 66) begin
            w   = `LVL_WAIT_TLB;
            wid = $urandom_range(0, 3);
          end else if (r < 68) w = `LVL_WAIT_TLB_ANY;
          else if (r < 76) begin
            w   = `LVL_WAIT_MISS;
            wid = $urandom_range(0, 15) | ((op.pair ? $urandom_range(0, 1) : 0) << `LVL_MSHR_ID_W);
          end else if (r < 80) begin
            w   = `LVL_WAIT_MSHR_FULL;
            wid = op.pair ? $urandom_range(0, 1) : 0;
          end else if (r < 92) begin
            w   = r < 84 ? `LVL_WAIT_ST_DATA : (r < 88 ? `LVL_WAIT_ST_DRAIN : `LVL_WAIT_ST_ADDR);
            wid = fwd >= 0 ? fwd : pos_add(t, sq_tail_pos[t], 0);
          end else if (r < 95) begin
            w   = `LVL_WAIT_WB;
            wid = $urandom_range(0, 3);
          end else begin
            w = r < 98 ? `LVL_WAIT_MAINT : `LVL_WAIT_REPAIR;
          end
        end
        in.lqu_valid[p] = 1;
        in.lqu_id[p] = id;
        in.lqu_wait[p] = w;
        in.lqu_wait_id[p] = wid;
        in.lqu_fwd_valid[p] = fwd >= 0 && $urandom_range(0, 2) == 0;
        in.lqu_fwd_pos[p] = fwd >= 0 ? fwd : 0;
        in.lqu_exc[p] = w == `LVL_WAIT_DONE && $urandom_range(0, 49) == 0;
        in.lqu_trained[p] = !in.lqu_exc[p] && $urandom_range(0, 3) == 0;
        // Miss watch of a pair's other part
        if (op.pair && $urandom_range(0, 2) == 0) begin
          in.lqu_watch_valid = 1;
          in.lqu_watch_id = $urandom_range(0, 15) | ($urandom_range(0, 1) << `LVL_MSHR_ID_W);
          n_watch++;
        end
      end
    end
    // Drop what is past
    for (int k = pipe_ops.size() - 1; k >= 0; k--) if (pipe_ops[k].at <= cycle) pipe_ops.delete(k);
  endtask

  // RANDOM TRAFFIC, ONE CYCLE
  int flush_this;  // thread flushed in this cycle, or -1

  task automatic random_cycle();
    int commit_t = -1;
    int disp_t = -1;
    flush_this = -1;

    emit_pipe_ops();

    // Replays seen at the port start their pass
    for (int p = 0; p < 2; p++) begin
      if (rp_valid[p]) begin
        int id = rp_lq_id[p*LQ_ID_W+:LQ_ID_W];
        n_replay++;
        if (rp_pair[p]) begin
          if (p == 0) n_pair++;
          schedule_pass(p, id, 1);
        end else schedule_pass(p, id, 0);
      end
    end

    // Core issues on pipes the replay bus leaves free
    for (int p = 0; p < 2; p++) begin
      if (rp_valid[p] || $urandom_range(0, 3) == 0) continue;
      for (int tries = 0; tries < 8; tries++) begin
        int id = $urandom_range(0, N - 1);
        if (ref_model.ent[id].valid && ref_model.ent[id].phase == PH_ISSUE && !issued[id]) begin
          bit fresh = 0;
          for (int s = 0; s < 4; s++) if (last_disp_any[s] && last_disp_ids[s] == id) fresh = 1;
          if (fresh && $urandom_range(0, 1) == 0) continue;
          issued[id]  = 1;
          in.rd_id[p] = id;
          schedule_pass(p, id, 0);
          break;
        end
      end
    end

    // Flush, answering a squash request or now and then on its own
    for (int t = 0; t < T; t++) begin
      if (flush_this >= 0) break;
      if (squash_valid[t]) begin
        bit live = 0;
        for (int k = 0; k < prog[t].size(); k++)
        if (prog[t][k].rob == squash_rob[t*ROB_W+:ROB_W] && prog[t][k].lq_id >= 0) live = 1;
        if (!live)
          fail($sformatf(
               "squash of thread %0d at ROB %0d, which holds no load in flight",
               t,
               squash_rob[t*ROB_W+:ROB_W]
               ));
        squash_seen[t]++;
        if (squash_seen[t] > $urandom_range(1, 6)) begin
          int rob = squash_rob[t*ROB_W+:ROB_W];
          if (flush_allowed(t, rob)) begin
            do_flush(t, rob);
            squash_seen[t] = 0;
          end
        end
      end else squash_seen[t] = 0;
    end
    if (flush_this < 0 && $urandom_range(0, 199) == 0) begin
      int t = $urandom_range(0, T - 1);
      if (prog[t].size() > 0) begin
        int k = $urandom_range(0, prog[t].size() - 1);
        if (flush_allowed(t, prog[t][k].rob)) do_flush(t, prog[t][k].rob);
      end
    end

    // Commit of one thread, oldest first
    commit_t = $urandom_range(0, T - 1);
    if (commit_t != flush_this) do_commit(commit_t);

    // AMO, SC and MMIO results, sometimes held by a busy result port
    ares_offer = 0;
    for (int t = 0; t < T; t++) begin
      bit has_result = 0;
      if (prog[t].size() > 0 && !prog[t][0].result_sent) begin
        uop_t u = prog[t][0];
        if (u.op == `LVL_OP_AMO || u.op == `LVL_OP_SC)
          has_result = u.started && cycle >= u.ready_at;
        else if (u.lq_id >= 0 && $urandom_range(0, 3) == 0)
          has_result = ref_model.ent[u.lq_id].phase == PH_COMMIT && ref_model.ent[u.lq_id].started;
      end
      if (has_result && !in.ares_fire && !ares_offer) begin
        in.ares_tid = t;
        in.ares_rob = prog[t][0].rob;
        if ($urandom_range(0, 2) == 0) ares_offer = 1;
        else begin
          in.ares_fire = 1;
          prog[t][0].result_sent = 1;
          n_ares++;
        end
      end
    end

    // Non-speculative turn and started AMOs
    for (int t = 0; t < T; t++) begin
      if (prog[t].size() > 0 && $urandom_range(0, 4) != 0 && t != flush_this) begin
        in.turn_valid[t] = 1;
        in.turn_rob[t]   = prog[t][0].rob;
        if ((prog[t][0].op == `LVL_OP_AMO || prog[t][0].op == `LVL_OP_SC) &&
            !prog[t][0].started && !in.started_valid && sq_head_pos[t] == prog[t][0].sq_pos) begin
          in.started_valid = 1;
          in.started_tid = t;
          in.started_rob = prog[t][0].rob;
          prog[t][0].started = 1;
          prog[t][0].ready_at = cycle + $urandom_range(2, 6);
        end
      end else begin
        in.turn_rob[t] = $urandom_range(0, 255);
      end
    end

    // Drain one committed store per thread now and then
    for (int t = 0; t < T; t++) begin
      if (sq_committed[t] > 0 && $urandom_range(0, 2) == 0) begin
        sq_head_pos[t] = pos_add(t, sq_head_pos[t], 1);
        sq_committed[t]--;
      end else if (sq_committed[t] == 0 && sq_head_pos[t] == sq_tail_pos[t] && $urandom_range(
              0, 299
          ) == 0 && t != flush_this) begin
        // Repartition of an empty partition to another start
        int idx = t * PART + $urandom_range(0, PART - 1);
        sq_head_pos[t] = ($urandom_range(0, 1) << 6) | idx;
        sq_tail_pos[t] = sq_head_pos[t];
      end
    end

    // Dispatch of one group
    disp_t = $urandom_range(0, T - 1);
    if (disp_t != flush_this && $urandom_range(0, 2) != 0) do_dispatch(disp_t);

    random_events();

    for (int t = 0; t < T; t++) begin
      in.sq_head[t] = sq_head_pos[t];
      in.sq_tail[t] = sq_tail_pos[t];
    end
  endtask

  function automatic bit flush_allowed(int t, int rob);
    for (int k = 0; k < prog[t].size(); k++) begin
      if (rob_younger_eq(prog[t][k].rob, rob)) begin
        // Nothing started at or after the flush point
        for (int m = k; m < prog[t].size(); m++) begin
          if (prog[t][m].started) return 0;
          if (prog[t][m].lq_id >= 0 && ref_model.ent[prog[t][m].lq_id].started) return 0;
        end
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic do_flush(int t, int rob);
    int first_sq = -1;
    in.flush_valid = 1;
    in.flush_tid = t;
    in.flush_rob = rob;
    flush_this = t;
    n_flush++;
    for (int k = prog[t].size() - 1; k >= 0; k--) begin
      if (rob_younger_eq(prog[t][k].rob, rob)) begin
        if (prog[t][k].sq_pos >= 0) first_sq = prog[t][k].sq_pos;
        if (prog[t][k].lq_id >= 0) gen[prog[t][k].lq_id]++;
        prog[t].delete(k);
      end
    end
    if (first_sq >= 0) sq_tail_pos[t] = first_sq;
    next_rob[t] = rob;
  endtask

  task automatic do_commit(int t);
    int slots = 0;
    int stores = 0;
    while (prog[t].size() > 0 && slots < 4) begin
      uop_t u = prog[t][0];
      bit   done;
      if (squash_valid[t] && rob_younger_eq(u.rob, squash_rob[t*ROB_W+:ROB_W])) break;
      case (u.op)
        `LVL_OP_LOAD, `LVL_OP_LR:
        done = ref_model.ent[u.lq_id].phase == PH_DONE ||
            (ref_model.ent[u.lq_id].phase == PH_COMMIT && u.result_sent);
        `LVL_OP_AMO, `LVL_OP_SC: done = u.result_sent;
        default: done = cycle >= u.ready_at;
      endcase
      if (!done || $urandom_range(0, 5) == 0) break;
      if (u.lq_id >= 0) begin
        in.commit_lq_valid[slots] = 1;
        in.commit_id[slots] = u.lq_id;
        gen[u.lq_id]++;
      end
      if (u.sq_pos >= 0) stores++;
      slots++;
      void'(prog[t].pop_front());
    end
    if (slots > 0) begin
      in.commit_valid = 1;
      in.commit_tid   = t;
      sq_committed[t] += stores;
      n_commit += slots;
    end
  endtask

  task automatic do_dispatch(int t);
    int count = $urandom_range(1, 4);
    int tail = sq_tail_pos[t];
    int lq_used = 0;
    bit taken[N];
    if (prog[t].size() > 40) return;
    if (sq_count(t) + count > PART - 1) return;
    for (int i = 0; i < N; i++) taken[i] = 0;
    in.disp_tid = t;
    for (int s = 0; s < count; s++) begin
      int r = $urandom_range(0, 99);
      int op = r < 70 ? `LVL_OP_LOAD : r < 85 ? `LVL_OP_STORE : r < 89 ? `LVL_OP_LR :
          r < 93 ? `LVL_OP_AMO : r < 96 ? `LVL_OP_SC : `LVL_OP_FENCE;
      uop_t u;
      int id = -1;
      if (takes_lq(op)) begin
        for (int tries = 0; tries < 16 && id < 0; tries++) begin
          int c = $urandom_range(0, N - 1);
          if (!ref_model.ent[c].valid && !taken[c]) id = c;
        end
        if (id < 0) break;
        taken[id] = 1;
      end
      in.disp_valid[s] = 1;
      in.disp_op[s] = op;
      in.disp_size[s] = $urandom_range(0, 3);
      in.disp_unsigned[s] = $urandom_range(0, 1);
      in.disp_rob[s] = next_rob[t];
      in.disp_pch[s] = $urandom_range(0, 255);
      in.alloc_id[s] = id >= 0 ? id : $urandom_range(0, 127);
      in.alloc_tail[s] = tail;
      u.rob = next_rob[t];
      u.op = op;
      u.lq_id = id;
      u.started = 0;
      u.result_sent = 0;
      u.ready_at = cycle + $urandom_range(1, 8);
      u.sq_pos = -1;
      next_rob[t] = (next_rob[t] + 1) & 255;
      if (op != `LVL_OP_LOAD && op != `LVL_OP_LR) begin
        u.sq_pos = tail;
        tail = pos_add(t, tail, 1);
      end
      if (id >= 0) begin
        int line_index = $urandom_range(0, 7);
        int word_index = $urandom_range(0, 7);
        gen[id]++;
        issued[id] = 0;
        plan_word[id] = make_word(line_index, word_index);
        plan_mask[id] = $urandom_range(1, 255);
        plan_va[id] = (plan_word[id] << 3) | $urandom_range(0, 7);
        plan_split[id] = op == `LVL_OP_LOAD && $urandom_range(0, 9) == 0;
        plan_mmio[id] = op == `LVL_OP_LOAD && !plan_split[id] && $urandom_range(0, 29) == 0;
      end
      prog[t].push_back(u);
    end
    sq_tail_pos[t] = tail;
  endtask

  task automatic random_events();
    // Store-address check, half of them aimed at a load that returned data
    if ($urandom_range(0, 3) == 0) begin
      int t = $urandom_range(0, T - 1);
      int id = $urandom_range(0, N - 1);
      int pos = -1;
      bit aimed = 0;
      if (ref_model.ent[id].valid && ref_model.ent[id].phase == PH_DONE && $urandom_range(
              0, 1
          )) begin
        t = ref_model.ent[id].tid;
        pos = older_store_pos(t, ref_model.ent[id].sq_tail);
        aimed = pos >= 0;
      end
      if (!aimed && sq_head_pos[t] != sq_tail_pos[t]) pos = older_store_pos(t, sq_tail_pos[t]);
      if (pos >= 0) begin
        int part = ref_model.ent[id].pa_valid[1] ? $urandom_range(0, 1) : 0;
        in.chk_valid = 1;
        in.chk_tid = t;
        in.chk_pos = pos;
        in.chk_word = (ref_model.ent[id].valid && (aimed || $urandom_range(0, 1))) ?
            ref_model.ent[id].word[part] : make_word($urandom_range(0, 7), $urandom_range(0, 7));
        in.chk_mask = aimed ? (ref_model.ent[id].mask[part] & $urandom_range(0, 255)) :
            $urandom_range(1, 255);
        if (in.chk_mask == 0) in.chk_mask = 1 << $urandom_range(0, 7);
        in.chk_pch = $urandom_range(0, 255);
      end
    end
    // Snoops
    for (int s = 0; s < 3; s++) begin
      if ($urandom_range(0, 11) == 0) begin
        in.snp_valid[s] = 1;
        in.snp_line[s]  = pool_line[$urandom_range(0, 7)] + (($urandom_range(0, 7) == 0) ? 1 : 0);
        in.snp_tid[s]   = $urandom_range(0, T - 1);
        in.snp_all[s]   = s == 0;
      end
    end
    // Wakes, one kind family per slot
    if ($urandom_range(0, 3) == 0) begin
      int r = $urandom_range(0, 2);
      in.wk_valid[0] = 1;
      in.wk_kind[0] = r == 0 ? `LVL_WAKE_FILL : r == 1 ? `LVL_WAKE_MSHR_FREE : `LVL_WAKE_PUT_ACK;
      in.wk_id[0] = r == 1 ? $urandom_range(0, N - 1) : $urandom_range(0, 15);
      in.wk_err[0] = r == 0 && $urandom_range(0, 9) == 0;
    end
    if ($urandom_range(0, 5) == 0) begin
      in.wk_valid[1] = 1;
      in.wk_kind[1] = `LVL_WAKE_WALK;
      in.wk_id[1] = $urandom_range(0, 3);
    end
    for (int s = 2; s < 4; s++) begin
      if ($urandom_range(0, 4) == 0) begin
        int t = $urandom_range(0, T - 1);
        int pos = older_store_pos(t, sq_tail_pos[t]);
        in.wk_valid[s] = 1;
        in.wk_kind[s] = s == 2 ? `LVL_WAKE_ST_DATA : `LVL_WAKE_ST_ADDR;
        in.wk_id[s] = pos >= 0 ? pos : $urandom_range(0, 127);
      end
    end
    // MSHR grant to the offered entry, sometimes late
    if (mw_valid && $urandom_range(0, 2) == 0) begin
      in.mg_valid = 1;
      in.mg_id = mw_lq_id;
      in.mg_mshr = $urandom_range(0, 15);
      n_mw++;
    end
    in.mm_ready = $urandom_range(0, 1);
    if (mm_valid && in.mm_ready) n_mm++;
    // Ends of maintenance groups and tag repairs, and repair reads
    for (int k = 0; k < 2; k++) in.ras_end[k] = $urandom_range(0, 39) == 0;
    in.rtr_next = $urandom_range(0, 49) == 0;
  endtask

  // CLOCKING
  // The model steps on every edge from the inputs of the cycle that ends
  always @(posedge clk) begin
    ref_model.step(in);
    cycle++;
  end

  // The predictor answers every dispatch slot in the next cycle
  task automatic next_cycle();
    bit any [4];
    bit load[4];
    int ids [4];
    for (int s = 0; s < 4; s++) begin
      any[s]  = in.disp_valid[s] && !in.rst;
      load[s] = any[s] && (in.disp_op[s] == `LVL_OP_LOAD || in.disp_op[s] == `LVL_OP_LR);
      ids[s]  = in.alloc_id[s];
    end
    @(posedge clk);
    #1;
    check_registered();
    clear_in();
    for (int s = 0; s < 4; s++) begin
      if (any[s]) begin
        in.mdp_valid[s] = 1;
        in.mdp_id[s] = load[s] ? ids[s] : $urandom_range(0, N - 1);
        in.mdp_pred_valid[s] = $urandom_range(0, 2) == 0;
        in.mdp_pred_pos[s] = $urandom_range(0, 127);
      end
      last_disp_any[s] = any[s];
      last_disp_ids[s] = ids[s];
    end
  endtask

  task automatic settle();
    drive();
    #1;
    if (!in.rst) check_comb();
  endtask

  // DIRECTED HELPERS
  task automatic d_dispatch(int t, int slot_count, int ops[4], int robs[4], int ids[4],
                            int tails[4]);
    in.disp_tid = t;
    for (int s = 0; s < slot_count; s++) begin
      in.disp_valid[s] = 1;
      in.disp_op[s] = ops[s];
      in.disp_size[s] = `LVL_SIZE_D;
      in.disp_rob[s] = robs[s];
      in.disp_pch[s] = 16 + robs[s];
      in.alloc_id[s] = ids[s];
      in.alloc_tail[s] = tails[s];
    end
  endtask

  task automatic d_lqw(int p, int id, int part, longint word, int mask);
    in.lqw_valid[p] = 1;
    in.lqw_id[p] = id;
    in.lqw_part[p] = part;
    in.lqw_word[p] = word;
    in.lqw_mask[p] = mask;
    in.lqw_va[p] = word << 3;
  endtask

  task automatic d_lqu(int p, int id, int w, int wid);
    in.lqu_valid[p] = 1;
    in.lqu_id[p] = id;
    in.lqu_wait[p] = w;
    in.lqu_wait_id[p] = wid;
  endtask

  task automatic d_idle(int n);
    repeat (n) begin
      settle();
      next_cycle();
    end
  endtask

  task automatic expect_squash(int t, bit valid, int rob, string what);
    if (squash_valid[t] !== valid || (valid && squash_rob[t*ROB_W+:ROB_W] != rob))
      fail($sformatf(
           "%s: squash %b rob %0d, expected %b rob %0d",
           what,
           squash_valid[t],
           squash_rob[t*ROB_W+:ROB_W],
           valid,
           rob
           ));
  endtask

  task automatic do_reset(int n);
    n_reset++;
    clear_in();
    in.rst = 1;
    repeat (n) begin
      settle();
      next_cycle();
      in.rst = 1;
    end
    env_reset();
    clear_in();
  endtask

  // One load through a single pass: dispatch was earlier, issue at LS0 now
  task automatic d_issue_done(int p, int id, longint word, int mask, int w, int wid);
    in.rd_id[p] = id;
    settle();
    next_cycle();
    d_lqw(p, id, 0, word, mask);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(p, id, w, wid);
    settle();
    next_cycle();
  endtask

  // SECOND-REVIEW CASE
  // Thread 0: A (ROB 10, y, missing), B (ROB 11, x, returned), C (ROB 30, returned).
  task automatic case_second_review();
    int ops[4] = '{`LVL_OP_LOAD, `LVL_OP_LOAD, `LVL_OP_LOAD, 0};
    int robs[4] = '{10, 11, 30, 0};
    int ids[4] = '{3, 7, 12, 0};
    int tails[4] = '{0, 0, 0, 0};
    longint x = make_word(0, 1);
    longint y = make_word(1, 2);
    longint c = make_word(2, 0);
    $display("case: second review");
    do_reset(2);
    d_dispatch(0, 3, ops, robs, ids, tails);
    settle();
    next_cycle();
    // A misses on y
    d_issue_done(0, 3, y, 8'hff, `LVL_WAIT_MISS, 5);
    // B returns the old x, C returns its line
    d_issue_done(0, 7, x, 8'hff, `LVL_WAIT_DONE, 0);
    d_issue_done(1, 12, c, 8'hff, `LVL_WAIT_DONE, 0);
    d_idle(2);
    expect_squash(0, 0, 0, "before the probe");
    // Probe on C's line
    in.snp_valid[0] = 1;
    in.snp_line[0]  = c >> 3;
    in.snp_all[0]   = 1;
    settle();
    next_cycle();
    expect_squash(0, 1, 30, "probe on C");
    // Sibling drain of x by thread 1
    in.snp_valid[1] = 1;
    in.snp_line[1]  = x >> 3;
    in.snp_tid[1]   = 1;
    settle();
    next_cycle();
    expect_squash(0, 1, 11, "sibling drain of x");
    // Sibling drain of y: A has not returned data, so it re-executes
    in.snp_valid[2] = 1;
    in.snp_line[2]  = y >> 3;
    in.snp_tid[2]   = 1;
    settle();
    if (rp_next[0] !== 1'b0) fail("A ready before the drain of y");
    next_cycle();
    expect_squash(0, 1, 11, "drain of y");
    settle();
    if (rp_next[0] !== 1'b1) fail("A not picked after the drain of y");
    next_cycle();
    if (!(rp_valid[0] && rp_lq_id[0+:LQ_ID_W] == 3)) fail("A not replayed");
    settle();
    next_cycle();
    // A's replay reads y=1 and returns
    d_lqw(0, 3, 0, y, 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, 3, `LVL_WAIT_DONE, 0);
    settle();
    next_cycle();
    // The core may commit A alone; B stays behind the request
    expect_squash(0, 1, 11, "after A returns");
    in.commit_valid = 1;
    in.commit_tid = 0;
    in.commit_lq_valid[0] = 1;
    in.commit_id[0] = 3;
    settle();
    next_cycle();
    expect_squash(0, 1, 11, "after A commits");
    in.flush_valid = 1;
    in.flush_tid   = 0;
    in.flush_rob   = 11;
    settle();
    next_cycle();
    expect_squash(0, 0, 0, "after the flush at 11");
    if (lq_free_mask[7] !== 1'b1 || lq_free_mask[12] !== 1'b1)
      fail("B and C not freed by the flush");
    d_idle(2);
  endtask

  // STORE-ADDRESS CHECK AROUND THE LS3 UPDATE
  // The entry holds its PA from LS1, but squashes only once it has returned
  // data; a store in the same cycle as LS3 is the pipe's to replay.
  task automatic case_store_check();
    int ops[4] = '{`LVL_OP_LOAD, `LVL_OP_LOAD, 0, 0};
    int robs[4] = '{40, 41, 0, 0};
    int ids[4] = '{20, 21, 0, 0};
    int tails[4] = '{3, 3, 0, 0};
    longint w = make_word(3, 4);
    int ts = 1 % T;
    $display("case: store-address check");
    do_reset(1);
    sq_head_pos[ts] = ts * PART + 1;
    sq_tail_pos[ts] = ts * PART + 3;
    tails[0] = sq_tail_pos[ts];
    tails[1] = sq_tail_pos[ts];
    clear_in();
    d_dispatch(ts, 2, ops, robs, ids, tails);
    settle();
    next_cycle();
    in.rd_id[0] = 20;
    settle();
    next_cycle();
    d_lqw(0, 20, 0, w, 8'h0f);
    settle();
    next_cycle();
    settle();
    next_cycle();
    // Store at position head+1 checks in the LS3 cycle of the load
    d_lqu(0, 20, `LVL_WAIT_DONE, 0);
    in.chk_valid = 1;
    in.chk_tid   = ts;
    in.chk_pos   = ts * PART + 2;
    in.chk_word  = w;
    in.chk_mask  = 8'h01;
    in.chk_pch   = 99;
    settle();
    next_cycle();
    expect_squash(ts, 0, 0, "store in the LS3 cycle");
    // The next store to the same bytes finds the executed load
    in.chk_valid = 1;
    in.chk_tid   = ts;
    in.chk_pos   = ts * PART + 2;
    in.chk_word  = w;
    in.chk_mask  = 8'h02;
    in.chk_pch   = 98;
    settle();
    next_cycle();
    expect_squash(ts, 1, 40, "store after the load returned");
    if (!train_valid || train_ld_pch != 16 + 40 || train_st_pch != 98) fail("training");
    in.flush_valid = 1;
    in.flush_tid   = ts;
    in.flush_rob   = 40;
    settle();
    next_cycle();
    // A load that forwarded from the store at head+0 misses a store at head+1
    // that executes late: a mispredicted store set caught after forwarding.
    ops[0]  = `LVL_OP_LOAD;
    robs[0] = 40;
    ids[0]  = 22;
    d_dispatch(ts, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    in.rd_id[0] = 22;
    settle();
    next_cycle();
    d_lqw(0, 22, 0, w, 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, 22, `LVL_WAIT_DONE, 0);
    in.lqu_fwd_valid[0] = 1;
    in.lqu_fwd_pos[0]   = ts * PART + 1;
    settle();
    next_cycle();
    in.chk_valid = 1;
    in.chk_tid   = ts;
    in.chk_pos   = ts * PART + 2;
    in.chk_word  = w;
    in.chk_mask  = 8'h80;
    in.chk_pch   = 97;
    settle();
    next_cycle();
    expect_squash(ts, 1, 40, "store between the forwarding store and the load");
    in.flush_valid = 1;
    in.flush_tid   = ts;
    in.flush_rob   = 40;
    settle();
    next_cycle();
    // Forwarded from the younger store: the older store's check finds nothing
    ids[0] = 23;
    d_dispatch(ts, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    in.rd_id[1] = 23;
    settle();
    next_cycle();
    d_lqw(1, 23, 0, w, 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(1, 23, `LVL_WAIT_DONE, 0);
    in.lqu_fwd_valid[1] = 1;
    in.lqu_fwd_pos[1]   = ts * PART + 2;
    settle();
    next_cycle();
    in.chk_valid = 1;
    in.chk_tid   = ts;
    in.chk_pos   = ts * PART + 1;
    in.chk_word  = w;
    in.chk_mask  = 8'hff;
    settle();
    next_cycle();
    expect_squash(ts, 0, 0, "store older than the forwarding store");
    d_idle(2);
  endtask

  // WAKE IN THE CYCLE OF THE WAIT
  task automatic case_wake_window();
    int ops[4] = '{`LVL_OP_LOAD, 0, 0, 0};
    int robs[4] = '{50, 0, 0, 0};
    int ids[4] = '{30, 0, 0, 0};
    int tails[4] = '{0, 0, 0, 0};
    int tw = 2 % T;
    $display("case: wake in the LS3 cycle");
    do_reset(1);
    tails[0] = sq_tail_pos[tw];
    d_dispatch(tw, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    in.rd_id[1] = 30;
    settle();
    next_cycle();
    d_lqw(1, 30, 0, make_word(4, 0), 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(1, 30, `LVL_WAIT_MISS, 9);
    in.wk_valid[0] = 1;
    in.wk_kind[0] = `LVL_WAKE_FILL;
    in.wk_id[0] = 9;
    settle();
    next_cycle();
    settle();
    if (rp_next[0] !== 1'b1) fail("fill in the LS3 cycle was lost");
    next_cycle();
    d_idle(2);
  endtask

  // MAINTENANCE AND REPAIR WAITS
  // A wait ends only at the end of its own kind, also in the cycle in which it
  // is recorded, and no replay is picked in the cycle before a repair read.
  task automatic case_error_waits();
    int ops[4] = '{`LVL_OP_LOAD, 0, 0, 0};
    int robs[4] = '{60, 0, 0, 0};
    int ids[4] = '{31, 0, 0, 0};
    int tails[4] = '{0, 0, 0, 0};
    int tw = 1 % T;
    $display("case: maintenance and repair waits");
    do_reset(1);
    tails[0] = sq_tail_pos[tw];
    d_dispatch(tw, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    in.rd_id[0] = 31;
    settle();
    next_cycle();
    d_lqw(0, 31, 0, make_word(5, 0), 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, 31, `LVL_WAIT_MAINT, 0);
    settle();
    next_cycle();
    in.ras_end[1] = 1;
    settle();
    if (rp_next[0] !== 1'b0) fail("maintenance wait replayed early");
    next_cycle();
    settle();
    if (rp_next[0] !== 1'b0) fail("repair end woke a maintenance wait");
    in.ras_end[0] = 1;
    settle();
    next_cycle();
    in.rtr_next = 1;
    settle();
    if (rp_next !== 2'b00) fail("replay picked before a repair read");
    next_cycle();
    settle();
    if (rp_next[0] !== 1'b1) fail("maintenance end was lost");
    next_cycle();
    if (rp_valid[0] !== 1'b1 || rp_lq_id[0+:LQ_ID_W] != 31) fail("woken load did not replay");
    settle();
    next_cycle();
    d_lqw(0, 31, 0, make_word(5, 0), 8'hff);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, 31, `LVL_WAIT_REPAIR, 0);
    in.ras_end[1] = 1;
    settle();
    next_cycle();
    settle();
    if (rp_next[0] !== 1'b1) fail("repair end in the LS3 cycle was lost");
    next_cycle();
    d_idle(2);
  endtask

  // SPLIT LOAD, SECOND PART CHECKED
  task automatic case_split();
    int ops[4] = '{`LVL_OP_LOAD, `LVL_OP_LOAD, 0, 0};
    int robs[4] = '{60, 61, 0, 0};
    int ids[4] = '{28, 29, 0, 0};
    int tails[4] = '{0, 0, 0, 0};
    longint w0 = make_word(5, 7);
    longint w1 = w0 + 1;  // next line
    int tp = 3 % T;
    $display("case: split load");
    do_reset(1);
    tails[0] = sq_tail_pos[tp];
    tails[1] = sq_tail_pos[tp];
    d_dispatch(tp, 2, ops, robs, ids, tails);
    settle();
    next_cycle();
    // The first load stays unperformed, the second is split
    d_issue_done(0, 28, make_word(6, 0), 8'hff, `LVL_WAIT_TLB, 1);
    d_issue_done(0, 29, w0, 8'hf0, `LVL_WAIT_PAIR, 0);
    settle();
    if (rp_next !== 2'b11) fail("pair not picked on both pipes");
    next_cycle();
    if (!(rp_pair[0] && rp_pair[1] && rp_lq_id[0+:LQ_ID_W] == 29 && rp_lq_id[LQ_ID_W+:LQ_ID_W] == 29))
      fail("pair replay");
    settle();
    next_cycle();
    d_lqw(0, 29, 0, w0, 8'hf0);
    d_lqw(1, 29, 1, w1, 8'h0f);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, 29, `LVL_WAIT_DONE, 0);
    in.lqu_fwd_only[1] = 1;
    in.lqu_id[1] = 29;
    settle();
    next_cycle();
    // A probe on the second part's line only
    in.snp_valid[0] = 1;
    in.snp_line[0]  = w1 >> 3;
    in.snp_all[0]   = 1;
    settle();
    next_cycle();
    expect_squash(tp, 1, 61, "probe on the second part");
    d_idle(2);
  endtask

  // FAILED FILL OF ONE PART OF A PAIR
  // A GRANT error faults only the part whose miss it was, so each pass of the
  // pair replay carries the flag of its own part. The MISS wait ID gives the
  // part above the MSHR ID.
  task automatic pair_fill_round(int w, int wid, int mshr, bit err, bit at_ls3,
                                 bit [1:0] expect_err, string what);
    int ops[4] = '{`LVL_OP_LOAD, 0, 0, 0};
    int robs[4] = '{80, 0, 0, 0};
    int ids[4] = '{16, 0, 0, 0};
    int tails[4] = '{0, 0, 0, 0};
    longint w0 = make_word(6, 7);
    int tp = 2 % T;
    int id = 16;
    do_reset(1);
    tails[0] = sq_tail_pos[tp];
    d_dispatch(tp, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    d_issue_done(0, id, w0, 8'hf0, `LVL_WAIT_PAIR, 0);
    settle();
    if (rp_next !== 2'b11) fail({what, ": pair not picked"});
    next_cycle();
    if (!(rp_pair === 2'b11 && rp_lq_id[0+:LQ_ID_W] == id && rp_lq_id[LQ_ID_W+:LQ_ID_W] == id))
      fail({what, ": pair replay"});
    settle();
    next_cycle();
    d_lqw(0, id, 0, w0, 8'hf0);
    d_lqw(1, id, 1, w0 + 1, 8'h0f);
    settle();
    next_cycle();
    settle();
    next_cycle();
    d_lqu(0, id, w, wid);
    in.lqu_fwd_only[1] = 1;
    in.lqu_id[1] = id;
    if (at_ls3) d_fill(mshr, err);
    settle();
    next_cycle();

    // MSHR handed to a full wait
    if (w == `LVL_WAIT_MSHR_FULL) begin
      for (int k = 0; k < 4 && !mw_valid; k++) begin
        settle();
        next_cycle();
      end
      if (!mw_valid || mw_lq_id != id) fail({what, ": no MSHR-wait offer"});
      in.mg_valid = 1;
      in.mg_id = id;
      in.mg_mshr = mshr;
      settle();
      next_cycle();
    end

    if (!at_ls3) begin
      d_idle(2);
      // An error fill of another MSHR neither wakes nor marks the load
      d_fill(mshr ^ 1, 1);
      settle();
      next_cycle();
      settle();
      if (rp_next !== 2'b00) fail({what, ": woken by the fill of another MSHR"});
      next_cycle();
      d_fill(mshr, err);
      settle();
      next_cycle();
    end
    pair_expect_replay(expect_err, "the fill", what);
  endtask

  task automatic case_pair_fill_error();
    int part1 = 1 << `LVL_MSHR_ID_W;
    $display("case: failed fill of one part of a pair");
    pair_fill_round(`LVL_WAIT_MISS, part1 | 5, 5, 1, 0, 2'b10, "part 1 fails");
    pair_fill_round(`LVL_WAIT_MISS, 5, 5, 1, 0, 2'b01, "part 0 fails");
    pair_fill_round(`LVL_WAIT_MISS, part1 | 5, 5, 0, 0, 2'b00, "part 1 fills");
    pair_fill_round(`LVL_WAIT_MSHR_FULL, 1, 9, 1, 0, 2'b10, "part 1 handed an MSHR fails");
    pair_fill_round(`LVL_WAIT_MSHR_FULL, 0, 9, 1, 0, 2'b01, "part 0 handed an MSHR fails");
    pair_fill_round(`LVL_WAIT_MISS, part1 | 3, 3, 1, 1, 2'b10, "part 1 fails in the LS3 cycle");
  endtask

  // MISS WATCH OF A PAIR
  // A pair records one wait, and the miss of its other part is given as a
  // watch with the same status write. A failed fill of the watched MSHR marks
  // the watched part, and the replay that follows the recorded wait carries
  // the flag.
  task automatic pair_pass(int id, longint w0, string what);
    settle();
    if (rp_next !== 2'b11) fail({what, ": pair not picked"});
    next_cycle();
    if (!(rp_valid === 2'b11 && rp_pair === 2'b11 && rp_lq_id[0+:LQ_ID_W] == id &&
          rp_lq_id[LQ_ID_W+:LQ_ID_W] == id))
      fail({what, ": pair replay"});
    settle();
    next_cycle();
    d_lqw(0, id, 0, w0, 8'hf0);
    d_lqw(1, id, 1, w0 + 1, 8'h0f);
    settle();
    next_cycle();
    settle();
    next_cycle();
  endtask

  task automatic pair_ls3(int id, int w, int wid, int watch);
    d_lqu(0, id, w, wid);
    in.lqu_watch_valid = 1;
    in.lqu_watch_id = watch;
    in.lqu_fwd_only[1] = 1;
    in.lqu_id[1] = id;
  endtask

  task automatic d_wake(int slot, int kind, int id, bit err);
    in.wk_valid[slot] = 1;
    in.wk_kind[slot]  = kind;
    in.wk_id[slot]    = id;
    in.wk_err[slot]   = err;
  endtask

  task automatic d_fill(int mshr, bit err);
    d_wake(0, `LVL_WAKE_FILL, mshr, err);
  endtask

  // The pair replays after its recorded wait ends, with the given error flags
  task automatic pair_expect_replay(bit [1:0] expect_err, string after, string what);
    settle();
    if (rp_next !== 2'b11) fail({what, ": pair not replayed after ", after});
    next_cycle();
    if (rp_valid !== 2'b11 || rp_pair !== 2'b11) fail({what, ": pair replay after ", after});
    else if (rp_err !== expect_err)
      fail($sformatf("%s: replay error flags %b, expected %b", what, rp_err, expect_err));
    d_idle(2);
  endtask

  task automatic pair_watch_start(int id, longint w0, string what);
    int ops[4] = '{`LVL_OP_LOAD, 0, 0, 0};
    int robs[4] = '{84, 0, 0, 0};
    int ids[4] = '{id, 0, 0, 0};
    int tails[4] = '{0, 0, 0, 0};
    int tp = 1 % T;
    do_reset(1);
    tails[0] = sq_tail_pos[tp];
    d_dispatch(tp, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    d_issue_done(0, id, w0, 8'hf0, `LVL_WAIT_PAIR, 0);
    pair_pass(id, w0, what);
  endtask

  // The recorded wait ends by one event of kind end_kind
  task automatic pair_watch_round(int w, int wid, int watch, bit watch_err, bit at_ls3,
                                  int end_kind, int end_id, bit end_err, bit [1:0] expect_err,
                                  string what);
    int id = 18;
    longint w0 = make_word(5, 7);
    pair_watch_start(id, w0, what);
    pair_ls3(id, w, wid, watch);
    if (at_ls3) d_fill(watch & 15, watch_err);
    settle();
    next_cycle();
    if (!at_ls3) begin
      d_idle(2);
      d_fill(watch & 15, watch_err);
      settle();
      next_cycle();
    end
    settle();
    if (rp_next !== 2'b00) fail({what, ": woken by the fill of the watched MSHR"});
    next_cycle();
    // The MSHR is used again once its fill is out, and its error is not this load's
    d_fill(watch & 15, 1);
    settle();
    next_cycle();
    d_wake(0, end_kind, end_id, end_err);
    settle();
    next_cycle();
    pair_expect_replay(expect_err, "its wait", what);
  endtask

  // A stored watch whose fill comes in the cycle of a status write with a new watch
  task automatic pair_watch_replaced();
    int id = 18;
    int part1 = 1 << `LVL_MSHR_ID_W;
    longint w0 = make_word(4, 6);
    string what = "watch replaced in the cycle of its fill";
    pair_watch_start(id, w0, what);
    pair_ls3(id, `LVL_WAIT_MISS, 5, part1 | 9);
    settle();
    next_cycle();
    d_idle(1);
    d_fill(5, 0);
    settle();
    next_cycle();
    pair_pass(id, w0, what);
    pair_ls3(id, `LVL_WAIT_MISS, 12, 12);
    d_fill(9, 1);
    settle();
    next_cycle();
    d_idle(1);
    d_fill(12, 0);
    settle();
    next_cycle();
    pair_expect_replay(2'b10, "its wait", what);
  endtask

  // A later pass that gives a watch of part 0 keeps the pending watch of part 1
  task automatic pair_watch_other_part();
    int id = 18;
    int part1 = 1 << `LVL_MSHR_ID_W;
    longint w0 = make_word(3, 6);
    string what = "watch of part 0 beside a pending watch of part 1";
    pair_watch_start(id, w0, what);
    pair_ls3(id, `LVL_WAIT_TLB, 2, part1 | 9);
    settle();
    next_cycle();
    d_idle(1);
    d_wake(1, `LVL_WAKE_WALK, 2, 0);
    settle();
    next_cycle();
    pair_pass(id, w0, what);
    pair_ls3(id, `LVL_WAIT_MISS, 5, 5);
    settle();
    next_cycle();
    d_idle(1);
    d_fill(9, 1);
    settle();
    next_cycle();
    settle();
    if (rp_next !== 2'b00) fail({what, ": woken by the fill of the watched MSHR"});
    next_cycle();
    d_fill(5, 0);
    settle();
    next_cycle();
    pair_expect_replay(2'b10, "its wait", what);
  endtask

  task automatic case_pair_watch();
    int part1 = 1 << `LVL_MSHR_ID_W;
    $display("case: miss watch of a pair");
    pair_watch_round(`LVL_WAIT_MISS, 5, part1 | 9, 1, 0, `LVL_WAKE_FILL, 5, 0, 2'b10,
                     "both parts miss, part 1 fails");
    pair_watch_round(`LVL_WAIT_MISS, 5, part1 | 9, 1, 1, `LVL_WAKE_FILL, 5, 0, 2'b10,
                     "both parts miss, part 1 fails in the LS3 cycle");
    pair_watch_round(`LVL_WAIT_MISS, 5, part1 | 9, 1, 0, `LVL_WAKE_FILL, 5, 1, 2'b11,
                     "both parts miss, both fail");
    pair_watch_round(`LVL_WAIT_MISS, 5, part1 | 9, 0, 0, `LVL_WAKE_FILL, 5, 0, 2'b00,
                     "both parts miss, part 1 fills");
    pair_watch_round(`LVL_WAIT_MISS, 5, part1 | 9, 0, 1, `LVL_WAKE_FILL, 5, 0, 2'b00,
                     "both parts miss, part 1 fills in the LS3 cycle");
    pair_watch_round(`LVL_WAIT_TLB, 2, 9, 1, 0, `LVL_WAKE_WALK, 2, 0, 2'b01,
                     "part 0 misses and fails, part 1 waits for a walk");
    pair_watch_round(`LVL_WAIT_WB, 1, part1 | 9, 1, 0, `LVL_WAKE_PUT_ACK, 1, 0, 2'b10,
                     "part 0 waits for a writeback, part 1 misses and fails");
    pair_watch_replaced();
    pair_watch_other_part();
  endtask

  // AMO RESULT CLOSES THE SNOOP WINDOW
  // An AMO orders the younger loads until its result is taken. A snoop in
  // the result cycle still squashes, one after it must not.
  task automatic case_amo_result();
    int ops[4] = '{`LVL_OP_AMO, `LVL_OP_LOAD, `LVL_OP_LOAD, 0};
    int robs[4] = '{70, 71, 72, 0};
    int ids[4] = '{24, 25, 26, 0};
    int tails[4] = '{0, 0, 0, 0};
    longint x = make_word(6, 3);
    longint y = make_word(7, 5);
    int ta = 1 % T;
    $display("case: AMO result and snoops");
    do_reset(1);
    for (int s = 0; s < 3; s++) tails[s] = sq_tail_pos[ta];
    d_dispatch(ta, 3, ops, robs, ids, tails);
    settle();
    next_cycle();
    d_issue_done(0, 25, x, 8'hff, `LVL_WAIT_DONE, 0);
    d_issue_done(1, 26, y, 8'hff, `LVL_WAIT_DONE, 0);
    in.started_valid = 1;
    in.started_tid   = ta;
    in.started_rob   = 70;
    settle();
    next_cycle();
    // Result offered but not taken: the AMO is still unperformed
    ares_offer      = 1;
    in.ares_tid     = ta;
    in.ares_rob     = 70;
    in.snp_valid[0] = 1;
    in.snp_line[0]  = y >> 3;
    in.snp_all[0]   = 1;
    settle();
    next_cycle();
    ares_offer = 0;
    expect_squash(ta, 1, 72, "snoop while the result waits");
    in.flush_valid = 1;
    in.flush_tid   = ta;
    in.flush_rob   = 72;
    settle();
    next_cycle();
    // Result taken in the snoop cycle
    in.ares_fire    = 1;
    in.ares_tid     = ta;
    in.ares_rob     = 70;
    in.snp_valid[0] = 1;
    in.snp_line[0]  = x >> 3;
    in.snp_all[0]   = 1;
    settle();
    next_cycle();
    expect_squash(ta, 1, 71, "snoop in the result cycle");
    in.flush_valid = 1;
    in.flush_tid   = ta;
    in.flush_rob   = 71;
    settle();
    next_cycle();
    // The same load again after the result: a snoop leaves it alone
    ops[0]  = `LVL_OP_LOAD;
    robs[0] = 71;
    ids[0]  = 27;
    d_dispatch(ta, 1, ops, robs, ids, tails);
    settle();
    next_cycle();
    d_issue_done(0, 27, x, 8'hff, `LVL_WAIT_DONE, 0);
    in.snp_valid[0] = 1;
    in.snp_line[0]  = x >> 3;
    in.snp_all[0]   = 1;
    settle();
    next_cycle();
    expect_squash(ta, 0, 0, "snoop after the result");
    d_idle(2);
  endtask

  // MAIN
  initial begin
    int cycles;
    int reset_at;
    ref_model = new(THREADS, LQ_ENTRIES);
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    for (int k = 0; k < 8; k++) pool_line[k] = {$urandom, $urandom} & ((64'd1 << LINE_W) - 1);
    for (int i = 0; i < N; i++) gen[i] = 0;
    for (int t = 0; t < T; t++) begin
      sq_head_pos[t] = t * PART;
      sq_tail_pos[t] = t * PART;
    end
    clear_in();
    in.rst = 1;
    drive();
    @(negedge clk);

    case_second_review();
    case_store_check();
    case_wake_window();
    case_error_waits();
    case_split();
    case_pair_fill_error();
    case_pair_watch();
    case_amo_result();

    // Random traffic with a reset in the middle
    do_reset(3);
    reset_at = $urandom_range(cycles / 3, 2 * cycles / 3);
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) do_reset($urandom_range(1, 3));
      random_cycle();
      settle();
      for (int i = 0; i < N; i++) begin
        if (ref_model.ent[i].valid && ref_model.ent[i].phase == PH_WAIT &&
            ((ref_model.ent[i].reason == `LVL_WAIT_MAINT && in.ras_end[0]) ||
             (ref_model.ent[i].reason == `LVL_WAIT_REPAIR && in.ras_end[1])))
          n_end_wake++;
        if (in.rtr_next && ref_model.is_ready(i, in)) n_rtr_hold++;
      end
      for (int t = 0; t < T; t++) if (squash_valid[t]) n_squash++;
      if (train_valid) n_train++;
      for (int p = 0; p < 2; p++) if (rp_valid[p] && rp_trained[p]) n_trained_replay++;
      next_cycle();
    end

    $display(
        "cycles %0d, replays %0d, pairs %0d, squash cycles %0d, trainings %0d, trained replays %0d, mmio %0d, mshr grants %0d, atomic results %0d, commits %0d, flushes %0d, resets %0d, end wakes %0d, repair holds %0d, watches %0d",
        cycles, n_replay, n_pair, n_squash, n_train, n_trained_replay, n_mm, n_mw, n_ares,
        n_commit, n_flush, n_reset, n_end_wake, n_rtr_hold, n_watch);
    if (n_replay == 0 || n_squash == 0 || n_train == 0 || n_trained_replay == 0 || n_mm == 0 ||
        n_ares == 0 || n_commit == 0 || n_flush == 0 || n_end_wake == 0 || n_rtr_hold == 0 ||
        n_watch == 0)
      fail("random traffic left a feature unexercised");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
