// Store queue: per-thread circular partitions, entry state, commit, flush and completion.
`include "lvl_defs.vh"

module lvl_sq #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // dispatch
    input wire [             `LVL_DISP_W-1:0] s_disp_valid,
    input wire [              `LVL_TID_W-1:0] s_disp_tid,
    input wire [   `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input wire [ `LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size,
    input wire [  `LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo,
    input wire [  `LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    input wire [  `LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch,
    // Only the checker reads the allocator's IDs, to compare them with the queue's own tail.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] s_alloc_sq_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [    THREADS*`LVL_SQ_ID_W-1:0] s_alloc_sq_part_base,
    input wire [   THREADS*`LVL_SQ_POS_W-1:0] s_alloc_sq_part_size,
    input wire [   THREADS*`LVL_SQ_POS_W-1:0] s_alloc_sq_part_end,
    input wire [                 THREADS-1:0] s_alloc_sq_part_upd,

    // pointers
    output wire [THREADS*`LVL_SQ_POS_W-1:0] m_sq_head,
    output wire [THREADS*`LVL_SQ_POS_W-1:0] m_sq_tail,
    output wire [THREADS*`LVL_SQ_POS_W-1:0] m_sq_tail_raw, // tail flops, ahead of a restart

    // entry read port for the store-address pipe
    input  wire [ `LVL_SQ_ID_W-1:0] s_sqe_sq_id,
    output wire [   `LVL_TID_W-1:0] m_sqe_tid,
    output wire [`LVL_SQ_POS_W-1:0] m_sqe_pos,
    output wire [    `LVL_OP_W-1:0] m_sqe_op,
    output wire [  `LVL_SIZE_W-1:0] m_sqe_size,
    output wire [   `LVL_PCH_W-1:0] m_sqe_pch,

    // store address, SA2
    input wire                    s_saw_valid,
    input wire [`LVL_SQ_ID_W-1:0] s_saw_sq_id,
    input wire                    s_saw_part,
    input wire [ `LVL_WORD_W-1:0] s_saw_word,
    input wire [ `LVL_MASK_W-1:0] s_saw_mask,
    input wire                    s_saw_mmio,
    input wire                    s_saw_exc,
    input wire [  `LVL_EXC_W-1:0] s_saw_cause,
    input wire [   `LVL_XLEN-1:0] s_saw_tval,
    input wire                    s_saw_last,

    // store data
    input wire                    s_sdw_valid,
    input wire [`LVL_SQ_ID_W-1:0] s_sdw_sq_id,
    input wire [   `LVL_XLEN-1:0] s_sdw_data,

    // commit, flush, turn
    input wire                          s_commit_valid,
    input wire [        `LVL_TID_W-1:0] s_commit_tid,
    input wire [   `LVL_DISP_CNT_W-1:0] s_commit_sq_count,
    input wire                          s_flush_valid,
    input wire [        `LVL_TID_W-1:0] s_flush_tid,
    input wire [        `LVL_ROB_W-1:0] s_flush_rob,
    input wire [           THREADS-1:0] s_turn_valid,
    input wire [THREADS*`LVL_ROB_W-1:0] s_turn_rob,

    // forwarding, both load pipes
    input  wire [                 2-1:0] s_fwdq_valid,
    input  wire [      2*`LVL_TID_W-1:0] s_fwdq_tid,
    input  wire [2*`LVL_VADDR_IDX_W-1:0] s_fwdq_idx,
    input  wire [     2*`LVL_MASK_W-1:0] s_fwdq_mask,
    input  wire [   2*`LVL_SQ_POS_W-1:0] s_fwdq_tail,
    input  wire [                 2-1:0] s_fwdq_pred_valid,
    input  wire [   2*`LVL_SQ_POS_W-1:0] s_fwdq_pred_pos,
    input  wire [      2*`LVL_TAG_W-1:0] s_fwdq_pa_hi,
    input  wire [                 2-1:0] s_fwdq_kill,
    output wire [                 2-1:0] m_fwdr_hit,
    output wire [       2*`LVL_XLEN-1:0] m_fwdr_data,
    output wire [     2*`LVL_MASK_W-1:0] m_fwdr_mask,
    output wire [   2*`LVL_SQ_POS_W-1:0] m_fwdr_pos,
    output wire [                 2-1:0] m_fwdr_wait_data,
    output wire [                 2-1:0] m_fwdr_wait_drain,
    output wire [                 2-1:0] m_fwdr_pred_wait,
    output wire [   2*`LVL_SQ_POS_W-1:0] m_fwdr_wait_pos,

    // store completion
    output wire                  m_stdone_valid,
    output wire [`LVL_TID_W-1:0] m_stdone_tid,
    output wire [`LVL_ROB_W-1:0] m_stdone_rob,
    output wire                  m_stdone_exc,
    output wire [`LVL_EXC_W-1:0] m_stdone_cause,
    output wire [ `LVL_XLEN-1:0] m_stdone_tval,

    // third tag copy, drain slot
    output wire                             m_t3q_valid,
    output wire [           `LVL_SET_W-1:0] m_t3q_set,
    input  wire                             s_t3_gnt,
    input  wire [ `LVL_WAYS*`LVL_TAG_W-1:0] s_t3r_tags,
    input  wire [`LVL_WAYS*`LVL_MESI_W-1:0] s_t3r_state,
    input  wire [            `LVL_WAYS-1:0] s_t3r_bad,

    // bank requests
    output wire [             `LVL_HALVES-1:0] m_drb_rd_halves,
    output wire [             `LVL_HALVES-1:0] m_drb_wr_halves,
    output wire                                m_drb_urgent,
    input  wire [             `LVL_HALVES-1:0] s_drg_gnt,
    output wire [              `LVL_SET_W-1:0] m_drb_set,
    output wire [              `LVL_WAY_W-1:0] m_drb_way,
    output wire [          `LVL_HALVES*32-1:0] m_drb_wdata,
    output wire [`LVL_HALVES*`LVL_CHECK_W-1:0] m_drb_check,
    output wire [             `LVL_HALVES-1:0] m_drb_wr_use,
    output wire [   `LVL_BANKS*`LVL_SET_W-1:0] m_drb_bank_set,
    output wire [   `LVL_BANKS*`LVL_WAY_W-1:0] m_drb_bank_way,
    input  wire [          `LVL_HALVES*32-1:0] s_drr_data,
    input  wire [`LVL_HALVES*`LVL_CHECK_W-1:0] s_drr_check,

    // line state write E to M
    output wire                  m_dsw_valid,
    output wire [`LVL_SET_W-1:0] m_dsw_set,
    output wire [`LVL_WAY_W-1:0] m_dsw_way,

    // ownership request
    output wire                      m_own_valid,
    output wire [   `LVL_LINE_W-1:0] m_own_line,
    output wire [    `LVL_SET_W-1:0] m_own_set,
    output wire [    `LVL_TID_W-1:0] m_own_tid,
    input  wire [               1:0] s_own_status,
    input  wire [`LVL_MSHR_ID_W-1:0] s_own_id,
    input  wire                      s_own_tag_bad,

    // wake events, of which only the miss slot concerns the drain
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [               4-1:0] s_wk_valid,
    input wire [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input wire [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire [               4-1:0] s_wk_err,
    /* verilator lint_on UNUSEDSIGNAL */

    // lock list
    output wire [            6-1:0] m_lk_valid,
    output wire [6*`LVL_LINE_W-1:0] m_lk_line,
    output wire [ 6*`LVL_SET_W-1:0] m_lk_set,
    output wire [ 6*`LVL_WAY_W-1:0] m_lk_way,

    // store visibility, snoop slots 1 and 2
    output wire [            2-1:0] m_vis_valid,
    output wire [ 2*`LVL_TID_W-1:0] m_vis_tid,
    output wire [  2*`LVL_PA_W-1:0] m_vis_addr,
    output wire [2*`LVL_MASK_W-1:0] m_vis_mask,
    output wire [  2*`LVL_XLEN-1:0] m_vis_data,

    // uncached write
    output wire                   m_ucw_valid,
    output wire [  `LVL_PA_W-1:0] m_ucw_addr,
    output wire [`LVL_SIZE_W-1:0] m_ucw_size,
    output wire [`LVL_MASK_W-1:0] m_ucw_mask,
    output wire [  `LVL_XLEN-1:0] m_ucw_data,
    input  wire                   s_ucw_ready,
    input  wire                   s_ucw_rsp_valid,
    input  wire                   s_ucw_rsp_error,

    // atomics unit
    output wire [ `LVL_AMO_W-1:0] m_alu_func,
    output wire [`LVL_SIZE_W-1:0] m_alu_size,
    output wire [  `LVL_XLEN-1:0] m_alu_old,
    output wire [  `LVL_XLEN-1:0] m_alu_opnd,
    input  wire [  `LVL_XLEN-1:0] s_alu_new,
    output wire                   m_scq_valid,
    output wire [ `LVL_TID_W-1:0] m_scq_tid,
    output wire [`LVL_LINE_W-1:0] m_scq_line,
    output wire [ `LVL_ROB_W-1:0] m_scq_rob,
    input  wire                   s_sc_ok,
    output wire                   m_amores_valid,
    output wire [ `LVL_TID_W-1:0] m_amores_tid,
    output wire [ `LVL_ROB_W-1:0] m_amores_rob,
    output wire [  `LVL_XLEN-1:0] m_amores_data,
    output wire                   m_amores_exc,
    output wire [ `LVL_EXC_W-1:0] m_amores_cause,
    output wire [  `LVL_XLEN-1:0] m_amores_tval,
    input  wire                   s_amores_ready,
    output wire                   m_sqst_valid,
    output wire [ `LVL_TID_W-1:0] m_sqst_tid,
    output wire [ `LVL_ROB_W-1:0] m_sqst_rob,

    // sticky store error
    output wire [THREADS-1:0] m_st_err_set,

    input wire [`LVL_END_W-1:0] s_ras_end,

    // MAINTENANCE QUEUE HEAD
    input wire                       s_mnt_valid,
    input wire [     `LVL_SET_W-1:0] s_mnt_set,
    input wire [     `LVL_WAY_W-1:0] s_mnt_way,
    input wire [`LVL_HALF_IDX_W-1:0] s_mnt_half,
    input wire                       s_mnt_urgent,
    input wire                       s_mnt_reserved, // an MSHR or fill holds the head's way

    // MAINTENANCE GROUP END
    output wire                    m_mnd_valid,
    output wire [`LVL_MAINT_W-1:0] m_mnd_action,
    output wire [ `LVL_SYND_W-1:0] m_mnd_syndrome,
    output wire [ `LVL_LINE_W-1:0] m_mnd_line,
    input  wire                    s_mnd_ready,

    // ERROR REPORTS, D3 AND D1
    output wire [            `LVL_HALVES-1:0] m_dde_valid,
    output wire [            `LVL_HALVES-1:0] m_dde_uncorrectable,
    output wire [            `LVL_HALVES-1:0] m_dde_poison,
    output wire [`LVL_HALVES*`LVL_SYND_W-1:0] m_dde_syndrome,
    output wire [             `LVL_SET_W-1:0] m_dde_set,
    output wire [             `LVL_WAY_W-1:0] m_dde_way,
    output wire [            `LVL_LINE_W-1:0] m_dde_line,
    output wire [          `LVL_READER_W-1:0] m_dde_reader,
    output wire                               m_dtr_valid,
    output wire [             `LVL_SET_W-1:0] m_dtr_set,
    output wire [              `LVL_WAYS-1:0] m_dtr_ways,
    output wire [          `LVL_READER_W-1:0] m_dtr_reader
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;

  // ---------------------------------------------------------------------------
  // LANE HELPERS
  // ---------------------------------------------------------------------------
  function [`LVL_XLEN-1:0] rotate_lanes;
    input [`LVL_XLEN-1:0] data;
    input [2:0] offset;
    begin
      rotate_lanes = (data << {offset, 3'b000}) | (data >> (7'd64 - {1'b0, offset, 3'b000}));
    end
  endfunction

  function [2:0] first_byte;
    input [`LVL_MASK_W-1:0] mask;
    integer b;
    begin
      first_byte = 3'd0;
      for (b = `LVL_MASK_W - 1; b >= 0; b = b - 1) if (mask[b]) first_byte = b[2:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // NETS BETWEEN THE UNITS
  // ---------------------------------------------------------------------------
  wire [THREADS*ID_W-1:0] part_base = s_alloc_sq_part_base;
  wire [THREADS*7-1:0] part_size = s_alloc_sq_part_size;
  wire [THREADS-1:0] part_reset;
  wire [THREADS*POS_W-1:0] head;
  wire [THREADS-1:0] ahead_set;
  wire [THREADS*7-1:0] sq_free;
  wire [`LVL_DISP_W-1:0] disp_sq;
  wire [`LVL_DISP_W*POS_W-1:0] disp_pos;
  wire [N-1:0] flush_kill;
  wire [N-1:0] commit_set;
  wire [N-1:0] drain_free;
  wire [N-1:0] drain_start;
  wire drain_res_valid;
  wire [`LVL_TID_W-1:0] drain_res_tid;
  wire [`LVL_ROB_W-1:0] drain_res_rob;
  wire [`LVL_XLEN-1:0] drain_res_data;
  wire drain_res_exc;
  wire done_take;
  wire [ID_W-1:0] done_idx;
  wire exc_take;
  wire [ID_W-1:0] exc_idx;

  // ---------------------------------------------------------------------------
  // ENTRY STATE
  // ---------------------------------------------------------------------------
  reg [N-1:0] ent_valid_reg;
  reg [N-1:0] ent_wrap_reg;
  reg [N-1:0] ent_committed_reg;
  reg [N-1:0] ent_started_reg;
  reg [N-1:0] ent_part0_reg;
  reg [N-1:0] ent_part1_reg;
  reg [N-1:0] ent_split_reg;
  reg [N-1:0] ent_addr_done_reg;
  reg [N-1:0] ent_data_ready_reg;
  reg [N-1:0] ent_mmio_reg;
  reg [N-1:0] ent_err_reg;
  reg [N-1:0] ent_reported_reg;
  reg [N*`LVL_TID_W-1:0] ent_tid_reg;
  reg [N*`LVL_OP_W-1:0] ent_op_reg;
  reg [N*`LVL_SIZE_W-1:0] ent_size_reg;
  reg [N*`LVL_AMO_W-1:0] ent_amo_reg;
  reg [N*`LVL_ROB_W-1:0] ent_rob_reg;
  reg [N*`LVL_PCH_W-1:0] ent_pch_reg;
  reg [N*`LVL_EXC_W-1:0] ent_cause_reg;
  reg [N*3-1:0] ent_offset_reg;
  reg [N*`LVL_WORD_W-1:0] ent_word0_reg;
  reg [N*`LVL_WORD_W-1:0] ent_word1_reg;
  reg [N*`LVL_MASK_W-1:0] ent_mask0_reg;
  reg [N*`LVL_MASK_W-1:0] ent_mask1_reg;
  reg [N*`LVL_XLEN-1:0] ent_data_reg;  // memory lanes once part 0 is known, tval after an exception

  // An AMO or SC is never split, so the part 1 word of its entry holds the virtual address bits
  // PA_W to 12 for the access fault of a Grant error. The page offset comes from the part 0 word,
  // and every bit above PA_W repeats bit PA_W once the address has translated.
  localparam VA_LOW_W = `LVL_PAGE_OFF_W;
  localparam VA_KEEP_W = `LVL_PA_W + 1 - VA_LOW_W;

  // Op classes
  reg [N-1:0] ent_is_store;
  reg [N-1:0] ent_is_amosc;
  reg [N-1:0] ent_is_fence;
  reg [N-1:0] ent_is_sc;
  integer e;
  integer k;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      ent_is_store[e] = ent_op_reg[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE;
      ent_is_amosc[e] = (ent_op_reg[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_AMO) ||
                        (ent_op_reg[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_SC);
      ent_is_fence[e] = ent_op_reg[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_FENCE;
      ent_is_sc[e] = ent_op_reg[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_SC;
    end
  end

  // ---------------------------------------------------------------------------
  // PADDED READS
  // ---------------------------------------------------------------------------
  // Every vector that this queue or one of its units reads by an entry or thread number is padded
  // here, once, with zeros to every value of the number, so that no read past the end gives x.
  localparam IDS = 1 << ID_W;
  localparam TIDS = 1 << `LVL_TID_W;
  localparam PAD = IDS - N;
  localparam TPAD = TIDS - THREADS;

  wire [            IDS-1:0] valid_rd = {{PAD{1'b0}}, ent_valid_reg};
  wire [            IDS-1:0] wrap_rd = {{PAD{1'b0}}, ent_wrap_reg};
  wire [            IDS-1:0] committed_rd = {{PAD{1'b0}}, ent_committed_reg};
  wire [            IDS-1:0] started_rd = {{PAD{1'b0}}, ent_started_reg};
  wire [            IDS-1:0] split_rd = {{PAD{1'b0}}, ent_split_reg};
  wire [            IDS-1:0] addr_done_rd = {{PAD{1'b0}}, ent_addr_done_reg};
  wire [            IDS-1:0] data_ready_rd = {{PAD{1'b0}}, ent_data_ready_reg};
  wire [            IDS-1:0] mmio_rd = {{PAD{1'b0}}, ent_mmio_reg};
  wire [            IDS-1:0] err_rd = {{PAD{1'b0}}, ent_err_reg};
  wire [            IDS-1:0] part0_rd = {{PAD{1'b0}}, ent_part0_reg};
  wire [            IDS-1:0] amosc_rd = {{PAD{1'b0}}, ent_is_amosc};
  wire [ IDS*`LVL_TID_W-1:0] tid_rd = {{(PAD * `LVL_TID_W) {1'b0}}, ent_tid_reg};
  wire [  IDS*`LVL_OP_W-1:0] op_rd = {{(PAD * `LVL_OP_W) {1'b0}}, ent_op_reg};
  wire [IDS*`LVL_SIZE_W-1:0] size_rd = {{(PAD * `LVL_SIZE_W) {1'b0}}, ent_size_reg};
  wire [ IDS*`LVL_AMO_W-1:0] amo_rd = {{(PAD * `LVL_AMO_W) {1'b0}}, ent_amo_reg};
  wire [ IDS*`LVL_ROB_W-1:0] rob_rd = {{(PAD * `LVL_ROB_W) {1'b0}}, ent_rob_reg};
  wire [ IDS*`LVL_PCH_W-1:0] pch_rd = {{(PAD * `LVL_PCH_W) {1'b0}}, ent_pch_reg};
  wire [  IDS*`LVL_XLEN-1:0] data_rd = {{(PAD * `LVL_XLEN) {1'b0}}, ent_data_reg};
  wire [          IDS*3-1:0] offset_rd = {{(PAD * 3) {1'b0}}, ent_offset_reg};
  wire [IDS*`LVL_WORD_W-1:0] word0_rd = {{(PAD * `LVL_WORD_W) {1'b0}}, ent_word0_reg};
  wire [IDS*`LVL_WORD_W-1:0] word1_rd = {{(PAD * `LVL_WORD_W) {1'b0}}, ent_word1_reg};
  wire [IDS*`LVL_MASK_W-1:0] mask0_rd = {{(PAD * `LVL_MASK_W) {1'b0}}, ent_mask0_reg};
  wire [IDS*`LVL_MASK_W-1:0] mask1_rd = {{(PAD * `LVL_MASK_W) {1'b0}}, ent_mask1_reg};

  wire [     TIDS*POS_W-1:0] head_rd = {{(TPAD * POS_W) {1'b0}}, head};
  wire [      TIDS*ID_W-1:0] base_rd = {{(TPAD * ID_W) {1'b0}}, part_base};
  wire [         TIDS*7-1:0] size_part_rd = {{(TPAD * 7) {1'b0}}, part_size};
  wire [         TIDS*7-1:0] free_rd = {{(TPAD * 7) {1'b0}}, sq_free};
  wire [           TIDS-1:0] turn_valid_rd = {{TPAD{1'b0}}, s_turn_valid};
  wire [TIDS*`LVL_ROB_W-1:0] turn_rob_rd = {{(TPAD * `LVL_ROB_W) {1'b0}}, s_turn_rob};

  // ---------------------------------------------------------------------------
  // POINTER UNIT
  // ---------------------------------------------------------------------------
  lvl_sq_ptr #(
      .THREADS   (THREADS),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_ptr (
      .clk              (clk),
      .rst              (rst),
      .s_disp_valid     (s_disp_valid),
      .s_disp_tid       (s_disp_tid),
      .s_disp_op        (s_disp_op),
      .s_part_base      (base_rd),
      .s_part_size      (size_part_rd),
      .s_part_upd       (s_alloc_sq_part_upd),
      .s_commit_valid   (s_commit_valid),
      .s_commit_tid     (s_commit_tid),
      .s_commit_sq_count(s_commit_sq_count),
      .s_flush_valid    (s_flush_valid),
      .s_flush_tid      (s_flush_tid),
      .s_flush_rob      (s_flush_rob),
      .s_ent_valid      (ent_valid_reg),
      .s_ent_wrap       (ent_wrap_reg),
      .s_ent_committed  (ent_committed_reg),
      .s_ent_started    (ent_started_reg),
      .s_ent_tid        (ent_tid_reg),
      .s_ent_rob        (ent_rob_reg),
      .s_head           (head),
      .s_ahead_set      (ahead_set),
      .m_part_reset     (part_reset),
      .m_tail           (m_sq_tail),
      .m_tail_raw       (m_sq_tail_raw),
      .m_disp_sq        (disp_sq),
      .m_disp_pos       (disp_pos),
      .m_flush_kill     (flush_kill),
      .m_commit_set     (commit_set),
      .m_part_free      (sq_free)
  );

  assign m_sq_head = head;

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  wire [2:0] saw_offset = first_byte(s_saw_mask);
  wire saw_hit = s_saw_valid && valid_rd[s_saw_sq_id];
  wire sdw_hit = s_sdw_valid && valid_rd[s_sdw_sq_id];
  wire [`LVL_XLEN-1:0] saw_old_data = data_rd[s_saw_sq_id*`LVL_XLEN+:`LVL_XLEN];
  wire [2:0] sdw_offset = offset_rd[s_sdw_sq_id*3+:3];

  // Both writers of a part 1 word share one data input, so no entry gets a second input mux.
  wire saw_word1_write = s_saw_part || amosc_rd[s_saw_sq_id];
  wire [`LVL_WORD_W-1:0] saw_word1 = s_saw_part ? s_saw_word :
      {{(`LVL_WORD_W - VA_KEEP_W) {1'b0}}, s_saw_tval[VA_LOW_W+:VA_KEEP_W]};

  always @(posedge clk) begin
    if (rst) begin
      ent_valid_reg <= {N{1'b0}};
      ent_committed_reg <= {N{1'b0}};
      ent_started_reg <= {N{1'b0}};
      ent_part0_reg <= {N{1'b0}};
      ent_part1_reg <= {N{1'b0}};
      ent_split_reg <= {N{1'b0}};
      ent_addr_done_reg <= {N{1'b0}};
      ent_data_ready_reg <= {N{1'b0}};
      ent_mmio_reg <= {N{1'b0}};
      ent_err_reg <= {N{1'b0}};
      ent_reported_reg <= {N{1'b0}};
      ent_wrap_reg <= {N{1'b0}};
      ent_tid_reg <= {N * `LVL_TID_W{1'b0}};
      ent_op_reg <= {N * `LVL_OP_W{1'b0}};
    end else begin
      // Store data
      if (sdw_hit) begin
        for (e = 0; e < N; e = e + 1) if (s_sdw_sq_id == e[ID_W-1:0]) ent_data_ready_reg[e] <= 1'b1;
        if (!err_rd[s_sdw_sq_id]) begin
          if (saw_hit && s_saw_sq_id == s_sdw_sq_id && !s_saw_part)
            ent_data_reg[s_sdw_sq_id*`LVL_XLEN+:`LVL_XLEN] <= rotate_lanes(s_sdw_data, saw_offset);
          else if (part0_rd[s_sdw_sq_id])
            ent_data_reg[s_sdw_sq_id*`LVL_XLEN+:`LVL_XLEN] <= rotate_lanes(s_sdw_data, sdw_offset);
          else ent_data_reg[s_sdw_sq_id*`LVL_XLEN+:`LVL_XLEN] <= s_sdw_data;
        end
      end

      // Store address
      if (saw_hit) begin
        for (e = 0; e < N; e = e + 1) begin
          if (s_saw_sq_id == e[ID_W-1:0]) begin
            ent_addr_done_reg[e] <= s_saw_last || s_saw_exc;
            ent_mmio_reg[e] <= ent_mmio_reg[e] | s_saw_mmio;
            if (s_saw_part || !s_saw_last) ent_split_reg[e] <= 1'b1;
            if (s_saw_exc) ent_err_reg[e] <= 1'b1;
            else if (!s_saw_part) ent_part0_reg[e] <= 1'b1;
            else ent_part1_reg[e] <= 1'b1;
          end
        end
        if (s_saw_exc) begin
          ent_cause_reg[s_saw_sq_id*`LVL_EXC_W+:`LVL_EXC_W] <= s_saw_cause;
          ent_data_reg[s_saw_sq_id*`LVL_XLEN+:`LVL_XLEN] <= s_saw_tval;
        end else if (!s_saw_part) begin
          ent_word0_reg[s_saw_sq_id*`LVL_WORD_W+:`LVL_WORD_W] <= s_saw_word;
          ent_mask0_reg[s_saw_sq_id*`LVL_MASK_W+:`LVL_MASK_W] <= s_saw_mask;
          ent_offset_reg[s_saw_sq_id*3+:3] <= saw_offset;
          if (data_ready_rd[s_saw_sq_id] && !err_rd[s_saw_sq_id])
            ent_data_reg[s_saw_sq_id*`LVL_XLEN+:`LVL_XLEN] <= rotate_lanes(
                saw_old_data, saw_offset
            );
        end else begin
          ent_mask1_reg[s_saw_sq_id*`LVL_MASK_W+:`LVL_MASK_W] <= s_saw_mask;
        end
        if (!s_saw_exc && saw_word1_write)
          ent_word1_reg[s_saw_sq_id*`LVL_WORD_W+:`LVL_WORD_W] <= saw_word1;
      end

      // Commit, start and completion flags
      ent_committed_reg <= ent_committed_reg | commit_set;
      ent_started_reg   <= ent_started_reg | drain_start;
      for (e = 0; e < N; e = e + 1) begin
        if (done_take && done_idx == e[ID_W-1:0]) ent_reported_reg[e] <= 1'b1;
        if (exc_take && exc_idx == e[ID_W-1:0]) ent_reported_reg[e] <= 1'b1;
      end

      // Removal by drain and flush
      ent_valid_reg <= ent_valid_reg & ~drain_free & ~flush_kill;

      // Allocation
      for (k = 0; k < `LVL_DISP_W; k = k + 1) begin
        if (disp_sq[k]) begin
          for (e = 0; e < N; e = e + 1) begin
            if (disp_pos[k*POS_W+:ID_W] == e[ID_W-1:0]) begin
              ent_valid_reg[e] <= 1'b1;
              ent_wrap_reg[e] <= disp_pos[k*POS_W+ID_W];
              ent_committed_reg[e] <= 1'b0;
              ent_started_reg[e] <= 1'b0;
              ent_part0_reg[e] <= 1'b0;
              ent_part1_reg[e] <= 1'b0;
              ent_split_reg[e] <= 1'b0;
              ent_addr_done_reg[e] <= 1'b0;
              ent_data_ready_reg[e] <= 1'b0;
              ent_mmio_reg[e] <= 1'b0;
              ent_err_reg[e] <= 1'b0;
              ent_reported_reg[e] <= 1'b0;
            end
          end
          ent_tid_reg[disp_pos[k*POS_W+:ID_W]*`LVL_TID_W+:`LVL_TID_W] <= s_disp_tid;
          ent_op_reg[disp_pos[k*POS_W+:ID_W]*`LVL_OP_W+:`LVL_OP_W] <= s_disp_op[k*`LVL_OP_W+:`LVL_OP_W];
          ent_size_reg[disp_pos[k*POS_W+:ID_W]*`LVL_SIZE_W+:`LVL_SIZE_W] <=
              s_disp_size[k*`LVL_SIZE_W+:`LVL_SIZE_W];
          ent_amo_reg[disp_pos[k*POS_W+:ID_W]*`LVL_AMO_W+:`LVL_AMO_W] <= s_disp_amo[k*`LVL_AMO_W+:`LVL_AMO_W];
          ent_rob_reg[disp_pos[k*POS_W+:ID_W]*`LVL_ROB_W+:`LVL_ROB_W] <= s_disp_rob[k*`LVL_ROB_W+:`LVL_ROB_W];
          ent_pch_reg[disp_pos[k*POS_W+:ID_W]*`LVL_PCH_W+:`LVL_PCH_W] <= s_disp_pch[k*`LVL_PCH_W+:`LVL_PCH_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY READ PORT
  // ---------------------------------------------------------------------------
  assign m_sqe_tid  = tid_rd[s_sqe_sq_id*`LVL_TID_W+:`LVL_TID_W];
  assign m_sqe_pos  = {wrap_rd[s_sqe_sq_id], s_sqe_sq_id};
  assign m_sqe_op   = op_rd[s_sqe_sq_id*`LVL_OP_W+:`LVL_OP_W];
  assign m_sqe_size = size_rd[s_sqe_sq_id*`LVL_SIZE_W+:`LVL_SIZE_W];
  assign m_sqe_pch  = pch_rd[s_sqe_sq_id*`LVL_PCH_W+:`LVL_PCH_W];

  // ---------------------------------------------------------------------------
  // REPORTS
  // ---------------------------------------------------------------------------

  lvl_sq_report #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_report (
      .clk             (clk),
      .rst             (rst),
      .s_ent_valid     (ent_valid_reg),
      .s_ent_store     (ent_is_store),
      .s_ent_amosc     (ent_is_amosc),
      .s_ent_reported  (ent_reported_reg),
      .s_ent_err       (ent_err_reg),
      .s_ent_addr_done (ent_addr_done_reg),
      .s_ent_data_ready(ent_data_ready_reg),
      .s_ent_tid       (ent_tid_reg),
      .s_ent_rob       (ent_rob_reg),
      .s_ent_cause     (ent_cause_reg),
      .s_ent_data      (ent_data_reg),
      .s_ent_word0     (word0_rd),
      .s_ent_word1     (word1_rd),
      .s_ent_offset    (offset_rd),
      .s_flush_kill    (flush_kill),
      .s_turn_valid    (turn_valid_rd),
      .s_turn_rob      (turn_rob_rd),
      .s_head          (head_rd),
      .s_res_valid     (drain_res_valid),
      .s_res_tid       (drain_res_tid),
      .s_res_rob       (drain_res_rob),
      .s_res_data      (drain_res_data),
      .s_res_exc       (drain_res_exc),
      .m_done_take     (done_take),
      .m_done_idx      (done_idx),
      .m_exc_take      (exc_take),
      .m_exc_idx       (exc_idx),
      .m_stdone_valid  (m_stdone_valid),
      .m_stdone_tid    (m_stdone_tid),
      .m_stdone_rob    (m_stdone_rob),
      .m_stdone_exc    (m_stdone_exc),
      .m_stdone_cause  (m_stdone_cause),
      .m_stdone_tval   (m_stdone_tval),
      .m_amores_valid  (m_amores_valid),
      .m_amores_tid    (m_amores_tid),
      .m_amores_rob    (m_amores_rob),
      .m_amores_data   (m_amores_data),
      .m_amores_exc    (m_amores_exc),
      .m_amores_cause  (m_amores_cause),
      .m_amores_tval   (m_amores_tval),
      .s_amores_ready  (s_amores_ready)
  );

  // ---------------------------------------------------------------------------
  // FORWARDING
  // ---------------------------------------------------------------------------
  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_fwd
      lvl_sq_fwd #(
          .SQ_ENTRIES(SQ_ENTRIES)
      ) u_fwd (
          .clk              (clk),
          .rst              (rst),
          .s_fwdq_valid     (s_fwdq_valid[gp]),
          .s_fwdq_tid       (s_fwdq_tid[gp*`LVL_TID_W+:`LVL_TID_W]),
          .s_fwdq_idx       (s_fwdq_idx[gp*`LVL_VADDR_IDX_W+:`LVL_VADDR_IDX_W]),
          .s_fwdq_mask      (s_fwdq_mask[gp*`LVL_MASK_W+:`LVL_MASK_W]),
          .s_fwdq_tail      (s_fwdq_tail[gp*POS_W+:POS_W]),
          .s_fwdq_pred_valid(s_fwdq_pred_valid[gp]),
          .s_fwdq_pred_pos  (s_fwdq_pred_pos[gp*POS_W+:POS_W]),
          .s_fwdq_pa_hi     (s_fwdq_pa_hi[gp*`LVL_TAG_W+:`LVL_TAG_W]),
          .s_fwdq_kill      (s_fwdq_kill[gp]),
          .m_fwdr_hit       (m_fwdr_hit[gp]),
          .m_fwdr_data      (m_fwdr_data[gp*`LVL_XLEN+:`LVL_XLEN]),
          .m_fwdr_mask      (m_fwdr_mask[gp*`LVL_MASK_W+:`LVL_MASK_W]),
          .m_fwdr_pos       (m_fwdr_pos[gp*POS_W+:POS_W]),
          .m_fwdr_wait_data (m_fwdr_wait_data[gp]),
          .m_fwdr_wait_drain(m_fwdr_wait_drain[gp]),
          .m_fwdr_pred_wait (m_fwdr_pred_wait[gp]),
          .m_fwdr_wait_pos  (m_fwdr_wait_pos[gp*POS_W+:POS_W]),
          .s_saw_valid      (saw_hit && !s_saw_exc),
          .s_saw_sq_id      (s_saw_sq_id),
          .s_saw_part       (s_saw_part),
          .s_saw_low        (s_saw_word[`LVL_VADDR_IDX_W-1:0]),
          .s_saw_mask       (s_saw_mask),
          .s_ent_valid      (valid_rd),
          .s_ent_wrap       (wrap_rd),
          .s_ent_tid        (tid_rd),
          .s_ent_amosc      (ent_is_amosc),
          .s_ent_fence      (ent_is_fence),
          .s_ent_sc         (ent_is_sc),
          .s_ent_mmio       (ent_mmio_reg),
          .s_ent_part0      (ent_part0_reg),
          .s_ent_part1      (ent_part1_reg),
          .s_ent_split      (ent_split_reg),
          .s_ent_addr_done  (addr_done_rd),
          .s_ent_data_ready (ent_data_ready_reg),
          .s_ent_word0      (ent_word0_reg),
          .s_ent_word1      (ent_word1_reg),
          .s_ent_mask0      (ent_mask0_reg),
          .s_ent_mask1      (ent_mask1_reg),
          .s_ent_data       (ent_data_reg),
          .s_head           (head_rd),
          .s_part_base      (base_rd),
          .s_part_size      (size_part_rd)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // DRAIN
  // ---------------------------------------------------------------------------
  lvl_sq_drain #(
      .THREADS   (THREADS),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_drain (
      .clk                (clk),
      .rst                (rst),
      .s_part_base        (part_base),
      .s_part_size        (part_size),
      .s_part_reset       (part_reset),
      .s_part_end         (s_alloc_sq_part_end),
      .s_part_free        (free_rd),
      .s_turn_valid       (s_turn_valid),
      .s_turn_rob         (s_turn_rob),
      .s_flush_valid      (s_flush_valid),
      .s_flush_tid        (s_flush_tid),
      .s_ent_valid        (valid_rd),
      .s_ent_wrap         (wrap_rd),
      .s_ent_tid          (tid_rd),
      .s_ent_op           (op_rd),
      .s_ent_size         (size_rd),
      .s_ent_amo          (amo_rd),
      .s_ent_rob          (rob_rd),
      .s_ent_committed    (committed_rd),
      .s_ent_started      (started_rd),
      .s_ent_split        (split_rd),
      .s_ent_addr_done    (addr_done_rd),
      .s_ent_data_ready   (data_ready_rd),
      .s_ent_mmio         (mmio_rd),
      .s_ent_err          (err_rd),
      .s_ent_word0        (word0_rd),
      .s_ent_word1        (word1_rd),
      .s_ent_mask0        (mask0_rd),
      .s_ent_mask1        (mask1_rd),
      .s_ent_offset       (offset_rd),
      .s_ent_data         (data_rd),
      .m_head             (head),
      .m_free             (drain_free),
      .m_start            (drain_start),
      .m_ahead_set        (ahead_set),
      .m_res_valid        (drain_res_valid),
      .m_res_tid          (drain_res_tid),
      .m_res_rob          (drain_res_rob),
      .m_res_data         (drain_res_data),
      .m_res_exc          (drain_res_exc),
      .m_t3q_valid        (m_t3q_valid),
      .m_t3q_set          (m_t3q_set),
      .s_t3_gnt           (s_t3_gnt),
      .s_t3r_tags         (s_t3r_tags),
      .s_t3r_state        (s_t3r_state),
      .s_t3r_bad          (s_t3r_bad),
      .m_drb_rd_halves    (m_drb_rd_halves),
      .m_drb_wr_halves    (m_drb_wr_halves),
      .m_drb_urgent       (m_drb_urgent),
      .s_drg_gnt          (s_drg_gnt),
      .m_drb_set          (m_drb_set),
      .m_drb_way          (m_drb_way),
      .m_drb_wdata        (m_drb_wdata),
      .m_drb_check        (m_drb_check),
      .m_drb_wr_use       (m_drb_wr_use),
      .m_drb_bank_set     (m_drb_bank_set),
      .m_drb_bank_way     (m_drb_bank_way),
      .s_drr_data         (s_drr_data),
      .s_drr_check        (s_drr_check),
      .m_dsw_valid        (m_dsw_valid),
      .m_dsw_set          (m_dsw_set),
      .m_dsw_way          (m_dsw_way),
      .m_own_valid        (m_own_valid),
      .m_own_line         (m_own_line),
      .m_own_set          (m_own_set),
      .m_own_tid          (m_own_tid),
      .s_own_status       (s_own_status),
      .s_own_id           (s_own_id),
      .s_own_tag_bad      (s_own_tag_bad),
      .s_wk_valid         (s_wk_valid[0]),
      .s_wk_kind          (s_wk_kind[0+:`LVL_WAKE_W]),
      .s_wk_id            (s_wk_id[0+:`LVL_WAKE_ID_W]),
      .s_wk_err           (s_wk_err[0]),
      .m_lk_valid         (m_lk_valid),
      .m_lk_line          (m_lk_line),
      .m_lk_set           (m_lk_set),
      .m_lk_way           (m_lk_way),
      .m_vis_valid        (m_vis_valid),
      .m_vis_tid          (m_vis_tid),
      .m_vis_addr         (m_vis_addr),
      .m_vis_mask         (m_vis_mask),
      .m_vis_data         (m_vis_data),
      .m_ucw_valid        (m_ucw_valid),
      .m_ucw_addr         (m_ucw_addr),
      .m_ucw_size         (m_ucw_size),
      .m_ucw_mask         (m_ucw_mask),
      .m_ucw_data         (m_ucw_data),
      .s_ucw_ready        (s_ucw_ready),
      .s_ucw_rsp_valid    (s_ucw_rsp_valid),
      .s_ucw_rsp_error    (s_ucw_rsp_error),
      .m_alu_func         (m_alu_func),
      .m_alu_size         (m_alu_size),
      .m_alu_old          (m_alu_old),
      .m_alu_opnd         (m_alu_opnd),
      .s_alu_new          (s_alu_new),
      .m_scq_valid        (m_scq_valid),
      .m_scq_tid          (m_scq_tid),
      .m_scq_line         (m_scq_line),
      .m_scq_rob          (m_scq_rob),
      .s_sc_ok            (s_sc_ok),
      .m_sqst_valid       (m_sqst_valid),
      .m_sqst_tid         (m_sqst_tid),
      .m_sqst_rob         (m_sqst_rob),
      .m_st_err_set       (m_st_err_set),
      .s_ras_end          (s_ras_end),
      .s_mnt_valid        (s_mnt_valid),
      .s_mnt_set          (s_mnt_set),
      .s_mnt_way          (s_mnt_way),
      .s_mnt_half         (s_mnt_half),
      .s_mnt_urgent       (s_mnt_urgent),
      .s_mnt_reserved     (s_mnt_reserved),
      .m_mnd_valid        (m_mnd_valid),
      .m_mnd_action       (m_mnd_action),
      .m_mnd_syndrome     (m_mnd_syndrome),
      .m_mnd_line         (m_mnd_line),
      .s_mnd_ready        (s_mnd_ready),
      .m_dde_valid        (m_dde_valid),
      .m_dde_uncorrectable(m_dde_uncorrectable),
      .m_dde_poison       (m_dde_poison),
      .m_dde_syndrome     (m_dde_syndrome),
      .m_dde_set          (m_dde_set),
      .m_dde_way          (m_dde_way),
      .m_dde_line         (m_dde_line),
      .m_dde_reader       (m_dde_reader),
      .m_dtr_valid        (m_dtr_valid),
      .m_dtr_set          (m_dtr_set),
      .m_dtr_ways         (m_dtr_ways),
      .m_dtr_reader       (m_dtr_reader)
  );

endmodule
