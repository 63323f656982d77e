// Store queue drain pick: thread choice and group formation in D0.
`include "lvl_defs.vh"

module lvl_sq_pick #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    // entry state
    input wire [            SQ_ENTRIES-1:0] s_ent_valid,
    input wire [            SQ_ENTRIES-1:0] s_ent_wrap,
    input wire [ SQ_ENTRIES*`LVL_TID_W-1:0] s_ent_tid,
    input wire [  SQ_ENTRIES*`LVL_OP_W-1:0] s_ent_op,
    input wire [ SQ_ENTRIES*`LVL_ROB_W-1:0] s_ent_rob,
    input wire [            SQ_ENTRIES-1:0] s_ent_committed,
    input wire [            SQ_ENTRIES-1:0] s_ent_split,
    input wire [            SQ_ENTRIES-1:0] s_ent_addr_done,
    input wire [            SQ_ENTRIES-1:0] s_ent_data_ready,
    input wire [            SQ_ENTRIES-1:0] s_ent_mmio,
    input wire [            SQ_ENTRIES-1:0] s_ent_err,
    input wire [SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask0,
    input wire [SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask1,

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
    input wire [                THREADS-1:0] s_busy,
    input wire [                THREADS-1:0] s_cancel,
    input wire [                THREADS-1:0] s_rr,
    input wire                               s_uc_busy,
    input wire [             `LVL_TID_W-1:0] s_uc_tid,
    input wire                               s_slot_free,

    // pick
    output reg                   m_pick_valid,
    output reg  [`LVL_TID_W-1:0] m_pick,
    output wire                  m_group,
    output wire                  m_amo,
    output wire                  m_amo_drop,
    output wire                  m_fence,
    output wire                  m_drop,
    output wire                  m_mmio,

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

  // Entry and thread numbers widened to integers, so that every queue size and thread count
  // indexes its vectors without truncation.
  function integer entry;
    input [`LVL_SQ_ID_W-1:0] index;
    entry = {{(32 - `LVL_SQ_ID_W) {1'b0}}, index};
  endfunction

  function integer thread;
    input [`LVL_TID_W-1:0] index;
    thread = {{(32 - `LVL_TID_W) {1'b0}}, index};
  endfunction

  // ---------------------------------------------------------------------------
  // ENTRY FIELDS OVER THE WHOLE INDEX RANGE
  // ---------------------------------------------------------------------------
  // Entry numbers past the queue read zeros, so that a pointer of any value reads a defined field.
  localparam ENTRY_IDS = 1 << ID_W;
  localparam PAD = ENTRY_IDS - SQ_ENTRIES;
  wire [ENTRY_IDS-1:0] ent_valid = {{PAD{1'b0}}, s_ent_valid};
  wire [ENTRY_IDS-1:0] ent_wrap = {{PAD{1'b0}}, s_ent_wrap};
  wire [ENTRY_IDS*`LVL_TID_W-1:0] ent_tid = {{PAD * `LVL_TID_W{1'b0}}, s_ent_tid};
  wire [ENTRY_IDS*`LVL_OP_W-1:0] ent_op = {{PAD * `LVL_OP_W{1'b0}}, s_ent_op};
  wire [ENTRY_IDS*`LVL_ROB_W-1:0] ent_rob = {{PAD * `LVL_ROB_W{1'b0}}, s_ent_rob};
  wire [ENTRY_IDS-1:0] ent_committed = {{PAD{1'b0}}, s_ent_committed};
  wire [ENTRY_IDS-1:0] ent_split = {{PAD{1'b0}}, s_ent_split};
  wire [ENTRY_IDS-1:0] ent_addr_done = {{PAD{1'b0}}, s_ent_addr_done};
  wire [ENTRY_IDS-1:0] ent_data_ready = {{PAD{1'b0}}, s_ent_data_ready};
  wire [ENTRY_IDS-1:0] ent_mmio = {{PAD{1'b0}}, s_ent_mmio};
  wire [ENTRY_IDS-1:0] ent_err = {{PAD{1'b0}}, s_ent_err};
  wire [ENTRY_IDS*`LVL_WORD_W-1:0] ent_word0 = {{PAD * `LVL_WORD_W{1'b0}}, s_ent_word0};
  wire [ENTRY_IDS*`LVL_WORD_W-1:0] ent_word1 = {{PAD * `LVL_WORD_W{1'b0}}, s_ent_word1};
  wire [ENTRY_IDS*`LVL_MASK_W-1:0] ent_mask0 = {{PAD * `LVL_MASK_W{1'b0}}, s_ent_mask0};
  wire [ENTRY_IDS*`LVL_MASK_W-1:0] ent_mask1 = {{PAD * `LVL_MASK_W{1'b0}}, s_ent_mask1};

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
      eop = ent_op[ei*`LVL_OP_W+:`LVL_OP_W];
      entry_ok = ent_valid[entry(ei)] && (ent_wrap[entry(ei)] == dp[ID_W]) &&
          (ent_tid[ei*`LVL_TID_W+:`LVL_TID_W] == t[`LVL_TID_W-1:0]) && !s_waiting[t] &&
          !s_part_reset[t];
      at_idle = (dp == s_head[t*POS_W+:POS_W]) && !s_busy[t] && !(s_uc_busy && s_uc_tid == t[`LVL_TID_W-1:0]);
      can_group[t] = entry_ok && (eop == `LVL_OP_STORE) && !ent_mmio[entry(ei)] &&
          !ent_err[entry(ei)] && !s_drop[t] && ent_committed[entry(ei)] &&
          ent_addr_done[entry(ei)] && ent_data_ready[entry(ei)] && s_slot_free;
      can_drop[t] = entry_ok && (eop == `LVL_OP_STORE) && ent_committed[entry(ei)] && at_idle &&
          (ent_err[entry(ei)] ||
           (s_drop[t] && ent_addr_done[entry(ei)] && ent_data_ready[entry(ei)]));
      can_fence[t] = entry_ok && (eop == `LVL_OP_FENCE) && ent_committed[entry(ei)] && at_idle;
      can_mmio[t] = entry_ok && (eop == `LVL_OP_STORE) && ent_mmio[entry(ei)] &&
          !ent_err[entry(ei)] && !s_drop[t] && ent_committed[entry(ei)] &&
          ent_addr_done[entry(ei)] && ent_data_ready[entry(ei)] && at_idle && !s_uc_busy;
      can_amo[t] = entry_ok && !(s_flush_valid && s_flush_tid == t[`LVL_TID_W-1:0]) &&
                   ((eop == `LVL_OP_AMO) || (eop == `LVL_OP_SC)) && !ent_err[entry(ei)] &&
          ent_addr_done[entry(ei)] && ent_data_ready[entry(ei)] && at_idle && s_slot_free &&
          s_turn_valid[t] &&
          (s_turn_rob[t*`LVL_ROB_W+:`LVL_ROB_W] == ent_rob[ei*`LVL_ROB_W+:`LVL_ROB_W]);
      eligible[t] = (can_group[t] || can_drop[t] || can_fence[t] || can_mmio[t] || can_amo[t]) && !s_cancel[t];
    end
  end

  // Round robin thread pick
  reg [THREADS-1:0] rr_high;
  always @(*) begin
    m_pick_valid = |eligible;
    m_pick = {`LVL_TID_W{1'b0}};
    rr_high = eligible & ~(s_rr - RR_FIRST);
    for (t = THREADS - 1; t >= 0; t = t - 1) if (eligible[t]) m_pick = t[`LVL_TID_W-1:0];
    for (t = THREADS - 1; t >= 0; t = t - 1) if (rr_high[t]) m_pick = t[`LVL_TID_W-1:0];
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
    g_dpart = s_dpart[thread(m_pick)];
    g_e0 = g_dp[ID_W-1:0];
    g_op = ent_op[g_e0*`LVL_OP_W+:`LVL_OP_W];
    g_kind = (g_op == `LVL_OP_AMO) ? K_AMO : (g_op == `LVL_OP_SC) ? K_SC : K_STORE;
    g_bank = {UNITS * 3{1'b0}};
    g_mask = {UNITS * `LVL_MASK_W{1'b0}};
    g_idx_all = {UNITS{g_e0}};
    g_last = {UNITS{1'b0}};
    g_pair = 1'b0;
    g_next_part = 1'b0;
    g_word = g_dpart ? ent_word1[g_e0*`LVL_WORD_W+:`LVL_WORD_W] : ent_word0[g_e0*`LVL_WORD_W+:`LVL_WORD_W];
    g_line = g_word[`LVL_WORD_W-1:3];
    g_bank[2:0] = g_word[2:0];
    g_mask[`LVL_MASK_W-1:0] = g_dpart ? ent_mask1[g_e0*`LVL_MASK_W+:`LVL_MASK_W] :
                                        ent_mask0[g_e0*`LVL_MASK_W+:`LVL_MASK_W];
    g_count = 3'd1;
    g_entries = 3'd1;
    g_last[0] = 1'b1;
    g_chain = 1'b1;
    g_ok = 1'b0;
    g_pos = g_dp;
    g_idx = g_e0;
    if (g_op != `LVL_OP_STORE || ent_err[entry(g_e0)]) begin
      // Fences, AMOs, SCs and faulting stores leave one at a time.
    end else if (ent_split[entry(g_e0)] && !g_dpart) begin
      // Split store: both parts in one group when they share the line.
      if (ent_word1[g_e0*`LVL_WORD_W+3+:LINE_W] == g_line) begin
        g_count = 3'd2;
        g_pair = 1'b1;
        g_last = 4'b0010;
        g_bank[5:3] = ent_word1[g_e0*`LVL_WORD_W+:3];
        g_mask[2*`LVL_MASK_W-1:`LVL_MASK_W] = ent_mask1[g_e0*`LVL_MASK_W+:`LVL_MASK_W];
      end else begin
        g_last = 4'b0000;
        g_entries = 3'd0;
        g_next_part = 1'b1;
      end
    end else if (!ent_split[entry(g_e0)]) begin
      // Coalesce following committed stores to the same line.
      for (u = 1; u < UNITS; u = u + 1) begin
        g_pos = s_dptr_ahead[(m_pick*5+u)*POS_W+:POS_W];
        g_idx = g_pos[ID_W-1:0];
        g_ok = ent_valid[entry(g_idx)] && (ent_wrap[entry(g_idx)] == g_pos[ID_W]);
        g_ok = g_ok && (ent_op[g_idx*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE);
        g_ok = g_ok && !ent_split[entry(g_idx)] && !ent_mmio[entry(g_idx)] &&
            !ent_err[entry(g_idx)];
        g_ok = g_ok && ent_committed[entry(g_idx)] && ent_addr_done[entry(g_idx)];
        g_ok = g_ok && ent_data_ready[entry(g_idx)];
        g_ok = g_ok && (ent_word0[g_idx*`LVL_WORD_W+3+:LINE_W] == g_line);
        g_chain = g_chain && g_ok;
        if (g_chain) begin
          g_count = g_count + 3'd1;
          g_entries = g_entries + 3'd1;
          g_last[u] = 1'b1;
          g_idx_all[u*ID_W+:ID_W] = g_idx;
          g_bank[u*3+:3] = ent_word0[g_idx*`LVL_WORD_W+:3];
          g_mask[u*`LVL_MASK_W+:`LVL_MASK_W] = ent_mask0[g_idx*`LVL_MASK_W+:`LVL_MASK_W];
        end
      end
    end
  end


  assign m_group = m_pick_valid && can_group[thread(m_pick)];
  assign m_amo = m_pick_valid && can_amo[thread(m_pick)] && !s_drop[thread(m_pick)];
  assign m_amo_drop = m_pick_valid && can_amo[thread(m_pick)] && s_drop[thread(m_pick)];
  assign m_fence = m_pick_valid && can_fence[thread(m_pick)];
  assign m_drop = m_pick_valid && can_drop[thread(m_pick)];
  assign m_mmio = m_pick_valid && can_mmio[thread(m_pick)];
  assign m_dp = g_dp;
  assign m_dpart = g_dpart;
  assign m_e0 = g_e0;
  assign m_kind = g_kind;
  assign m_line = g_line;
  assign m_count = g_count;
  assign m_entries = g_entries;
  assign m_pair = g_pair;
  assign m_next_part = g_next_part;
  assign m_bank = g_bank;
  assign m_mask = g_mask;
  assign m_idx = g_idx_all;
  assign m_last = g_last;

endmodule
