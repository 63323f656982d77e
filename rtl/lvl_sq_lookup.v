// Store queue drain D1 and D2: slot fill, third tag copy lookup, hit check, cancels and locks.
`include "lvl_defs.vh"

module lvl_sq_lookup #(
    parameter THREADS = 4,
    parameter SLOTS   = 6,
    parameter UNITS   = 4
) (
    // drain slots
    input wire [SLOTS*4-1:0] s_state,
    input wire [SLOTS-1:0] s_busy,
    input wire [SLOTS-1:0] s_locked,
    input wire [SLOTS-1:0] s_mnt,
    input wire [SLOTS-1:0] s_fresh,
    input wire [SLOTS*`LVL_TID_W-1:0] s_tid,
    input wire [SLOTS*2-1:0] s_kind,
    input wire [SLOTS*`LVL_LINE_W-1:0] s_line,
    input wire [SLOTS*`LVL_WAY_W-1:0] s_way,
    input wire [SLOTS-1:0] s_drop,
    input wire [SLOTS-1:0] s_defer,
    input wire [SLOTS*`LVL_HALVES-1:0] s_rdneed,
    input wire [SLOTS*`LVL_HALVES-1:0] s_wrhalves,
    input wire [SLOTS*`LVL_ROB_W-1:0] s_rob,
    input wire [SLOTS*`LVL_SQ_POS_W-1:0] s_start,
    input wire [SLOTS-1:0] s_start_part,
    input wire [SLOTS*UNITS*`LVL_XLEN-1:0] s_data,
    input wire [SLOTS*UNITS*`LVL_MASK_W-1:0] s_cmask,
    input wire [SLOTS*SLOTS-1:0] s_older,  // [i*SLOTS+j]: slot i holds an older group of its thread than slot j
    input wire [SLOTS*3-1:0] s_count,
    input wire [SLOTS*UNITS*3-1:0] s_bank,
    input wire [SLOTS*UNITS*`LVL_MASK_W-1:0] s_mask,
    input wire [SLOTS*UNITS*`LVL_SQ_ID_W-1:0] s_idx,
    input wire s_kill,  // a group stopped in D3 last cycle
    input wire [2:0] s_kill_slot,
    input wire [`LVL_TID_W-1:0] s_kill_tid,

    // store data and the fresh slot's fields
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_XLEN-1:0] s_ent_data,
    output wire [UNITS*`LVL_XLEN-1:0] m_fill_data,
    output wire [UNITS*`LVL_MASK_W-1:0] m_fill_cmask,
    output wire [`LVL_HALVES-1:0] m_fill_rdneed,
    output wire [`LVL_HALVES-1:0] m_fill_wrhalves,

    // third tag copy
    output reg                              m_t3q_valid,
    output reg  [           `LVL_SET_W-1:0] m_t3q_set,
    input  wire [ `LVL_WAYS*`LVL_TAG_W-1:0] s_t3r_tags,
    input  wire [`LVL_WAYS*`LVL_MESI_W-1:0] s_t3r_state,
    input  wire [            `LVL_WAYS-1:0] s_t3r_bad,

    // lookup
    output wire m_look_valid,
    output wire [2:0] m_look_slot,

    // hit check
    output wire m_tag_valid,
    output wire [2:0] m_tag_slot,
    output wire m_tag_mnt,
    output wire m_tag_bad,
    output wire m_tag_drain,
    output wire m_tag_unique,
    output wire m_tag_sc_fail,
    output wire m_tag_dirty,
    output wire m_tag_defer,
    output wire m_tag_drop,
    output wire [`LVL_WAY_W-1:0] m_tag_way,
    output wire [`LVL_SET_W-1:0] m_tag_set,
    output wire [`LVL_HALVES-1:0] m_tag_rdneed,
    output wire [`LVL_SQ_POS_W-1:0] m_tag_start,
    output wire m_tag_start_part,
    output wire [`LVL_MESI_W-1:0] m_tag_mnt_state,
    output wire [`LVL_TAG_W-1:0] m_tag_mnt_tag,
    output wire [UNITS*2*`LVL_CHECK_W-1:0] m_store_check,  // code of the group's bytes alone

    // cancels
    output wire [SLOTS-1:0] m_cancel_slot,
    output wire [SLOTS-1:0] m_kill_slot,
    output reg [THREADS-1:0] m_cancel,
    output reg m_cancel_repair,  // the lookup met bad parity
    output reg [THREADS-1:0] m_kill,  // uncorrectable half of a clean line, wait for maintenance
    output wire m_mnt_repair,  // the maintenance lookup met bad parity

    // ownership request
    output reg                   m_own_valid,
    output reg [`LVL_LINE_W-1:0] m_own_line,
    output reg [ `LVL_SET_W-1:0] m_own_set,
    output reg [ `LVL_TID_W-1:0] m_own_tid,
    output reg                   m_own_atomic,

    // SC query
    output reg                    m_scq_valid,
    output wire [ `LVL_TID_W-1:0] m_scq_tid,
    output wire [`LVL_LINE_W-1:0] m_scq_line,
    output wire [ `LVL_ROB_W-1:0] m_scq_rob,
    input  wire                   s_sc_ok,

    // line locks
    output reg [            6-1:0] m_lk_valid,
    output reg [6*`LVL_LINE_W-1:0] m_lk_line,
    output reg [ 6*`LVL_SET_W-1:0] m_lk_set,
    output reg [ 6*`LVL_WAY_W-1:0] m_lk_way,

    // tag repair request
    output wire                     m_dtr_valid,
    output wire [   `LVL_SET_W-1:0] m_dtr_set,
    output wire [    `LVL_WAYS-1:0] m_dtr_ways,
    output wire [`LVL_READER_W-1:0] m_dtr_reader
);

  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam HALVES = `LVL_HALVES;
  localparam CHECK_W = `LVL_CHECK_W;
  localparam UNIT_CHECK_W = 2 * CHECK_W;

  // Slot states and group kinds of the drain
  localparam [3:0] S_LOOK = 4'd1;
  localparam [3:0] S_TAG = 4'd2;
  localparam [3:0] S_RDREQ = 4'd3;
  localparam [3:0] S_RD1 = 4'd4;
  localparam [3:0] S_RD2 = 4'd5;
  localparam [3:0] S_FAIL = 4'd9;
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;
  localparam [1:0] K_MAINT = 2'd3;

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
  genvar g;

  // ---------------------------------------------------------------------------
  // SLOT FIELDS
  // ---------------------------------------------------------------------------
  reg [3:0] sl_state_reg[0:SLOTS-1];
  reg [`LVL_TID_W-1:0] sl_tid_reg[0:SLOTS-1];
  reg [1:0] sl_kind_reg[0:SLOTS-1];
  reg [LINE_W-1:0] sl_line_reg[0:SLOTS-1];
  reg [`LVL_WAY_W-1:0] sl_way_reg[0:SLOTS-1];
  reg sl_fresh_reg[0:SLOTS-1];
  reg sl_drop_reg[0:SLOTS-1];
  reg sl_defer_reg[0:SLOTS-1];
  reg [HALVES-1:0] sl_rdneed_reg[0:SLOTS-1];
  reg [HALVES-1:0] sl_wrhalves_reg[0:SLOTS-1];
  reg [`LVL_ROB_W-1:0] sl_rob_reg[0:SLOTS-1];
  reg [POS_W-1:0] sl_start_reg[0:SLOTS-1];
  reg sl_start_part_reg[0:SLOTS-1];
  reg [UNITS*XLEN-1:0] sl_data_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_cmask_reg[0:SLOTS-1];
  reg [2:0] sl_count_reg[0:SLOTS-1];
  reg [UNITS*3-1:0] sl_bank_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_mask_reg[0:SLOTS-1];
  reg [UNITS*ID_W-1:0] sl_idx_reg[0:SLOTS-1];
  wire [SLOTS-1:0] sl_busy = s_busy;
  wire [SLOTS-1:0] sl_locked = s_locked;
  wire [SLOTS-1:0] sl_mnt = s_mnt;
  wire [SLOTS*SLOTS-1:0] older_reg = s_older;
  wire kill_reg = s_kill;
  wire [2:0] kill_slot_reg = s_kill_slot;
  wire [`LVL_TID_W-1:0] kill_tid_reg = s_kill_tid;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      sl_state_reg[s] = s_state[s*4+:4];
      sl_tid_reg[s] = s_tid[s*`LVL_TID_W+:`LVL_TID_W];
      sl_kind_reg[s] = s_kind[s*2+:2];
      sl_line_reg[s] = s_line[s*LINE_W+:LINE_W];
      sl_way_reg[s] = s_way[s*`LVL_WAY_W+:`LVL_WAY_W];
      sl_fresh_reg[s] = s_fresh[s];
      sl_drop_reg[s] = s_drop[s];
      sl_defer_reg[s] = s_defer[s];
      sl_rdneed_reg[s] = s_rdneed[s*HALVES+:HALVES];
      sl_wrhalves_reg[s] = s_wrhalves[s*HALVES+:HALVES];
      sl_rob_reg[s] = s_rob[s*`LVL_ROB_W+:`LVL_ROB_W];
      sl_start_reg[s] = s_start[s*POS_W+:POS_W];
      sl_start_part_reg[s] = s_start_part[s];
      sl_data_reg[s] = s_data[s*UNITS*XLEN+:UNITS*XLEN];
      sl_cmask_reg[s] = s_cmask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
      sl_count_reg[s] = s_count[s*3+:3];
      sl_bank_reg[s] = s_bank[s*UNITS*3+:UNITS*3];
      sl_mask_reg[s] = s_mask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
      sl_idx_reg[s] = s_idx[s*UNITS*ID_W+:UNITS*ID_W];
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
  reg look_mnt;

  // Way locks of maintenance groups
  // A group that has passed D2 holds the line in its registered way, so a maintenance group
  // compares ways instead of lines and waits only for a lock of the line it will check. A group
  // in D2 has no registered way yet, which the maintenance group's own D2 check covers.
  reg [SLOTS*SLOTS-1:0] way_locked;  // [j*SLOTS+s]: slot j holds the line in the way of slot s
  always @(*) begin
    for (j = 0; j < SLOTS; j = j + 1) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        way_locked[j*SLOTS+s] = sl_locked[j] && sl_state_reg[j] != S_FAIL &&
                                sl_state_reg[j] != S_TAG &&
                                sl_line_reg[j][`LVL_SET_W-1:0] == sl_line_reg[s][`LVL_SET_W-1:0] &&
                                sl_way_reg[j] == sl_way_reg[s];
      end
    end
  end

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
        // A maintenance group learns its line only from its own lookup, so a group in D1 waits by
        // set while one is in D2.
        same_set[j] = sl_mnt[j] && sl_state_reg[j] == S_TAG &&
                      sl_line_reg[j][`LVL_SET_W-1:0] == sl_line_reg[s][`LVL_SET_W-1:0];
        if (j != s && sl_locked[j] && sl_state_reg[j] != S_FAIL && same_set[j]) look_ok[s] = 1'b0;
        if (sl_mnt[s] && j != s && way_locked[j*SLOTS+s]) look_ok[s] = 1'b0;
        // Lookups run in order per thread, so a thread's locked groups are always its oldest.
        if (j != s && sl_state_reg[j] == S_LOOK && sl_tid_reg[j] == sl_tid_reg[s] && older_reg[j*SLOTS+s])
          look_ok[s] = 1'b0;
        // A younger store group of the same thread may share the line when it reads no half
        // that an older store group writes, because its writes follow the older group's in
        // program order anyway. It waits while the older group's merge read can still stop it,
        // or its own state write would make the line dirty with nothing written.
        if (j != s && sl_locked[j] && sl_state_reg[j] != S_FAIL && sl_line_reg[j] == sl_line_reg[s] &&
            !sl_mnt[s] && !(sl_tid_reg[j] == sl_tid_reg[s] && sl_kind_reg[s] == K_STORE && !sl_mnt[j] &&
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
    look_mnt   = |(look_ok & sl_mnt);
    // A maintenance group goes first, so drains of other slots cannot hold it in D1.
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (look_ok[s] && (sl_mnt[s] || !look_mnt)) begin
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
  reg tag_mnt_locked;
  reg tag_bad;
  reg tag_drain;
  reg tag_dirty;
  reg tag_defer;
  reg [`LVL_MESI_W-1:0] tag_mnt_state;
  reg [`LVL_TAG_W-1:0] tag_mnt_tag;
  reg [SLOTS-1:0] kill_slot;
  reg [SLOTS-1:0] cancel_slot;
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

    // The group that was in D2 beside this one in D1 may have locked its way.
    tag_mnt_locked = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (tag_mnt && tag_slot == s[2:0] && j != s && way_locked[j*SLOTS+s]) tag_mnt_locked = 1'b1;
      end
    end
    tag_drain = tag_valid && !tag_mnt && !tag_bad;
    tag_sc_fail = tag_drain && tag_kind == K_SC && !s_sc_ok;
    tag_miss = tag_drain && !tag_sc_fail && !tag_unique;
    tag_defer = tag_rdneed != {HALVES{1'b0}} && !tag_dirty;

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
    // It leaves its slot and is picked again from the queue head.
    if (tag_mnt && (tag_bad || tag_mnt_locked)) cancel_slot[tag_slot] = 1'b1;

    // A group stopped in D3 takes every group of its thread with it. None has written, because
    // the write stage drops the thread's writes of this cycle.
    m_kill = {THREADS{1'b0}};
    kill_slot = {SLOTS{1'b0}};
    if (kill_reg) begin
      for (s = 0; s < THREADS; s = s + 1) if (kill_tid_reg == s[`LVL_TID_W-1:0]) m_kill[s] = 1'b1;
      for (s = 0; s < SLOTS; s = s + 1)
      for (j = 0; j < SLOTS; j = j + 1)
      if (sl_busy[s] && kill_slot_reg == j[2:0] && sl_tid_reg[s] == kill_tid_reg &&
          (j == s || older_reg[j*SLOTS+s]))
        kill_slot[s] = 1'b1;
    end
    cancel_slot = cancel_slot | kill_slot;

    // An SC cancelled by a stop in this cycle must not end its thread's reservation.
    m_scq_valid = tag_drain && tag_kind == K_SC && (tag_sc_fail || tag_unique) && !kill_slot[tag_slot];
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
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign m_look_valid = look_valid;
  assign m_look_slot = look_slot;
  assign m_tag_valid = tag_valid;
  assign m_tag_slot = tag_slot;
  assign m_tag_mnt = tag_mnt;
  assign m_tag_bad = tag_bad;
  assign m_tag_drain = tag_drain;
  assign m_tag_unique = tag_unique;
  assign m_tag_sc_fail = tag_sc_fail;
  assign m_tag_dirty = tag_dirty;
  assign m_tag_defer = tag_defer;
  assign m_tag_drop = tag_drop;
  assign m_tag_way = tag_way;
  assign m_tag_set = tag_line[`LVL_SET_W-1:0];
  assign m_tag_rdneed = tag_rdneed;
  assign m_tag_start = tag_start;
  assign m_tag_start_part = tag_start_part;
  assign m_tag_mnt_state = tag_mnt_state;
  assign m_tag_mnt_tag = tag_mnt_tag;
  assign m_store_check = store_check;
  assign m_fill_data = fill_data;
  assign m_fill_cmask = fill_cmask;
  assign m_fill_rdneed = fill_rdneed;
  assign m_fill_wrhalves = fill_wrhalves;

  assign m_cancel_slot = cancel_slot;
  assign m_kill_slot = kill_slot;

endmodule
