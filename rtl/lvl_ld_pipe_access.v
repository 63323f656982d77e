// Load pipe LS0 to LS2 with its AGU, request ports and event compare.
`include "lvl_defs.vh"

module lvl_ld_pipe_access #(
    parameter PIPE = 0
) (
    input wire clk,
    input wire rst,

    // CORE ISSUE
    input wire                    s_ld_valid,
    input wire [`LVL_LQ_ID_W-1:0] s_ld_lq_id,
    input wire [   `LVL_XLEN-1:0] s_ld_base,
    input wire [  `LVL_OFF_W-1:0] s_ld_offset,

    // LQ READ FOR A CORE ISSUE
    output wire [ `LVL_LQ_ID_W-1:0] m_rd_lq_id,
    input  wire [   `LVL_TID_W-1:0] s_rd_tid,
    input  wire [   `LVL_ROB_W-1:0] s_rd_rob,
    input  wire [    `LVL_OP_W-1:0] s_rd_op,
    input  wire [  `LVL_SIZE_W-1:0] s_rd_size,
    input  wire                     s_rd_unsigned,
    input  wire [`LVL_SQ_POS_W-1:0] s_rd_sq_tail,
    input  wire                     s_rd_pred_valid,
    input  wire [`LVL_SQ_POS_W-1:0] s_rd_pred_pos,
    input  wire                     s_rd_err,
    input  wire [   `LVL_PCH_W-1:0] s_rd_pch,

    // LQ REPLAY
    input wire                     s_rp_valid,
    input wire [ `LVL_LQ_ID_W-1:0] s_rp_lq_id,
    input wire [    `LVL_XLEN-1:0] s_rp_va,
    input wire                     s_rp_pair,
    input wire [   `LVL_TID_W-1:0] s_rp_tid,
    input wire [   `LVL_ROB_W-1:0] s_rp_rob,
    input wire [    `LVL_OP_W-1:0] s_rp_op,
    input wire [  `LVL_SIZE_W-1:0] s_rp_size,
    input wire                     s_rp_unsigned,
    input wire [`LVL_SQ_POS_W-1:0] s_rp_sq_tail,
    input wire                     s_rp_pred_valid,
    input wire [`LVL_SQ_POS_W-1:0] s_rp_pred_pos,
    input wire                     s_rp_err,
    input wire [   `LVL_PCH_W-1:0] s_rp_pch,
    input wire                     s_rp_trained,

    // DTLB
    output wire                      m_tlbq_valid,
    output wire [    `LVL_TID_W-1:0] m_tlbq_tid,
    output wire [     `LVL_XLEN-1:0] m_tlbq_base,
    output wire [    `LVL_OFF_W-1:0] m_tlbq_offset,
    output wire [     `LVL_XLEN-1:0] m_tlbq_va,
    output wire                      m_tlbq_store,
    output wire                      m_tlbq_kill,
    input  wire                      s_tlbr_hit,
    input  wire [     `LVL_PA_W-1:0] s_tlbr_pa,
    input  wire                      s_tlbr_miss,
    input  wire [`LVL_WALK_ID_W-1:0] s_tlbr_walk_id,
    input  wire                      s_tlbr_mq_full,
    input  wire                      s_tlbr_pf,
    input  wire                      s_tlbr_af,
    input  wire [   `LVL_PGSZ_W-1:0] s_tlbr_pgsz,

    // SQ FORWARDING
    output wire                        m_fwdq_valid,
    output wire [      `LVL_TID_W-1:0] m_fwdq_tid,
    output wire [`LVL_VADDR_IDX_W-1:0] m_fwdq_idx,
    output wire [     `LVL_MASK_W-1:0] m_fwdq_mask,
    output wire [   `LVL_SQ_POS_W-1:0] m_fwdq_tail,
    output wire                        m_fwdq_pred_valid,
    output wire [   `LVL_SQ_POS_W-1:0] m_fwdq_pred_pos,
    output wire [      `LVL_TAG_W-1:0] m_fwdq_pa_hi,
    output wire                        m_fwdq_kill,

    // L1D
    output wire m_dcq_valid,
    output wire [`LVL_SET_W-1:0] m_dcq_set,
    output wire [`LVL_BANK_W-1:0] m_dcq_bank,
    output wire [1:0] m_dcq_halves,
    output wire [`LVL_VADDR_IDX_W-1:0] m_dcq_word_va,
    output wire [`LVL_TAG_W-1:0] m_dcq_tag,
    input wire s_dcr_gnt,
    input wire s_dcr_hit,
    input wire s_dcr_rpl,
    input wire [`LVL_WAYS-1:0] s_dcr_bad,  // LS1, ways of the set with bad parity
    input wire [`LVL_WAY_W-1:0] s_dcr_way,  // LS1
    input wire s_dcr_dirty,  // LS1

    // MISS REQUEST
    output wire                    m_mq_valid,
    output wire [ `LVL_LINE_W-1:0] m_mq_line,
    output wire [  `LVL_SET_W-1:0] m_mq_set,
    output wire [`LVL_LQ_ID_W-1:0] m_mq_lq_id,
    output wire [  `LVL_TID_W-1:0] m_mq_tid,

    // LQ WRITES
    output wire                    m_lqw_valid,
    output wire [`LVL_LQ_ID_W-1:0] m_lqw_lq_id,
    output wire                    m_lqw_part,
    output wire [ `LVL_WORD_W-1:0] m_lqw_word,
    output wire [ `LVL_MASK_W-1:0] m_lqw_mask,
    output wire [   `LVL_XLEN-1:0] m_lqw_va,

    // WAKEUP
    output reg                  m_swk_valid,
    output reg [`LVL_TID_W-1:0] m_swk_tid,
    output reg [`LVL_ROB_W-1:0] m_swk_rob,

    // EVENTS
    input wire                     s_chk_valid,
    input wire [   `LVL_TID_W-1:0] s_chk_tid,
    input wire [`LVL_SQ_POS_W-1:0] s_chk_sq_pos,
    input wire [  `LVL_WORD_W-1:0] s_chk_word,
    input wire [  `LVL_MASK_W-1:0] s_chk_mask,
    input wire [              2:0] s_snp_valid,
    input wire [3*`LVL_LINE_W-1:0] s_snp_line,
    input wire [ 3*`LVL_TID_W-1:0] s_snp_tid,
    input wire [              2:0] s_snp_all,
    input wire                     s_flush_valid,
    input wire [   `LVL_TID_W-1:0] s_flush_tid,
    input wire [   `LVL_ROB_W-1:0] s_flush_rob,

    // MMIO REGIONS
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_base,
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_mask,
    input wire [            1:0] s_csr_mmio_en,

    // SPLIT DETECTION
    output wire [            2:0] m_req_offset,
    output wire [`LVL_SIZE_W-1:0] m_req_size,
    input  wire [`LVL_MASK_W-1:0] s_req_mask_lo,
    input  wire [`LVL_MASK_W-1:0] s_req_mask_hi,
    input  wire                   s_req_cross,
    input  wire                   s_req_unaligned,

    // LS2 STAGE
    output wire                      m_ls2_alive,
    output wire                      m_ls2_pair,
    output wire                      m_ls2_part1,
    output wire [  `LVL_LQ_ID_W-1:0] m_ls2_lq_id,
    output wire [    `LVL_TID_W-1:0] m_ls2_tid,
    output wire [    `LVL_ROB_W-1:0] m_ls2_rob,
    output wire [     `LVL_OP_W-1:0] m_ls2_op,
    output wire [   `LVL_SIZE_W-1:0] m_ls2_size,
    output wire                      m_ls2_unsigned,
    output wire [ `LVL_SQ_POS_W-1:0] m_ls2_sq_tail,
    output wire [               2:0] m_ls2_offset,
    output wire [     `LVL_XLEN-1:0] m_ls2_va,
    output wire [   `LVL_MASK_W-1:0] m_ls2_mask,
    output wire                      m_ls2_err,
    output wire                      m_ls2_first_split,
    output wire                      m_ls2_lr_mis,
    output wire                      m_ls2_gnt,
    output wire                      m_ls2_tlb_hit,
    output wire                      m_ls2_tlb_miss,
    output wire [`LVL_WALK_ID_W-1:0] m_ls2_walk_id,
    output wire                      m_ls2_mq_full,
    output wire                      m_ls2_pf,
    output wire                      m_ls2_af,
    output wire                      m_ls2_mmio,
    output wire                      m_ls2_hit,
    output wire                      m_ls2_mq,
    output wire [   `LVL_WORD_W-1:0] m_ls2_word,
    output wire                      m_ls2_wants_data,
    output wire                      m_ls2_event,
    output wire [    `LVL_PCH_W-1:0] m_ls2_pch,
    output wire                      m_ls2_trained,
    output wire [   `LVL_PGSZ_W-1:0] m_ls2_pgsz,
    output wire [     `LVL_WAYS-1:0] m_ls2_bad,
    output wire [    `LVL_WAY_W-1:0] m_ls2_way,
    output wire                      m_ls2_dirty
);

  localparam XLEN = `LVL_XLEN;
  localparam PA_W = `LVL_PA_W;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam IDX_W = `LVL_SQ_ID_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam PGSZ_W = `LVL_PGSZ_W;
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

  // LS0

  wire from_rp = s_rp_valid;
  wire ls0_valid = s_rp_valid | s_ld_valid;
  wire ls0_pair = s_rp_valid & s_rp_pair;
  wire ls0_part1 = ls0_pair & IS_PIPE1;

  wire [`LVL_LQ_ID_W-1:0] ls0_lq_id = from_rp ? s_rp_lq_id : s_ld_lq_id;
  wire [TID_W-1:0] ls0_tid = from_rp ? s_rp_tid : s_rd_tid;
  wire [ROB_W-1:0] ls0_rob = from_rp ? s_rp_rob : s_rd_rob;
  wire [`LVL_OP_W-1:0] ls0_op = from_rp ? s_rp_op : s_rd_op;
  wire [`LVL_SIZE_W-1:0] ls0_size = from_rp ? s_rp_size : s_rd_size;
  wire ls0_unsigned = from_rp ? s_rp_unsigned : s_rd_unsigned;
  wire [POS_W-1:0] ls0_sq_tail = from_rp ? s_rp_sq_tail : s_rd_sq_tail;
  wire ls0_pred_valid = from_rp ? s_rp_pred_valid : s_rd_pred_valid;
  wire [POS_W-1:0] ls0_pred_pos = from_rp ? s_rp_pred_pos : s_rd_pred_pos;
  wire ls0_err = from_rp ? s_rp_err : s_rd_err;

  // Training fields select on the core issue, because the replay valid
  // already drives the worst path of the design into the LS1 address.
  wire [PCH_W-1:0] ls0_pch = s_ld_valid ? s_rd_pch : s_rp_pch;
  wire ls0_trained = !s_ld_valid && s_rp_trained;

  assign m_rd_lq_id = s_ld_lq_id;

  // AGU
  // Part 1 of a pair starts at the next 8-byte word, given to the DTLB as an
  // aligned base plus 8 so that its sum-addressed match stays unchanged.
  wire [XLEN-1:0] agu_base = !from_rp ? s_ld_base :
      ls0_part1 ? {s_rp_va[XLEN-1:3], 3'b000} : s_rp_va;
  wire [`LVL_OFF_W-1:0] agu_offset = !from_rp ? s_ld_offset : ls0_part1 ? 12'd8 : 12'd0;
  wire [XLEN-1:0] ls0_va = agu_base + {{(XLEN - `LVL_OFF_W) {agu_offset[`LVL_OFF_W-1]}}, agu_offset};
  wire [2:0] ls0_offset = from_rp ? s_rp_va[2:0] : ls0_va[2:0];

  // SPLIT DETECTION
  assign m_req_offset = ls0_offset;
  assign m_req_size   = ls0_size;

  wire [MASK_W-1:0] ls0_mask = ls0_part1 ? s_req_mask_hi : s_req_mask_lo;
  wire ls0_is_lr = (ls0_op == `LVL_OP_LR);
  wire ls0_first_split = !ls0_pair && s_req_cross && !ls0_is_lr;
  wire ls0_lr_mis = ls0_is_lr && s_req_unaligned;
  wire ls0_need_mem = ls0_valid && !ls0_err && !ls0_first_split && !ls0_lr_mis;

  // REQUESTS
  assign m_tlbq_valid = ls0_need_mem;
  assign m_tlbq_tid = ls0_tid;
  assign m_tlbq_base = agu_base;
  assign m_tlbq_offset = agu_offset;

  assign m_fwdq_valid = ls0_need_mem;
  assign m_fwdq_tid = ls0_tid;
  assign m_fwdq_idx = ls0_va[11:3];
  assign m_fwdq_mask = ls0_mask;
  assign m_fwdq_tail = ls0_sq_tail;
  assign m_fwdq_pred_valid = ls0_pred_valid;
  assign m_fwdq_pred_pos = ls0_pred_pos;

  assign m_dcq_valid = ls0_need_mem;
  assign m_dcq_set = ls0_va[11:6];
  assign m_dcq_bank = ls0_va[5:3];
  assign m_dcq_halves = {|ls0_mask[7:4], |ls0_mask[3:0]};
  assign m_dcq_word_va = ls0_va[11:3];

  // LS1

  reg ls1_valid_reg;
  reg ls1_req_reg;  // requests went out in LS0
  reg ls1_pair_reg;
  reg ls1_part1_reg;
  reg [`LVL_LQ_ID_W-1:0] ls1_lq_id_reg;
  reg [TID_W-1:0] ls1_tid_reg;
  reg [ROB_W-1:0] ls1_rob_reg;
  reg [`LVL_OP_W-1:0] ls1_op_reg;
  reg [`LVL_SIZE_W-1:0] ls1_size_reg;
  reg ls1_unsigned_reg;
  reg [POS_W-1:0] ls1_sq_tail_reg;
  reg [2:0] ls1_offset_reg;
  reg [XLEN-1:0] ls1_va_reg;
  reg [MASK_W-1:0] ls1_mask_reg;
  reg ls1_err_reg;
  reg ls1_first_split_reg;
  reg ls1_lr_mis_reg;
  reg ls1_need_mem_reg;
  reg ls1_gnt_reg;
  reg [PCH_W-1:0] ls1_pch_reg;
  reg ls1_trained_reg;

  wire ls0_alive = ls0_valid && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, ls0_tid, ls0_rob
  );

  always @(posedge clk) begin
    if (rst) begin
      ls1_valid_reg <= 1'b0;
      ls1_req_reg   <= 1'b0;
    end else begin
      ls1_valid_reg <= ls0_alive;
      ls1_req_reg   <= ls0_need_mem;
    end
  end

  always @(posedge clk) begin
    ls1_pair_reg        <= ls0_pair;
    ls1_part1_reg       <= ls0_part1;
    ls1_lq_id_reg       <= ls0_lq_id;
    ls1_tid_reg         <= ls0_tid;
    ls1_rob_reg         <= ls0_rob;
    ls1_op_reg          <= ls0_op;
    ls1_size_reg        <= ls0_size;
    ls1_unsigned_reg    <= ls0_unsigned && (ls0_op == `LVL_OP_LOAD);
    ls1_sq_tail_reg     <= ls0_sq_tail;
    ls1_offset_reg      <= ls0_offset;
    ls1_va_reg          <= ls0_va;
    ls1_mask_reg        <= ls0_mask;
    ls1_err_reg         <= ls0_err;
    ls1_first_split_reg <= ls0_first_split;
    ls1_lr_mis_reg      <= ls0_lr_mis;
    ls1_need_mem_reg    <= ls0_need_mem;
    ls1_gnt_reg         <= ls0_need_mem && s_dcr_gnt;
    ls1_pch_reg         <= ls0_pch;
    ls1_trained_reg     <= ls0_trained;
  end

  wire ls1_alive = ls1_valid_reg && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, ls1_tid_reg, ls1_rob_reg
  );

  // TRANSLATION
  assign m_tlbq_va = ls1_va_reg;
  assign m_tlbq_store = 1'b0;
  assign m_tlbq_kill = ls1_req_reg && !ls1_alive;

  wire [PA_W-1:0] ls1_pa = s_tlbr_pa;
  assign m_dcq_tag = ls1_pa[PA_W-1:12];

  // MMIO REGIONS
  wire [1:0] region_hit;
  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_region
      wire [PA_W-1:0] base = s_csr_mmio_base[r*PA_W+:PA_W];
      wire [PA_W-1:0] mask = s_csr_mmio_mask[r*PA_W+:PA_W];
      assign region_hit[r] = s_csr_mmio_en[r] && ~|((ls1_pa ^ base) & mask);
    end
  endgenerate
  wire ls1_mmio = |region_hit;

  // CACHE HIT
  // A word shared with pipe 0 was read with pipe 0's way, so a hit in another
  // way has the wrong data. The load then replays without a miss request.
  wire ls1_hit = s_dcr_hit && !s_dcr_rpl;

  // MISS REQUEST
  wire ls1_translated = s_tlbr_hit && !s_tlbr_pf && !s_tlbr_af;
  wire ls1_mq = ls1_alive && ls1_need_mem_reg && ls1_gnt_reg && ls1_translated && !ls1_mmio &&
      !s_dcr_hit;

  assign m_mq_valid = ls1_mq;
  assign m_mq_line = ls1_pa[PA_W-1:6];
  assign m_mq_set = ls1_pa[11:6];
  assign m_mq_lq_id = ls1_lq_id_reg;
  assign m_mq_tid = ls1_tid_reg;

  // LQ ADDRESS WRITE
  assign m_lqw_valid = ls1_alive;
  assign m_lqw_lq_id = ls1_lq_id_reg;
  assign m_lqw_part = ls1_part1_reg;
  assign m_lqw_word = ls1_pa[PA_W-1:3];
  // A pass without a translation writes an empty mask, so the LQ keeps no PA
  assign m_lqw_mask = (ls1_req_reg && s_tlbr_hit) ? ls1_mask_reg : {MASK_W{1'b0}};
  assign m_lqw_va = ls1_va_reg;

  // LS2

  reg ls2_valid_reg;
  reg ls2_pair_reg;
  reg ls2_part1_reg;
  reg [`LVL_LQ_ID_W-1:0] ls2_lq_id_reg;
  reg [TID_W-1:0] ls2_tid_reg;
  reg [ROB_W-1:0] ls2_rob_reg;
  reg [`LVL_OP_W-1:0] ls2_op_reg;
  reg [`LVL_SIZE_W-1:0] ls2_size_reg;
  reg ls2_unsigned_reg;
  reg [POS_W-1:0] ls2_sq_tail_reg;
  reg [2:0] ls2_offset_reg;
  reg [XLEN-1:0] ls2_va_reg;
  reg [MASK_W-1:0] ls2_mask_reg;
  reg ls2_err_reg;
  reg ls2_first_split_reg;
  reg ls2_lr_mis_reg;
  reg ls2_need_mem_reg;
  reg ls2_gnt_reg;
  reg [WORD_W-1:0] ls2_word_reg;
  reg ls2_tlb_hit_reg;
  reg ls2_tlb_miss_reg;
  reg [`LVL_WALK_ID_W-1:0] ls2_walk_id_reg;
  reg ls2_mq_full_reg;
  reg ls2_pf_reg;
  reg ls2_af_reg;
  reg ls2_mmio_reg;
  reg ls2_hit_reg;
  reg ls2_mq_reg;
  reg ls2_fwd_req_reg;
  reg [PCH_W-1:0] ls2_pch_reg;
  reg ls2_trained_reg;
  reg [PGSZ_W-1:0] ls2_pgsz_reg;
  reg [`LVL_WAYS-1:0] ls2_bad_reg;
  reg [`LVL_WAY_W-1:0] ls2_way_reg;
  reg ls2_dirty_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls2_valid_reg   <= 1'b0;
      ls2_fwd_req_reg <= 1'b0;
      m_swk_valid     <= 1'b0;
    end else begin
      ls2_valid_reg   <= ls1_alive;
      ls2_fwd_req_reg <= ls1_req_reg;
      m_swk_valid     <= ls1_alive && !ls1_part1_reg;
    end
  end

  always @(posedge clk) begin
    ls2_pair_reg        <= ls1_pair_reg;
    ls2_part1_reg       <= ls1_part1_reg;
    ls2_lq_id_reg       <= ls1_lq_id_reg;
    ls2_tid_reg         <= ls1_tid_reg;
    ls2_rob_reg         <= ls1_rob_reg;
    ls2_op_reg          <= ls1_op_reg;
    ls2_size_reg        <= ls1_size_reg;
    ls2_unsigned_reg    <= ls1_unsigned_reg;
    ls2_sq_tail_reg     <= ls1_sq_tail_reg;
    ls2_offset_reg      <= ls1_offset_reg;
    ls2_va_reg          <= ls1_va_reg;
    ls2_mask_reg        <= ls1_mask_reg;
    ls2_err_reg         <= ls1_err_reg;
    ls2_first_split_reg <= ls1_first_split_reg;
    ls2_lr_mis_reg      <= ls1_lr_mis_reg;
    ls2_need_mem_reg    <= ls1_need_mem_reg;
    ls2_gnt_reg         <= ls1_gnt_reg;
    ls2_word_reg        <= ls1_pa[PA_W-1:3];
    ls2_tlb_hit_reg     <= s_tlbr_hit;
    ls2_tlb_miss_reg    <= s_tlbr_miss;
    ls2_walk_id_reg     <= s_tlbr_walk_id;
    ls2_mq_full_reg     <= s_tlbr_mq_full;
    ls2_pf_reg          <= s_tlbr_pf;
    ls2_af_reg          <= s_tlbr_af;
    ls2_mmio_reg        <= ls1_mmio;
    ls2_hit_reg         <= ls1_gnt_reg && ls1_hit;
    ls2_mq_reg          <= ls1_mq;
    ls2_pch_reg         <= ls1_pch_reg;
    ls2_trained_reg     <= ls1_trained_reg;
    ls2_pgsz_reg        <= s_tlbr_pgsz;
    ls2_bad_reg         <= s_dcr_bad;
    ls2_way_reg         <= s_dcr_way;
    ls2_dirty_reg       <= s_dcr_dirty;
    m_swk_tid           <= ls1_tid_reg;
    m_swk_rob           <= ls1_rob_reg;
  end

  wire ls2_alive = ls2_valid_reg && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, ls2_tid_reg, ls2_rob_reg
  );
  wire ls2_translated = ls2_tlb_hit_reg && !ls2_pf_reg && !ls2_af_reg;
  wire ls2_wants_data = ls2_alive && ls2_need_mem_reg && ls2_translated && !ls2_mmio_reg;

  // SQ UPPER ADDRESS
  assign m_fwdq_pa_hi = ls2_word_reg[WORD_W-1:9];
  assign m_fwdq_kill  = ls2_fwd_req_reg && !ls2_wants_data;

  // EVENTS OF THE LS1 CYCLE
  // Events are registered once and compared in LS2 with the registered PA, so
  // the LS1 compare stays off the path from the DTLB PA select.
  reg chk_prev_valid_reg;
  reg [TID_W-1:0] chk_prev_tid_reg;
  reg [POS_W-1:0] chk_prev_pos_reg;
  reg [WORD_W-1:0] chk_prev_word_reg;
  reg [MASK_W-1:0] chk_prev_mask_reg;
  reg [2:0] snp_prev_valid_reg;
  reg [3*LINE_W-1:0] snp_prev_line_reg;
  reg [3*TID_W-1:0] snp_prev_tid_reg;
  reg [2:0] snp_prev_all_reg;

  always @(posedge clk) begin
    if (rst) begin
      chk_prev_valid_reg <= 1'b0;
      snp_prev_valid_reg <= 3'b000;
    end else begin
      chk_prev_valid_reg <= s_chk_valid;
      snp_prev_valid_reg <= s_snp_valid;
    end
  end

  always @(posedge clk) begin
    chk_prev_tid_reg  <= s_chk_tid;
    chk_prev_pos_reg  <= s_chk_sq_pos;
    chk_prev_word_reg <= s_chk_word;
    chk_prev_mask_reg <= s_chk_mask;
    snp_prev_line_reg <= s_snp_line;
    snp_prev_tid_reg  <= s_snp_tid;
    snp_prev_all_reg  <= s_snp_all;
  end

  wire [WORD_W-1:0] ls2_word = ls2_word_reg;
  wire [LINE_W-1:0] ls2_line = ls2_word_reg[WORD_W-1:3];
  wire ls2_event = chk_hit(
      chk_prev_valid_reg,
      chk_prev_tid_reg,
      chk_prev_pos_reg,
      chk_prev_word_reg,
      chk_prev_mask_reg,
      ls2_tid_reg,
      ls2_sq_tail_reg,
      ls2_word,
      ls2_mask_reg
  ) || chk_hit(
      s_chk_valid,
      s_chk_tid,
      s_chk_sq_pos,
      s_chk_word,
      s_chk_mask,
      ls2_tid_reg,
      ls2_sq_tail_reg,
      ls2_word,
      ls2_mask_reg
  ) || snp_hit(
      snp_prev_valid_reg,
      snp_prev_line_reg,
      snp_prev_tid_reg,
      snp_prev_all_reg,
      ls2_tid_reg,
      ls2_line
  ) || snp_hit(
      s_snp_valid, s_snp_line, s_snp_tid, s_snp_all, ls2_tid_reg, ls2_line
  );

  // LS2 STAGE
  assign m_ls2_alive = ls2_alive;
  assign m_ls2_pair = ls2_pair_reg;
  assign m_ls2_part1 = ls2_part1_reg;
  assign m_ls2_lq_id = ls2_lq_id_reg;
  assign m_ls2_tid = ls2_tid_reg;
  assign m_ls2_rob = ls2_rob_reg;
  assign m_ls2_op = ls2_op_reg;
  assign m_ls2_size = ls2_size_reg;
  assign m_ls2_unsigned = ls2_unsigned_reg;
  assign m_ls2_sq_tail = ls2_sq_tail_reg;
  assign m_ls2_offset = ls2_offset_reg;
  assign m_ls2_va = ls2_va_reg;
  assign m_ls2_mask = ls2_mask_reg;
  assign m_ls2_err = ls2_err_reg;
  assign m_ls2_first_split = ls2_first_split_reg;
  assign m_ls2_lr_mis = ls2_lr_mis_reg;
  assign m_ls2_gnt = ls2_gnt_reg;
  assign m_ls2_tlb_hit = ls2_tlb_hit_reg;
  assign m_ls2_tlb_miss = ls2_tlb_miss_reg;
  assign m_ls2_walk_id = ls2_walk_id_reg;
  assign m_ls2_mq_full = ls2_mq_full_reg;
  assign m_ls2_pf = ls2_pf_reg;
  assign m_ls2_af = ls2_af_reg;
  assign m_ls2_mmio = ls2_mmio_reg;
  assign m_ls2_hit = ls2_hit_reg;
  assign m_ls2_mq = ls2_mq_reg;
  assign m_ls2_word = ls2_word;
  assign m_ls2_wants_data = ls2_wants_data;
  assign m_ls2_event = ls2_event;
  assign m_ls2_pch = ls2_pch_reg;
  assign m_ls2_trained = ls2_trained_reg;
  assign m_ls2_pgsz = ls2_pgsz_reg;
  assign m_ls2_bad = ls2_bad_reg;
  assign m_ls2_way = ls2_way_reg;
  assign m_ls2_dirty = ls2_dirty_reg;

endmodule
