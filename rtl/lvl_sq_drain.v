// Store queue drain: per-thread pointers and waits, group pick, uncached writes and entry frees.
`include "lvl_defs.vh"

module lvl_sq_drain #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // partitions and turn
    input wire [ THREADS*`LVL_SQ_ID_W-1:0] s_part_base,
    input wire [            THREADS*7-1:0] s_part_size,
    input wire [THREADS*`LVL_SQ_POS_W-1:0] s_part_end,
    input wire [              THREADS-1:0] s_part_reset,
    input wire [    (1<<`LVL_TID_W)*7-1:0] s_part_free,    // padded to every thread number
    input wire [              THREADS-1:0] s_turn_valid,
    input wire [   THREADS*`LVL_ROB_W-1:0] s_turn_rob,
    input wire                             s_flush_valid,
    input wire [           `LVL_TID_W-1:0] s_flush_tid,

    // entry state, padded to every entry number
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_valid,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_wrap,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_TID_W-1:0] s_ent_tid,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_OP_W-1:0] s_ent_op,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_SIZE_W-1:0] s_ent_size,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_AMO_W-1:0] s_ent_amo,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_ROB_W-1:0] s_ent_rob,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_committed,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_started,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_split,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_addr_done,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_data_ready,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_mmio,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_err,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask0,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask1,
    input wire [(1<<`LVL_SQ_ID_W)*3-1:0] s_ent_offset,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_XLEN-1:0] s_ent_data,

    // queue updates
    output reg  [THREADS*`LVL_SQ_POS_W-1:0] m_head,
    output reg  [           SQ_ENTRIES-1:0] m_free,
    output reg  [           SQ_ENTRIES-1:0] m_start,
    output reg  [              THREADS-1:0] m_ahead_set,
    output wire                             m_res_valid,
    output wire [           `LVL_TID_W-1:0] m_res_tid,
    output wire [           `LVL_ROB_W-1:0] m_res_rob,
    output wire [            `LVL_XLEN-1:0] m_res_data,
    output wire                             m_res_exc,

    // third tag copy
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

    // line state write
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

    // wake slot 0
    input wire                      s_wk_valid,
    input wire [   `LVL_WAKE_W-1:0] s_wk_kind,
    input wire [`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire                      s_wk_err,

    // lock list
    output wire [            6-1:0] m_lk_valid,
    output wire [6*`LVL_LINE_W-1:0] m_lk_line,
    output wire [ 6*`LVL_SET_W-1:0] m_lk_set,
    output wire [ 6*`LVL_WAY_W-1:0] m_lk_way,

    // visibility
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
    output wire                   m_sqst_valid,
    output wire [ `LVL_TID_W-1:0] m_sqst_tid,
    output wire [ `LVL_ROB_W-1:0] m_sqst_rob,

    output reg [THREADS-1:0] m_st_err_set,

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
  localparam UNITS = 4;  // word writes per group
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam [THREADS-1:0] RR_FIRST = 1;

  // Thread drain waits
  localparam [2:0] W_NONE = 3'd0;
  localparam [2:0] W_STATUS = 3'd1;
  localparam [2:0] W_FILL = 3'd2;
  localparam [2:0] W_FREE = 3'd3;
  localparam [2:0] W_PUT = 3'd4;
  localparam [2:0] W_MAINT = 3'd5;  // end of any maintenance group
  localparam [2:0] W_REPAIR = 3'd6;  // end of any tag repair

  // Ownership status
  localparam [1:0] OWN_ATTACH = 2'd0;
  localparam [1:0] OWN_ALLOC = 2'd1;
  localparam [1:0] OWN_FULL = 2'd2;

  // Uncached write states
  localparam [1:0] UC_IDLE = 2'd0;
  localparam [1:0] UC_REQ = 2'd1;
  localparam [1:0] UC_RSP = 2'd2;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // Position k entries on, from registered partition bounds
  function [POS_W-1:0] pos_step;
    input [POS_W-1:0] pos;
    input [2:0] count;
    input [POS_W-1:0] part_end;
    input [ID_W-1:0] size;
    reg [POS_W-1:0] sum;
    begin
      sum = {1'b0, pos[ID_W-1:0]} + {{(POS_W - 3) {1'b0}}, count};
      if (sum >= part_end) pos_step = {~pos[ID_W], sum[ID_W-1:0] - size};
      else pos_step = {pos[ID_W], sum[ID_W-1:0]};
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

  integer                              j;
  integer                              e;
  integer                              u;
  integer                              t;

  // ---------------------------------------------------------------------------
  // THREAD STATE
  // ---------------------------------------------------------------------------
  reg     [         THREADS*POS_W-1:0] head_reg;
  reg     [         THREADS*POS_W-1:0] dptr_reg;
  reg     [               THREADS-1:0] dpart_reg;  // part 0 of a split entry already written
  reg     [             THREADS*3-1:0] wait_reg;
  reg     [THREADS*`LVL_MSHR_ID_W-1:0] wait_id_reg;
  reg     [               THREADS-1:0] own_drop_reg;  // a failed fill drops the group
  reg     [               THREADS-1:0] drop_reg;  // ownership failed: drop the next group
  reg     [             THREADS*3-1:0] drop_join_reg;  // later units that were in the failed group
  reg     [               THREADS-1:0] rr_reg;
  reg     [         THREADS*POS_W-1:0] head_cur;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1)
    head_cur[t*POS_W+:POS_W] = s_part_reset[t] ? {1'b0, s_part_base[t*ID_W+:ID_W]} : head_reg[t*POS_W+:POS_W];
  end

  // Positions ahead of the head and of the drain pointer are worked out from the registers, so
  // the pick and the free count only select them. A step of zero keeps the wrap bit, also in the
  // empty partition of a parked thread.
  reg     [THREADS*8*POS_W-1:0] head_ahead;
  reg     [THREADS*5*POS_W-1:0] dptr_ahead;
  integer                       k;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      head_ahead[t*8*POS_W+:POS_W] = head_reg[t*POS_W+:POS_W];
      for (k = 1; k < 8; k = k + 1) begin
        head_ahead[(t*8+k)*POS_W+:POS_W] = pos_step(
            head_reg[t*POS_W+:POS_W], k[2:0], s_part_end[t*POS_W+:POS_W], s_part_size[t*7+:ID_W]);
      end
      dptr_ahead[t*5*POS_W+:POS_W] = dptr_reg[t*POS_W+:POS_W];
      for (k = 1; k < 5; k = k + 1)
      dptr_ahead[(t*5+k)*POS_W+:POS_W] = pos_step(
          dptr_reg[t*POS_W+:POS_W], k[2:0], s_part_end[t*POS_W+:POS_W], s_part_size[t*7+:ID_W]);
    end
  end


  // ---------------------------------------------------------------------------
  // UNCACHED WRITE
  // ---------------------------------------------------------------------------
  reg [1:0] uc_state_reg;
  reg [`LVL_TID_W-1:0] uc_tid_reg;
  reg [ID_W-1:0] uc_idx_reg;
  reg uc_part_reg;
  wire uc_busy = uc_state_reg != UC_IDLE;
  wire [`LVL_MASK_W-1:0] uc_mask = uc_part_reg ? s_ent_mask1[uc_idx_reg*`LVL_MASK_W+:`LVL_MASK_W] :
                                                s_ent_mask0[uc_idx_reg*`LVL_MASK_W+:`LVL_MASK_W];
  wire [`LVL_WORD_W-1:0] uc_word = uc_part_reg ? s_ent_word1[uc_idx_reg*`LVL_WORD_W+:`LVL_WORD_W] :
                                                s_ent_word0[uc_idx_reg*`LVL_WORD_W+:`LVL_WORD_W];
  wire uc_more = !uc_part_reg && s_ent_split[uc_idx_reg];
  wire uc_done = (uc_state_reg == UC_RSP) && s_ucw_rsp_valid && !uc_more;

  assign m_ucw_valid = uc_state_reg == UC_REQ;
  assign m_ucw_addr  = {uc_word, first_byte(uc_mask)};
  assign m_ucw_size  = s_ent_size[uc_idx_reg*`LVL_SIZE_W+:`LVL_SIZE_W];
  assign m_ucw_mask  = uc_mask;
  assign m_ucw_data  = s_ent_data[uc_idx_reg*XLEN+:XLEN];

  // ---------------------------------------------------------------------------
  // D0 PICK
  // ---------------------------------------------------------------------------
  wire [THREADS-1:0] cancel_thread;
  wire own_atomic;
  wire slot_free_any;
  wire [THREADS-1:0] thread_busy;
  reg [THREADS-1:0] thread_waiting;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) thread_waiting[t] = wait_reg[t*3+:3] != W_NONE;
  end

  wire pick_valid;
  wire d0_mnt;
  wire mnt_busy;
  wire mnt_repair;
  reg mnt_wait_reg;  // the maintenance lookup met bad parity and waits for a repair
  wire [`LVL_TID_W-1:0] pick;
  wire d0_group;
  wire d0_amo;
  wire d0_amo_drop;
  wire d0_fence;
  wire d0_drop;
  wire d0_mmio;
  wire [POS_W-1:0] g_dp;
  wire g_dpart;
  wire [ID_W-1:0] g_e0;
  wire [1:0] g_kind;
  wire [LINE_W-1:0] g_line;
  wire [2:0] g_count;
  wire [2:0] g_entries;
  wire g_pair;
  wire g_next_part;
  wire [UNITS*3-1:0] g_bank;
  wire [UNITS*`LVL_MASK_W-1:0] g_mask;
  wire [UNITS*ID_W-1:0] g_idx_all;
  wire [UNITS-1:0] g_last;

  lvl_sq_pick #(
      .THREADS(THREADS)
  ) u_pick (
      .s_ent_valid     (s_ent_valid),
      .s_ent_wrap      (s_ent_wrap),
      .s_ent_tid       (s_ent_tid),
      .s_ent_op        (s_ent_op),
      .s_ent_rob       (s_ent_rob),
      .s_ent_committed (s_ent_committed),
      .s_ent_split     (s_ent_split),
      .s_ent_addr_done (s_ent_addr_done),
      .s_ent_data_ready(s_ent_data_ready),
      .s_ent_mmio      (s_ent_mmio),
      .s_ent_err       (s_ent_err),
      .s_ent_word0     (s_ent_word0),
      .s_ent_word1     (s_ent_word1),
      .s_ent_mask0     (s_ent_mask0),
      .s_ent_mask1     (s_ent_mask1),
      .s_part_reset    (s_part_reset),
      .s_turn_valid    (s_turn_valid),
      .s_turn_rob      (s_turn_rob),
      .s_flush_valid   (s_flush_valid),
      .s_flush_tid     (s_flush_tid),
      .s_dptr          (dptr_reg),
      .s_dptr_ahead    (dptr_ahead),
      .s_dpart         (dpart_reg),
      .s_head          (head_reg),
      .s_waiting       (thread_waiting),
      .s_drop          (drop_reg),
      .s_drop_join     (drop_join_reg),
      .s_busy          (thread_busy),
      .s_cancel        (cancel_thread),
      .s_rr            (rr_reg),
      .s_uc_busy       (uc_busy),
      .s_uc_tid        (uc_tid_reg),
      .s_slot_free     (slot_free_any),
      .s_mnt_valid     (s_mnt_valid),
      .s_mnt_urgent    (s_mnt_urgent),
      .s_mnt_hold      (mnt_busy || mnt_wait_reg),
      .s_mnt_set       (s_mnt_set),
      .s_mnt_half      (s_mnt_half),
      .m_pick_valid    (pick_valid),
      .m_pick          (pick),
      .m_group         (d0_group),
      .m_amo           (d0_amo),
      .m_amo_drop      (d0_amo_drop),
      .m_fence         (d0_fence),
      .m_drop          (d0_drop),
      .m_mmio          (d0_mmio),
      .m_mnt           (d0_mnt),
      .m_dp            (g_dp),
      .m_dpart         (g_dpart),
      .m_e0            (g_e0),
      .m_kind          (g_kind),
      .m_line          (g_line),
      .m_count         (g_count),
      .m_entries       (g_entries),
      .m_pair          (g_pair),
      .m_next_part     (g_next_part),
      .m_bank          (g_bank),
      .m_mask          (g_mask),
      .m_idx           (g_idx_all),
      .m_last          (g_last)
  );

  wire d0_slot = d0_group || d0_amo || d0_amo_drop || d0_mnt;

  // Start report, seen by the core one cycle later together with the started flag
  assign m_sqst_valid = d0_amo && !s_ent_started[g_e0];
  assign m_sqst_tid   = pick;
  assign m_sqst_rob   = s_ent_rob[g_e0*`LVL_ROB_W+:`LVL_ROB_W];

  // ---------------------------------------------------------------------------
  // GROUPS IN FLIGHT
  // ---------------------------------------------------------------------------
  wire [`LVL_SQ_POS_W-1:0] cancel_start;
  wire cancel_start_part;
  wire [2:0] cancel_join;
  wire cancel_repair;
  wire [THREADS-1:0] kill_thread;
  wire [`LVL_SQ_POS_W-1:0] kill_start;
  wire kill_start_part;
  wire [THREADS-1:0] group_cancel;
  wire [1:0] wf_valid;
  wire [2*ID_W-1:0] wf_idx;
  wire [2*`LVL_TID_W-1:0] wf_tid;

  lvl_sq_group #(
      .THREADS(THREADS)
  ) u_group (
      .clk                (clk),
      .rst                (rst),
      .s_new_valid        (d0_slot),
      .s_new_fail         (d0_amo_drop),
      .s_new_tid          (pick),
      .s_new_kind         (g_kind),
      .s_new_line         (g_line),
      .s_new_count        (g_count),
      .s_new_pair         (g_pair),
      .s_new_bank         (g_bank),
      .s_new_mask         (g_mask),
      .s_new_idx          (g_idx_all),
      .s_new_last         (g_last),
      .s_new_start        (g_dp),
      .s_new_start_part   (g_dpart),
      .s_new_rob          (s_ent_rob[g_e0*`LVL_ROB_W+:`LVL_ROB_W]),
      .s_new_func         (s_ent_amo[g_e0*`LVL_AMO_W+:`LVL_AMO_W]),
      .s_new_size         (s_ent_size[g_e0*`LVL_SIZE_W+:`LVL_SIZE_W]),
      .s_new_offset       (s_ent_offset[g_e0*3+:3]),
      .s_new_way          (s_mnt_way),
      .m_slot_free        (slot_free_any),
      .m_busy             (thread_busy),
      .m_cancel           (group_cancel),
      .m_cancel_start     (cancel_start),
      .m_cancel_start_part(cancel_start_part),
      .m_cancel_join      (cancel_join),
      .m_cancel_repair    (cancel_repair),
      .m_kill             (kill_thread),
      .m_kill_start       (kill_start),
      .m_kill_start_part  (kill_start_part),
      .m_mnt_busy         (mnt_busy),
      .m_mnt_repair       (mnt_repair),
      .s_ent_data         (s_ent_data),
      .s_part_free        (s_part_free),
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
      .m_own_atomic       (own_atomic),
      .m_lk_valid         (m_lk_valid),
      .m_lk_line          (m_lk_line),
      .m_lk_set           (m_lk_set),
      .m_lk_way           (m_lk_way),
      .m_vis_valid        (m_vis_valid),
      .m_vis_tid          (m_vis_tid),
      .m_vis_addr         (m_vis_addr),
      .m_vis_mask         (m_vis_mask),
      .m_vis_data         (m_vis_data),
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
      .m_free_valid       (wf_valid),
      .m_free_idx         (wf_idx),
      .m_free_tid         (wf_tid),
      .m_res_valid        (m_res_valid),
      .m_res_tid          (m_res_tid),
      .m_res_rob          (m_res_rob),
      .m_res_data         (m_res_data),
      .m_res_exc          (m_res_exc),
      .m_mnd_valid        (m_mnd_valid),
      .m_mnd_action       (m_mnd_action),
      .m_mnd_syndrome     (m_mnd_syndrome),
      .m_mnd_line         (m_mnd_line),
      .s_mnd_ready        (s_mnd_ready),
      .s_mnt_reserved     (s_mnt_reserved),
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

  // ---------------------------------------------------------------------------
  // QUEUE OUTPUTS
  // ---------------------------------------------------------------------------
  reg [THREADS*3-1:0] free_count;
  always @(*) begin
    m_free = {N{1'b0}};
    m_start = {N{1'b0}};
    m_ahead_set = {THREADS{1'b0}};
    free_count = {THREADS * 3{1'b0}};

    // Write access cycle
    for (j = 0; j < 2; j = j + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (wf_valid[j] && wf_idx[j*ID_W+:ID_W] == e[ID_W-1:0]) m_free[e] = 1'b1;
      end
      for (t = 0; t < THREADS; t = t + 1)
      if (wf_valid[j] && wf_tid[j*`LVL_TID_W+:`LVL_TID_W] == t[`LVL_TID_W-1:0])
        free_count[t*3+:3] = free_count[t*3+:3] + 3'd1;
    end
    for (t = 0; t < THREADS; t = t + 1) begin
      if (m_res_valid && m_res_tid == t[`LVL_TID_W-1:0]) m_ahead_set[t] = 1'b1;
    end

    // Entries leaving at D0 without a write
    for (e = 0; e < N; e = e + 1) begin
      if (d0_fence && g_e0 == e[ID_W-1:0]) m_free[e] = 1'b1;
      for (u = 0; u < UNITS; u = u + 1) begin
        if (d0_drop && g_last[u] && u < g_count && g_idx_all[u*ID_W+:ID_W] == e[ID_W-1:0])
          m_free[e] = 1'b1;
      end
      if ((d0_amo || d0_amo_drop) && g_e0 == e[ID_W-1:0]) m_start[e] = 1'b1;
    end
    for (t = 0; t < THREADS; t = t + 1) begin
      if (d0_fence && pick == t[`LVL_TID_W-1:0]) free_count[t*3+:3] = free_count[t*3+:3] + 3'd1;
      if (d0_drop && pick == t[`LVL_TID_W-1:0]) free_count[t*3+:3] = free_count[t*3+:3] + g_entries;
    end

    // Uncached write response
    for (e = 0; e < N; e = e + 1) if (uc_done && uc_idx_reg == e[ID_W-1:0]) m_free[e] = 1'b1;
    for (t = 0; t < THREADS; t = t + 1)
    if (uc_done && uc_tid_reg == t[`LVL_TID_W-1:0]) free_count[t*3+:3] = free_count[t*3+:3] + 3'd1;
  end

  // ---------------------------------------------------------------------------
  // THREAD STATE UPDATE
  // ---------------------------------------------------------------------------
  reg own_pending_reg;
  reg [`LVL_TID_W-1:0] own_tid_reg;
  reg own_atomic_reg;
  reg [2:0] own_join_reg;
  reg last_wk_valid_reg;
  reg [`LVL_WAKE_W-1:0] last_wk_kind_reg;
  reg [`LVL_WAKE_ID_W-1:0] last_wk_id_reg;

  function wake_match;
    input valid;
    input [`LVL_WAKE_W-1:0] kind;
    input [`LVL_WAKE_ID_W-1:0] id;
    input [2:0] wait_kind;
    input [`LVL_MSHR_ID_W-1:0] wait_id;
    begin
      wake_match = valid && (((wait_kind == W_FILL) && (kind == `LVL_WAKE_FILL) &&
                              (id == {{(`LVL_WAKE_ID_W - `LVL_MSHR_ID_W) {1'b0}}, wait_id})) ||
                             ((wait_kind == W_FREE) && (kind == `LVL_WAKE_MSHR_FREE)) ||
                             ((wait_kind == W_PUT) && (kind == `LVL_WAKE_PUT_ACK) &&
                              (id == {{(`LVL_WAKE_ID_W - `LVL_MSHR_ID_W) {1'b0}}, wait_id})));
    end
  endfunction

  assign cancel_thread = group_cancel | kill_thread;

  reg [2:0] status_wait;
  always @(*) begin
    case (s_own_status)
      OWN_ATTACH, OWN_ALLOC: status_wait = W_FILL;
      OWN_FULL: status_wait = W_FREE;
      default: status_wait = W_PUT;
    endcase
  end

  // Drain pointer after the group that D0 takes, and after an uncached write
  // The position is selected by comparing thread and step numbers. Synthesis reads an index
  // past the real positions as x, and the step count has room for more steps than there are.
  reg [POS_W-1:0] pick_dptr_next;
  reg [POS_W-1:0] uc_dptr_next;
  always @(*) begin
    pick_dptr_next = {POS_W{1'b0}};
    uc_dptr_next   = {POS_W{1'b0}};
    for (t = 0; t < THREADS; t = t + 1) begin
      for (k = 0; k < 5; k = k + 1) begin
        if (pick == t[`LVL_TID_W-1:0] && g_entries == k[2:0])
          pick_dptr_next = dptr_ahead[(t*5+k)*POS_W+:POS_W];
      end
      if (uc_tid_reg == t[`LVL_TID_W-1:0]) uc_dptr_next = dptr_ahead[(t*5+1)*POS_W+:POS_W];
    end
  end

  // Next wait of each thread, before a cancel or a restart
  // The wait starts from the current one. Written in the clocked case, it took an x default in
  // the waits that it keeps, and so left x in the equivalence reference.
  reg [THREADS*3-1:0] wait_next;
  reg [  THREADS-1:0] wait_woken;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      wait_next[t*3+:3] = wait_reg[t*3+:3];
      wait_woken[t] = wake_match(
        s_wk_valid,
        s_wk_kind,
        s_wk_id,
        wait_reg[t*3+:3],
        wait_id_reg[t*`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W]
      );
      case (wait_reg[t*3+:3])
        W_STATUS:
        if (own_pending_reg && own_tid_reg == t[`LVL_TID_W-1:0]) begin
          if (s_own_tag_bad) wait_next[t*3+:3] = W_REPAIR;
          else if (wake_match(
                  s_wk_valid, s_wk_kind, s_wk_id, status_wait, s_own_id
              ) || wake_match(
                  last_wk_valid_reg, last_wk_kind_reg, last_wk_id_reg, status_wait, s_own_id
              ))
            wait_next[t*3+:3] = W_NONE;
          else wait_next[t*3+:3] = status_wait;
        end
        W_FILL, W_FREE, W_PUT: if (wait_woken[t]) wait_next[t*3+:3] = W_NONE;
        W_MAINT: if (s_ras_end[`LVL_END_MAINT]) wait_next[t*3+:3] = W_NONE;
        W_REPAIR: if (s_ras_end[`LVL_END_REPAIR]) wait_next[t*3+:3] = W_NONE;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {THREADS * POS_W{1'b0}};
      dptr_reg <= {THREADS * POS_W{1'b0}};
      dpart_reg <= {THREADS{1'b0}};
      wait_reg <= {THREADS * 3{1'b0}};
      own_drop_reg <= {THREADS{1'b0}};
      drop_reg <= {THREADS{1'b0}};
      drop_join_reg <= {THREADS * 3{1'b0}};
      rr_reg <= RR_FIRST;
      own_pending_reg <= 1'b0;
      last_wk_valid_reg <= 1'b0;
      mnt_wait_reg <= 1'b0;
      m_st_err_set <= {THREADS{1'b0}};
    end else begin
      own_pending_reg   <= m_own_valid;
      last_wk_valid_reg <= s_wk_valid;
      if (mnt_repair) mnt_wait_reg <= 1'b1;
      else if (s_ras_end[`LVL_END_REPAIR]) mnt_wait_reg <= 1'b0;
      m_st_err_set <= {THREADS{1'b0}};

      for (t = 0; t < THREADS; t = t + 1) begin
        if (pick_valid && pick == t[`LVL_TID_W-1:0])
          rr_reg <= (t == THREADS - 1) ? RR_FIRST : (RR_FIRST << (t + 1));
      end

      for (t = 0; t < THREADS; t = t + 1) begin
        if (s_part_reset[t]) head_reg[t*POS_W+:POS_W] <= {1'b0, s_part_base[t*ID_W+:ID_W]};
        else head_reg[t*POS_W+:POS_W] <= head_ahead[t*8*POS_W+free_count[t*3+:3]*POS_W+:POS_W];

        // Drain waits
        wait_reg[t*3+:3] <= wait_next[t*3+:3];
        case (wait_reg[t*3+:3])
          W_STATUS:
          if (own_pending_reg && own_tid_reg == t[`LVL_TID_W-1:0]) begin
            wait_id_reg[t*`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W] <= s_own_id;
            // A store drops only after a Grant error of its own request. An AMO or SC also
            // faults when the MSHR it joined fails, or software would retry it for ever.
            own_drop_reg[t] <= s_own_status == OWN_ALLOC || own_atomic_reg;
            // The drop takes only the entries that sent the request. Stores of the line that
            // commit later are no part of it and ask for the line again.
            drop_join_reg[t*3+:3] <= own_join_reg;
          end
          W_FILL, W_FREE, W_PUT:
          if (wait_woken[t] && wait_reg[t*3+:3] == W_FILL && s_wk_err && own_drop_reg[t])
            drop_reg[t] <= 1'b1;
          default: ;
        endcase

        if (group_cancel[t]) begin
          wait_reg[t*3+:3] <= cancel_repair ? W_REPAIR : W_STATUS;
          dptr_reg[t*POS_W+:POS_W] <= cancel_start;
          dpart_reg[t] <= cancel_start_part;
        end
        // The group stopped in D3 is older than any group cancelled in D2 in this cycle.
        if (kill_thread[t]) begin
          wait_reg[t*3+:3] <= W_MAINT;
          dptr_reg[t*POS_W+:POS_W] <= kill_start;
          dpart_reg[t] <= kill_start_part;
        end

        if (s_part_reset[t]) begin
          dptr_reg[t*POS_W+:POS_W] <= {1'b0, s_part_base[t*ID_W+:ID_W]};
          dpart_reg[t] <= 1'b0;
          wait_reg[t*3+:3] <= W_NONE;
          drop_reg[t] <= 1'b0;
        end
      end

      for (t = 0; t < THREADS; t = t + 1) begin
        if (uc_state_reg == UC_RSP && s_ucw_rsp_valid && s_ucw_rsp_error &&
            uc_tid_reg == t[`LVL_TID_W-1:0])
          m_st_err_set[t] <= 1'b1;

        if (pick == t[`LVL_TID_W-1:0]) begin
          // D0 pointer advance
          if (d0_group || d0_drop || d0_fence || d0_amo || d0_amo_drop) begin
            dptr_reg[t*POS_W+:POS_W] <= pick_dptr_next;
            dpart_reg[t] <= g_next_part;
          end
          // A split store that loses part 0 loses part 1 as well, so the drop carries over to it.
          if (d0_drop && !s_ent_err[g_e0]) begin
            drop_reg[t] <= g_next_part;
            m_st_err_set[t] <= 1'b1;
          end
          // An AMO or SC whose ownership failed faults on its result and loses no store.
          if (d0_amo_drop) drop_reg[t] <= 1'b0;
        end

        if (uc_done && uc_tid_reg == t[`LVL_TID_W-1:0]) dptr_reg[t*POS_W+:POS_W] <= uc_dptr_next;
      end
    end
    own_tid_reg <= m_own_tid;
    own_atomic_reg <= own_atomic;
    own_join_reg <= cancel_join;
    last_wk_kind_reg <= s_wk_kind;
    last_wk_id_reg <= s_wk_id;
  end

  always @(*) m_head = head_cur;

  // ---------------------------------------------------------------------------
  // UNCACHED WRITE SEQUENCE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) uc_state_reg <= UC_IDLE;
    else begin
      case (uc_state_reg)
        UC_IDLE:
        if (d0_mmio) begin
          uc_state_reg <= UC_REQ;
          uc_tid_reg   <= pick;
          uc_idx_reg   <= g_e0;
        end
        UC_REQ:  if (s_ucw_ready) uc_state_reg <= UC_RSP;
        UC_RSP:
        if (s_ucw_rsp_valid) begin
          if (uc_more) uc_state_reg <= UC_REQ;
          else uc_state_reg <= UC_IDLE;
        end
        default: uc_state_reg <= UC_IDLE;
      endcase

      // The part flag is one select outside the case. Written in the case, it took an x default
      // in the states that keep it, and so left x in the equivalence reference.
      uc_part_reg <= (uc_state_reg == UC_IDLE) ? uc_part_reg && !d0_mmio :
                     uc_part_reg || (uc_state_reg == UC_RSP && s_ucw_rsp_valid && uc_more);
    end
  end

endmodule
