// Miss handling: MSHRs, fills, writebacks, probes and the L2 channels.
`include "lvl_defs.vh"

module lvl_miss #(
    parameter THREADS = 4,
    parameter LQ_ENTRIES = 72,
    parameter SQ_ENTRIES = 48,
    parameter MSHR_ENTRIES = 16
) (
    input clk,
    input rst,

    // LOAD MISSES
    input  [                        1:0] s_mq_valid,
    input  [          2*`LVL_LINE_W-1:0] s_mq_line,
    input  [           2*`LVL_SET_W-1:0] s_mq_set,
    input  [         2*`LVL_LQ_ID_W-1:0] s_mq_lq_id,
    input  [           2*`LVL_TID_W-1:0] s_mq_tid,
    output [                        3:0] m_mr_status,
    output [       2*`LVL_MSHR_ID_W-1:0] m_mr_id,
    input  [            2*`LVL_WAYS-1:0] s_ldt_bad,     // LS1, beside the hit
    output [                        1:0] m_mr_tag_bad,  // with m_mr_status
    input  [ 2*`LVL_WAYS*`LVL_TAG_W-1:0] s_ldt_tags,
    input  [2*`LVL_WAYS*`LVL_MESI_W-1:0] s_ldt_state,
    input  [          2*`LVL_PLRU_W-1:0] s_ldt_plru,
    input  [            2*`LVL_WAYS-1:0] s_ldt_skip,

    // OLDEST LOAD WAITING FOR AN MSHR
    input                       s_mw_valid,
    input  [  `LVL_LQ_ID_W-1:0] s_mw_lq_id,
    input  [   `LVL_LINE_W-1:0] s_mw_line,
    input  [    `LVL_SET_W-1:0] s_mw_set,
    output                      m_mg_valid,
    output [  `LVL_LQ_ID_W-1:0] m_mg_lq_id,
    output [`LVL_MSHR_ID_W-1:0] m_mg_mshr_id,

    // OWNERSHIP AND PREFETCH
    input                       s_own_valid,
    input  [   `LVL_LINE_W-1:0] s_own_line,
    input  [    `LVL_SET_W-1:0] s_own_set,
    input  [    `LVL_TID_W-1:0] s_own_tid,
    output [               1:0] m_own_status,
    output [`LVL_MSHR_ID_W-1:0] m_own_id,
    output                      m_own_tag_bad,
    input                       s_pf_valid,
    input  [   `LVL_LINE_W-1:0] s_pf_line,

    // PREFETCH REQUESTS
    input                                     s_pfq_valid,
    input  [                 `LVL_LINE_W-1:0] s_pfq_line,
    output                                    m_pfq_ready,
    input                                     s_pfq_cancel,
    input  [              `LVL_MSHR_ID_W-1:0] s_pfq_reserve,
    input  [                 2*`LVL_PA_W-1:0] s_mmio_base,
    input  [                 2*`LVL_PA_W-1:0] s_mmio_mask,
    input  [                             1:0] s_mmio_en,
    input  [            `LVL_MAX_THREADS-1:0] s_resv_valid,
    input  [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] s_resv_line,
    output                                    m_pfq_sent,
    output [                             1:0] m_pfq_useful,

    // UNCACHED
    input                    s_ucw_valid,
    input  [  `LVL_PA_W-1:0] s_ucw_addr,
    input  [`LVL_SIZE_W-1:0] s_ucw_size,
    input  [`LVL_MASK_W-1:0] s_ucw_mask,
    input  [  `LVL_XLEN-1:0] s_ucw_data,
    output                   m_ucw_ready,
    output                   m_ucw_rsp_valid,
    output                   m_ucw_rsp_error,
    input                    s_ucr_valid,
    input  [  `LVL_PA_W-1:0] s_ucr_addr,
    input  [`LVL_SIZE_W-1:0] s_ucr_size,
    output                   m_ucr_ready,
    output                   m_ucr_rsp_valid,
    output [  `LVL_XLEN-1:0] m_ucr_rsp_data,
    output                   m_ucr_rsp_error,

    // LOCKED LINES
    input [            6-1:0] s_lk_valid,
    input [6*`LVL_LINE_W-1:0] s_lk_line,
    input [ 6*`LVL_SET_W-1:0] s_lk_set,
    input [ 6*`LVL_WAY_W-1:0] s_lk_way,

    // L2 REQUEST
    output                       m_l2req_valid,
    output [   `LVL_L2REQ_W-1:0] m_l2req_op,
    output [   `LVL_L2_ID_W-1:0] m_l2req_id,
    output [      `LVL_PA_W-1:0] m_l2req_addr,
    output [    `LVL_SIZE_W-1:0] m_l2req_size,
    output [    `LVL_MASK_W-1:0] m_l2req_mask,
    output [    `LVL_BEAT_W-1:0] m_l2req_data,
    output                       m_l2req_beat,
    output                       m_l2req_last,
    output                       m_l2req_poison,
    input  [`LVL_L2_CLASSES-1:0] s_l2req_credit,

    // L2 RESPONSE
    input                    s_l2rsp_valid,
    input [`LVL_L2RSP_W-1:0] s_l2rsp_op,
    input [`LVL_L2_ID_W-1:0] s_l2rsp_id,
    input                    s_l2rsp_state,
    input [ `LVL_BEAT_W-1:0] s_l2rsp_data,
    input                    s_l2rsp_beat,
    input                    s_l2rsp_error,

    // L2 PROBE
    input                  s_l2prb_valid,
    input  [`LVL_PA_W-1:0] s_l2prb_addr,
    input                  s_l2prb_op,
    output                 m_l2prb_credit,

    // EVENTS
    output                      m_wk_valid,
    output [   `LVL_WAKE_W-1:0] m_wk_kind,
    output [`LVL_WAKE_ID_W-1:0] m_wk_id,
    output                      m_wk_err,
    output                      m_snp_valid,
    output [   `LVL_LINE_W-1:0] m_snp_line,
    output [    `LVL_TID_W-1:0] m_snp_tid,
    output                      m_snp_all,

    // THIRD TAG COPY
    output                             m_t3p_valid,
    output [           `LVL_SET_W-1:0] m_t3p_set,
    output                             m_t3m_valid,
    output                             m_t3m_pf,
    output [           `LVL_SET_W-1:0] m_t3m_set,
    input  [                      2:0] s_t3_gnt,
    input  [ `LVL_WAYS*`LVL_TAG_W-1:0] s_t3r_tags,
    input  [`LVL_WAYS*`LVL_MESI_W-1:0] s_t3r_state,
    input  [          `LVL_PLRU_W-1:0] s_t3r_plru,
    input  [            `LVL_WAYS-1:0] s_t3r_bad,

    // FILL
    output                                     m_fbw_valid,
    output                                     m_fbw_part,
    output [                   `LVL_SET_W-1:0] m_fbw_set,
    output [                   `LVL_WAY_W-1:0] m_fbw_way,
    output [                  `LVL_BEAT_W-1:0] m_fbw_data,
    output [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] m_fbw_check,
    output                                     m_fil_valid,
    output                                     m_fil_tag_we,
    output [                   `LVL_SET_W-1:0] m_fil_set,
    output [                   `LVL_WAY_W-1:0] m_fil_way,
    output [                   `LVL_TAG_W-1:0] m_fil_tag,
    output [                  `LVL_MESI_W-1:0] m_fil_state,
    output                                     m_fil_pf,
    output                                     m_fil_repair,
    output                                     m_fil_parity,
    output [              `LVL_TAG_WORD_W-1:0] m_fil_flip,
    output [              `LVL_TAG_COPIES-1:0] m_fil_flip_copies,

    // VICTIM AND PROBE READS
    output                                     m_mrd_valid,
    output                                     m_mrd_part,
    output [                   `LVL_SET_W-1:0] m_mrd_set,
    output [                   `LVL_WAY_W-1:0] m_mrd_way,
    input                                      s_mrd_gnt,
    input  [                  `LVL_BEAT_W-1:0] s_mrr_data,
    input  [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] s_mrr_check,

    // STATE WRITES
    output                   m_vic_valid,
    output [ `LVL_SET_W-1:0] m_vic_set,
    output [ `LVL_WAY_W-1:0] m_vic_way,
    output                   m_psw_valid,
    output [ `LVL_SET_W-1:0] m_psw_set,
    output [ `LVL_WAY_W-1:0] m_psw_way,
    output [`LVL_MESI_W-1:0] m_psw_state,

    // ERROR REPORTS OF THE VICTIM, PROBE AND MISS PIPES
    output [            `LVL_BEAT_HALVES-1:0] m_mde_valid,
    output [            `LVL_BEAT_HALVES-1:0] m_mde_uncorrectable,
    output [`LVL_BEAT_HALVES*`LVL_SYND_W-1:0] m_mde_syndrome,
    output [                  `LVL_SET_W-1:0] m_mde_set,
    output [                  `LVL_WAY_W-1:0] m_mde_way,
    output                                    m_mde_part,
    output [               `LVL_READER_W-1:0] m_mde_reader,
    output                                    m_mde_request,
    output                                    m_mtr_valid,
    output [                  `LVL_SET_W-1:0] m_mtr_set,
    output [                   `LVL_WAYS-1:0] m_mtr_ways,
    output [               `LVL_READER_W-1:0] m_mtr_reader,

    // TAG REPAIR WRITE
    input                   s_rtw_valid,
    input  [`LVL_SET_W-1:0] s_rtw_set,
    input  [`LVL_WAY_W-1:0] s_rtw_way,
    input  [`LVL_TAG_W-1:0] s_rtw_tag,
    output                  m_rtw_ready,
    output                  m_rtw_dropped,

    // LINE EVICTION
    input                    s_evq_valid,
    input                    s_evq_drop,
    input  [ `LVL_SET_W-1:0] s_evq_set,
    input  [ `LVL_WAY_W-1:0] s_evq_way,
    input  [`LVL_LINE_W-1:0] s_evq_line,
    output                   m_evq_ready,
    input                    s_mnd_valid,    // maintenance group end, lock still held
    input  [`LVL_LINE_W-1:0] s_mnd_line,
    input  [ `LVL_SET_W-1:0] s_mnt_set,      // maintenance queue head
    input  [ `LVL_WAY_W-1:0] s_mnt_way,
    output                   m_mnt_reserved,

    // VICTIM CHOICE
    input [           `LVL_KEEP_SLOTS-1:0] s_keep_valid,
    input [`LVL_KEEP_SLOTS*`LVL_SET_W-1:0] s_keep_set,
    input [`LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] s_keep_way,
    input [            `LVL_WAY_SLOTS-1:0] s_way_disable,

    // END EVENTS
    input [`LVL_END_W-1:0] s_ras_end,

    // ERROR INJECTION
    input                           s_inj_armed,
    input                           s_inj_tag,
    input  [   `LVL_HALF_IDX_W-1:0] s_inj_half,
    input  [`LVL_INJECT_COPY_W-1:0] s_inj_copy,
    input  [   `LVL_TAG_WORD_W-1:0] s_inj_mask,
    output                          m_inj_taken
);

  localparam LOCKS = 6;
  localparam N = MSHR_ENTRIES;

  // The reply to a miss is positional, so the LQ ID and thread are not
  // needed here, and every set index is the low bits of its line. Locks are
  // matched by line, so their set and way are not used either.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{s_mq_set, s_mq_lq_id, s_mq_tid, s_mw_set, s_own_set, s_own_tid,
                         s_t3_gnt[1], s_lk_set, s_lk_way, s_l2prb_addr[`LVL_LINE_OFF_W-1:0],
                         s_ras_end[`LVL_END_MAINT], THREADS[0], LQ_ENTRIES[0], SQ_ENTRIES[0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // RESPONSE DECODE
  wire rsp_grant = s_l2rsp_valid && (s_l2rsp_op == `LVL_L2RSP_GRANT);
  wire rsp_put_ack = s_l2rsp_valid && (s_l2rsp_op == `LVL_L2RSP_PUT_ACK);

  // INTERNAL NETS
  wire [N-1:0] mshr_ready;
  wire mshr_victim_rd;
  wire [N*`LVL_LINE_W-1:0] mshr_line;
  wire [N*`LVL_WAY_W-1:0] mshr_way;
  wire [N-1:0] mshr_getm;
  wire [N-1:0] mshr_upgrade;
  wire [N-1:0] mshr_pf;
  wire [5:0] req_credit;
  wire new_room;
  wire fill_free_valid;
  wire [`LVL_MSHR_ID_W-1:0] fill_free_id;
  wire err_free_valid;
  wire [`LVL_MSHR_ID_W-1:0] err_free_id;
  wire [1:0] fcam_valid;
  wire [2*`LVL_LINE_W-1:0] fcam_line;
  wire [2*`LVL_MSHR_ID_W-1:0] fcam_id;
  wire [2*`LVL_WAY_W-1:0] fcam_way;
  wire [1:0] fcam_upgrade;
  wire [N-1:0] wake_block;
  wire [7:0] prot_valid;
  wire [8*`LVL_SET_W-1:0] prot_set;
  wire [8*`LVL_WAY_W-1:0] prot_way;
  wire [2*`LVL_WB_ENTRIES-1:0] wb_state;
  wire [`LVL_WB_ENTRIES-1:0] wb_probed;
  wire [`LVL_WB_ENTRIES-1:0] wb_busy;
  wire [`LVL_WB_ENTRIES-1:0] wb_reading;
  wire [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line;
  wire [`LVL_WB_ENTRIES-1:0] wb_freed;
  wire wb_free_valid;
  wire [`LVL_WB_ID_W-1:0] wb_free_id;
  wire wba_valid;
  wire [`LVL_LINE_W-1:0] wba_line;
  wire [`LVL_WAY_W-1:0] wba_way;
  wire prb_set_valid;
  wire [`LVL_SET_W-1:0] prb_set;
  wire prb_way_valid;
  wire [`LVL_SET_W-1:0] prb_way_set;
  wire [`LVL_WAY_W-1:0] prb_way;
  wire snq_room;
  wire snq_empty;
  wire evict_valid;
  wire [`LVL_LINE_W-1:0] evict_line;
  wire req_sent_valid;
  wire new_valid;
  wire [`LVL_MSHR_ID_W-1:0] new_id;
  wire [`LVL_LINE_W-1:0] new_line;
  wire new_getm;
  wire new_sent;
  wire [`LVL_MSHR_ID_W-1:0] req_sent_id;
  wire free_valid;
  wire [`LVL_MSHR_ID_W-1:0] free_id;
  wire done_valid;
  wire [`LVL_MSHR_ID_W-1:0] done_id;
  wire retry_valid;
  wire [`LVL_MSHR_ID_W-1:0] retry_id;
  wire fillw_valid;
  wire [`LVL_MSHR_ID_W-1:0] fillw_id;
  wire fillw_err;
  wire gack_valid;
  wire [`LVL_MSHR_ID_W-1:0] gack_id;
  wire [`LVL_LINE_W-1:0] gack_line;
  wire drop_valid;
  wire [`LVL_LINE_W-1:0] drop_line;
  wire prd_valid;
  wire [`LVL_SET_W-1:0] prd_set;
  wire [`LVL_WAY_W-1:0] prd_way;
  wire prd_ready;
  wire prd_busy;
  wire ptake_valid;
  wire [`LVL_WB_ID_W-1:0] ptake_id;
  wire pfree_valid;
  wire [`LVL_WB_ID_W-1:0] pfree_id;
  wire psnp_valid;
  wire [`LVL_LINE_W-1:0] psnp_line;
  wire ack_valid;
  wire ack_has_data;
  wire ack_from_wb;
  wire [`LVL_WB_ID_W-1:0] ack_wb_id;
  wire [`LVL_LINE_W-1:0] ack_line;
  wire ack_sent;
  wire putm_sent_valid;
  wire [`LVL_WB_ID_W-1:0] putm_sent_id;
  wire ram_rd_en;
  wire [3:0] ram_rd_addr;
  wire [`LVL_BEAT_W-1:0] ram_rd_data;
  wire ram_rd_poison;
  wire mshr_wba_valid;
  wire [`LVL_LINE_W-1:0] mshr_wba_line;
  wire [`LVL_WAY_W-1:0] mshr_wba_way;
  wire evict_wba_valid;
  wire evq_held;
  wire mnt_held;
  wire prd_request;
  wire probe_mtr_valid;
  wire [`LVL_SET_W-1:0] probe_mtr_set;
  wire [`LVL_WAYS-1:0] probe_mtr_ways;
  wire miss_mtr_valid;
  wire [`LVL_SET_W-1:0] miss_mtr_set;
  wire [`LVL_WAYS-1:0] miss_mtr_ways;
  wire repair_end = s_ras_end[`LVL_END_REPAIR];

  // WAYS KEPT FROM VICTIM CHOICE
  // The error unit's slots, and the way of the last eviction that took a
  // writeback entry, held until the entry has read the line and for a few
  // cycles more. A silent eviction is not held, so the refetch of a clean
  // recovery can take the emptied way at once, as the victim rule asks. The
  // error unit keeps a retired way until its disable flop is set.
  localparam KEEP_SLOTS = `LVL_KEEP_SLOTS + 1;
  localparam HOLD_CYCLES = 4;

  reg hold_count_valid_reg;
  reg [2:0] hold_count_reg;
  reg hold_wb_reg;
  reg [`LVL_WB_ID_W-1:0] hold_wb_id_reg;
  reg [`LVL_SET_W-1:0] hold_set_reg;
  reg [`LVL_WAY_W-1:0] hold_way_reg;

  wire hold_valid = hold_count_valid_reg || (hold_wb_reg && wb_reading[hold_wb_id_reg]);

  always @(posedge clk) begin
    if (rst) begin
      hold_count_valid_reg <= 1'b0;
      hold_count_reg <= 3'd0;
      hold_wb_reg <= 1'b0;
    end else if (m_evq_ready) begin
      hold_count_valid_reg <= evict_wba_valid;
      hold_count_reg <= evict_wba_valid ? HOLD_CYCLES[2:0] : 3'd0;
      hold_wb_reg <= evict_wba_valid;
    end else begin
      hold_count_valid_reg <= (hold_count_reg > 3'd1);
      hold_count_reg <= (hold_count_reg != 3'd0) ? hold_count_reg - 3'd1 : 3'd0;
      hold_wb_reg <= hold_wb_reg && wb_reading[hold_wb_id_reg];
    end
  end

  always @(posedge clk) begin
    if (m_evq_ready) begin
      hold_wb_id_reg <= wb_free_id;
      hold_set_reg   <= s_evq_set;
      hold_way_reg   <= s_evq_way;
    end
  end

  // EVICTION QUALIFIERS
  // The lock of a maintenance group that has decided is its own, so the
  // eviction of its line does not wait for it. A clean recovery that is no
  // retirement ends without action when its way is reserved for a fill or
  // its line was installed again after the decision, because that fill
  // rewrote the whole line. An upgrade reserves nothing, so the recovery
  // invalidates the line under it. The recovery's way is the maintenance
  // head's, whose victim hold the MSHRs report.
  localparam RETIRE_SLOT = `LVL_KEEP_SLOTS - 1;

  wire evq_group_lock = s_mnd_valid && (s_mnd_line == s_evq_line);
  wire evq_retiring = s_keep_valid[RETIRE_SLOT] &&
      (s_keep_set[RETIRE_SLOT*`LVL_SET_W+:`LVL_SET_W] == s_evq_set) &&
      (s_keep_way[RETIRE_SLOT*`LVL_WAY_W+:`LVL_WAY_W] == s_evq_way);
  wire evq_recovery = !s_evq_drop && evq_group_lock && !evq_retiring;
  wire evq_reserved = mnt_held && (s_mnt_set == s_evq_set) && (s_mnt_way == s_evq_way);
  wire refill_now = m_fil_valid && !m_fil_repair && s_mnd_valid &&
      ({m_fil_tag, m_fil_set} == s_mnd_line);
  reg refill_seen_reg;

  always @(posedge clk) begin
    if (rst || !s_mnd_valid) begin
      refill_seen_reg <= 1'b0;
    end else if (refill_now) begin
      refill_seen_reg <= 1'b1;
    end
  end

  wire evq_refilled = refill_seen_reg || refill_now;

  // RESERVED WAY OF THE MAINTENANCE GROUP
  reg  mnt_reserved_reg;

  always @(posedge clk) begin
    if (rst) begin
      mnt_reserved_reg <= 1'b0;
    end else begin
      mnt_reserved_reg <= mnt_held;
    end
  end

  assign m_mnt_reserved = mnt_reserved_reg;

  wire [KEEP_SLOTS-1:0] keep_valid = {hold_valid, s_keep_valid};
  wire [KEEP_SLOTS*`LVL_SET_W-1:0] keep_set = {hold_set_reg, s_keep_set};
  wire [KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way = {hold_way_reg, s_keep_way};

  // WRITEBACK ENTRIES
  // An eviction takes its writeback entry in a cycle in which the miss
  // pipe and the load pipes see none free.
  wire mshr_wb_free_valid = wb_free_valid && !evict_wba_valid;

  assign wba_valid = mshr_wba_valid || evict_wba_valid;
  assign wba_line  = evict_wba_valid ? s_evq_line : mshr_wba_line;
  assign wba_way   = evict_wba_valid ? s_evq_way : mshr_wba_way;

  // TAG REPAIR REQUESTS
  // The probe pipe's request goes first, as in the repair queue's order. A
  // request that loses is found again by the next lookup of its set.
  reg mtr_valid_reg;
  reg [`LVL_SET_W-1:0] mtr_set_reg;
  reg [`LVL_WAYS-1:0] mtr_ways_reg;
  reg [`LVL_READER_W-1:0] mtr_reader_reg;

  always @(posedge clk) begin
    if (rst) begin
      mtr_valid_reg <= 1'b0;
    end else begin
      mtr_valid_reg <= probe_mtr_valid || miss_mtr_valid;
    end
  end

  always @(posedge clk) begin
    mtr_set_reg    <= probe_mtr_valid ? probe_mtr_set : miss_mtr_set;
    mtr_ways_reg   <= probe_mtr_valid ? probe_mtr_ways : miss_mtr_ways;
    mtr_reader_reg <= probe_mtr_valid ? `LVL_READER_PROBE : `LVL_READER_MISS;
  end

  assign m_mtr_valid  = mtr_valid_reg;
  assign m_mtr_set    = mtr_set_reg;
  assign m_mtr_ways   = mtr_ways_reg;
  assign m_mtr_reader = mtr_reader_reg;

  // MSHR FILE
  lvl_miss_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .LOCKS       (LOCKS),
      .KEEP_SLOTS  (KEEP_SLOTS)
  ) u_mshr (
      .clk            (clk),
      .rst            (rst),
      .mq_valid       (s_mq_valid),
      .mq_line        (s_mq_line),
      .ldt_tags       (s_ldt_tags),
      .ldt_state      (s_ldt_state),
      .ldt_plru       (s_ldt_plru),
      .ldt_skip       (s_ldt_skip),
      .ldt_bad        (s_ldt_bad),
      .mr_status      (m_mr_status),
      .mr_id          (m_mr_id),
      .mr_tag_bad     (m_mr_tag_bad),
      .mw_valid       (s_mw_valid),
      .mw_lq_id       (s_mw_lq_id),
      .mw_line        (s_mw_line),
      .mg_valid       (m_mg_valid),
      .mg_lq_id       (m_mg_lq_id),
      .mg_mshr_id     (m_mg_mshr_id),
      .own_valid      (s_own_valid),
      .own_line       (s_own_line),
      .own_status     (m_own_status),
      .own_id         (m_own_id),
      .own_tag_bad    (m_own_tag_bad),
      .pf_valid       (s_pf_valid),
      .pf_line        (s_pf_line),
      .pfq_valid      (s_pfq_valid),
      .pfq_line       (s_pfq_line),
      .pfq_ready      (m_pfq_ready),
      .pfq_cancel     (s_pfq_cancel),
      .pfq_reserve    (s_pfq_reserve),
      .mmio_base      (s_mmio_base),
      .mmio_mask      (s_mmio_mask),
      .mmio_en        (s_mmio_en),
      .resv_valid     (s_resv_valid),
      .resv_line      (s_resv_line),
      .pfq_sent       (m_pfq_sent),
      .pfq_useful     (m_pfq_useful),
      .lk_valid       (s_lk_valid),
      .lk_line        (s_lk_line),
      .t3m_valid      (m_t3m_valid),
      .t3m_pf         (m_t3m_pf),
      .t3m_set        (m_t3m_set),
      .t3m_gnt        (s_t3_gnt[2]),
      .t3r_tags       (s_t3r_tags),
      .t3r_state      (s_t3r_state),
      .t3r_plru       (s_t3r_plru),
      .t3r_bad        (s_t3r_bad),
      .v1_bad         (miss_mtr_valid),
      .mtr_set        (miss_mtr_set),
      .mtr_ways       (miss_mtr_ways),
      .repair_end     (repair_end),
      .keep_valid     (keep_valid),
      .keep_set       (keep_set),
      .keep_way       (keep_way),
      .way_disable    (s_way_disable),
      .evq_set        (s_evq_set),
      .evq_way        (s_evq_way),
      .evq_held       (evq_held),
      .mnt_set        (s_mnt_set),
      .mnt_way        (s_mnt_way),
      .mnt_held       (mnt_held),
      .fill_free_valid(fill_free_valid),
      .fill_free_id   (fill_free_id),
      .err_free_valid (err_free_valid),
      .err_free_id    (err_free_id),
      .fcam_valid     (fcam_valid),
      .fcam_line      (fcam_line),
      .fcam_id        (fcam_id),
      .fcam_way       (fcam_way),
      .fcam_upgrade   (fcam_upgrade),
      .wake_block     (wake_block),
      .prot_valid     (prot_valid),
      .prot_set       (prot_set),
      .prot_way       (prot_way),
      .wb_busy        (wb_busy),
      .wb_reading     (wb_reading),
      .wb_line        (wb_line),
      .wb_free_valid  (mshr_wb_free_valid),
      .wb_free_id     (wb_free_id),
      .wba_valid      (mshr_wba_valid),
      .wba_line       (mshr_wba_line),
      .wba_way        (mshr_wba_way),
      .prb_set_valid  (prb_set_valid),
      .prb_set        (prb_set),
      .prb_way_valid  (prb_way_valid),
      .prb_way_set    (prb_way_set),
      .prb_way        (prb_way),
      .snq_room       (snq_room),
      .vic_valid      (m_vic_valid),
      .vic_set        (m_vic_set),
      .vic_way        (m_vic_way),
      .evict_valid    (evict_valid),
      .evict_line     (evict_line),
      .req_sent_valid (req_sent_valid),
      .req_sent_id    (req_sent_id),
      .req_credit     (req_credit),
      .new_room       (new_room),
      .new_valid      (new_valid),
      .new_id         (new_id),
      .new_line       (new_line),
      .new_getm       (new_getm),
      .new_sent       (new_sent),
      .mshr_ready     (mshr_ready),
      .mshr_victim_rd (mshr_victim_rd),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .mshr_getm      (mshr_getm),
      .mshr_upgrade   (mshr_upgrade),
      .mshr_pf        (mshr_pf),
      .free_valid     (free_valid),
      .free_id        (free_id),
      .done_valid     (done_valid),
      .done_id        (done_id),
      .retry_valid    (retry_valid),
      .retry_id       (retry_id)
  );

  // FILL PIPELINE
  lvl_miss_fill #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_fill (
      .clk            (clk),
      .rst            (rst),
      .rsp_grant      (rsp_grant),
      .rsp_id         (s_l2rsp_id),
      .rsp_state      (s_l2rsp_state),
      .rsp_data       (s_l2rsp_data),
      .rsp_beat       (s_l2rsp_beat),
      .rsp_error      (s_l2rsp_error),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .mshr_upgrade   (mshr_upgrade),
      .mshr_pf        (mshr_pf),
      .fill_free_valid(fill_free_valid),
      .fill_free_id   (fill_free_id),
      .fcam_valid     (fcam_valid),
      .fcam_line      (fcam_line),
      .fcam_id        (fcam_id),
      .fcam_way       (fcam_way),
      .fcam_upgrade   (fcam_upgrade),
      .prot_valid     (prot_valid),
      .prot_set       (prot_set),
      .prot_way       (prot_way),
      .fbw_valid      (m_fbw_valid),
      .fbw_part       (m_fbw_part),
      .fbw_set        (m_fbw_set),
      .fbw_way        (m_fbw_way),
      .fbw_data       (m_fbw_data),
      .fbw_check      (m_fbw_check),
      .fil_valid      (m_fil_valid),
      .fil_tag_we     (m_fil_tag_we),
      .fil_set        (m_fil_set),
      .fil_way        (m_fil_way),
      .fil_tag        (m_fil_tag),
      .fil_state      (m_fil_state),
      .fil_pf         (m_fil_pf),
      .fil_repair     (m_fil_repair),
      .fil_parity     (m_fil_parity),
      .fil_flip       (m_fil_flip),
      .fil_flip_copies(m_fil_flip_copies),
      .inj_armed      (s_inj_armed),
      .inj_tag        (s_inj_tag),
      .inj_half       (s_inj_half),
      .inj_copy       (s_inj_copy),
      .inj_mask       (s_inj_mask),
      .inj_taken      (m_inj_taken),
      .rtw_valid      (s_rtw_valid),
      .rtw_set        (s_rtw_set),
      .rtw_way        (s_rtw_way),
      .rtw_tag        (s_rtw_tag),
      .rtw_ready      (m_rtw_ready),
      .rtw_dropped    (m_rtw_dropped),
      .keep_valid     (s_keep_valid),
      .keep_set       (s_keep_set),
      .keep_way       (s_keep_way),
      .inv_valid      ({m_vic_valid, m_psw_valid && (m_psw_state == `LVL_MESI_I)}),
      .inv_set        ({m_vic_set, m_psw_set}),
      .inv_way        ({m_vic_way, m_psw_way}),
      .fillw_valid    (fillw_valid),
      .fillw_id       (fillw_id),
      .fillw_err      (fillw_err),
      .gack_valid     (gack_valid),
      .gack_id        (gack_id),
      .gack_line      (gack_line),
      .drop_valid     (drop_valid),
      .drop_line      (drop_line)
  );

  // WRITEBACK BUFFER
  lvl_miss_wb u_wb (
      .clk              (clk),
      .rst              (rst),
      .wba_valid        (wba_valid),
      .wba_line         (wba_line),
      .wba_way          (wba_way),
      .wb_free_valid    (wb_free_valid),
      .wb_free_id       (wb_free_id),
      .wb_state         (wb_state),
      .wb_probed        (wb_probed),
      .wb_busy          (wb_busy),
      .wb_reading       (wb_reading),
      .wb_line          (wb_line),
      .wb_freed         (wb_freed),
      .prd_valid        (prd_valid),
      .prd_request      (prd_request),
      .prd_set          (prd_set),
      .prd_way          (prd_way),
      .prd_ready        (prd_ready),
      .prd_busy         (prd_busy),
      .ptake_valid      (ptake_valid),
      .ptake_id         (ptake_id),
      .pfree_valid      (pfree_valid),
      .pfree_id         (pfree_id),
      .putm_sent_valid  (putm_sent_valid),
      .putm_sent_id     (putm_sent_id),
      .rsp_put_ack      (rsp_put_ack),
      .rsp_id           (s_l2rsp_id[`LVL_WB_ID_W-1:0]),
      .ram_rd_en        (ram_rd_en),
      .ram_rd_addr      (ram_rd_addr),
      .ram_rd_data      (ram_rd_data),
      .ram_rd_poison    (ram_rd_poison),
      .mrd_valid        (m_mrd_valid),
      .mrd_part         (m_mrd_part),
      .mrd_set          (m_mrd_set),
      .mrd_way          (m_mrd_way),
      .mrd_gnt          (s_mrd_gnt),
      .mrr_data         (s_mrr_data),
      .mrr_check        (s_mrr_check),
      .mde_valid        (m_mde_valid),
      .mde_uncorrectable(m_mde_uncorrectable),
      .mde_syndrome     (m_mde_syndrome),
      .mde_set          (m_mde_set),
      .mde_way          (m_mde_way),
      .mde_part         (m_mde_part),
      .mde_reader       (m_mde_reader),
      .mde_request      (m_mde_request)
  );

  // PROBE PIPELINE
  lvl_miss_probe #(
      .LOCKS(LOCKS)
  ) u_probe (
      .clk            (clk),
      .rst            (rst),
      .prb_valid      (s_l2prb_valid),
      .prb_line       (s_l2prb_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W]),
      .prb_op         (s_l2prb_op),
      .prb_credit     (m_l2prb_credit),
      .t3p_valid      (m_t3p_valid),
      .t3p_set        (m_t3p_set),
      .t3p_gnt        (s_t3_gnt[0]),
      .t3r_tags       (s_t3r_tags),
      .t3r_state      (s_t3r_state),
      .t3r_bad        (s_t3r_bad),
      .mtr_valid      (probe_mtr_valid),
      .mtr_set        (probe_mtr_set),
      .mtr_ways       (probe_mtr_ways),
      .repair_end     (repair_end),
      .evq_valid      (s_evq_valid),
      .evq_drop       (s_evq_drop),
      .evq_set        (s_evq_set),
      .evq_way        (s_evq_way),
      .evq_line       (s_evq_line),
      .evq_held       (evq_held),
      .evq_reserved   (evq_reserved),
      .evq_group_lock (evq_group_lock),
      .evq_recovery   (evq_recovery),
      .evq_refilled   (evq_refilled),
      .evq_ready      (m_evq_ready),
      .wb_free_valid  (wb_free_valid),
      .ewb_valid      (evict_wba_valid),
      .lk_valid       (s_lk_valid),
      .lk_line        (s_lk_line),
      .mnd_valid      (s_mnd_valid),
      .mnd_line       (s_mnd_line),
      .wb_state       (wb_state),
      .wb_probed      (wb_probed),
      .wb_line        (wb_line),
      .ptake_valid    (ptake_valid),
      .ptake_id       (ptake_id),
      .pfree_valid    (pfree_valid),
      .pfree_id       (pfree_id),
      .prd_valid      (prd_valid),
      .prd_request    (prd_request),
      .prd_set        (prd_set),
      .prd_way        (prd_way),
      .prd_ready      (prd_ready),
      .prd_busy       (prd_busy),
      .psw_valid      (m_psw_valid),
      .psw_set        (m_psw_set),
      .psw_way        (m_psw_way),
      .psw_state      (m_psw_state),
      .psnp_valid     (psnp_valid),
      .psnp_line      (psnp_line),
      .snq_room       (snq_room),
      .snq_empty      (snq_empty),
      .prb_set_valid  (prb_set_valid),
      .prb_set        (prb_set),
      .prb_way_valid  (prb_way_valid),
      .prb_way_set    (prb_way_set),
      .prb_way        (prb_way),
      .ack_valid      (ack_valid),
      .ack_has_data   (ack_has_data),
      .ack_from_wb    (ack_from_wb),
      .ack_wb_id      (ack_wb_id),
      .ack_line       (ack_line),
      .ack_sent       (ack_sent),
      .putm_sent_valid(putm_sent_valid),
      .putm_sent_id   (putm_sent_id)
  );

  // REQUEST CHANNEL
  lvl_miss_chan #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_chan (
      .clk            (clk),
      .rst            (rst),
      .m_l2req_valid  (m_l2req_valid),
      .m_l2req_op     (m_l2req_op),
      .m_l2req_id     (m_l2req_id),
      .m_l2req_addr   (m_l2req_addr),
      .m_l2req_size   (m_l2req_size),
      .m_l2req_mask   (m_l2req_mask),
      .m_l2req_data   (m_l2req_data),
      .m_l2req_beat   (m_l2req_beat),
      .m_l2req_last   (m_l2req_last),
      .m_l2req_poison (m_l2req_poison),
      .s_l2req_credit (s_l2req_credit),
      .s_l2rsp_valid  (s_l2rsp_valid),
      .s_l2rsp_op     (s_l2rsp_op),
      .s_l2rsp_data   (s_l2rsp_data[`LVL_XLEN-1:0]),
      .s_l2rsp_error  (s_l2rsp_error),
      .mshr_ready     (mshr_ready),
      .mshr_victim_rd (mshr_victim_rd),
      .mshr_line      (mshr_line),
      .mshr_getm      (mshr_getm),
      .req_sent_valid (req_sent_valid),
      .req_sent_id    (req_sent_id),
      .req_credit     (req_credit),
      .new_room       (new_room),
      .new_valid      (new_valid),
      .new_id         (new_id),
      .new_line       (new_line),
      .new_getm       (new_getm),
      .new_sent       (new_sent),
      .gack_set_valid (gack_valid),
      .gack_set_id    (gack_id),
      .gack_set_line  (gack_line),
      .wb_state       (wb_state),
      .wb_probed      (wb_probed),
      .wb_line        (wb_line),
      .putm_sent_valid(putm_sent_valid),
      .putm_sent_id   (putm_sent_id),
      .ram_rd_en      (ram_rd_en),
      .ram_rd_addr    (ram_rd_addr),
      .ram_rd_data    (ram_rd_data),
      .ram_rd_poison  (ram_rd_poison),
      .ack_valid      (ack_valid),
      .ack_has_data   (ack_has_data),
      .ack_from_wb    (ack_from_wb),
      .ack_wb_id      (ack_wb_id),
      .ack_line       (ack_line),
      .ack_sent       (ack_sent),
      .s_ucw_valid    (s_ucw_valid),
      .s_ucw_addr     (s_ucw_addr),
      .s_ucw_size     (s_ucw_size),
      .s_ucw_mask     (s_ucw_mask),
      .s_ucw_data     (s_ucw_data),
      .m_ucw_ready    (m_ucw_ready),
      .m_ucw_rsp_valid(m_ucw_rsp_valid),
      .m_ucw_rsp_error(m_ucw_rsp_error),
      .s_ucr_valid    (s_ucr_valid),
      .s_ucr_addr     (s_ucr_addr),
      .s_ucr_size     (s_ucr_size),
      .m_ucr_ready    (m_ucr_ready),
      .m_ucr_rsp_valid(m_ucr_rsp_valid),
      .m_ucr_rsp_data (m_ucr_rsp_data),
      .m_ucr_rsp_error(m_ucr_rsp_error)
  );

  // EVENTS
  lvl_miss_event #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_event (
      .clk           (clk),
      .rst           (rst),
      .fillw_valid   (fillw_valid),
      .fillw_id      (fillw_id),
      .fillw_err     (fillw_err),
      .done_valid    (done_valid),
      .done_id       (done_id),
      .free_valid    (free_valid),
      .free_id       (free_id),
      .retry_valid   (retry_valid),
      .retry_id      (retry_id),
      .wb_freed      (wb_freed),
      .m_wk_valid    (m_wk_valid),
      .m_wk_kind     (m_wk_kind),
      .m_wk_id       (m_wk_id),
      .m_wk_err      (m_wk_err),
      .err_free_valid(err_free_valid),
      .err_free_id   (err_free_id),
      .wake_block    (wake_block),
      .evict_valid   (evict_valid),
      .evict_line    (evict_line),
      .psnp_valid    (psnp_valid),
      .psnp_line     (psnp_line),
      .drop_valid    (drop_valid),
      .drop_line     (drop_line),
      .snq_room      (snq_room),
      .snq_empty     (snq_empty),
      .m_snp_valid   (m_snp_valid),
      .m_snp_line    (m_snp_line),
      .m_snp_tid     (m_snp_tid),
      .m_snp_all     (m_snp_all)
  );

endmodule
