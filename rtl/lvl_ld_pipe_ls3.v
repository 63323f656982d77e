// Load pipe LS3: outcome of the load, LQ status, result and pair exchange.
`include "lvl_defs.vh"

module lvl_ld_pipe_ls3 #(
    parameter PIPE = 0
) (
    input wire clk,
    input wire rst,

    // LS2 STAGE
    input wire                      s_ls2_alive,
    input wire                      s_ls2_pair,
    input wire                      s_ls2_part1,
    input wire [  `LVL_LQ_ID_W-1:0] s_ls2_lq_id,
    input wire [    `LVL_TID_W-1:0] s_ls2_tid,
    input wire [    `LVL_ROB_W-1:0] s_ls2_rob,
    input wire [     `LVL_OP_W-1:0] s_ls2_op,
    input wire [   `LVL_SIZE_W-1:0] s_ls2_size,
    input wire                      s_ls2_unsigned,
    input wire [ `LVL_SQ_POS_W-1:0] s_ls2_sq_tail,
    input wire [               2:0] s_ls2_offset,
    input wire [     `LVL_XLEN-1:0] s_ls2_va,
    input wire [   `LVL_MASK_W-1:0] s_ls2_mask,
    input wire                      s_ls2_err,
    input wire                      s_ls2_first_split,
    input wire                      s_ls2_lr_mis,
    input wire                      s_ls2_gnt,
    input wire [   `LVL_WORD_W-1:0] s_ls2_word,
    input wire                      s_ls2_tlb_hit,
    input wire                      s_ls2_tlb_miss,
    input wire [`LVL_WALK_ID_W-1:0] s_ls2_walk_id,
    input wire                      s_ls2_mq_full,
    input wire                      s_ls2_pf,
    input wire                      s_ls2_af,
    input wire                      s_ls2_mmio,
    input wire                      s_ls2_hit,
    input wire                      s_ls2_mq,
    input wire                      s_ls2_wants_data,
    input wire                      s_ls2_event,
    input wire [    `LVL_PCH_W-1:0] s_ls2_pch,
    input wire                      s_ls2_trained,
    input wire [   `LVL_PGSZ_W-1:0] s_ls2_pgsz,
    input wire [     `LVL_WAYS-1:0] s_ls2_bad,
    input wire [    `LVL_WAY_W-1:0] s_ls2_way,
    input wire                      s_ls2_dirty,

    // L1D DATA AND MISS STATUS
    input wire [                   `LVL_XLEN-1:0] s_dcr_data,           // corrected
    input wire [            `LVL_BANK_HALVES-1:0] s_dcr_corrected,
    input wire [            `LVL_BANK_HALVES-1:0] s_dcr_uncorrectable,
    input wire [            `LVL_BANK_HALVES-1:0] s_dcr_poisoned,
    input wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] s_dcr_syndrome,
    input wire [                             1:0] s_mr_status,
    input wire [              `LVL_MSHR_ID_W-1:0] s_mr_id,
    input wire                                    s_mr_tag_bad,

    // SQ FORWARDING
    input wire                     s_fwdr_hit,
    input wire [    `LVL_XLEN-1:0] s_fwdr_data,
    input wire [  `LVL_MASK_W-1:0] s_fwdr_mask,
    input wire [`LVL_SQ_POS_W-1:0] s_fwdr_pos,
    input wire                     s_fwdr_wait_data,
    input wire                     s_fwdr_wait_drain,
    input wire                     s_fwdr_pred_wait,
    input wire [`LVL_SQ_POS_W-1:0] s_fwdr_wait_pos,

    // MERGE OF THE PARTS
    output wire [            2:0] m_mrg_offset,
    output wire [`LVL_SIZE_W-1:0] m_mrg_size,
    output wire                   m_mrg_unsigned,
    output wire [  `LVL_XLEN-1:0] m_mrg_lo,
    output wire [  `LVL_XLEN-1:0] m_mrg_hi,
    input  wire [  `LVL_XLEN-1:0] s_mrg_data,

    // LQ STATUS
    output wire                      m_lqu_valid,
    output wire [  `LVL_LQ_ID_W-1:0] m_lqu_lq_id,
    output wire [   `LVL_WAIT_W-1:0] m_lqu_wait,
    output wire [`LVL_WAKE_ID_W-1:0] m_lqu_wait_id,
    output wire                      m_lqu_fwd_valid,
    output wire [ `LVL_SQ_POS_W-1:0] m_lqu_fwd_pos,
    output wire                      m_lqu_exc,
    output wire                      m_lqu_fwd_only,
    output wire                      m_lqu_trained,
    output wire                      m_lqu_watch_valid,
    output wire [`LVL_WAKE_ID_W-1:0] m_lqu_watch_id,

    // RESULT AND REPLAY
    output wire                  m_res_valid,
    output wire [`LVL_TID_W-1:0] m_res_tid,
    output wire [`LVL_ROB_W-1:0] m_res_rob,
    output wire [ `LVL_XLEN-1:0] m_res_data,
    output wire                  m_res_exc,
    output wire [`LVL_EXC_W-1:0] m_res_cause,
    output wire [ `LVL_XLEN-1:0] m_res_tval,
    output wire                  m_res_busy,
    output reg                   m_rpl_valid,
    output reg  [`LVL_TID_W-1:0] m_rpl_tid,
    output reg  [`LVL_ROB_W-1:0] m_rpl_rob,

    // LR RESERVATION
    output wire                   m_lr_valid,
    output wire [ `LVL_TID_W-1:0] m_lr_tid,
    output wire [ `LVL_ROB_W-1:0] m_lr_rob,
    output wire [`LVL_LINE_W-1:0] m_lr_line,

    // PREFETCH TRAINING
    output reg                    m_pft_valid,
    output reg [  `LVL_TID_W-1:0] m_pft_tid,
    output reg [  `LVL_PCH_W-1:0] m_pft_pch,
    output reg [   `LVL_XLEN-1:0] m_pft_va,
    output reg [`LVL_PA_W-12-1:0] m_pft_page,
    output reg [ `LVL_PGSZ_W-1:0] m_pft_pgsz,
    output reg                    m_pft_alloc,

    // PAIR EXCHANGE
    output wire                      m_pr_valid,
    output wire [     `LVL_XLEN-1:0] m_pr_data,
    output wire                      m_pr_ok,
    output wire                      m_pr_exc,
    output wire                      m_pr_tlb,
    output wire [   `LVL_WAIT_W-1:0] m_pr_wait,
    output wire [`LVL_WAKE_ID_W-1:0] m_pr_wait_id,
    output wire [    `LVL_EXC_W-1:0] m_pr_cause,
    output wire [     `LVL_XLEN-1:0] m_pr_tval,
    output wire                      m_pr_fwd,
    output wire [ `LVL_SQ_POS_W-1:0] m_pr_fwd_pos,
    input  wire                      s_pr_valid,
    input  wire [     `LVL_XLEN-1:0] s_pr_data,
    input  wire                      s_pr_ok,
    input  wire                      s_pr_exc,
    input  wire                      s_pr_tlb,
    input  wire [   `LVL_WAIT_W-1:0] s_pr_wait,
    input  wire [`LVL_WAKE_ID_W-1:0] s_pr_wait_id,
    input  wire [    `LVL_EXC_W-1:0] s_pr_cause,
    input  wire [     `LVL_XLEN-1:0] s_pr_tval,
    input  wire                      s_pr_fwd,
    input  wire [ `LVL_SQ_POS_W-1:0] s_pr_fwd_pos,

    // EVENTS
    input wire                        s_chk_valid,
    input wire [      `LVL_TID_W-1:0] s_chk_tid,
    input wire [   `LVL_SQ_POS_W-1:0] s_chk_sq_pos,
    input wire [     `LVL_WORD_W-1:0] s_chk_word,
    input wire [     `LVL_MASK_W-1:0] s_chk_mask,
    input wire [                 2:0] s_snp_valid,
    input wire [   3*`LVL_LINE_W-1:0] s_snp_line,
    input wire [    3*`LVL_TID_W-1:0] s_snp_tid,
    input wire [                 2:0] s_snp_all,
    input wire [                 3:0] s_wk_valid,
    input wire [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input wire [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire [                 3:0] s_wk_err,
    input wire                        s_flush_valid,
    input wire [      `LVL_TID_W-1:0] s_flush_tid,
    input wire [      `LVL_ROB_W-1:0] s_flush_rob,
    input wire [      `LVL_END_W-1:0] s_ras_end,

    // ERROR REPORTS
    output wire [`LVL_BANK_HALVES-1:0] m_lde_valid,
    output wire [`LVL_BANK_HALVES-1:0] m_lde_uncorrectable,
    output wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] m_lde_syndrome,
    output wire [`LVL_SET_W-1:0] m_lde_set,
    output wire [`LVL_WAY_W-1:0] m_lde_way,
    output wire [`LVL_BANK_W-1:0] m_lde_bank,
    output wire m_ltr_valid,
    output wire [`LVL_SET_W-1:0] m_ltr_set,
    output wire [`LVL_WAYS-1:0] m_ltr_ways
);

  localparam XLEN = `LVL_XLEN;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam IDX_W = `LVL_SQ_ID_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam KIND_W = `LVL_WAKE_W;
  localparam WID_W = `LVL_WAKE_ID_W;
  localparam WAIT_W = `LVL_WAIT_W;
  localparam EXC_W = `LVL_EXC_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam PGSZ_W = `LVL_PGSZ_W;
  localparam HISTORY = 3;  // wake events kept for the LS3 compare
  localparam HALVES = `LVL_BANK_HALVES;
  localparam SYND_W = `LVL_SYND_W;
  localparam LATE_EVENTS = 8;  // wake slots of the LS3 and LS2 cycles
  localparam [1:0] MR_ATTACH = 2'd0;
  localparam [1:0] MR_ALLOC = 2'd1;
  localparam [WID_W-1:0] MISS_PART1 = 1 << `LVL_MSHR_ID_W;  // miss wait of part 1
  localparam IS_PIPE1 = (PIPE == 1);

  // FLUSH MATCH
  function automatic flush_hit;
    input flush_valid;
    input [TID_W-1:0] flush_tid;
    input [ROB_W-1:0] flush_rob;
    input [TID_W-1:0] tid;
    input [ROB_W-1:0] rob;
    begin
      flush_hit = flush_valid && (tid == flush_tid) && `LVL_ROB_YOUNGER_EQ(rob, flush_rob);
    end
  endfunction

  // STORE OLDER THAN A LOAD'S SQ TAIL
  function automatic store_older;
    input [POS_W-1:0] pos;
    input [POS_W-1:0] tail;
    begin
      store_older = (pos[POS_W-1] == tail[POS_W-1]) == (pos[IDX_W-1:0] < tail[IDX_W-1:0]);
    end
  endfunction

  // STORE-ADDRESS CHECK AGAINST ONE LOAD
  function automatic chk_hit;
    input chk_valid;
    input [TID_W-1:0] chk_tid;
    input [POS_W-1:0] chk_pos;
    input [WORD_W-1:0] chk_word;
    input [MASK_W-1:0] chk_mask;
    input [TID_W-1:0] tid;
    input [POS_W-1:0] tail;
    input [WORD_W-1:0] word;
    input [MASK_W-1:0] mask;
    begin
      chk_hit = chk_valid && (chk_tid == tid) && (chk_word == word) && |(chk_mask & mask) &&
          store_older(chk_pos, tail);
    end
  endfunction

  // SNOOP AGAINST ONE LOAD
  function automatic snp_hit;
    input [2:0] valid;
    input [3*LINE_W-1:0] line;
    input [3*TID_W-1:0] snp_tid;
    input [2:0] all;
    input [TID_W-1:0] tid;
    input [LINE_W-1:0] load_line;
    integer s;
    begin
      snp_hit = 1'b0;
      for (s = 0; s < 3; s = s + 1) begin
        if (valid[s] && (line[s*LINE_W+:LINE_W] == load_line) &&
            (all[s] || (snp_tid[s*TID_W+:TID_W] != tid)))
          snp_hit = 1'b1;
      end
    end
  endfunction

  // LS3 REGISTERS
  reg ls3_valid_reg;
  reg ls3_pair_reg;
  reg ls3_part1_reg;
  reg [`LVL_LQ_ID_W-1:0] ls3_lq_id_reg;
  reg [TID_W-1:0] ls3_tid_reg;
  reg [ROB_W-1:0] ls3_rob_reg;
  reg [`LVL_OP_W-1:0] ls3_op_reg;
  reg [`LVL_SIZE_W-1:0] ls3_size_reg;
  reg ls3_unsigned_reg;
  reg [POS_W-1:0] ls3_sq_tail_reg;
  reg [2:0] ls3_offset_reg;
  reg [XLEN-1:0] ls3_va_reg;
  reg [MASK_W-1:0] ls3_mask_reg;
  reg ls3_err_reg;
  reg ls3_first_split_reg;
  reg ls3_lr_mis_reg;
  reg ls3_gnt_reg;
  reg [WORD_W-1:0] ls3_word_reg;
  reg ls3_tlb_hit_reg;
  reg ls3_tlb_miss_reg;
  reg [`LVL_WALK_ID_W-1:0] ls3_walk_id_reg;
  reg ls3_mq_full_reg;
  reg ls3_pf_reg;
  reg ls3_af_reg;
  reg ls3_mmio_reg;
  reg ls3_hit_reg;
  reg ls3_mq_reg;
  reg ls3_fwd_req_reg;
  reg ls3_event_reg;
  reg [XLEN-1:0] ls3_cache_data_reg;
  reg [1:0] ls3_mr_status_reg;
  reg [`LVL_MSHR_ID_W-1:0] ls3_mr_id_reg;
  reg [PCH_W-1:0] ls3_pch_reg;
  reg ls3_trained_reg;
  reg [PGSZ_W-1:0] ls3_pgsz_reg;
  reg [`LVL_WAYS-1:0] ls3_bad_reg;
  reg [`LVL_WAY_W-1:0] ls3_way_reg;
  reg ls3_dirty_reg;
  reg [HALVES-1:0] ls3_corrected_reg;
  reg [HALVES-1:0] ls3_uncorrectable_reg;
  reg [HALVES-1:0] ls3_poisoned_reg;
  reg [HALVES*SYND_W-1:0] ls3_syndrome_reg;
  reg ls3_mr_tag_bad_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls3_valid_reg <= 1'b0;
    end else begin
      ls3_valid_reg <= s_ls2_alive;
    end
  end

  always @(posedge clk) begin
    ls3_pair_reg          <= s_ls2_pair;
    ls3_part1_reg         <= s_ls2_part1;
    ls3_lq_id_reg         <= s_ls2_lq_id;
    ls3_tid_reg           <= s_ls2_tid;
    ls3_rob_reg           <= s_ls2_rob;
    ls3_op_reg            <= s_ls2_op;
    ls3_size_reg          <= s_ls2_size;
    ls3_unsigned_reg      <= s_ls2_unsigned;
    ls3_sq_tail_reg       <= s_ls2_sq_tail;
    ls3_offset_reg        <= s_ls2_offset;
    ls3_va_reg            <= s_ls2_va;
    ls3_mask_reg          <= s_ls2_mask;
    ls3_err_reg           <= s_ls2_err;
    ls3_first_split_reg   <= s_ls2_first_split;
    ls3_lr_mis_reg        <= s_ls2_lr_mis;
    ls3_gnt_reg           <= s_ls2_gnt;
    ls3_word_reg          <= s_ls2_word;
    ls3_tlb_hit_reg       <= s_ls2_tlb_hit;
    ls3_tlb_miss_reg      <= s_ls2_tlb_miss;
    ls3_walk_id_reg       <= s_ls2_walk_id;
    ls3_mq_full_reg       <= s_ls2_mq_full;
    ls3_pf_reg            <= s_ls2_pf;
    ls3_af_reg            <= s_ls2_af;
    ls3_mmio_reg          <= s_ls2_mmio;
    ls3_hit_reg           <= s_ls2_hit;
    ls3_mq_reg            <= s_ls2_mq;
    ls3_fwd_req_reg       <= s_ls2_wants_data;
    ls3_event_reg         <= s_ls2_event;
    ls3_cache_data_reg    <= s_dcr_data;
    ls3_mr_status_reg     <= s_mr_status;
    ls3_mr_id_reg         <= s_mr_id;
    ls3_pch_reg           <= s_ls2_pch;
    ls3_trained_reg       <= s_ls2_trained;
    ls3_pgsz_reg          <= s_ls2_pgsz;
    ls3_bad_reg           <= s_ls2_bad;
    ls3_way_reg           <= s_ls2_way;
    ls3_dirty_reg         <= s_ls2_dirty;
    ls3_corrected_reg     <= s_dcr_corrected;
    ls3_uncorrectable_reg <= s_dcr_uncorrectable;
    ls3_poisoned_reg      <= s_dcr_poisoned;
    ls3_syndrome_reg      <= s_dcr_syndrome;
    ls3_mr_tag_bad_reg    <= s_mr_tag_bad;
  end

  wire ls3_alive = ls3_valid_reg && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, ls3_tid_reg, ls3_rob_reg
  );
  assign m_res_busy = ls3_valid_reg;

  // EVENTS OF THE LS3 CYCLE
  wire [WORD_W-1:0] ls3_word = ls3_word_reg;
  wire [LINE_W-1:0] ls3_line = ls3_word_reg[WORD_W-1:3];
  wire ls3_event = ls3_event_reg || chk_hit(
      s_chk_valid,
      s_chk_tid,
      s_chk_sq_pos,
      s_chk_word,
      s_chk_mask,
      ls3_tid_reg,
      ls3_sq_tail_reg,
      ls3_word,
      ls3_mask_reg
  ) || snp_hit(
      s_snp_valid, s_snp_line, s_snp_tid, s_snp_all, ls3_tid_reg, ls3_line
  );

  // WAKE HISTORY
  // A wait is recorded at the end of LS3 and the LQ sees wake events only
  // from then on, so the events of the cycles LS0 to LS3 are kept here.
  reg [4*HISTORY-1:0] wk_hist_valid_reg;
  reg [4*HISTORY*KIND_W-1:0] wk_hist_kind_reg;
  reg [4*HISTORY*WID_W-1:0] wk_hist_id_reg;
  reg [4*HISTORY-1:0] wk_hist_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      wk_hist_valid_reg <= {4 * HISTORY{1'b0}};
    end else begin
      wk_hist_valid_reg <= {wk_hist_valid_reg[4*(HISTORY-1)-1:0], s_wk_valid};
    end
  end

  always @(posedge clk) begin
    wk_hist_kind_reg <= {wk_hist_kind_reg[4*(HISTORY-1)*KIND_W-1:0], s_wk_kind};
    wk_hist_id_reg   <= {wk_hist_id_reg[4*(HISTORY-1)*WID_W-1:0], s_wk_id};
    wk_hist_err_reg  <= {wk_hist_err_reg[4*(HISTORY-1)-1:0], s_wk_err};
  end

  wire [4*(HISTORY+1)-1:0] wk_all_valid = {wk_hist_valid_reg, s_wk_valid};
  wire [4*(HISTORY+1)*KIND_W-1:0] wk_all_kind = {wk_hist_kind_reg, s_wk_kind};
  wire [4*(HISTORY+1)*WID_W-1:0] wk_all_id = {wk_hist_id_reg, s_wk_id};
  wire [4*(HISTORY+1)-1:0] wk_all_err = {wk_hist_err_reg, s_wk_err};

  // FAILED FILL
  // The events count from LS1 on for a load that attached, because a load
  // that joins a fill in F1 meets the fill's event in its own LS1, and from
  // LS2 on for one that allocated.
  function automatic fill_failed;
    input [`LVL_MSHR_ID_W-1:0] mshr_id;
    input attached;
    input [4*(HISTORY+1)-1:0] ev_valid;
    input [4*(HISTORY+1)*KIND_W-1:0] ev_kind;
    input [4*(HISTORY+1)*WID_W-1:0] ev_id;
    input [4*(HISTORY+1)-1:0] ev_err;
    integer e;
    begin
      fill_failed = 1'b0;
      for (e = 0; e < 4 * HISTORY; e = e + 1) begin
        if (ev_valid[e] && ev_err[e] && (e < LATE_EVENTS || attached) &&
            ev_kind[e*KIND_W+:KIND_W] == `LVL_WAKE_FILL &&
            ev_id[e*WID_W+:WID_W] == {{(WID_W - `LVL_MSHR_ID_W) {1'b0}}, mshr_id})
          fill_failed = 1'b1;
      end
    end
  endfunction

  wire ls3_fill_failed = fill_failed(
      ls3_mr_id_reg,
      ls3_mr_status_reg == MR_ATTACH,
      wk_all_valid,
      wk_all_kind,
      wk_all_id,
      wk_all_err
  );

  // OWN PART STATUS
  wire own_exc;
  wire [EXC_W-1:0] own_cause;
  wire own_tlb;
  wire own_ok;
  wire own_fwd;
  wire [WAIT_W-1:0] own_wait;
  wire [WID_W-1:0] own_wait_id;

  lvl_ld_pipe_ls3_status #(
      .HISTORY(HISTORY)
  ) u_status (
      .clk                (clk),
      .rst                (rst),
      .s_ls3_valid        (ls3_valid_reg),
      .s_ls3_pair         (ls3_pair_reg),
      .s_ls3_part1        (ls3_part1_reg),
      .s_ls3_op           (ls3_op_reg),
      .s_ls3_mask         (ls3_mask_reg),
      .s_ls3_err          (ls3_err_reg),
      .s_ls3_first_split  (ls3_first_split_reg),
      .s_ls3_lr_mis       (ls3_lr_mis_reg),
      .s_ls3_gnt          (ls3_gnt_reg),
      .s_ls3_tlb_hit      (ls3_tlb_hit_reg),
      .s_ls3_tlb_miss     (ls3_tlb_miss_reg),
      .s_ls3_walk_id      (ls3_walk_id_reg),
      .s_ls3_mq_full      (ls3_mq_full_reg),
      .s_ls3_pf           (ls3_pf_reg),
      .s_ls3_af           (ls3_af_reg),
      .s_ls3_mmio         (ls3_mmio_reg),
      .s_ls3_hit          (ls3_hit_reg),
      .s_ls3_mq           (ls3_mq_reg),
      .s_ls3_fwd_req      (ls3_fwd_req_reg),
      .s_ls3_event        (ls3_event),
      .s_ls3_mr_status    (ls3_mr_status_reg),
      .s_ls3_mr_id        (ls3_mr_id_reg),
      .s_ls3_mr_tag_bad   (ls3_mr_tag_bad_reg),
      .s_ls3_fill_failed  (ls3_fill_failed),
      .s_ls3_bad          (ls3_bad_reg),
      .s_ls3_way          (ls3_way_reg),
      .s_ls3_set          (ls3_va_reg[11:6]),
      .s_ls3_bank         (ls3_va_reg[5:3]),
      .s_ls3_dirty        (ls3_dirty_reg),
      .s_ls3_corrected    (ls3_corrected_reg),
      .s_ls3_uncorrectable(ls3_uncorrectable_reg),
      .s_ls3_poisoned     (ls3_poisoned_reg),
      .s_ls3_syndrome     (ls3_syndrome_reg),
      .s_fwdr_hit         (s_fwdr_hit),
      .s_fwdr_mask        (s_fwdr_mask),
      .s_fwdr_wait_data   (s_fwdr_wait_data),
      .s_fwdr_wait_drain  (s_fwdr_wait_drain),
      .s_fwdr_pred_wait   (s_fwdr_pred_wait),
      .s_fwdr_wait_pos    (s_fwdr_wait_pos),
      .s_wk_valid         (wk_all_valid),
      .s_wk_kind          (wk_all_kind),
      .s_wk_id            (wk_all_id),
      .s_ras_end          (s_ras_end),
      .m_own_exc          (own_exc),
      .m_own_cause        (own_cause),
      .m_own_tlb          (own_tlb),
      .m_own_ok           (own_ok),
      .m_own_fwd          (own_fwd),
      .m_own_wait         (own_wait),
      .m_own_wait_id      (own_wait_id),
      .m_lde_valid        (m_lde_valid),
      .m_lde_uncorrectable(m_lde_uncorrectable),
      .m_lde_syndrome     (m_lde_syndrome),
      .m_lde_set          (m_lde_set),
      .m_lde_way          (m_lde_way),
      .m_lde_bank         (m_lde_bank),
      .m_ltr_valid        (m_ltr_valid),
      .m_ltr_set          (m_ltr_set),
      .m_ltr_ways         (m_ltr_ways)
  );

  // Store lanes replace cache lanes. The mask names the selected store's lanes whatever the
  // outcome, which is safe because a load that returns data with a store selected has taken a
  // whole or a partial cover, and it keeps the outcome flags off the data path.
  reg [XLEN-1:0] ls3_own_data;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < MASK_W; lane = lane + 1) begin
      ls3_own_data[lane*8+:8] = s_fwdr_mask[lane] ? s_fwdr_data[lane*8+:8] :
          ls3_cache_data_reg[lane*8+:8];
    end
  end

  // TWO FORWARDING STORES
  // A misaligned load whose two parts both take bytes of older stores has two forwarding
  // candidates, and the younger writes none of the other's bytes, so the load waits until the
  // younger drains. One split store seen by both parts already waits in the forwarding check.
  wire own_took = s_fwdr_mask != {MASK_W{1'b0}};
  wire pair_two_stores = ls3_pair_reg && own_took && s_pr_fwd;
  wire pr_pos_younger = (s_pr_fwd_pos[POS_W-1] == s_fwdr_pos[POS_W-1]) ?
      (s_pr_fwd_pos[POS_W-2:0] > s_fwdr_pos[POS_W-2:0]) :
      (s_pr_fwd_pos[POS_W-2:0] < s_fwdr_pos[POS_W-2:0]);
  wire [POS_W-1:0] pair_drain_pos = pr_pos_younger ? s_pr_fwd_pos : s_fwdr_pos;

  // PAIR EXCHANGE
  assign m_pr_valid = ls3_alive && ls3_pair_reg;
  assign m_pr_data = ls3_own_data;
  assign m_pr_exc = own_exc;
  assign m_pr_tlb = own_tlb;
  assign m_pr_wait = own_wait;
  assign m_pr_wait_id = own_wait_id;
  assign m_pr_cause = own_cause;
  assign m_pr_tval = ls3_va_reg;
  assign m_pr_fwd = own_took;
  assign m_pr_fwd_pos = s_fwdr_pos;

  // Part 0 reports its part as done only when the whole load is, because part 1 then names its
  // forwarding store to the LQ.
  assign m_pr_ok = own_ok && !(!IS_PIPE1 && pair_two_stores);

  // LOAD OUTCOME
  // Pipe 0 decides for a pair. Part 0 faults and TLB waits come first so
  // that the lower address reports its exception.
  wire ls3_merge = ls3_pair_reg && !IS_PIPE1;

  // The LQ must know which part a miss wait belongs to, because a failed fill
  // faults with that part's VA. Bit MSHR_ID_W of the wait ID names part 1.
  wire [WID_W-1:0] pr_wait_id = (s_pr_wait == `LVL_WAIT_MISS) ?
      (s_pr_wait_id | MISS_PART1) : s_pr_wait_id;

  reg out_done;
  reg out_exc;
  reg [EXC_W-1:0] out_cause;
  reg [XLEN-1:0] out_tval;
  reg [WAIT_W-1:0] out_wait;
  reg [WID_W-1:0] out_wait_id;
  reg out_fill_wait;
  reg out_wait_done;

  // Kinds of the two waits that the outcome can take, decoded before the
  // choice so that the pair's late wait passes only the select.
  wire own_fill_wait = (own_wait == `LVL_WAIT_MISS) || (own_wait == `LVL_WAIT_MSHR_FULL);
  wire pr_fill_wait = (s_pr_wait == `LVL_WAIT_MISS) || (s_pr_wait == `LVL_WAIT_MSHR_FULL);

  always @(*) begin
    out_done = 1'b0;
    out_exc = 1'b0;
    out_cause = own_cause;
    out_tval = ls3_va_reg;
    out_wait = own_wait;
    out_wait_id = own_wait_id;
    out_fill_wait = own_fill_wait;
    out_wait_done = own_wait == `LVL_WAIT_DONE;
    if (own_exc) begin
      out_done = 1'b1;
      out_exc  = 1'b1;
    end else if (ls3_merge && !s_pr_valid) begin
      out_wait      = `LVL_WAIT_NONE;
      out_wait_id   = {WID_W{1'b0}};
      out_fill_wait = 1'b0;
      out_wait_done = 1'b0;
    end else if (ls3_merge && !own_tlb && s_pr_exc) begin
      out_done  = 1'b1;
      out_exc   = 1'b1;
      out_cause = s_pr_cause;
      out_tval  = s_pr_tval;
    end else if (ls3_merge && !own_tlb && s_pr_tlb) begin
      out_wait      = s_pr_wait;
      out_wait_id   = pr_wait_id;
      out_fill_wait = pr_fill_wait;
      out_wait_done = s_pr_wait == `LVL_WAIT_DONE;
    end else if (!own_ok) begin
      out_done = 1'b0;
    end else if (ls3_merge && !s_pr_ok) begin
      out_wait      = s_pr_wait;
      out_wait_id   = pr_wait_id;
      out_fill_wait = pr_fill_wait;
      out_wait_done = s_pr_wait == `LVL_WAIT_DONE;
    end else if (ls3_merge && pair_two_stores) begin
      out_wait      = `LVL_WAIT_ST_DRAIN;
      out_wait_id   = pair_drain_pos;
      out_fill_wait = 1'b0;
      out_wait_done = 1'b0;
    end else begin
      out_done = 1'b1;
    end
    if (out_done) begin
      out_wait      = `LVL_WAIT_DONE;
      out_wait_id   = {WID_W{1'b0}};
      out_fill_wait = 1'b0;
      out_wait_done = 1'b1;
    end
  end

  wire ls3_decides = ls3_alive && !ls3_part1_reg;
  wire ls3_result = ls3_decides && out_done;

  // LQ STATUS
  // Part 1 of a pair reports only its forwarding source, and only when both
  // parts perform.
  assign m_lqu_valid = ls3_decides;
  assign m_lqu_lq_id = ls3_lq_id_reg;
  assign m_lqu_wait = out_wait;
  assign m_lqu_wait_id = out_wait_id;
  assign m_lqu_fwd_valid = ls3_part1_reg ? (own_fwd && s_pr_ok) : (own_fwd && out_done && !out_exc);
  assign m_lqu_fwd_pos = s_fwdr_pos;
  assign m_lqu_exc = out_exc;
  assign m_lqu_fwd_only = ls3_alive && ls3_part1_reg;

  // MISS WATCH
  // The LQ records one wait for a pair, so a miss of the other part would be
  // forgotten and its failed fill never seen. Either part's miss is reported
  // here apart from the outcome chain, part 1's first, and a watch that equals
  // the recorded wait is harmless. Only pipe 0 decides a pair, so pipe 1 ties
  // its watch outputs to zero.
  generate
    if (IS_PIPE1) begin : g_no_watch
      assign m_lqu_watch_valid = 1'b0;
      assign m_lqu_watch_id = {WID_W{1'b0}};
    end else begin : g_watch
      wire own_miss = own_wait == `LVL_WAIT_MISS;
      wire pr_miss = s_pr_wait == `LVL_WAIT_MISS;

      assign m_lqu_watch_valid = ls3_decides && ls3_merge && s_pr_valid && (own_miss || pr_miss);
      assign m_lqu_watch_id = pr_miss ? pr_wait_id : own_wait_id;
    end
  endgenerate

  // RESULT
  assign m_res_valid = ls3_result;
  assign m_res_tid = ls3_tid_reg;
  assign m_res_rob = ls3_rob_reg;
  assign m_res_data = s_mrg_data;
  assign m_res_exc = out_exc;
  assign m_res_cause = out_cause;
  assign m_res_tval = out_tval;

  // MERGE OF THE PARTS
  assign m_mrg_offset = ls3_offset_reg;
  assign m_mrg_size = ls3_size_reg;
  assign m_mrg_unsigned = ls3_unsigned_reg;
  assign m_mrg_lo = ls3_own_data;
  assign m_mrg_hi = ls3_merge ? s_pr_data : {XLEN{1'b0}};

  // LR RESERVATION
  assign m_lr_valid = ls3_result && !out_exc && (ls3_op_reg == `LVL_OP_LR);
  assign m_lr_tid = ls3_tid_reg;
  assign m_lr_rob = ls3_rob_reg;
  assign m_lr_line = ls3_line;

  // PREFETCH TRAINING
  // A load trains on its first pass that performs or is left waiting for a
  // fill. Pipe 0 decides for a pair, with part 0's address and translation.
  wire fill_wait = out_fill_wait;
  wire performed = out_wait_done && !out_exc;
  wire trains = ls3_decides && !ls3_trained_reg && (ls3_op_reg == `LVL_OP_LOAD) && !ls3_mmio_reg &&
      (performed || fill_wait);

  assign m_lqu_trained = ls3_trained_reg || trains;

  always @(posedge clk) begin
    if (rst) begin
      m_pft_valid <= 1'b0;
    end else begin
      m_pft_valid <= trains;
    end
  end

  always @(posedge clk) begin
    m_pft_tid   <= ls3_tid_reg;
    m_pft_pch   <= ls3_pch_reg;
    m_pft_va    <= ls3_va_reg;
    m_pft_page  <= ls3_word_reg[WORD_W-1:`LVL_PAGE_OFF_W-3];
    m_pft_pgsz  <= ls3_pgsz_reg;
    m_pft_alloc <= ls3_mq_reg && (ls3_mr_status_reg == MR_ALLOC);
  end

  // REPLAY AT t+4
  always @(posedge clk) begin
    if (rst) begin
      m_rpl_valid <= 1'b0;
      m_rpl_tid   <= {TID_W{1'b0}};
      m_rpl_rob   <= {ROB_W{1'b0}};
    end else begin
      m_rpl_valid <= ls3_decides && !out_done;
      m_rpl_tid   <= ls3_tid_reg;
      m_rpl_rob   <= ls3_rob_reg;
    end
  end

endmodule
