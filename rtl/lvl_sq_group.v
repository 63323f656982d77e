// Store queue drain groups: tag lookup, merge reads, AMO compute, ordered writes and line locks.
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
    output reg [THREADS-1:0] m_cancel,
    output wire [`LVL_SQ_POS_W-1:0] m_cancel_start,
    output wire m_cancel_start_part,
    output reg m_cancel_repair,  // the lookup met bad parity
    output reg [THREADS-1:0] m_kill,  // uncorrectable half of a clean line, wait for maintenance
    output wire [`LVL_SQ_POS_W-1:0] m_kill_start,
    output wire m_kill_start_part,
    output reg m_mnt_busy,
    output wire m_mnt_repair,  // the maintenance lookup met bad parity

    // entry data and partitions, padded to every entry and thread number
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_XLEN-1:0] s_ent_data,
    input wire [          (1<<`LVL_TID_W)*7-1:0] s_part_free,

    // third tag copy
    output reg                              m_t3q_valid,
    output reg  [           `LVL_SET_W-1:0] m_t3q_set,
    input  wire                             s_t3_gnt,
    input  wire [ `LVL_WAYS*`LVL_TAG_W-1:0] s_t3r_tags,
    input  wire [`LVL_WAYS*`LVL_MESI_W-1:0] s_t3r_state,
    input  wire [            `LVL_WAYS-1:0] s_t3r_bad,

    // bank requests
    output reg  [             `LVL_HALVES-1:0] m_drb_rd_halves,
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
    output reg                   m_own_valid,
    output reg [`LVL_LINE_W-1:0] m_own_line,
    output reg [ `LVL_SET_W-1:0] m_own_set,
    output reg [ `LVL_TID_W-1:0] m_own_tid,
    output reg                   m_own_atomic,

    // lock list
    output reg [            6-1:0] m_lk_valid,
    output reg [6*`LVL_LINE_W-1:0] m_lk_line,
    output reg [ 6*`LVL_SET_W-1:0] m_lk_set,
    output reg [ 6*`LVL_WAY_W-1:0] m_lk_way,

    // visibility
    output wire [            2-1:0] m_vis_valid,
    output wire [ 2*`LVL_TID_W-1:0] m_vis_tid,
    output wire [  2*`LVL_PA_W-1:0] m_vis_addr,
    output wire [2*`LVL_MASK_W-1:0] m_vis_mask,
    output wire [  2*`LVL_XLEN-1:0] m_vis_data,

    // atomics unit
    output reg  [ `LVL_AMO_W-1:0] m_alu_func,
    output reg  [`LVL_SIZE_W-1:0] m_alu_size,
    output reg  [  `LVL_XLEN-1:0] m_alu_old,
    output reg  [  `LVL_XLEN-1:0] m_alu_opnd,
    input  wire [  `LVL_XLEN-1:0] s_alu_new,
    output reg                    m_scq_valid,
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
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;
  localparam [1:0] K_MAINT = 2'd3;

  localparam CHECK_W = `LVL_CHECK_W;
  localparam UNIT_CHECK_W = 2 * CHECK_W;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  `include "lvl_sq_halves.vh"

  function [XLEN-1:0] byte_mask;
    input [`LVL_MASK_W-1:0] mask;
    integer b;
    begin
      byte_mask = {XLEN{1'b0}};
      for (b = 0; b < `LVL_MASK_W; b = b + 1) byte_mask[b*8+:8] = {8{mask[b]}};
    end
  endfunction

  integer s;
  integer j;
  integer u;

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
  reg [SLOTS-1:0] cancel_slot;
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
  // FRESH SLOT FILL
  // ---------------------------------------------------------------------------
  // The slot allocated last cycle reads its store data and works out the merge masks. Its fields
  // are selected by an OR over the slots, because at most one slot is fresh: one group is
  // allocated per cycle, and a fresh slot is busy the cycle after.
  reg [UNITS*XLEN-1:0] fill_data;
  reg [UNITS*`LVL_MASK_W-1:0] fill_cmask;
  reg [HALVES-1:0] fill_rdneed;
  reg [HALVES-1:0] fill_wrhalves;
  reg [XLEN-1:0] unit_data;
  reg [XLEN-1:0] cum;
  reg [`LVL_MASK_W-1:0] cmask;
  reg [1:0] fill_kind;
  reg [2:0] fill_count;
  reg [UNITS*3-1:0] fill_bank;
  reg [UNITS*`LVL_MASK_W-1:0] fill_mask;
  reg [UNITS*ID_W-1:0] fill_idx;
  localparam FILL_REC_W = 2 + 3 + UNITS * 3 + UNITS * `LVL_MASK_W;
  reg [SLOTS-1:0] fresh;
  reg [SLOTS*FILL_REC_W-1:0] fresh_fields;
  reg [SLOTS*UNITS*ID_W-1:0] fresh_idx;

  generate
    if (1) begin : g_fill_select
      localparam SELECT_WAYS = SLOTS;
      localparam SELECT_WIDTH = FILL_REC_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_idx_select
      localparam SELECT_WAYS = SLOTS;
      localparam SELECT_WIDTH = UNITS * ID_W;
      `include "lvl_select.vh"
    end
  endgenerate

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      fresh[s] = sl_fresh_reg[s];
      fresh_fields[s*FILL_REC_W+:FILL_REC_W] = {
        sl_kind_reg[s], sl_count_reg[s], sl_bank_reg[s], sl_mask_reg[s]
      };
      fresh_idx[s*UNITS*ID_W+:UNITS*ID_W] = sl_idx_reg[s];
    end
    {fill_kind, fill_count, fill_bank, fill_mask} =
        g_fill_select.select_onehot(fresh, fresh_fields);
    fill_idx = g_idx_select.select_onehot(fresh, fresh_idx);
    fill_data = {UNITS * XLEN{1'b0}};
    fill_cmask = {UNITS * `LVL_MASK_W{1'b0}};
    fill_rdneed = {HALVES{1'b0}};
    fill_wrhalves = {HALVES{1'b0}};
    for (u = 0; u < UNITS; u = u + 1) begin
      cum   = {XLEN{1'b0}};
      cmask = {`LVL_MASK_W{1'b0}};
      for (j = 0; j <= u; j = j + 1) begin
        unit_data = s_ent_data[fill_idx[j*ID_W+:ID_W]*XLEN+:XLEN];
        if (j < fill_count && fill_bank[j*3+:3] == fill_bank[u*3+:3]) begin
          cum = (cum & ~byte_mask(fill_mask[j*`LVL_MASK_W+:`LVL_MASK_W])) |
              (unit_data & byte_mask(fill_mask[j*`LVL_MASK_W+:`LVL_MASK_W]));
          cmask = cmask | fill_mask[j*`LVL_MASK_W+:`LVL_MASK_W];
        end
      end
      // A maintenance group keeps every old byte of its half.
      if (fill_kind == K_MAINT) cmask = {`LVL_MASK_W{1'b0}};
      fill_data[u*XLEN+:XLEN] = cum;
      fill_cmask[u*`LVL_MASK_W+:`LVL_MASK_W] = cmask;
      if (u < fill_count) begin
        fill_wrhalves = fill_wrhalves |
            unit_halves(fill_bank[u*3+:3], fill_mask[u*`LVL_MASK_W+:`LVL_MASK_W]);
        if (fill_kind == K_AMO) fill_rdneed = fill_rdneed | unit_halves(fill_bank[u*3+:3], cmask);
        else if (fill_kind == K_MAINT)
          fill_rdneed = fill_rdneed | unit_halves(
            fill_bank[u*3+:3], fill_mask[u*`LVL_MASK_W+:`LVL_MASK_W]
          );
        else if (fill_kind == K_STORE)
          fill_rdneed = fill_rdneed | unit_halves(
            fill_bank[u*3+:3],
            {{4{cmask[7:4] != 4'hf && fill_mask[u*`LVL_MASK_W+4+:4] != 4'h0}},
                                                    {4{cmask[3:0] != 4'hf && fill_mask[u*`LVL_MASK_W+:4] != 4'h0}}}
          );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // D1 TAG LOOKUP
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] look_ok;
  reg look_valid;
  reg [2:0] look_slot;
  reg [HALVES-1:0] look_rdneed;
  reg [SLOTS-1:0] undecided;  // a merge read may still stop the group and keep its line clean
  reg [SLOTS-1:0] same_set;
  reg defer_next;
  always @(*) begin
    defer_next = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      undecided[s] = (sl_state_reg[s] == S_TAG && sl_rdneed_reg[s] != {HALVES{1'b0}}) ||
          (sl_defer_reg[s] && (sl_state_reg[s] == S_RDREQ || sl_state_reg[s] == S_RD1 ||
                               sl_state_reg[s] == S_RD2));
      if (sl_state_reg[s] == S_RD1 && sl_defer_reg[s]) defer_next = 1'b1;
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      look_ok[s]  = sl_state_reg[s] == S_LOOK;
      look_rdneed = sl_fresh_reg[s] ? fill_rdneed : sl_rdneed_reg[s];
      for (j = 0; j < SLOTS; j = j + 1) begin
        // A maintenance group knows only its set until its own lookup, so it is matched by set.
        same_set[j] = (sl_mnt[s] || (sl_mnt[j] && sl_state_reg[j] == S_TAG)) &&
                      sl_line_reg[j][`LVL_SET_W-1:0] == sl_line_reg[s][`LVL_SET_W-1:0];
        if (j != s && sl_locked[j] && sl_state_reg[j] != S_FAIL && same_set[j]) look_ok[s] = 1'b0;
        // Lookups run in order per thread, so a thread's locked groups are always its oldest.
        if (j != s && sl_state_reg[j] == S_LOOK && sl_tid_reg[j] == sl_tid_reg[s] && older_reg[j*SLOTS+s])
          look_ok[s] = 1'b0;
        // A younger store group of the same thread may share the line when it reads no half
        // that an older store group writes, because its writes follow the older group's in
        // program order anyway. It waits while the older group's merge read can still stop it,
        // or its own state write would make the line dirty with nothing written.
        if (j != s && sl_locked[j] && sl_state_reg[j] != S_FAIL && sl_line_reg[j] == sl_line_reg[s] &&
            !(sl_tid_reg[j] == sl_tid_reg[s] && sl_kind_reg[s] == K_STORE && !sl_mnt[j] &&
              !undecided[j] &&
              (look_rdneed == {HALVES{1'b0}} ||
               (sl_kind_reg[j] == K_STORE && (look_rdneed & sl_wrhalves_reg[j]) == {HALVES{1'b0}}))))
          look_ok[s] = 1'b0;
      end
      // A lookup now would give a state write in the cycle of a deferred one.
      if (defer_next) look_ok[s] = 1'b0;
    end
    look_valid = |look_ok;
    look_slot  = 3'd0;
    m_t3q_set  = {`LVL_SET_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (look_ok[s]) begin
        look_slot = s[2:0];
        m_t3q_set = sl_line_reg[s][`LVL_SET_W-1:0];
      end
    end
    m_t3q_valid = look_valid;
  end

  // ---------------------------------------------------------------------------
  // D2 HIT CHECK
  // ---------------------------------------------------------------------------
  reg tag_valid;
  reg [2:0] tag_slot;
  reg tag_unique;
  reg [`LVL_WAY_W-1:0] tag_way;
  reg [`LVL_MESI_W-1:0] way_state;
  reg tag_sc_fail;
  reg tag_miss;
  reg [`LVL_TID_W-1:0] tag_tid;
  reg [1:0] tag_kind;
  reg [LINE_W-1:0] tag_line;
  reg tag_drop;
  reg [HALVES-1:0] tag_rdneed;
  reg [`LVL_ROB_W-1:0] tag_rob;
  reg [POS_W-1:0] tag_start;
  reg tag_start_part;
  reg [SLOTS-1:0] tag_older;  // [s]: the group in D2 is older than slot s
  reg [`LVL_WAY_W-1:0] tag_mnt_way;
  reg [UNITS*XLEN-1:0] tag_data;
  reg [UNITS*`LVL_MASK_W-1:0] tag_cmask;
  always @(*) begin
    tag_mnt_way = {`LVL_WAY_W{1'b0}};
    tag_data = {UNITS * XLEN{1'b0}};
    tag_cmask = {UNITS * `LVL_MASK_W{1'b0}};
    tag_valid = 1'b0;
    tag_slot = 3'd0;
    tag_tid = {`LVL_TID_W{1'b0}};
    tag_kind = K_STORE;
    tag_line = {LINE_W{1'b0}};
    tag_drop = 1'b0;
    tag_rdneed = {HALVES{1'b0}};
    tag_rob = {`LVL_ROB_W{1'b0}};
    tag_start = {POS_W{1'b0}};
    tag_start_part = 1'b0;
    tag_older = {SLOTS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_state_reg[s] == S_TAG) begin
        tag_valid = 1'b1;
        tag_slot = s[2:0];
        tag_tid = sl_tid_reg[s];
        tag_kind = sl_kind_reg[s];
        tag_line = sl_line_reg[s];
        tag_drop = sl_drop_reg[s];
        tag_rdneed = sl_rdneed_reg[s];
        tag_rob = sl_rob_reg[s];
        tag_start = sl_start_reg[s];
        tag_start_part = sl_start_part_reg[s];
        tag_older = older_reg[s*SLOTS+:SLOTS];
        tag_mnt_way = sl_way_reg[s];
        tag_data = sl_data_reg[s];
        tag_cmask = sl_cmask_reg[s];
      end
    end
  end

  reg tag_mnt;
  reg tag_bad;
  reg tag_drain;
  reg tag_dirty;
  reg tag_defer;
  reg [`LVL_MESI_W-1:0] tag_mnt_state;
  reg [`LVL_TAG_W-1:0] tag_mnt_tag;
  reg [SLOTS-1:0] kill_slot;
  always @(*) begin
    tag_unique = 1'b0;
    tag_dirty = 1'b0;
    tag_way = {`LVL_WAY_W{1'b0}};
    tag_mnt_state = `LVL_MESI_I;
    tag_mnt_tag = {`LVL_TAG_W{1'b0}};
    for (j = 0; j < `LVL_WAYS; j = j + 1) begin
      way_state = s_t3r_state[j*`LVL_MESI_W+:`LVL_MESI_W];
      if (s_t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] == tag_line[LINE_W-1:`LVL_SET_W] &&
          (way_state == `LVL_MESI_E || way_state == `LVL_MESI_M)) begin
        tag_unique = 1'b1;
        tag_dirty = way_state == `LVL_MESI_M;
        tag_way = j[`LVL_WAY_W-1:0];
      end
      if (tag_mnt_way == j[`LVL_WAY_W-1:0]) begin
        tag_mnt_state = way_state;
        tag_mnt_tag   = s_t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W];
      end
    end
    tag_mnt = tag_valid && tag_kind == K_MAINT;
    if (tag_mnt) begin
      tag_way   = tag_mnt_way;
      tag_dirty = tag_mnt_state == `LVL_MESI_M;
    end

    // A set with bad parity in a valid way is not acted on.
    tag_bad = tag_valid && s_t3r_bad != {`LVL_WAYS{1'b0}};
    tag_drain = tag_valid && !tag_mnt && !tag_bad;
    tag_sc_fail = tag_drain && tag_kind == K_SC && !s_sc_ok;
    tag_miss = tag_drain && !tag_sc_fail && !tag_unique;
    tag_defer = tag_rdneed != {HALVES{1'b0}} && !tag_dirty;

    m_scq_valid = tag_drain && tag_kind == K_SC && (tag_sc_fail || tag_unique);

    m_own_valid = tag_miss;
    m_own_line = tag_line;
    m_own_set = tag_line[`LVL_SET_W-1:0];
    m_own_tid = tag_tid;
    m_own_atomic = tag_kind != K_STORE;

    // A miss or bad parity cancels the group and every younger group of its thread, none of
    // which has written. A maintenance group with bad parity only leaves its slot.
    cancel_slot = {SLOTS{1'b0}};
    m_cancel = {THREADS{1'b0}};
    m_cancel_repair = tag_bad;
    if (tag_miss || (tag_bad && !tag_mnt)) begin
      for (s = 0; s < THREADS; s = s + 1) if (tag_tid == s[`LVL_TID_W-1:0]) m_cancel[s] = 1'b1;
      for (s = 0; s < SLOTS; s = s + 1)
      if (sl_busy[s] && !sl_mnt[s] && sl_tid_reg[s] == tag_tid &&
          (s[2:0] == tag_slot || tag_older[s]))
        cancel_slot[s] = 1'b1;
    end
    if (tag_bad && tag_mnt) cancel_slot[tag_slot] = 1'b1;

    // A group stopped in D3 takes every group of its thread with it. None has written, because
    // the write stage drops the thread's writes of this cycle.
    m_kill = {THREADS{1'b0}};
    kill_slot = {SLOTS{1'b0}};
    if (kill_reg) begin
      for (s = 0; s < THREADS; s = s + 1) if (kill_tid_reg == s[`LVL_TID_W-1:0]) m_kill[s] = 1'b1;
      for (s = 0; s < SLOTS; s = s + 1)
      for (j = 0; j < SLOTS; j = j + 1)
      if (sl_busy[s] && kill_slot_reg == j[2:0] && (j == s || older_reg[j*SLOTS+s]))
        kill_slot[s] = 1'b1;
    end
    cancel_slot = cancel_slot | kill_slot;
  end

  assign m_mnt_repair = tag_bad && tag_mnt;

  // Tag repair request
  assign m_dtr_valid = tag_bad;
  assign m_dtr_set = tag_line[`LVL_SET_W-1:0];
  assign m_dtr_ways = s_t3r_bad;
  assign m_dtr_reader = tag_mnt ? `LVL_READER_MAINT :
                        (tag_kind == K_AMO) ? `LVL_READER_AMO : `LVL_READER_DRAIN;

  // The SC query leaves from the slot registers alone, to keep the answer out of a loop.
  assign m_scq_tid = tag_tid;
  assign m_scq_line = tag_line;
  assign m_scq_rob = tag_rob;

  // ---------------------------------------------------------------------------
  // LOCK LIST
  // ---------------------------------------------------------------------------
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      m_lk_valid[s] = sl_busy[s] && (sl_state_reg[s] != S_FAIL);
      // A maintenance group locks its line from its lookup result, the first cycle it knows it.
      if (sl_mnt[s] && sl_state_reg[s] == S_LOOK) m_lk_valid[s] = 1'b0;
      m_lk_line[s*LINE_W+:LINE_W] = (sl_mnt[s] && sl_state_reg[s] == S_TAG) ?
          {tag_mnt_tag, sl_line_reg[s][`LVL_SET_W-1:0]} : sl_line_reg[s];
      m_lk_set[s*`LVL_SET_W+:`LVL_SET_W] = sl_line_reg[s][`LVL_SET_W-1:0];
      // The lock takes the hit way in the lookup result cycle, to keep victim selection off it.
      m_lk_way[s*`LVL_WAY_W+:`LVL_WAY_W] = (sl_state_reg[s] == S_TAG) ? tag_way : sl_way_reg[s];
    end
  end

  // ---------------------------------------------------------------------------
  // MERGE READ
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] rd_ok;
  reg rd_valid;
  reg [2:0] rd_slot;
  reg rd_clear;
  reg [HALVES-1:0] rd_need;
  reg [`LVL_SET_W-1:0] rd1_set;
  reg [`LVL_WAY_W-1:0] rd1_way;
  reg [UNITS*3-1:0] rd2_bank;
  reg [UNITS*`LVL_MASK_W-1:0] rd2_cmask;
  reg [UNITS*XLEN-1:0] rd2_data;
  reg rd2_valid;
  reg [2:0] rd2_slot;
  reg [1:0] rd2_kind;
  reg rd2_dirty;
  reg rd2_defer;
  reg [HALVES-1:0] rd2_rdneed;
  reg [UNITS*UNIT_CHECK_W-1:0] rd2_check;
  reg [`LVL_TID_W-1:0] rd2_tid;
  reg [POS_W-1:0] rd2_start;
  reg rd2_start_part;
  reg [LINE_W-1:0] rd2_line;
  reg [`LVL_WAY_W-1:0] rd2_way;
  always @(*) begin
    rd2_valid = 1'b0;
    rd2_slot = 3'd0;
    rd2_kind = K_STORE;
    rd2_dirty = 1'b0;
    rd2_defer = 1'b0;
    rd2_rdneed = {HALVES{1'b0}};
    rd2_check = {UNITS * UNIT_CHECK_W{1'b0}};
    rd2_tid = {`LVL_TID_W{1'b0}};
    rd2_start = {POS_W{1'b0}};
    rd2_start_part = 1'b0;
    rd2_line = {LINE_W{1'b0}};
    rd2_way = {`LVL_WAY_W{1'b0}};
    rd_valid = 1'b0;
    rd_slot = 3'd0;
    rd_need = {HALVES{1'b0}};
    rd1_set = {`LVL_SET_W{1'b0}};
    rd1_way = {`LVL_WAY_W{1'b0}};
    rd2_bank = {UNITS * 3{1'b0}};
    rd2_cmask = {UNITS * `LVL_MASK_W{1'b0}};
    rd2_data = {UNITS * XLEN{1'b0}};
    // The oldest waiting read of a thread goes first, because the writes follow in its order.
    for (s = 0; s < SLOTS; s = s + 1) begin
      rd_ok[s] = sl_state_reg[s] == S_RDREQ;
      for (j = 0; j < SLOTS; j = j + 1)
      if (j != s && sl_state_reg[j] == S_RDREQ && older_reg[j*SLOTS+s]) rd_ok[s] = 1'b0;
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (rd_ok[s]) begin
        rd_valid = 1'b1;
        rd_slot  = s[2:0];
        rd_need  = sl_rdneed_reg[s];
      end
      if (sl_state_reg[s] == S_RD1) begin
        rd1_set = sl_line_reg[s][`LVL_SET_W-1:0];
        rd1_way = sl_way_reg[s];
      end
      if (sl_state_reg[s] == S_RD2) begin
        rd2_bank = sl_bank_reg[s];
        rd2_cmask = sl_cmask_reg[s];
        rd2_data = sl_data_reg[s];
        rd2_valid = 1'b1;
        rd2_slot = s[2:0];
        rd2_kind = sl_kind_reg[s];
        rd2_dirty = sl_dirty_reg[s];
        rd2_defer = sl_defer_reg[s];
        rd2_rdneed = sl_rdneed_reg[s];
        rd2_check = sl_check_reg[s];
        rd2_tid = sl_tid_reg[s];
        rd2_start = sl_start_reg[s];
        rd2_start_part = sl_start_part_reg[s];
        rd2_line = sl_line_reg[s];
        rd2_way = sl_way_reg[s];
      end
    end

    // The group in its hit check asks for its read at once and drops it if the line misses.
    if (!rd_valid && tag_valid && tag_rdneed != {HALVES{1'b0}}) begin
      rd_valid = 1'b1;
      rd_slot  = tag_slot;
      rd_need  = tag_rdneed;
    end

    // A merge read goes beside the writes of other groups in halves they do not use. No older
    // group that holds its line writes the halves it reads, so none of their writes is pending.
    rd_clear = (rd_need & m_drb_wr_halves) == {HALVES{1'b0}};
    m_drb_rd_halves = (rd_valid && rd_clear) ? rd_need : {HALVES{1'b0}};
  end

  // The grant is read outside the request block, so that no simulator sees a loop through the
  // bank arbiter.
  wire rd_granted = rd_valid && rd_clear && ((rd_need & ~s_drg_gnt) == {HALVES{1'b0}});

  // ---------------------------------------------------------------------------
  // D3 DECODE, MERGE AND ENCODE
  // ---------------------------------------------------------------------------
  wire [UNITS*XLEN-1:0] merged;
  wire [UNITS*UNIT_CHECK_W-1:0] merged_check;
  wire [UNITS*XLEN-1:0] fixed_word;
  wire [UNITS*2-1:0] unit_single;
  wire [UNITS*2-1:0] unit_unc;
  wire [UNITS*2-1:0] unit_poisoned;
  wire [UNITS*2*`LVL_SYND_W-1:0] unit_synd;

  genvar g;
  generate
    for (g = 0; g < UNITS; g = g + 1) begin : g_merge
      wire [2:0] bank = rd2_bank[g*3+:3];

      lvl_sq_merge u_merge (
          .s_old_data     (s_drr_data[bank*XLEN+:XLEN]),
          .s_old_check    (s_drr_check[bank*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .s_dirty        (rd2_dirty),
          .s_cmask        (rd2_cmask[g*`LVL_MASK_W+:`LVL_MASK_W]),
          .s_data         (rd2_data[g*XLEN+:XLEN]),
          .s_store_check  (rd2_check[g*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .m_data         (merged[g*XLEN+:XLEN]),
          .m_check        (merged_check[g*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .m_old          (fixed_word[g*XLEN+:XLEN]),
          .m_single       (unit_single[g*2+:2]),
          .m_uncorrectable(unit_unc[g*2+:2]),
          .m_poisoned     (unit_poisoned[g*2+:2]),
          .m_syndrome     (unit_synd[g*2*`LVL_SYND_W+:2*`LVL_SYND_W])
      );
    end
  endgenerate

  // An AMO is always the first unit, so the other corrected words go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fixed = ^fixed_word[UNITS*XLEN-1:XLEN];
  /* verilator lint_on UNUSEDSIGNAL */

  // Classes per half of the line, from any unit in its bank
  reg [HALVES-1:0] half_single;
  reg [HALVES-1:0] half_unc;
  reg [HALVES-1:0] half_poisoned;
  reg [HALVES*`LVL_SYND_W-1:0] half_synd;
  integer h;
  always @(*) begin
    half_single = {HALVES{1'b0}};
    half_unc = {HALVES{1'b0}};
    half_poisoned = {HALVES{1'b0}};
    half_synd = {HALVES * `LVL_SYND_W{1'b0}};
    for (h = 0; h < HALVES; h = h + 1) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        if (rd2_bank[u*3+:3] == h[3:1]) begin
          half_single[h] = unit_single[u*2+h%2];
          half_unc[h] = unit_unc[u*2+h%2];
          half_poisoned[h] = unit_poisoned[u*2+h%2];
          half_synd[h*`LVL_SYND_W+:`LVL_SYND_W] = unit_synd[(u*2+h%2)*`LVL_SYND_W+:`LVL_SYND_W];
        end
      end
    end
  end

  // Outcome of the read
  wire [HALVES-1:0] read_single = half_single & rd2_rdneed;
  wire [HALVES-1:0] read_unc = half_unc & rd2_rdneed;
  wire [HALVES-1:0] read_lost = (half_poisoned | (rd2_dirty ? half_unc : {HALVES{1'b0}})) & rd2_rdneed;
  wire rd2_mnt = rd2_valid && rd2_kind == K_MAINT;
  reg [SLOTS-1:0] rd2_young;
  reg rd2_cancelled;
  always @(*) begin
    rd2_cancelled = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_state_reg[s] == S_RD2 && cancel_slot[s]) rd2_cancelled = 1'b1;
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      rd2_young[s] = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1)
      if (rd2_valid && rd2_slot == j[2:0] && (j == s || older_reg[j*SLOTS+s])) rd2_young[s] = 1'b1;
    end
  end
  wire rd2_user = rd2_valid && !rd2_mnt;
  wire clean_unc = rd2_user && (rd2_kind == K_STORE || rd2_kind == K_AMO) && !rd2_dirty &&
                   read_unc != {HALVES{1'b0}};
  wire kill_next = clean_unc && !rd2_cancelled;
  wire amo_fault = rd2_user && rd2_kind == K_AMO && !clean_unc && read_lost != {HALVES{1'b0}};

  // Maintenance outcome, from the one half the group read
  reg [`LVL_MAINT_W-1:0] mnt_action;
  reg [`LVL_SYND_W-1:0] mnt_synd;
  always @(*) begin
    mnt_synd = {`LVL_SYND_W{1'b0}};
    for (h = 0; h < HALVES; h = h + 1) begin
      if (rd2_rdneed[h]) mnt_synd = half_synd[h*`LVL_SYND_W+:`LVL_SYND_W];
    end
    if (read_single != {HALVES{1'b0}}) mnt_action = `LVL_MAINT_SCRUB;
    else if (read_unc != {HALVES{1'b0}})
      mnt_action = rd2_dirty ? `LVL_MAINT_DIRTY : `LVL_MAINT_CLEAN;
    else mnt_action = `LVL_MAINT_NONE;
  end
  wire mnt_write = mnt_action == `LVL_MAINT_SCRUB || mnt_action == `LVL_MAINT_DIRTY;

  // Error reports of store groups and AMOs
  assign m_dde_valid = rd2_user ? (read_single | read_unc) : {HALVES{1'b0}};
  assign m_dde_uncorrectable = rd2_user ? read_unc : {HALVES{1'b0}};
  assign m_dde_poison = (rd2_user && rd2_kind == K_STORE && rd2_dirty) ? read_unc : {HALVES{1'b0}};
  assign m_dde_syndrome = half_synd;
  assign m_dde_set = rd2_line[`LVL_SET_W-1:0];
  assign m_dde_way = rd2_way;
  assign m_dde_line = rd2_line;
  assign m_dde_reader = (rd2_kind == K_AMO) ? `LVL_READER_AMO : `LVL_READER_DRAIN;

  // Store bytes encoded in D2, from the slot's flops
  wire [UNITS*UNIT_CHECK_W-1:0] store_check;
  reg [UNITS*XLEN-1:0] tag_bytes;
  always @(*) begin
    for (u = 0; u < UNITS; u = u + 1)
    tag_bytes[u*XLEN+:XLEN] = tag_data[u*XLEN+:XLEN] &
        byte_mask(tag_cmask[u*`LVL_MASK_W+:`LVL_MASK_W]);
  end
  generate
    for (g = 0; g < UNITS * 2; g = g + 1) begin : g_store_code

      /* verilator lint_off PINCONNECTEMPTY */
      lvl_secded u_encode (
          .s_data         (tag_bytes[g*32+:32]),
          .s_check        ({CHECK_W{1'b0}}),
          .s_poison       (1'b0),
          .m_check        (store_check[g*CHECK_W+:CHECK_W]),
          .m_data         (),
          .m_single       (),
          .m_uncorrectable(),
          .m_poisoned     (),
          .m_syndrome     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // AMO COMPUTE
  // ---------------------------------------------------------------------------
  reg [XLEN-1:0] calc_word;
  reg [XLEN-1:0] calc_opnd;
  reg [2:0] calc_offset;
  reg [`LVL_AMO_W-1:0] calc_func;
  reg [`LVL_SIZE_W-1:0] calc_size;
  reg [XLEN-1:0] calc_old;
  reg [XLEN-1:0] calc_result;
  always @(*) begin
    calc_word   = {XLEN{1'b0}};
    calc_opnd   = {XLEN{1'b0}};
    calc_offset = 3'd0;
    calc_func   = {`LVL_AMO_W{1'b0}};
    calc_size   = {`LVL_SIZE_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (sl_state_reg[s] == S_CALC) begin
        calc_word   = sl_old_reg[s];
        calc_opnd   = sl_data_reg[s][XLEN-1:0];
        calc_offset = sl_offset_reg[s];
        calc_func   = sl_func_reg[s];
        calc_size   = sl_size_reg[s];
      end
    end
    calc_old   = calc_word >> {calc_offset, 3'b000};
    m_alu_func = calc_func;
    m_alu_size = calc_size;
    m_alu_old  = calc_old;
    m_alu_opnd = calc_opnd >> {calc_offset, 3'b000};
    if (calc_size == `LVL_SIZE_D) calc_result = calc_old;
    else calc_result = {{32{calc_old[31]}}, calc_old[31:0]};
  end

  // Outside the operand block for the same reason, through the AMO ALU.
  wire [XLEN-1:0] calc_new_lanes = s_alu_new << {calc_offset, 3'b000};

  // AMO result encoded after the ALU. An AMO covers whole halves.
  wire [UNIT_CHECK_W-1:0] calc_check;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_amo_code
      /* verilator lint_off PINCONNECTEMPTY */
      lvl_secded u_encode (
          .s_data         (calc_new_lanes[g*32+:32]),
          .s_check        ({CHECK_W{1'b0}}),
          .s_poison       (1'b0),
          .m_check        (calc_check[g*CHECK_W+:CHECK_W]),
          .m_data         (),
          .m_single       (),
          .m_uncorrectable(),
          .m_poisoned     (),
          .m_syndrome     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // WRITE STAGE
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
  wire tag_dsw = tag_drain && tag_unique && !tag_sc_fail && !tag_drop && !tag_defer;
  wire rd2_dsw = rd2_user && rd2_defer && !clean_unc && !amo_fault && !rd2_cancelled;
  reg dsw_valid_reg;
  reg [`LVL_SET_W-1:0] dsw_set_reg;
  reg [`LVL_WAY_W-1:0] dsw_way_reg;
  always @(posedge clk) begin
    if (rst) dsw_valid_reg <= 1'b0;
    else dsw_valid_reg <= tag_dsw || rd2_dsw;
    dsw_set_reg <= rd2_dsw ? rd2_line[`LVL_SET_W-1:0] : tag_line[`LVL_SET_W-1:0];
    dsw_way_reg <= rd2_dsw ? rd2_way : tag_way;
  end
  assign m_dsw_valid         = dsw_valid_reg;
  assign m_dsw_set           = dsw_set_reg;
  assign m_dsw_way           = dsw_way_reg;

  // Restart point of a cancelled thread
  assign m_cancel_start      = tag_start;
  assign m_cancel_start_part = tag_start_part;
  assign m_kill_start        = kill_start_reg;
  assign m_kill_start_part   = kill_start_part_reg;

  // A miss in D2 or a stop in D3 cancels its thread's new group as well.
  reg new_cancelled;
  always @(*) begin
    new_cancelled = 1'b0;
    for (s = 0; s < THREADS; s = s + 1)
    if (s_new_tid == s[`LVL_TID_W-1:0] && s_new_kind != K_MAINT)
      new_cancelled = m_cancel[s] || m_kill[s];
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
          if (sl_kind_reg[s] == K_MAINT) state_next[s*4+:4] = mnt_write ? S_WRITE : S_MEND;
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
            sl_action_reg[s] <= mnt_action;
            sl_synd_reg[s]   <= mnt_synd;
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
        // A maintenance group belongs to no thread and orders with no group.
        for (s = 0; s < SLOTS; s = s + 1) begin
          older_reg[s*SLOTS+{29'd0, free_slot}] <= sl_busy[s] && !cancel_slot[s] && !sl_mnt[s] &&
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
