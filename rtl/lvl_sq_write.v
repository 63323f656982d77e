// Store queue drain write stage: writer choice, bank writes, visibility and results.
`include "lvl_defs.vh"

module lvl_sq_write #(
    parameter SLOTS = 6,
    parameter UNITS = 4
) (
    input wire clk,
    input wire rst,

    // drain slots
    input wire [SLOTS*4-1:0] s_state,
    input wire [SLOTS-1:0] s_busy,
    input wire [SLOTS*`LVL_TID_W-1:0] s_tid,
    input wire [SLOTS*2-1:0] s_kind,
    input wire [SLOTS*`LVL_LINE_W-1:0] s_line,
    input wire [SLOTS*`LVL_WAY_W-1:0] s_way,
    input wire [SLOTS*3-1:0] s_count,
    input wire [SLOTS*3-1:0] s_wptr,
    input wire [SLOTS-1:0] s_pair,
    input wire [SLOTS-1:0] s_drop,
    input wire [SLOTS*UNITS*3-1:0] s_bank,
    input wire [SLOTS*UNITS*`LVL_MASK_W-1:0] s_mask,
    input wire [SLOTS*UNITS*`LVL_XLEN-1:0] s_data,
    input wire [SLOTS*UNITS*2*`LVL_CHECK_W-1:0] s_check,
    input wire s_kill,  // a group stopped in D3 last cycle
    input wire [SLOTS-1:0] s_kill_slots,  // that group and the younger ones of its thread
    input wire [SLOTS-1:0] s_rd2_young,  // the group in D3 and the younger ones of its thread
    input wire [SLOTS*UNITS*`LVL_SQ_ID_W-1:0] s_idx,
    input wire [SLOTS*UNITS-1:0] s_last,
    input wire [SLOTS*`LVL_ROB_W-1:0] s_rob,
    input wire [SLOTS*`LVL_XLEN-1:0] s_old,
    input wire [    SLOTS*SLOTS-1:0] s_older,  // [i*SLOTS+j]: slot i holds an older group of its thread than slot j
    input wire [(1<<`LVL_TID_W)*7-1:0] s_part_free,  // padded to every thread number
    input wire s_rd_denied,

    // slot progress
    output reg [2:0] m_a_slot,
    output reg       m_a_go,
    output reg       m_a_two,
    output reg       m_a_done,
    output reg       m_a_fail,
    output reg [2:0] m_b_slot,
    output reg       m_b_go,
    output reg       m_b_done,

    // bank requests and access
    output reg  [             `LVL_HALVES-1:0] m_drb_wr_halves,
    output wire                                m_drb_urgent,
    input  wire [             `LVL_HALVES-1:0] s_drg_gnt,
    output wire [          `LVL_HALVES*32-1:0] m_drb_wdata,
    output wire [`LVL_HALVES*`LVL_CHECK_W-1:0] m_drb_check,
    output wire [             `LVL_HALVES-1:0] m_drb_wr_use,
    output wire [   `LVL_BANKS*`LVL_SET_W-1:0] m_drb_bank_set,
    output wire [   `LVL_BANKS*`LVL_WAY_W-1:0] m_drb_bank_way,

    // visibility
    output wire [            2-1:0] m_vis_valid,
    output wire [ 2*`LVL_TID_W-1:0] m_vis_tid,
    output wire [  2*`LVL_PA_W-1:0] m_vis_addr,
    output wire [2*`LVL_MASK_W-1:0] m_vis_mask,
    output wire [  2*`LVL_XLEN-1:0] m_vis_data,

    // entries written for the last time, and AMO and SC results
    output wire [             2-1:0] m_free_valid,
    output wire [2*`LVL_SQ_ID_W-1:0] m_free_idx,
    output wire [  2*`LVL_TID_W-1:0] m_free_tid,
    output wire                      m_res_valid,
    output wire [    `LVL_TID_W-1:0] m_res_tid,
    output wire [    `LVL_ROB_W-1:0] m_res_rob,
    output wire [     `LVL_XLEN-1:0] m_res_data,
    output wire                      m_res_exc
);

  localparam ID_W = `LVL_SQ_ID_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam HALVES = `LVL_HALVES;
  localparam URGENT_WAIT = 16;

  // Slot states and group kinds of the drain
  localparam [3:0] S_RD2 = 4'd5;
  localparam [3:0] S_WRITE = 4'd7;
  localparam [3:0] S_LAST = 4'd8;
  localparam [3:0] S_FAIL = 4'd9;
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;
  localparam [1:0] K_MAINT = 2'd3;
  localparam UNIT_CHECK_W = 2 * `LVL_CHECK_W;

  `include "lvl_sq_halves.vh"

  integer s;
  integer j;

  // ---------------------------------------------------------------------------
  // SLOT FIELDS
  // ---------------------------------------------------------------------------
  reg [3:0] sl_state_reg[0:SLOTS-1];
  reg [`LVL_TID_W-1:0] sl_tid_reg[0:SLOTS-1];
  reg [1:0] sl_kind_reg[0:SLOTS-1];
  reg [2:0] sl_count_reg[0:SLOTS-1];
  reg [2:0] sl_wptr_reg[0:SLOTS-1];
  reg sl_pair_reg[0:SLOTS-1];
  reg [UNITS*3-1:0] sl_bank_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_mask_reg[0:SLOTS-1];
  wire [SLOTS-1:0] sl_busy = s_busy;
  wire [SLOTS*SLOTS-1:0] older_reg = s_older;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      sl_state_reg[s] = s_state[s*4+:4];
      sl_tid_reg[s]   = s_tid[s*`LVL_TID_W+:`LVL_TID_W];
      sl_kind_reg[s]  = s_kind[s*2+:2];
      sl_count_reg[s] = s_count[s*3+:3];
      sl_wptr_reg[s]  = s_wptr[s*3+:3];
      sl_pair_reg[s]  = s_pair[s];
      sl_bank_reg[s]  = s_bank[s*UNITS*3+:UNITS*3];
      sl_mask_reg[s]  = s_mask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
    end
  end

  // ---------------------------------------------------------------------------
  // WRITER CHOICE
  // ---------------------------------------------------------------------------
  // The first writer (A) is the lowest slot whose older groups of its thread are done. It
  // writes one or two units. A second store group (B) writes one unit in the same cycle when A
  // writes only one, in another bank. B of A's thread must be A's next group and goes only with A.
  reg [SLOTS-1:0] wr_ok;
  reg [SLOTS-1:0] wr_pick;
  reg [SLOTS-1:0] wrb_ok;
  reg [SLOTS-1:0] wrb_pick;
  reg wr_seen;
  reg wrb_seen;
  reg wr_valid;
  reg [2:0] wr_slot;
  reg [1:0] wr_u0;
  reg [1:0] wr_u1;
  reg wr_has1;
  reg wr_pair;
  reg [HALVES-1:0] wr_h0;
  reg [HALVES-1:0] wr_h1;
  reg wr_go0;
  reg wr_go1;
  reg wr_fail;
  reg wrb_valid;
  reg [2:0] wrb_slot;
  reg [1:0] wrb_u;
  reg [HALVES-1:0] wrb_h;
  reg wrb_same;
  reg wrb_go;

  // Next units per slot
  // Every slot's next one or two units are decoded ahead of the choice, which then only selects
  // them, because the bank requests feed the arbiter in the same cycle.
  reg [SLOTS*HALVES-1:0] next_h0;  // halves of the unit at the write pointer
  reg [SLOTS*HALVES-1:0] next_h1;  // halves of the unit after it, when the group has one
  reg [SLOTS-1:0] next_has1;
  reg [SLOTS-1:0] next_done0;  // the unit at the write pointer is the group's last
  reg [SLOTS-1:0] next_done1;  // the unit after it is the group's last
  reg [SLOTS*3-1:0] next_bank;
  reg [SLOTS-1:0] slot_fail;
  reg [SLOTS-1:0] slot_full;  // partition of the slot's thread has no free entry
  reg [SLOTS*SLOTS-1:0] held;  // [s*SLOTS+j]: unfinished older group j holds slot s back
  reg [SLOTS*SLOTS-1:0] other_bank;  // [s*SLOTS+j]: slots s and j write different banks next
  reg [2:0] pos0;
  reg [2:0] pos1;
  reg [SLOTS-1:0] killed;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      killed[s] = s_kill_slots[s];
      pos0 = sl_wptr_reg[s];
      pos1 = sl_wptr_reg[s] + 3'd1;
      next_has1[s] = pos1 < sl_count_reg[s];
      next_done0[s] = pos0 == sl_count_reg[s] - 3'd1;
      next_done1[s] = pos1 == sl_count_reg[s] - 3'd1;
      next_bank[s*3+:3] = sl_bank_reg[s][pos0[1:0]*3+:3];
      next_h0[s*HALVES+:HALVES] = unit_halves(sl_bank_reg[s][pos0[1:0]*3+:3],
                                              sl_mask_reg[s][pos0[1:0]*`LVL_MASK_W+:`LVL_MASK_W]);
      next_h1[s*HALVES+:HALVES] = next_has1[s] ?
          unit_halves(sl_bank_reg[s][pos1[1:0]*3+:3],
                      sl_mask_reg[s][pos1[1:0]*`LVL_MASK_W+:`LVL_MASK_W]) : {HALVES{1'b0}};
      slot_fail[s] = sl_state_reg[s] == S_FAIL;
      slot_full[s] = s_part_free[sl_tid_reg[s]*7+:7] == 7'd0 && sl_kind_reg[s] != K_MAINT;
      // A slot in its last access cycle has finished writing and no longer holds the next one back.
      for (j = 0; j < SLOTS; j = j + 1)
      held[s*SLOTS+j] = j != s && sl_busy[j] && sl_state_reg[j] != S_LAST &&
                        sl_tid_reg[j] == sl_tid_reg[s] && older_reg[j*SLOTS+s];
    end
    for (s = 0; s < SLOTS; s = s + 1)
    for (j = 0; j < SLOTS; j = j + 1)
    other_bank[s*SLOTS+j] = next_bank[s*3+:3] != next_bank[j*3+:3];
  end

  // Fields of both writers
  // The fields are selected by comparing the slot number with each slot. Synthesis knows that
  // the number stays below six and reads an index past that as x, even from a padded vector.
  reg [1:0] a_wptr;
  reg [`LVL_TID_W-1:0] a_tid;
  reg [1:0] a_kind;
  reg [LINE_W-1:0] a_line;
  reg [`LVL_WAY_W-1:0] a_way;
  reg a_drop;
  reg [UNITS*3-1:0] a_bank;
  reg [UNITS*`LVL_MASK_W-1:0] a_mask;
  reg [UNITS*XLEN-1:0] a_data;
  reg [UNITS*UNIT_CHECK_W-1:0] a_check;
  reg [UNITS*ID_W-1:0] a_idx;
  reg [UNITS-1:0] a_last;
  reg [`LVL_ROB_W-1:0] a_rob;
  reg [XLEN-1:0] a_old;
  reg [1:0] b_wptr;
  reg [`LVL_TID_W-1:0] b_tid;
  reg [LINE_W-1:0] b_line;
  reg [`LVL_WAY_W-1:0] b_way;
  reg [UNITS*3-1:0] b_bank;
  reg [UNITS*`LVL_MASK_W-1:0] b_mask;
  reg [UNITS*XLEN-1:0] b_data;
  reg [UNITS*UNIT_CHECK_W-1:0] b_check;
  reg [UNITS*ID_W-1:0] b_idx;
  reg [UNITS-1:0] b_last;
  always @(*) begin
    a_wptr  = 2'd0;
    a_tid   = {`LVL_TID_W{1'b0}};
    a_kind  = 2'd0;
    a_line  = {LINE_W{1'b0}};
    a_way   = {`LVL_WAY_W{1'b0}};
    a_drop  = 1'b0;
    a_bank  = {UNITS * 3{1'b0}};
    a_mask  = {UNITS * `LVL_MASK_W{1'b0}};
    a_data  = {UNITS * XLEN{1'b0}};
    a_check = {UNITS * UNIT_CHECK_W{1'b0}};
    a_idx   = {UNITS * ID_W{1'b0}};
    a_last  = {UNITS{1'b0}};
    a_rob   = {`LVL_ROB_W{1'b0}};
    a_old   = {XLEN{1'b0}};
    b_wptr  = 2'd0;
    b_tid   = {`LVL_TID_W{1'b0}};
    b_line  = {LINE_W{1'b0}};
    b_way   = {`LVL_WAY_W{1'b0}};
    b_bank  = {UNITS * 3{1'b0}};
    b_mask  = {UNITS * `LVL_MASK_W{1'b0}};
    b_data  = {UNITS * XLEN{1'b0}};
    b_check = {UNITS * UNIT_CHECK_W{1'b0}};
    b_idx   = {UNITS * ID_W{1'b0}};
    b_last  = {UNITS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (wr_slot == s[2:0]) begin
        a_wptr  = s_wptr[s*3+:2];
        a_tid   = s_tid[s*`LVL_TID_W+:`LVL_TID_W];
        a_kind  = s_kind[s*2+:2];
        a_line  = s_line[s*LINE_W+:LINE_W];
        a_way   = s_way[s*`LVL_WAY_W+:`LVL_WAY_W];
        a_drop  = s_drop[s];
        a_bank  = s_bank[s*UNITS*3+:UNITS*3];
        a_mask  = s_mask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
        a_data  = s_data[s*UNITS*XLEN+:UNITS*XLEN];
        a_check = s_check[s*UNITS*UNIT_CHECK_W+:UNITS*UNIT_CHECK_W];
        a_idx   = s_idx[s*UNITS*ID_W+:UNITS*ID_W];
        a_last  = s_last[s*UNITS+:UNITS];
        a_rob   = s_rob[s*`LVL_ROB_W+:`LVL_ROB_W];
        a_old   = s_old[s*XLEN+:XLEN];
      end
      if (wrb_slot == s[2:0]) begin
        b_wptr  = s_wptr[s*3+:2];
        b_tid   = s_tid[s*`LVL_TID_W+:`LVL_TID_W];
        b_line  = s_line[s*LINE_W+:LINE_W];
        b_way   = s_way[s*`LVL_WAY_W+:`LVL_WAY_W];
        b_bank  = s_bank[s*UNITS*3+:UNITS*3];
        b_mask  = s_mask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
        b_data  = s_data[s*UNITS*XLEN+:UNITS*XLEN];
        b_check = s_check[s*UNITS*UNIT_CHECK_W+:UNITS*UNIT_CHECK_W];
        b_idx   = s_idx[s*UNITS*ID_W+:UNITS*ID_W];
        b_last  = s_last[s*UNITS+:UNITS];
      end
    end
  end

  // Writer A
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      wr_ok[s] = ((sl_state_reg[s] == S_WRITE) || (sl_state_reg[s] == S_FAIL) ||
                  (sl_state_reg[s] == S_RD2 && sl_kind_reg[s] == K_STORE)) &&
                 (held[s*SLOTS+:SLOTS] == {SLOTS{1'b0}}) && !killed[s];
    end
    wr_seen = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      wr_pick[s] = wr_ok[s] && !wr_seen;
      wr_seen = wr_seen || wr_ok[s];
    end
    wr_valid = |wr_ok;
    wr_slot  = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) if (wr_ok[s]) wr_slot = s[2:0];
    wr_fail = |(wr_pick & slot_fail);
    wr_has1 = |(wr_pick & next_has1);
    wr_pair = |(wr_pick & s_pair);
    wr_h0   = {HALVES{1'b0}};
    wr_h1   = {HALVES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (wr_pick[s]) wr_h0 = wr_h0 | next_h0[s*HALVES+:HALVES];
      if (wr_pick[s]) wr_h1 = wr_h1 | next_h1[s*HALVES+:HALVES];
    end
    wr_u0 = a_wptr;
    wr_u1 = a_wptr + 2'd1;

    // Second writer
    for (s = 0; s < SLOTS; s = s + 1) begin
      wrb_ok[s] = wr_valid && !wr_fail && !wr_has1 && !wr_pick[s] &&
                  (sl_state_reg[s] == S_WRITE || sl_state_reg[s] == S_RD2) &&
                  sl_kind_reg[s] == K_STORE && !sl_pair_reg[s] && !killed[s] &&
                  ((wr_pick & other_bank[s*SLOTS+:SLOTS]) != {SLOTS{1'b0}}) &&
                  ((held[s*SLOTS+:SLOTS] & ~wr_pick) == {SLOTS{1'b0}});
    end
    wrb_seen = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      wrb_pick[s] = wrb_ok[s] && !wrb_seen;
      wrb_seen = wrb_seen || wrb_ok[s];
    end
    wrb_valid = |wrb_ok;
    wrb_slot  = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) if (wrb_ok[s]) wrb_slot = s[2:0];
    wrb_h = {HALVES{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) if (wrb_pick[s]) wrb_h = wrb_h | next_h0[s*HALVES+:HALVES];
    wrb_u = b_wptr;
    wrb_same = b_tid == a_tid;

    m_drb_wr_halves = (wr_fail ? {HALVES{1'b0}} : (wr_h0 | wr_h1)) | wrb_h;
  end

  // The grants are read outside the request block, so that no simulator sees a loop through the
  // bank arbiter.
  always @(*) begin
    wr_go0 = wr_valid && !wr_fail && ((wr_h0 & ~s_drg_gnt) == {HALVES{1'b0}});
    wr_go1 = wr_go0 && wr_has1 && ((wr_h1 & ~s_drg_gnt) == {HALVES{1'b0}});
    if (wr_pair && !wr_go1) wr_go0 = 1'b0;
    wrb_go = wrb_valid && ((wrb_h & ~s_drg_gnt) == {HALVES{1'b0}}) && (wr_go0 || !wrb_same);
  end


  always @(*) begin
    m_a_slot = wr_slot;
    m_a_go   = wr_go0;
    m_a_two  = wr_go1;
    m_a_done = |(wr_pick & (wr_go1 ? next_done1 : next_done0));
    m_a_fail = wr_fail;
    m_b_slot = wrb_slot;
    m_b_go   = wrb_go;
    m_b_done = |(wrb_pick & next_done0);
  end

  // ---------------------------------------------------------------------------
  // ACCESS CYCLE
  // ---------------------------------------------------------------------------
  // Access cycle of the write: bank write, visibility and removal. Record 0 is the older one.
  // A maintenance group has no visibility record, so a store beside it takes record 0 to
  // keep the record in slot 0 of the visibility port.
  reg [2*HALVES-1:0] w1_use_reg;  // halves of each record
  reg [HALVES*32-1:0] w1_data_reg;
  reg [HALVES*`LVL_CHECK_W-1:0] w1_check_reg;
  reg [1:0] w1_young_reg;  // record of the group in D3 or a younger one of its thread
  reg [1:0] w1_mnt_reg;  // record of a maintenance group
  reg [1:0] w1_vis_reg;
  reg [2*`LVL_TID_W-1:0] w1_tid_reg;
  reg [2*LINE_W-1:0] w1_line_reg;
  reg [2*`LVL_WAY_W-1:0] w1_way_reg;
  reg [2*3-1:0] w1_bank_reg;
  reg [2*`LVL_MASK_W-1:0] w1_mask_reg;
  reg [2*XLEN-1:0] w1_vdata_reg;
  reg [1:0] w1_free_reg;
  reg [2*ID_W-1:0] w1_idx_reg;
  reg w1_res_reg;
  reg w1_res_exc_reg;
  reg [`LVL_TID_W-1:0] w1_res_tid_reg;
  reg [`LVL_ROB_W-1:0] w1_rob_reg;
  reg [XLEN-1:0] w1_res_data_reg;

  reg [HALVES*32-1:0] wr_data;
  reg [HALVES*`LVL_CHECK_W-1:0] wr_check;
  reg [HALVES-1:0] rec0_use;
  reg [HALVES-1:0] rec1_use;
  reg a_young;
  reg b_young;
  reg [XLEN-1:0] u0_data;
  reg [XLEN-1:0] u1_data;
  reg [XLEN-1:0] wrb_data;
  reg [2:0] wrb_bank;
  reg wrb_last;
  reg b_first;  // B's unit is record 0 because A does not write
  reg a_behind;  // A is a maintenance group beside B, so B takes record 0 and A record 1
  reg b_rec0;
  reg [1:0] rec1_u;  // A's unit in record 1
  always @(*) begin
    u0_data = a_data[wr_u0[1:0]*XLEN+:XLEN];
    u1_data = a_data[wr_u1[1:0]*XLEN+:XLEN];
    wrb_data = b_data[wrb_u[1:0]*XLEN+:XLEN];
    wrb_bank = b_bank[wrb_u[1:0]*3+:3];
    wrb_last = b_last[wrb_u[1:0]];
    b_first = wrb_go && !wr_go0;
    a_behind = wrb_go && wr_go0 && a_kind == K_MAINT;
    b_rec0 = b_first || a_behind;
    rec1_u = a_behind ? wr_u0 : wr_u1;
    wr_data = {HALVES * 32{1'b0}};
    wr_data[a_bank[wr_u0[1:0]*3+:3]*XLEN+:XLEN] = u0_data;
    if (wr_go1) wr_data[a_bank[wr_u1[1:0]*3+:3]*XLEN+:XLEN] = u1_data;
    if (wrb_go) wr_data[wrb_bank*XLEN+:XLEN] = wrb_data;

    wr_check = {HALVES * `LVL_CHECK_W{1'b0}};
    wr_check[a_bank[wr_u0[1:0]*3+:3]*UNIT_CHECK_W+:UNIT_CHECK_W] =
        a_check[wr_u0[1:0]*UNIT_CHECK_W+:UNIT_CHECK_W];
    if (wr_go1)
      wr_check[a_bank[wr_u1[1:0]*3+:3]*UNIT_CHECK_W+:UNIT_CHECK_W] =
          a_check[wr_u1[1:0]*UNIT_CHECK_W+:UNIT_CHECK_W];
    if (wrb_go)
      wr_check[wrb_bank*UNIT_CHECK_W+:UNIT_CHECK_W] = b_check[wrb_u[1:0]*UNIT_CHECK_W+:UNIT_CHECK_W];

    rec0_use = b_rec0 ? wrb_h : (wr_go0 ? wr_h0 : {HALVES{1'b0}});
    rec1_use = wr_go1 ? wr_h1 : a_behind ? wr_h0 : ((wrb_go && wr_go0) ? wrb_h : {HALVES{1'b0}});
    a_young  = |(wr_pick & s_rd2_young);
    b_young  = |(wrb_pick & s_rd2_young);
  end

  always @(posedge clk) begin
    if (rst) begin
      w1_vis_reg  <= 2'b00;
      w1_free_reg <= 2'b00;
      w1_res_reg  <= 1'b0;
      w1_use_reg  <= {2 * HALVES{1'b0}};
    end else begin
      w1_vis_reg <= {wr_go1 || (wrb_go && wr_go0), wr_go0 || wrb_go};
      w1_free_reg[0] <= b_rec0 ? wrb_last : ((wr_go0 && a_last[wr_u0[1:0]]) || wr_fail);
      w1_free_reg[1] <= a_behind ? a_last[wr_u0[1:0]] :
                        (wr_go1 && a_last[wr_u1[1:0]]) || (wrb_go && wr_go0 && wrb_last);
      w1_res_reg <= (wr_fail || (wr_go0 && (wr_go1 || !wr_has1))) &&
                    (a_kind == K_AMO || a_kind == K_SC);
      w1_use_reg <= {rec1_use, rec0_use};
    end
    w1_data_reg <= wr_data;
    w1_check_reg <= wr_check;
    w1_young_reg <= {
      b_first ? 1'b0 : ((wr_go1 || a_behind) ? a_young : b_young), b_rec0 ? b_young : a_young
    };
    w1_mnt_reg <= {(wr_go1 || a_behind) && a_kind == K_MAINT, !b_rec0 && a_kind == K_MAINT};

    // Record 0
    if (b_rec0) begin
      w1_tid_reg[0+:`LVL_TID_W] <= b_tid;
      w1_line_reg[0+:LINE_W] <= b_line;
      w1_way_reg[0+:`LVL_WAY_W] <= b_way;
      w1_bank_reg[0+:3] <= wrb_bank;
      w1_mask_reg[0+:`LVL_MASK_W] <= b_mask[wrb_u[1:0]*`LVL_MASK_W+:`LVL_MASK_W];
      w1_vdata_reg[0+:XLEN] <= wrb_data;
      w1_idx_reg[0+:ID_W] <= b_idx[wrb_u[1:0]*ID_W+:ID_W];
    end else begin
      w1_tid_reg[0+:`LVL_TID_W] <= a_tid;
      w1_line_reg[0+:LINE_W] <= a_line;
      w1_way_reg[0+:`LVL_WAY_W] <= a_way;
      w1_bank_reg[0+:3] <= a_bank[wr_u0[1:0]*3+:3];
      w1_mask_reg[0+:`LVL_MASK_W] <= a_mask[wr_u0[1:0]*`LVL_MASK_W+:`LVL_MASK_W];
      w1_vdata_reg[0+:XLEN] <= u0_data;
      w1_idx_reg[0+:ID_W] <= a_idx[wr_u0[1:0]*ID_W+:ID_W];
    end

    // Record 1
    if (wr_go1 || !wrb_go || a_behind) begin
      w1_tid_reg[`LVL_TID_W+:`LVL_TID_W] <= a_tid;
      w1_line_reg[LINE_W+:LINE_W] <= a_line;
      w1_way_reg[`LVL_WAY_W+:`LVL_WAY_W] <= a_way;
      w1_bank_reg[3+:3] <= a_bank[rec1_u*3+:3];
      w1_mask_reg[`LVL_MASK_W+:`LVL_MASK_W] <= a_mask[rec1_u*`LVL_MASK_W+:`LVL_MASK_W];
      w1_vdata_reg[XLEN+:XLEN] <= a_behind ? u0_data : u1_data;
      w1_idx_reg[ID_W+:ID_W] <= a_idx[rec1_u*ID_W+:ID_W];
    end else begin
      w1_tid_reg[`LVL_TID_W+:`LVL_TID_W] <= b_tid;
      w1_line_reg[LINE_W+:LINE_W] <= b_line;
      w1_way_reg[`LVL_WAY_W+:`LVL_WAY_W] <= b_way;
      w1_bank_reg[3+:3] <= wrb_bank;
      w1_mask_reg[`LVL_MASK_W+:`LVL_MASK_W] <= b_mask[wrb_u[1:0]*`LVL_MASK_W+:`LVL_MASK_W];
      w1_vdata_reg[XLEN+:XLEN] <= wrb_data;
      w1_idx_reg[ID_W+:ID_W] <= b_idx[wrb_u[1:0]*ID_W+:ID_W];
    end

    // AMO and SC result, from A only
    w1_res_tid_reg <= a_tid;
    w1_rob_reg <= a_rob;
    w1_res_exc_reg <= a_drop && (a_kind == K_AMO || a_kind == K_SC);
    if (a_kind == K_SC) w1_res_data_reg <= {{(XLEN - 1) {1'b0}}, wr_fail};
    else w1_res_data_reg <= a_old;
  end

  // Write address per bank
  reg [`LVL_BANKS*`LVL_SET_W-1:0] bank_set;
  reg [`LVL_BANKS*`LVL_WAY_W-1:0] bank_way;
  always @(*) begin
    for (j = 0; j < `LVL_BANKS; j = j + 1) begin
      if (w1_vis_reg[1] && w1_bank_reg[3+:3] == j[2:0]) begin
        bank_set[j*`LVL_SET_W+:`LVL_SET_W] = w1_line_reg[LINE_W+:`LVL_SET_W];
        bank_way[j*`LVL_WAY_W+:`LVL_WAY_W] = w1_way_reg[`LVL_WAY_W+:`LVL_WAY_W];
      end else begin
        bank_set[j*`LVL_SET_W+:`LVL_SET_W] = w1_line_reg[0+:`LVL_SET_W];
        bank_way[j*`LVL_WAY_W+:`LVL_WAY_W] = w1_way_reg[0+:`LVL_WAY_W];
      end
    end
  end

  // A group stopped in D3 has its writes of that cycle, and those of younger groups of its
  // thread, dropped here, because the stop is known only after the bank requests went out.
  wire [1:0] w1_keep = ~({2{s_kill}} & w1_young_reg);

  // When only record 1 is kept (the dropped group's thread differs from its own), record 1 goes
  // out in slot 0, because the visibility and free ports carry slot 1 only beside slot 0.
  wire w1_shift = w1_keep[1] && !w1_keep[0];
  wire [1:0] w1_vis_kept = w1_vis_reg & w1_keep & ~w1_mnt_reg;
  wire [1:0] w1_free_kept = w1_free_reg & w1_keep;
  wire [`LVL_TID_W-1:0] out0_tid = w1_shift ? w1_tid_reg[`LVL_TID_W+:`LVL_TID_W] :
                                              w1_tid_reg[0+:`LVL_TID_W];
  wire [LINE_W-1:0] out0_line = w1_shift ? w1_line_reg[LINE_W+:LINE_W] : w1_line_reg[0+:LINE_W];
  wire [2:0] out0_bank = w1_shift ? w1_bank_reg[3+:3] : w1_bank_reg[0+:3];
  wire [`LVL_MASK_W-1:0] out0_mask = w1_shift ? w1_mask_reg[`LVL_MASK_W+:`LVL_MASK_W] :
                                                w1_mask_reg[0+:`LVL_MASK_W];
  wire [XLEN-1:0] out0_vdata = w1_shift ? w1_vdata_reg[XLEN+:XLEN] : w1_vdata_reg[0+:XLEN];
  wire [ID_W-1:0] out0_idx = w1_shift ? w1_idx_reg[ID_W+:ID_W] : w1_idx_reg[0+:ID_W];

  assign m_drb_wr_use = (w1_keep[0] ? w1_use_reg[0+:HALVES] : {HALVES{1'b0}}) |
                        (w1_keep[1] ? w1_use_reg[HALVES+:HALVES] : {HALVES{1'b0}});
  assign m_drb_wdata = w1_data_reg;
  assign m_drb_check = w1_check_reg;
  assign m_drb_bank_set = bank_set;
  assign m_drb_bank_way = bank_way;
  assign m_vis_valid = w1_shift ? {1'b0, w1_vis_kept[1]} : w1_vis_kept;
  assign m_vis_tid = {w1_tid_reg[`LVL_TID_W+:`LVL_TID_W], out0_tid};
  assign m_vis_addr = {
    w1_line_reg[LINE_W+:LINE_W], w1_bank_reg[5:3], 3'b000, out0_line, out0_bank, 3'b000
  };
  assign m_vis_mask = {w1_mask_reg[`LVL_MASK_W+:`LVL_MASK_W], out0_mask};
  assign m_vis_data = {w1_vdata_reg[XLEN+:XLEN], out0_vdata};

  // Urgent drain after a long wait or with a full partition
  reg [4:0] urgent_reg;
  wire drain_denied = (m_drb_wr_halves != {HALVES{1'b0}} && !wr_go0 && !wrb_go) || s_rd_denied;
  assign m_drb_urgent = (urgent_reg >= URGENT_WAIT[4:0]) || ((wr_pick & slot_full) != {SLOTS{1'b0}});
  always @(posedge clk) begin
    if (rst) urgent_reg <= 5'd0;
    else if (!drain_denied) urgent_reg <= 5'd0;
    else if (urgent_reg != 5'd31) urgent_reg <= urgent_reg + 5'd1;
  end

  // ---------------------------------------------------------------------------
  // QUEUE UPDATES
  // ---------------------------------------------------------------------------
  assign m_free_valid = w1_shift ? {1'b0, w1_free_kept[1]} : w1_free_kept;
  assign m_free_idx   = {w1_idx_reg[ID_W+:ID_W], out0_idx};
  assign m_free_tid   = {w1_tid_reg[`LVL_TID_W+:`LVL_TID_W], out0_tid};
  assign m_res_valid  = w1_res_reg && w1_keep[0];
  assign m_res_tid    = w1_res_tid_reg;
  assign m_res_rob    = w1_rob_reg;
  assign m_res_data   = w1_res_data_reg;
  assign m_res_exc    = w1_res_exc_reg;

endmodule
