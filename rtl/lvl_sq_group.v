// Store queue drain groups: slots, their steps and ordered writes.
`include "lvl_defs.vh"

module lvl_sq_group #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // new group from D0
    input wire                      s_new_valid,
    input wire                      s_new_fail,
    input wire [    `LVL_TID_W-1:0] s_new_tid,
    input wire [               1:0] s_new_kind,
    input wire [   `LVL_LINE_W-1:0] s_new_line,
    input wire [               2:0] s_new_count,
    input wire                      s_new_pair,
    input wire [           4*3-1:0] s_new_bank,
    input wire [ 4*`LVL_MASK_W-1:0] s_new_mask,
    input wire [4*`LVL_SQ_ID_W-1:0] s_new_idx,
    input wire [             4-1:0] s_new_last,
    input wire [ `LVL_SQ_POS_W-1:0] s_new_start,
    input wire                      s_new_start_part,
    input wire [    `LVL_ROB_W-1:0] s_new_rob,
    input wire [    `LVL_AMO_W-1:0] s_new_func,
    input wire [   `LVL_SIZE_W-1:0] s_new_size,
    input wire [               2:0] s_new_offset,
    input wire [    `LVL_WAY_W-1:0] s_new_way,         // way of a maintenance group

    // slot state seen by D0
    output reg m_slot_free,
    output reg [THREADS-1:0] m_busy,
    output wire [THREADS-1:0] m_cancel,
    output wire [`LVL_SQ_POS_W-1:0] m_cancel_start,
    output wire m_cancel_start_part,
    output wire [2:0] m_cancel_join,  // units 1 to 3 of the group in D2 that hold entries of their own
    output wire m_cancel_repair,  // the lookup met bad parity
    output wire [THREADS-1:0] m_kill,  // uncorrectable half of a clean line, wait for maintenance
    output wire [`LVL_SQ_POS_W-1:0] m_kill_start,
    output wire m_kill_start_part,
    output reg m_mnt_busy,
    output wire m_mnt_repair,  // the maintenance lookup met bad parity

    // entry data and partitions, padded to every entry and thread number
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_XLEN-1:0] s_ent_data,
    input wire [          (1<<`LVL_TID_W)*7-1:0] s_part_free,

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
    output wire                   m_own_valid,
    output wire [`LVL_LINE_W-1:0] m_own_line,
    output wire [ `LVL_SET_W-1:0] m_own_set,
    output wire [ `LVL_TID_W-1:0] m_own_tid,
    output wire                   m_own_atomic,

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

    // entries written and results
    output wire [             2-1:0] m_free_valid,
    output wire [2*`LVL_SQ_ID_W-1:0] m_free_idx,
    output wire [  2*`LVL_TID_W-1:0] m_free_tid,
    output wire                      m_res_valid,
    output wire [    `LVL_TID_W-1:0] m_res_tid,
    output wire [    `LVL_ROB_W-1:0] m_res_rob,
    output wire [     `LVL_XLEN-1:0] m_res_data,
    output wire                      m_res_exc,

    // MAINTENANCE GROUP END
    output wire                    m_mnd_valid,
    output wire [`LVL_MAINT_W-1:0] m_mnd_action,
    output wire [ `LVL_SYND_W-1:0] m_mnd_syndrome,
    output wire [ `LVL_LINE_W-1:0] m_mnd_line,
    input  wire                    s_mnd_ready,
    input  wire                    s_mnt_reserved,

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

  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam SLOTS = 6;  // one lock per group in flight
  localparam UNITS = 4;  // word writes per group
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam HALVES = `LVL_HALVES;

  // Slot states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_LOOK = 4'd1;  // D1, third tag copy
  localparam [3:0] S_TAG = 4'd2;  // D2, hit and state
  localparam [3:0] S_RDREQ = 4'd3;  // merge read request
  localparam [3:0] S_RD1 = 4'd4;  // read address
  localparam [3:0] S_RD2 = 4'd5;  // read data, merge
  localparam [3:0] S_CALC = 4'd6;  // AMO ALU
  localparam [3:0] S_WRITE = 4'd7;  // write requests in program order
  localparam [3:0] S_LAST = 4'd8;  // last write in its access cycle
  localparam [3:0] S_FAIL = 4'd9;  // result without a write
  localparam [3:0] S_MEND = 4'd10;  // maintenance group ends, lock held

  // Group kinds
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;
  localparam [1:0] K_MAINT = 2'd3;

  localparam CHECK_W = `LVL_CHECK_W;
  localparam UNIT_CHECK_W = 2 * CHECK_W;

  integer s;
  integer j;

  // ---------------------------------------------------------------------------
  // SLOT STATE
  // ---------------------------------------------------------------------------
  reg [3:0] sl_state_reg[0:SLOTS-1];
  reg [`LVL_TID_W-1:0] sl_tid_reg[0:SLOTS-1];
  reg [1:0] sl_kind_reg[0:SLOTS-1];
  reg [LINE_W-1:0] sl_line_reg[0:SLOTS-1];
  reg [`LVL_WAY_W-1:0] sl_way_reg[0:SLOTS-1];
  reg [2:0] sl_count_reg[0:SLOTS-1];
  reg [2:0] sl_wptr_reg[0:SLOTS-1];
  reg sl_pair_reg[0:SLOTS-1];  // split store in one line: both parts in one cycle
  reg sl_fresh_reg[0:SLOTS-1];
  reg sl_drop_reg[0:SLOTS-1];
  reg [UNITS*3-1:0] sl_bank_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_mask_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_cmask_reg[0:SLOTS-1];
  reg [UNITS*XLEN-1:0] sl_data_reg[0:SLOTS-1];
  reg [UNITS*ID_W-1:0] sl_idx_reg[0:SLOTS-1];
  reg [UNITS-1:0] sl_last_reg[0:SLOTS-1];
  reg [HALVES-1:0] sl_rdneed_reg[0:SLOTS-1];
  reg [HALVES-1:0] sl_wrhalves_reg[0:SLOTS-1];
  reg [POS_W-1:0] sl_start_reg[0:SLOTS-1];
  reg sl_start_part_reg[0:SLOTS-1];
  reg [`LVL_ROB_W-1:0] sl_rob_reg[0:SLOTS-1];
  reg [`LVL_AMO_W-1:0] sl_func_reg[0:SLOTS-1];
  reg [`LVL_SIZE_W-1:0] sl_size_reg[0:SLOTS-1];
  reg [2:0] sl_offset_reg[0:SLOTS-1];
  reg [XLEN-1:0] sl_old_reg[0:SLOTS-1];  // AMO old word, then the result
  reg [UNITS*UNIT_CHECK_W-1:0] sl_check_reg[0:SLOTS-1];
  reg sl_dirty_reg[0:SLOTS-1];  // line in M under the lock
  reg sl_defer_reg[0:SLOTS-1];  // E line with a merge read: the state write waits for D3
  reg [`LVL_MAINT_W-1:0] sl_action_reg[0:SLOTS-1];
  reg [`LVL_SYND_W-1:0] sl_synd_reg[0:SLOTS-1];
  reg [SLOTS*SLOTS-1:0] older_reg;  // [i*SLOTS+j]: slot i holds an older group of its thread than slot j

  // Group stopped in D3, acted on in the next cycle
  reg kill_reg;
  reg [2:0] kill_slot_reg;
  reg [`LVL_TID_W-1:0] kill_tid_reg;
  reg [POS_W-1:0] kill_start_reg;
  reg kill_start_part_reg;

  reg [SLOTS-1:0] sl_busy;
  reg [SLOTS-1:0] sl_locked;
  reg [SLOTS-1:0] sl_mnt;
  always @(*) begin
    m_busy = {THREADS{1'b0}};
    m_mnt_busy = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      sl_busy[s]   = sl_state_reg[s] != S_IDLE;
      sl_locked[s] = (sl_state_reg[s] != S_IDLE) && (sl_state_reg[s] != S_LOOK);
      sl_mnt[s]    = sl_busy[s] && sl_kind_reg[s] == K_MAINT;
      if (sl_mnt[s]) m_mnt_busy = 1'b1;
      for (j = 0; j < THREADS; j = j + 1)
      if (sl_busy[s] && !sl_mnt[s] && sl_tid_reg[s] == j[`LVL_TID_W-1:0]) m_busy[j] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FREE SLOT
  // ---------------------------------------------------------------------------
  // A slot in its last access cycle takes the next group, because the write, the visibility
  // record and the frees of that cycle run from the write stage's own registers.
  wire [SLOTS-1:0] cancel_slot;
  reg [2:0] free_slot;
  always @(*) begin
    m_slot_free = 1'b0;
    free_slot   = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!sl_busy[s] || sl_state_reg[s] == S_LAST) begin
        m_slot_free = 1'b1;
        free_slot   = s[2:0];
      end
    end
  end


  // ---------------------------------------------------------------------------
  // STAGE SIGNALS
  // ---------------------------------------------------------------------------
  // D1 and D2
  wire [UNITS*XLEN-1:0] fill_data;
  wire [UNITS*`LVL_MASK_W-1:0] fill_cmask;
  wire [HALVES-1:0] fill_rdneed;
  wire [HALVES-1:0] fill_wrhalves;
  wire look_valid;
  wire [2:0] look_slot;
  wire tag_valid;
  wire [2:0] tag_slot;
  wire tag_mnt;
  wire tag_bad;
  wire tag_drain;
  wire tag_unique;
  wire tag_sc_fail;
  wire tag_dirty;
  wire tag_defer;
  wire tag_drop;
  wire [`LVL_WAY_W-1:0] tag_way;
  wire [`LVL_SET_W-1:0] tag_set;
  wire [HALVES-1:0] tag_rdneed;
  wire [POS_W-1:0] tag_start;
  wire tag_start_part;
  wire [`LVL_MESI_W-1:0] tag_mnt_state;
  wire [`LVL_TAG_W-1:0] tag_mnt_tag;
  wire [UNITS*UNIT_CHECK_W-1:0] store_check;
  wire [SLOTS-1:0] kill_slot;

  // Merge read and D3
  wire rd_granted;
  wire [2:0] rd_slot;
  wire [`LVL_SET_W-1:0] rd1_set;
  wire [`LVL_WAY_W-1:0] rd1_way;
  wire [2:0] rd2_slot;
  wire rd2_user;
  wire rd2_defer;
  wire [`LVL_TID_W-1:0] rd2_tid;
  wire [POS_W-1:0] rd2_start;
  wire rd2_start_part;
  wire [`LVL_SET_W-1:0] rd2_set;
  wire [`LVL_WAY_W-1:0] rd2_way;
  wire [SLOTS-1:0] rd2_young;
  wire rd2_cancelled;
  wire [UNITS*XLEN-1:0] merged;
  wire [UNITS*UNIT_CHECK_W-1:0] merged_check;
  wire [XLEN-1:0] fixed_word;
  wire clean_unc;
  wire kill_next;
  wire amo_fault;
  wire [`LVL_MAINT_W-1:0] mnt_action;
  wire [`LVL_SYND_W-1:0] mnt_synd;
  wire mnt_write;
  wire [XLEN-1:0] calc_new_lanes;
  wire [UNIT_CHECK_W-1:0] calc_check;
  wire [XLEN-1:0] calc_result;

  // ---------------------------------------------------------------------------
  // SLOT BUSES
  // ---------------------------------------------------------------------------
  reg [SLOTS*4-1:0] fl_state;
  reg [SLOTS*`LVL_TID_W-1:0] fl_tid;
  reg [SLOTS*2-1:0] fl_kind;
  reg [SLOTS*LINE_W-1:0] fl_line;
  reg [SLOTS*`LVL_WAY_W-1:0] fl_way;
  reg [SLOTS*3-1:0] fl_count;
  reg [SLOTS*3-1:0] fl_wptr;
  reg [SLOTS-1:0] fl_pair;
  reg [SLOTS-1:0] fl_drop;
  reg [SLOTS*UNITS*3-1:0] fl_bank;
  reg [SLOTS*UNITS*`LVL_MASK_W-1:0] fl_mask;
  reg [SLOTS*UNITS*XLEN-1:0] fl_data;
  reg [SLOTS*UNITS*UNIT_CHECK_W-1:0] fl_check;
  reg [SLOTS*UNITS*ID_W-1:0] fl_idx;
  reg [SLOTS*UNITS-1:0] fl_last;
  reg [SLOTS*`LVL_ROB_W-1:0] fl_rob;
  reg [SLOTS*XLEN-1:0] fl_old;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      fl_state[s*4+:4] = sl_state_reg[s];
      fl_tid[s*`LVL_TID_W+:`LVL_TID_W] = sl_tid_reg[s];
      fl_kind[s*2+:2] = sl_kind_reg[s];
      fl_line[s*LINE_W+:LINE_W] = sl_line_reg[s];
      fl_way[s*`LVL_WAY_W+:`LVL_WAY_W] = sl_way_reg[s];
      fl_count[s*3+:3] = sl_count_reg[s];
      fl_wptr[s*3+:3] = sl_wptr_reg[s];
      fl_pair[s] = sl_pair_reg[s];
      fl_drop[s] = sl_drop_reg[s];
      fl_bank[s*UNITS*3+:UNITS*3] = sl_bank_reg[s];
      fl_mask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W] = sl_mask_reg[s];
      // A store group writes straight from its merge in the cycle of its read data.
      fl_data[s*UNITS*XLEN+:UNITS*XLEN] = (sl_state_reg[s] == S_RD2) ? merged : sl_data_reg[s];
      fl_check[s*UNITS*UNIT_CHECK_W+:UNITS*UNIT_CHECK_W] = (sl_state_reg[s] == S_RD2) ?
          merged_check : sl_check_reg[s];
      fl_idx[s*UNITS*ID_W+:UNITS*ID_W] = sl_idx_reg[s];
      fl_last[s*UNITS+:UNITS] = sl_last_reg[s];
      fl_rob[s*`LVL_ROB_W+:`LVL_ROB_W] = sl_rob_reg[s];
      fl_old[s*XLEN+:XLEN] = sl_old_reg[s];
    end
  end

  // Fields that only the lookup and the merge read use
  reg [SLOTS-1:0] fl_fresh;
  reg [SLOTS-1:0] fl_defer;
  reg [SLOTS-1:0] fl_dirty;
  reg [SLOTS*HALVES-1:0] fl_rdneed;
  reg [SLOTS*HALVES-1:0] fl_wrhalves;
  reg [SLOTS*POS_W-1:0] fl_start;
  reg [SLOTS-1:0] fl_start_part;
  reg [SLOTS*UNITS*`LVL_MASK_W-1:0] fl_cmask;
  reg [SLOTS*UNITS*XLEN-1:0] fl_slot_data;
  reg [SLOTS*UNITS*UNIT_CHECK_W-1:0] fl_slot_check;
  reg [SLOTS*3-1:0] fl_offset;
  reg [SLOTS*`LVL_AMO_W-1:0] fl_func;
  reg [SLOTS*`LVL_SIZE_W-1:0] fl_size;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      fl_fresh[s] = sl_fresh_reg[s];
      fl_defer[s] = sl_defer_reg[s];
      fl_dirty[s] = sl_dirty_reg[s];
      fl_rdneed[s*HALVES+:HALVES] = sl_rdneed_reg[s];
      fl_wrhalves[s*HALVES+:HALVES] = sl_wrhalves_reg[s];
      fl_start[s*POS_W+:POS_W] = sl_start_reg[s];
      fl_start_part[s] = sl_start_part_reg[s];
      fl_cmask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W] = sl_cmask_reg[s];
      fl_slot_data[s*UNITS*XLEN+:UNITS*XLEN] = sl_data_reg[s];
      fl_slot_check[s*UNITS*UNIT_CHECK_W+:UNITS*UNIT_CHECK_W] = sl_check_reg[s];
      fl_offset[s*3+:3] = sl_offset_reg[s];
      fl_func[s*`LVL_AMO_W+:`LVL_AMO_W] = sl_func_reg[s];
      fl_size[s*`LVL_SIZE_W+:`LVL_SIZE_W] = sl_size_reg[s];
    end
  end

  // ---------------------------------------------------------------------------
  // FRESH SLOT FILL, D1 TAG LOOKUP AND D2 HIT CHECK
  // ---------------------------------------------------------------------------
  lvl_sq_lookup #(
      .THREADS(THREADS),
      .SLOTS  (SLOTS),
      .UNITS  (UNITS)
  ) u_lookup (
      .s_state         (fl_state),
      .s_busy          (sl_busy),
      .s_locked        (sl_locked),
      .s_mnt           (sl_mnt),
      .s_fresh         (fl_fresh),
      .s_tid           (fl_tid),
      .s_kind          (fl_kind),
      .s_line          (fl_line),
      .s_way           (fl_way),
      .s_drop          (fl_drop),
      .s_defer         (fl_defer),
      .s_rdneed        (fl_rdneed),
      .s_wrhalves      (fl_wrhalves),
      .s_rob           (fl_rob),
      .s_start         (fl_start),
      .s_start_part    (fl_start_part),
      .s_data          (fl_slot_data),
      .s_cmask         (fl_cmask),
      .s_older         (older_reg),
      .s_count         (fl_count),
      .s_bank          (fl_bank),
      .s_mask          (fl_mask),
      .s_idx           (fl_idx),
      .s_ent_data      (s_ent_data),
      .m_fill_data     (fill_data),
      .m_fill_cmask    (fill_cmask),
      .m_fill_rdneed   (fill_rdneed),
      .m_fill_wrhalves (fill_wrhalves),
      .s_kill          (kill_reg),
      .s_kill_slot     (kill_slot_reg),
      .s_kill_tid      (kill_tid_reg),
      .m_t3q_valid     (m_t3q_valid),
      .m_t3q_set       (m_t3q_set),
      .s_t3r_tags      (s_t3r_tags),
      .s_t3r_state     (s_t3r_state),
      .s_t3r_bad       (s_t3r_bad),
      .m_look_valid    (look_valid),
      .m_look_slot     (look_slot),
      .m_tag_valid     (tag_valid),
      .m_tag_slot      (tag_slot),
      .m_tag_mnt       (tag_mnt),
      .m_tag_bad       (tag_bad),
      .m_tag_drain     (tag_drain),
      .m_tag_unique    (tag_unique),
      .m_tag_sc_fail   (tag_sc_fail),
      .m_tag_dirty     (tag_dirty),
      .m_tag_defer     (tag_defer),
      .m_tag_drop      (tag_drop),
      .m_tag_way       (tag_way),
      .m_tag_set       (tag_set),
      .m_tag_rdneed    (tag_rdneed),
      .m_tag_start     (tag_start),
      .m_tag_start_part(tag_start_part),
      .m_tag_mnt_state (tag_mnt_state),
      .m_tag_mnt_tag   (tag_mnt_tag),
      .m_store_check   (store_check),
      .m_cancel_slot   (cancel_slot),
      .m_kill_slot     (kill_slot),
      .m_cancel        (m_cancel),
      .m_cancel_repair (m_cancel_repair),
      .m_kill          (m_kill),
      .m_mnt_repair    (m_mnt_repair),
      .m_own_valid     (m_own_valid),
      .m_own_line      (m_own_line),
      .m_own_set       (m_own_set),
      .m_own_tid       (m_own_tid),
      .m_own_atomic    (m_own_atomic),
      .m_scq_valid     (m_scq_valid),
      .m_scq_tid       (m_scq_tid),
      .m_scq_line      (m_scq_line),
      .m_scq_rob       (m_scq_rob),
      .s_sc_ok         (s_sc_ok),
      .m_lk_valid      (m_lk_valid),
      .m_lk_line       (m_lk_line),
      .m_lk_set        (m_lk_set),
      .m_lk_way        (m_lk_way),
      .m_dtr_valid     (m_dtr_valid),
      .m_dtr_set       (m_dtr_set),
      .m_dtr_ways      (m_dtr_ways),
      .m_dtr_reader    (m_dtr_reader)
  );

  // ---------------------------------------------------------------------------
  // MERGE READ, D3 AND AMO COMPUTE
  // ---------------------------------------------------------------------------
  lvl_sq_read #(
      .SLOTS(SLOTS),
      .UNITS(UNITS)
  ) u_read (
      .s_state            (fl_state),
      .s_tid              (fl_tid),
      .s_kind             (fl_kind),
      .s_line             (fl_line),
      .s_way              (fl_way),
      .s_dirty            (fl_dirty),
      .s_defer            (fl_defer),
      .s_rdneed           (fl_rdneed),
      .s_start            (fl_start),
      .s_start_part       (fl_start_part),
      .s_bank             (fl_bank),
      .s_cmask            (fl_cmask),
      .s_data             (fl_slot_data),
      .s_check            (fl_slot_check),
      .s_old              (fl_old),
      .s_offset           (fl_offset),
      .s_func             (fl_func),
      .s_size             (fl_size),
      .s_older            (older_reg),
      .s_cancel_slot      (cancel_slot),
      .s_tag_valid        (tag_valid),
      .s_tag_slot         (tag_slot),
      .s_tag_rdneed       (tag_rdneed),
      .m_drb_rd_halves    (m_drb_rd_halves),
      .s_drb_wr_halves    (m_drb_wr_halves),
      .s_drg_gnt          (s_drg_gnt),
      .s_drr_data         (s_drr_data),
      .s_drr_check        (s_drr_check),
      .m_rd_granted       (rd_granted),
      .m_rd_slot          (rd_slot),
      .m_rd1_set          (rd1_set),
      .m_rd1_way          (rd1_way),
      .m_rd2_slot         (rd2_slot),
      .m_rd2_user         (rd2_user),
      .m_rd2_defer        (rd2_defer),
      .m_rd2_tid          (rd2_tid),
      .m_rd2_start        (rd2_start),
      .m_rd2_start_part   (rd2_start_part),
      .m_rd2_set          (rd2_set),
      .m_rd2_way          (rd2_way),
      .m_rd2_young        (rd2_young),
      .m_rd2_cancelled    (rd2_cancelled),
      .m_merged           (merged),
      .m_merged_check     (merged_check),
      .m_fixed_word       (fixed_word),
      .m_clean_unc        (clean_unc),
      .m_kill_next        (kill_next),
      .m_amo_fault        (amo_fault),
      .m_mnt_action       (mnt_action),
      .m_mnt_synd         (mnt_synd),
      .m_mnt_write        (mnt_write),
      .m_dde_valid        (m_dde_valid),
      .m_dde_uncorrectable(m_dde_uncorrectable),
      .m_dde_poison       (m_dde_poison),
      .m_dde_syndrome     (m_dde_syndrome),
      .m_dde_set          (m_dde_set),
      .m_dde_way          (m_dde_way),
      .m_dde_line         (m_dde_line),
      .m_dde_reader       (m_dde_reader),
      .m_alu_func         (m_alu_func),
      .m_alu_size         (m_alu_size),
      .m_alu_old          (m_alu_old),
      .m_alu_opnd         (m_alu_opnd),
      .s_alu_new          (s_alu_new),
      .m_calc_new_lanes   (calc_new_lanes),
      .m_calc_check       (calc_check),
      .m_calc_result      (calc_result)
  );


  // ---------------------------------------------------------------------------
  // WRITE STAGE
  // ---------------------------------------------------------------------------
  wire [2:0] wa_slot;
  wire wa_go;
  wire wa_two;
  wire wa_done;
  wire wa_fail;
  wire [2:0] wb_slot;
  wire wb_go;
  wire wb_done;
  wire rd_denied = (m_drb_rd_halves != {HALVES{1'b0}}) && !rd_granted;

  lvl_sq_write #(
      .SLOTS(SLOTS),
      .UNITS(UNITS)
  ) u_write (
      .clk            (clk),
      .rst            (rst),
      .s_state        (fl_state),
      .s_busy         (sl_busy),
      .s_tid          (fl_tid),
      .s_kind         (fl_kind),
      .s_line         (fl_line),
      .s_way          (fl_way),
      .s_count        (fl_count),
      .s_wptr         (fl_wptr),
      .s_pair         (fl_pair),
      .s_drop         (fl_drop),
      .s_bank         (fl_bank),
      .s_mask         (fl_mask),
      .s_data         (fl_data),
      .s_check        (fl_check),
      .s_kill         (kill_reg),
      .s_kill_slots   (kill_slot),
      .s_rd2_young    (rd2_young),
      .s_idx          (fl_idx),
      .s_last         (fl_last),
      .s_rob          (fl_rob),
      .s_old          (fl_old),
      .s_older        (older_reg),
      .s_part_free    (s_part_free),
      .s_rd_denied    (rd_denied),
      .m_a_slot       (wa_slot),
      .m_a_go         (wa_go),
      .m_a_two        (wa_two),
      .m_a_done       (wa_done),
      .m_a_fail       (wa_fail),
      .m_b_slot       (wb_slot),
      .m_b_go         (wb_go),
      .m_b_done       (wb_done),
      .m_drb_wr_halves(m_drb_wr_halves),
      .m_drb_urgent   (m_drb_urgent),
      .s_drg_gnt      (s_drg_gnt),
      .m_drb_wdata    (m_drb_wdata),
      .m_drb_check    (m_drb_check),
      .m_drb_wr_use   (m_drb_wr_use),
      .m_drb_bank_set (m_drb_bank_set),
      .m_drb_bank_way (m_drb_bank_way),
      .m_vis_valid    (m_vis_valid),
      .m_vis_tid      (m_vis_tid),
      .m_vis_addr     (m_vis_addr),
      .m_vis_mask     (m_vis_mask),
      .m_vis_data     (m_vis_data),
      .m_free_valid   (m_free_valid),
      .m_free_idx     (m_free_idx),
      .m_free_tid     (m_free_tid),
      .m_res_valid    (m_res_valid),
      .m_res_tid      (m_res_tid),
      .m_res_rob      (m_res_rob),
      .m_res_data     (m_res_data),
      .m_res_exc      (m_res_exc)
  );

  // Merge read address
  assign m_drb_set = rd1_set;
  assign m_drb_way = rd1_way;

  // Line state E to M in the cycle after a successful lookup, because the write that follows is
  // certain and two lines can be written in one cycle.
  // A group that merges into an E line writes the state after its D3 read instead, because an
  // uncorrectable half there stops it with the line still clean. No lookup is granted in its D2
  // cycle, so the two state writes never meet.
  // A group in D2 that a stop in D3 cancels in the next cycle has its registered state write
  // dropped there, because the line must stay clean with nothing written.
  wire tag_dsw = tag_drain && tag_unique && !tag_sc_fail && !tag_drop && !tag_defer &&
                 !cancel_slot[tag_slot];
  wire rd2_dsw = rd2_user && rd2_defer && !clean_unc && !amo_fault && !rd2_cancelled;
  reg dsw_valid_reg;
  reg [2:0] dsw_slot_reg;
  reg [`LVL_SET_W-1:0] dsw_set_reg;
  reg [`LVL_WAY_W-1:0] dsw_way_reg;
  always @(posedge clk) begin
    if (rst) dsw_valid_reg <= 1'b0;
    else dsw_valid_reg <= tag_dsw || rd2_dsw;
    dsw_slot_reg <= rd2_dsw ? rd2_slot : tag_slot;
    dsw_set_reg <= rd2_dsw ? rd2_set : tag_set;
    dsw_way_reg <= rd2_dsw ? rd2_way : tag_way;
  end
  assign m_dsw_valid         = dsw_valid_reg && !kill_slot[dsw_slot_reg];
  assign m_dsw_set           = dsw_set_reg;
  assign m_dsw_way           = dsw_way_reg;

  // Restart point of a cancelled thread
  assign m_cancel_start      = tag_start;
  assign m_cancel_start_part = tag_start_part;
  assign m_kill_start        = kill_start_reg;
  assign m_kill_start_part   = kill_start_part_reg;

  // Coalesced entries of the group in D2
  reg [2:0] tag_join;
  always @(*) begin
    tag_join = 3'b000;
    for (s = 0; s < SLOTS; s = s + 1)
    if (tag_slot == s[2:0] && !sl_pair_reg[s]) tag_join = sl_last_reg[s][UNITS-1:1];
  end
  assign m_cancel_join = tag_join;

  // A miss in D2 or a stop in D3 cancels its thread's new group as well.
  reg new_cancelled;
  always @(*) begin
    new_cancelled = 1'b0;
    for (s = 0; s < THREADS; s = s + 1)
    if (s_new_tid == s[`LVL_TID_W-1:0] && s_new_kind != K_MAINT)
      new_cancelled = m_cancel[s] || m_kill[s];
  end

  // ---------------------------------------------------------------------------
  // RESERVED WAY
  // ---------------------------------------------------------------------------
  // A maintenance group whose way an MSHR or fill has taken as a victim in any cycle from D2 to
  // D3 ends without action. The reservation is a flop of the miss unit and shows the cycle before. From D2 the
  // group's lock keeps every new victim choice off the way, so a fill that writes it between
  // the D3 read and the group's write comes from an MSHR that took it before D2. That MSHR holds
  // the way until the fill's last write, which covers some cycle from D2 - 1 to D3 - 1.
  reg mnt_reserved_reg;
  reg mnt_checking;
  always @(*) begin
    mnt_checking = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_mnt[s] && (sl_state_reg[s] == S_RDREQ || sl_state_reg[s] == S_RD1))
        mnt_checking = 1'b1;
    end
  end
  wire mnt_reserved = mnt_reserved_reg || s_mnt_reserved;

  always @(posedge clk) begin
    if (rst) mnt_reserved_reg <= 1'b0;
    else if (tag_mnt) mnt_reserved_reg <= s_mnt_reserved;
    else if (mnt_checking) mnt_reserved_reg <= mnt_reserved;
  end

  // ---------------------------------------------------------------------------
  // SLOT STEPS
  // ---------------------------------------------------------------------------
  // The next state and write pointer of each slot start from the current ones. Written in the
  // clocked case, the state took an x default where it holds, and so left x in the reference.
  reg [SLOTS*4-1:0] state_next;
  reg [SLOTS*3-1:0] wptr_next;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      state_next[s*4+:4] = sl_state_reg[s];
      wptr_next[s*3+:3]  = sl_wptr_reg[s];
      case (sl_state_reg[s])
        S_LOOK:  if (look_valid && look_slot == s[2:0] && s_t3_gnt) state_next[s*4+:4] = S_TAG;
        S_TAG: begin
          if (tag_bad) state_next[s*4+:4] = S_IDLE;
          else if (sl_kind_reg[s] == K_MAINT && tag_mnt_state == `LVL_MESI_I)
            state_next[s*4+:4] = S_MEND;
          else if (sl_kind_reg[s] == K_MAINT)
            state_next[s*4+:4] = (rd_granted && rd_slot == s[2:0]) ? S_RD1 : S_RDREQ;
          else if (sl_kind_reg[s] == K_SC && !s_sc_ok) state_next[s*4+:4] = S_FAIL;
          else if (!tag_unique) state_next[s*4+:4] = S_IDLE;
          else if (sl_rdneed_reg[s] != {HALVES{1'b0}})
            state_next[s*4+:4] = (rd_granted && rd_slot == s[2:0]) ? S_RD1 : S_RDREQ;
          else state_next[s*4+:4] = S_WRITE;
        end
        S_RDREQ: if (rd_granted && rd_slot == s[2:0]) state_next[s*4+:4] = S_RD1;
        S_RD1:   state_next[s*4+:4] = S_RD2;
        S_RD2: begin
          if (sl_kind_reg[s] == K_MAINT)
            state_next[s*4+:4] = (mnt_write && !mnt_reserved) ? S_WRITE : S_MEND;
          else if (sl_kind_reg[s] == K_AMO) state_next[s*4+:4] = amo_fault ? S_FAIL : S_CALC;
          else if (wa_slot == s[2:0] && wa_go) begin
            wptr_next[s*3+:3]  = sl_wptr_reg[s] + (wa_two ? 3'd2 : 3'd1);
            state_next[s*4+:4] = wa_done ? S_LAST : S_WRITE;
          end else if (wb_slot == s[2:0] && wb_go) begin
            wptr_next[s*3+:3]  = sl_wptr_reg[s] + 3'd1;
            state_next[s*4+:4] = wb_done ? S_LAST : S_WRITE;
          end else state_next[s*4+:4] = S_WRITE;
        end
        S_CALC:  state_next[s*4+:4] = S_WRITE;
        S_WRITE:
        if (wa_slot == s[2:0] && wa_go) begin
          wptr_next[s*3+:3] = sl_wptr_reg[s] + (wa_two ? 3'd2 : 3'd1);
          if (wa_done) state_next[s*4+:4] = (sl_kind_reg[s] == K_MAINT) ? S_MEND : S_LAST;
        end else if (wb_slot == s[2:0] && wb_go) begin
          wptr_next[s*3+:3] = sl_wptr_reg[s] + 3'd1;
          if (wb_done) state_next[s*4+:4] = S_LAST;
        end
        S_LAST:  state_next[s*4+:4] = S_IDLE;
        S_FAIL:  if (wa_fail && wa_slot == s[2:0]) state_next[s*4+:4] = S_IDLE;
        S_MEND:  if (s_mnd_ready) state_next[s*4+:4] = S_IDLE;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT UPDATE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        sl_state_reg[s] <= S_IDLE;
        sl_fresh_reg[s] <= 1'b0;
      end
      older_reg <= {SLOTS * SLOTS{1'b0}};
      kill_reg  <= 1'b0;
    end else begin
      kill_reg <= kill_next;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (sl_fresh_reg[s]) sl_fresh_reg[s] <= 1'b0;
        sl_state_reg[s] <= state_next[s*4+:4];
        sl_wptr_reg[s]  <= wptr_next[s*3+:3];
        if (sl_state_reg[s] == S_TAG) begin
          sl_way_reg[s]   <= tag_way;
          sl_dirty_reg[s] <= tag_dirty;
          sl_defer_reg[s] <= tag_defer && !tag_mnt;
          sl_check_reg[s] <= store_check;
          if (sl_kind_reg[s] == K_MAINT) begin
            sl_line_reg[s]   <= {tag_mnt_tag, sl_line_reg[s][`LVL_SET_W-1:0]};
            sl_action_reg[s] <= `LVL_MAINT_NONE;
            sl_synd_reg[s]   <= {`LVL_SYND_W{1'b0}};
          end
        end
        if (sl_state_reg[s] == S_RD2) begin
          sl_check_reg[s] <= merged_check;
          if (sl_kind_reg[s] == K_MAINT) begin
            sl_action_reg[s] <= mnt_reserved ? `LVL_MAINT_NONE : mnt_action;
            sl_synd_reg[s]   <= mnt_reserved ? {`LVL_SYND_W{1'b0}} : mnt_synd;
          end
          if (amo_fault) sl_drop_reg[s] <= 1'b1;
        end
        if (sl_state_reg[s] == S_CALC)
          sl_check_reg[s] <= {sl_check_reg[s][UNITS*UNIT_CHECK_W-1:UNIT_CHECK_W], calc_check};

        // Fresh slot fill
        if (sl_fresh_reg[s]) begin
          sl_cmask_reg[s] <= fill_cmask;
          sl_rdneed_reg[s] <= fill_rdneed;
          sl_wrhalves_reg[s] <= fill_wrhalves;
        end

        // Group data and old word
        // Each is one select under one enable. Written in the state case, they took an x default
        // in the states that keep them, and so left x in the equivalence reference.
        if (sl_fresh_reg[s] || sl_state_reg[s] == S_RD2 || sl_state_reg[s] == S_CALC)
          sl_data_reg[s] <= sl_fresh_reg[s] ? fill_data :
                            (sl_state_reg[s] == S_RD2) ? merged :
                            {sl_data_reg[s][UNITS*XLEN-1:XLEN], calc_new_lanes};
        if (sl_state_reg[s] == S_RD2 || sl_state_reg[s] == S_CALC)
          sl_old_reg[s] <= (sl_state_reg[s] == S_RD2) ? fixed_word[XLEN-1:0] : calc_result;

        if (cancel_slot[s]) sl_state_reg[s] <= S_IDLE;
      end

      // Slot allocation from D0
      if (s_new_valid && !new_cancelled) begin
        sl_state_reg[free_slot] <= s_new_fail ? S_FAIL : S_LOOK;
        sl_fresh_reg[free_slot] <= !s_new_fail;
        sl_tid_reg[free_slot] <= s_new_tid;
        sl_kind_reg[free_slot] <= s_new_kind;
        sl_line_reg[free_slot] <= s_new_line;
        sl_count_reg[free_slot] <= s_new_count;
        sl_wptr_reg[free_slot] <= 3'd0;
        sl_pair_reg[free_slot] <= s_new_pair;
        sl_drop_reg[free_slot] <= s_new_fail;
        sl_bank_reg[free_slot] <= s_new_bank;
        sl_mask_reg[free_slot] <= s_new_mask;
        sl_idx_reg[free_slot] <= s_new_idx;
        sl_last_reg[free_slot] <= s_new_last;
        sl_start_reg[free_slot] <= s_new_start;
        sl_start_part_reg[free_slot] <= s_new_start_part;
        sl_rob_reg[free_slot] <= s_new_rob;
        sl_func_reg[free_slot] <= s_new_func;
        sl_size_reg[free_slot] <= s_new_size;
        sl_offset_reg[free_slot] <= s_new_offset;
        sl_way_reg[free_slot] <= s_new_way;
        sl_defer_reg[free_slot] <= 1'b0;
        // Groups are ordered within their thread only. A maintenance group belongs to no thread
        // and orders with no group.
        for (s = 0; s < SLOTS; s = s + 1) begin
          older_reg[s*SLOTS+{29'd0, free_slot}] <= sl_busy[s] && !cancel_slot[s] && !sl_mnt[s] &&
                                                   sl_tid_reg[s] == s_new_tid &&
                                                   (s[2:0] != free_slot) && s_new_kind != K_MAINT;
          older_reg[{29'd0, free_slot}*SLOTS+s] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    kill_slot_reg <= rd2_slot;
    kill_tid_reg <= rd2_tid;
    kill_start_reg <= rd2_start;
    kill_start_part_reg <= rd2_start_part;
  end

  // ---------------------------------------------------------------------------
  // MAINTENANCE GROUP END
  // ---------------------------------------------------------------------------
  reg mend_valid;
  reg [`LVL_MAINT_W-1:0] mend_action;
  reg [`LVL_SYND_W-1:0] mend_synd;
  reg [LINE_W-1:0] mend_line;
  always @(*) begin
    mend_valid  = 1'b0;
    mend_action = `LVL_MAINT_NONE;
    mend_synd   = {`LVL_SYND_W{1'b0}};
    mend_line   = {LINE_W{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_state_reg[s] == S_MEND) begin
        mend_valid  = 1'b1;
        mend_action = sl_action_reg[s];
        mend_synd   = sl_synd_reg[s];
        mend_line   = sl_line_reg[s];
      end
    end
  end
  assign m_mnd_valid = mend_valid;
  assign m_mnd_action = mend_action;
  assign m_mnd_syndrome = mend_synd;
  assign m_mnd_line = mend_line;

endmodule
