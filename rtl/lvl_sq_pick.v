// Store queue drain pick: thread choice and group formation in D0.
`include "lvl_defs.vh"

module lvl_sq_pick #(
    parameter THREADS = 4
) (
    // entry state, padded to every entry number
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_valid,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_wrap,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_TID_W-1:0] s_ent_tid,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_OP_W-1:0] s_ent_op,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_ROB_W-1:0] s_ent_rob,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_committed,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_split,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_addr_done,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_data_ready,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_mmio,
    input wire [(1<<`LVL_SQ_ID_W)-1:0] s_ent_err,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask0,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask1,

    // thread state
    input wire [                THREADS-1:0] s_part_reset,
    input wire [                THREADS-1:0] s_turn_valid,
    input wire [     THREADS*`LVL_ROB_W-1:0] s_turn_rob,
    input wire                               s_flush_valid,
    input wire [             `LVL_TID_W-1:0] s_flush_tid,
    input wire [  THREADS*`LVL_SQ_POS_W-1:0] s_dptr,
    input wire [THREADS*5*`LVL_SQ_POS_W-1:0] s_dptr_ahead,
    input wire [                THREADS-1:0] s_dpart,
    input wire [  THREADS*`LVL_SQ_POS_W-1:0] s_head,
    input wire [                THREADS-1:0] s_waiting,
    input wire [                THREADS-1:0] s_drop,
    input wire [              THREADS*3-1:0] s_drop_join,  // units 1 to 3 that the dropped group may take
    input wire [                THREADS-1:0] s_busy,
    input wire [                THREADS-1:0] s_cancel,
    input wire [                THREADS-1:0] s_rr,
    input wire                               s_uc_busy,
    input wire [             `LVL_TID_W-1:0] s_uc_tid,
    input wire                               s_slot_free,

    // maintenance queue head
    input wire                       s_mnt_valid,
    input wire                       s_mnt_urgent,
    input wire                       s_mnt_hold,    // a maintenance group in flight or waiting
    input wire [     `LVL_SET_W-1:0] s_mnt_set,
    input wire [`LVL_HALF_IDX_W-1:0] s_mnt_half,

    // pick
    output reg                   m_pick_valid,
    output reg  [`LVL_TID_W-1:0] m_pick,
    output wire                  m_group,
    output wire                  m_amo,
    output wire                  m_amo_drop,
    output wire                  m_fence,
    output wire                  m_drop,
    output wire                  m_mmio,
    output wire                  m_mnt,

    // group
    output wire [ `LVL_SQ_POS_W-1:0] m_dp,
    output wire                      m_dpart,
    output wire [  `LVL_SQ_ID_W-1:0] m_e0,
    output wire [               1:0] m_kind,
    output wire [   `LVL_LINE_W-1:0] m_line,
    output wire [               2:0] m_count,
    output wire [               2:0] m_entries,
    output wire                      m_pair,
    output wire                      m_next_part,
    output wire [           4*3-1:0] m_bank,
    output wire [ 4*`LVL_MASK_W-1:0] m_mask,
    output wire [4*`LVL_SQ_ID_W-1:0] m_idx,
    output wire [             4-1:0] m_last
);

  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam UNITS = 4;
  localparam LINE_W = `LVL_LINE_W;
  localparam [THREADS-1:0] RR_FIRST = 1;

  // Group kinds
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;
  localparam [1:0] K_MAINT = 2'd3;

  integer t;
  integer u;

  // ---------------------------------------------------------------------------
  // ELIGIBILITY PER THREAD
  // ---------------------------------------------------------------------------
  reg [THREADS-1:0] can_group;
  reg [THREADS-1:0] can_amo;
  reg [THREADS-1:0] can_fence;
  reg [THREADS-1:0] can_drop;
  reg [THREADS-1:0] can_mmio;
  reg [THREADS-1:0] eligible;
  reg [ID_W-1:0] ei;
  reg [POS_W-1:0] dp;
  reg entry_ok;
  reg at_idle;
  reg [`LVL_OP_W-1:0] eop;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      dp = s_dptr[t*POS_W+:POS_W];
      ei = dp[ID_W-1:0];
      eop = s_ent_op[ei*`LVL_OP_W+:`LVL_OP_W];
      entry_ok = s_ent_valid[ei] && (s_ent_wrap[ei] == dp[ID_W]) &&
          (s_ent_tid[ei*`LVL_TID_W+:`LVL_TID_W] == t[`LVL_TID_W-1:0]) && !s_waiting[t] &&
          !s_part_reset[t];
      at_idle = (dp == s_head[t*POS_W+:POS_W]) && !s_busy[t] && !(s_uc_busy && s_uc_tid == t[`LVL_TID_W-1:0]);
      can_group[t] = entry_ok && (eop == `LVL_OP_STORE) && !s_ent_mmio[ei] &&
          !s_ent_err[ei] && !s_drop[t] && s_ent_committed[ei] &&
          s_ent_addr_done[ei] && s_ent_data_ready[ei] && s_slot_free;
      can_drop[t] = entry_ok && (eop == `LVL_OP_STORE) && s_ent_committed[ei] && at_idle &&
          (s_ent_err[ei] ||
           (s_drop[t] && s_ent_addr_done[ei] && s_ent_data_ready[ei]));
      can_fence[t] = entry_ok && (eop == `LVL_OP_FENCE) && s_ent_committed[ei] && at_idle;
      can_mmio[t] = entry_ok && (eop == `LVL_OP_STORE) && s_ent_mmio[ei] &&
          !s_ent_err[ei] && !s_drop[t] && s_ent_committed[ei] &&
          s_ent_addr_done[ei] && s_ent_data_ready[ei] && at_idle && !s_uc_busy;
      can_amo[t] = entry_ok && !(s_flush_valid && s_flush_tid == t[`LVL_TID_W-1:0]) &&
                   ((eop == `LVL_OP_AMO) || (eop == `LVL_OP_SC)) && !s_ent_err[ei] &&
          s_ent_addr_done[ei] && s_ent_data_ready[ei] && at_idle && s_slot_free &&
          s_turn_valid[t] &&
          (s_turn_rob[t*`LVL_ROB_W+:`LVL_ROB_W] == s_ent_rob[ei*`LVL_ROB_W+:`LVL_ROB_W]);
      eligible[t] = (can_group[t] || can_drop[t] || can_fence[t] || can_mmio[t] || can_amo[t]) && !s_cancel[t];
    end
  end

  // Maintenance group
  // The head of the maintenance queue takes a free slot when no thread drains, and goes ahead of
  // the threads once it has waited long enough at the head.
  wire mnt_ready = s_mnt_valid && !s_mnt_hold && s_slot_free;
  wire mnt_first = mnt_ready && s_mnt_urgent;
  wire mnt_take = mnt_ready && (s_mnt_urgent || eligible == {THREADS{1'b0}});
  assign m_mnt = mnt_take;

  // Round robin thread pick
  reg [THREADS-1:0] rr_high;
  always @(*) begin
    m_pick_valid = |eligible && !mnt_first;
    m_pick = {`LVL_TID_W{1'b0}};
    rr_high = eligible & ~(s_rr - RR_FIRST);
    for (t = THREADS - 1; t >= 0; t = t - 1) if (eligible[t]) m_pick = t[`LVL_TID_W-1:0];
    for (t = THREADS - 1; t >= 0; t = t - 1) if (rr_high[t]) m_pick = t[`LVL_TID_W-1:0];
  end

  // State of the picked thread
  reg pick_group;
  reg pick_amo;
  reg pick_fence;
  reg pick_dropping;
  reg pick_mmio;
  reg pick_drop;
  reg [2:0] pick_join;
  reg pick_dpart;
  always @(*) begin
    pick_group    = 1'b0;
    pick_amo      = 1'b0;
    pick_fence    = 1'b0;
    pick_dropping = 1'b0;
    pick_mmio     = 1'b0;
    pick_drop     = 1'b0;
    pick_join     = 3'b111;
    pick_dpart    = 1'b0;
    for (t = 0; t < THREADS; t = t + 1) begin
      if (m_pick == t[`LVL_TID_W-1:0]) begin
        pick_group    = can_group[t];
        pick_amo      = can_amo[t];
        pick_fence    = can_fence[t];
        pick_dropping = can_drop[t];
        pick_mmio     = can_mmio[t];
        pick_drop     = s_drop[t];
        pick_join     = s_drop[t] ? s_drop_join[t*3+:3] : 3'b111;
        pick_dpart    = s_dpart[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GROUP FORMATION
  // ---------------------------------------------------------------------------
  reg [POS_W-1:0] g_dp;
  reg g_dpart;
  reg [POS_W-1:0] g_pos;
  reg [ID_W-1:0] g_idx;
  reg [ID_W-1:0] g_e0;
  reg [LINE_W-1:0] g_line;
  reg [2:0] g_count;
  reg [2:0] g_entries;  // entries fully consumed
  reg g_pair;
  reg g_chain;
  reg g_ok;
  reg g_next_part;
  reg [UNITS*3-1:0] g_bank;
  reg [UNITS*`LVL_MASK_W-1:0] g_mask;
  reg [UNITS*ID_W-1:0] g_idx_all;
  reg [UNITS-1:0] g_last;
  reg [1:0] g_kind;
  reg [`LVL_OP_W-1:0] g_op;
  reg [`LVL_WORD_W-1:0] g_word;

  always @(*) begin
    g_dp = s_dptr[m_pick*POS_W+:POS_W];
    g_dpart = pick_dpart;
    g_e0 = g_dp[ID_W-1:0];
    g_op = s_ent_op[g_e0*`LVL_OP_W+:`LVL_OP_W];
    g_kind = (g_op == `LVL_OP_AMO) ? K_AMO : (g_op == `LVL_OP_SC) ? K_SC : K_STORE;
    g_bank = {UNITS * 3{1'b0}};
    g_mask = {UNITS * `LVL_MASK_W{1'b0}};
    g_idx_all = {UNITS{g_e0}};
    g_last = {UNITS{1'b0}};
    g_pair = 1'b0;
    g_next_part = 1'b0;
    g_word = g_dpart ? s_ent_word1[g_e0*`LVL_WORD_W+:`LVL_WORD_W] : s_ent_word0[g_e0*`LVL_WORD_W+:`LVL_WORD_W];
    g_line = g_word[`LVL_WORD_W-1:3];
    g_bank[2:0] = g_word[2:0];
    g_mask[`LVL_MASK_W-1:0] = g_dpart ? s_ent_mask1[g_e0*`LVL_MASK_W+:`LVL_MASK_W] :
                                        s_ent_mask0[g_e0*`LVL_MASK_W+:`LVL_MASK_W];
    g_count = 3'd1;
    g_entries = 3'd1;
    g_last[0] = 1'b1;
    g_chain = 1'b1;
    g_ok = 1'b0;
    g_pos = g_dp;
    g_idx = g_e0;
    if (g_op != `LVL_OP_STORE || s_ent_err[g_e0]) begin
      // Fences, AMOs, SCs and faulting stores leave one at a time.
    end else if (s_ent_split[g_e0] && !g_dpart) begin
      // Split store: both parts in one group when they share the line.
      if (s_ent_word1[g_e0*`LVL_WORD_W+3+:LINE_W] == g_line) begin
        g_count = 3'd2;
        g_pair = 1'b1;
        g_last = 4'b0010;
        g_bank[5:3] = s_ent_word1[g_e0*`LVL_WORD_W+:3];
        g_mask[2*`LVL_MASK_W-1:`LVL_MASK_W] = s_ent_mask1[g_e0*`LVL_MASK_W+:`LVL_MASK_W];
      end else begin
        g_last = 4'b0000;
        g_entries = 3'd0;
        g_next_part = 1'b1;
      end
    end else if (!s_ent_split[g_e0]) begin
      // Coalesce following committed stores to the same line.
      for (u = 1; u < UNITS; u = u + 1) begin
        g_pos = s_dptr_ahead[(m_pick*5+u)*POS_W+:POS_W];
        g_idx = g_pos[ID_W-1:0];
        g_ok = s_ent_valid[g_idx] && (s_ent_wrap[g_idx] == g_pos[ID_W]);
        g_ok = g_ok && (s_ent_op[g_idx*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE);
        g_ok = g_ok && !s_ent_split[g_idx] && !s_ent_mmio[g_idx] && !s_ent_err[g_idx];
        g_ok = g_ok && s_ent_committed[g_idx] && s_ent_addr_done[g_idx];
        g_ok = g_ok && s_ent_data_ready[g_idx];
        g_ok = g_ok && (s_ent_word0[g_idx*`LVL_WORD_W+3+:LINE_W] == g_line);
        g_ok = g_ok && pick_join[u-1];
        g_chain = g_chain && g_ok;
        if (g_chain) begin
          g_count = g_count + 3'd1;
          g_entries = g_entries + 3'd1;
          g_last[u] = 1'b1;
          g_idx_all[u*ID_W+:ID_W] = g_idx;
          g_bank[u*3+:3] = s_ent_word0[g_idx*`LVL_WORD_W+:3];
          g_mask[u*`LVL_MASK_W+:`LVL_MASK_W] = s_ent_mask0[g_idx*`LVL_MASK_W+:`LVL_MASK_W];
        end
      end
    end
  end


  assign m_group = m_pick_valid && pick_group;
  assign m_amo = m_pick_valid && pick_amo && !pick_drop;
  assign m_amo_drop = m_pick_valid && pick_amo && pick_drop;
  assign m_fence = m_pick_valid && pick_fence;
  assign m_drop = m_pick_valid && pick_dropping;
  assign m_mmio = m_pick_valid && pick_mmio;
  assign m_dp = g_dp;
  assign m_dpart = g_dpart;
  assign m_e0 = g_e0;
  assign m_entries = g_entries;
  assign m_next_part = g_next_part;
  assign m_idx = g_idx_all;

  // A maintenance group is one unit over its half, with no entry to free.
  assign m_kind = mnt_take ? K_MAINT : g_kind;
  assign m_line = mnt_take ? {{(LINE_W - `LVL_SET_W) {1'b0}}, s_mnt_set} : g_line;
  assign m_count = mnt_take ? 3'd1 : g_count;
  assign m_pair = mnt_take ? 1'b0 : g_pair;
  assign m_bank = mnt_take ? {{(UNITS - 1) * 3{1'b0}}, s_mnt_half[3:1]} : g_bank;
  assign m_mask = mnt_take ? {{(UNITS - 1) * `LVL_MASK_W{1'b0}}, s_mnt_half[0] ? 8'hF0 : 8'h0F} :
                             g_mask;
  assign m_last = mnt_take ? {UNITS{1'b0}} : g_last;

endmodule
