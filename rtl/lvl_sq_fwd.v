// Store-to-load forwarding CAM for one load pipe.
`include "lvl_defs.vh"

module lvl_sq_fwd #(
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // request, LS0 and LS2
    input wire                        s_fwdq_valid,
    input wire [      `LVL_TID_W-1:0] s_fwdq_tid,
    input wire [`LVL_VADDR_IDX_W-1:0] s_fwdq_idx,
    input wire [     `LVL_MASK_W-1:0] s_fwdq_mask,
    input wire [   `LVL_SQ_POS_W-1:0] s_fwdq_tail,
    input wire                        s_fwdq_pred_valid,
    input wire [   `LVL_SQ_POS_W-1:0] s_fwdq_pred_pos,
    input wire [      `LVL_TAG_W-1:0] s_fwdq_pa_hi,
    input wire                        s_fwdq_kill,

    // response, LS3
    output reg                     m_fwdr_hit,
    output reg [    `LVL_XLEN-1:0] m_fwdr_data,
    output reg [  `LVL_MASK_W-1:0] m_fwdr_mask,
    output reg [`LVL_SQ_POS_W-1:0] m_fwdr_pos,
    output reg                     m_fwdr_wait_data,
    output reg                     m_fwdr_wait_drain,
    output reg                     m_fwdr_pred_wait,
    output reg [`LVL_SQ_POS_W-1:0] m_fwdr_wait_pos,

    // store address being written in SA2
    input wire                        s_saw_valid,
    input wire [    `LVL_SQ_ID_W-1:0] s_saw_sq_id,
    input wire                        s_saw_part,
    input wire [`LVL_VADDR_IDX_W-1:0] s_saw_low,
    input wire [     `LVL_MASK_W-1:0] s_saw_mask,

    // entry state
    input wire [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_valid,       // padded to every entry number
    input wire [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_wrap,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_TID_W-1:0] s_ent_tid,
    input wire [                  SQ_ENTRIES-1:0] s_ent_amosc,
    input wire [                  SQ_ENTRIES-1:0] s_ent_fence,
    input wire [                  SQ_ENTRIES-1:0] s_ent_sc,
    input wire [                  SQ_ENTRIES-1:0] s_ent_mmio,
    input wire [                  SQ_ENTRIES-1:0] s_ent_part0,
    input wire [                  SQ_ENTRIES-1:0] s_ent_part1,
    input wire [                  SQ_ENTRIES-1:0] s_ent_split,
    input wire [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_addr_done,
    input wire [                  SQ_ENTRIES-1:0] s_ent_data_ready,
    input wire [      SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [      SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [      SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask0,
    input wire [      SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask1,
    input wire [        SQ_ENTRIES*`LVL_XLEN-1:0] s_ent_data,

    // pointers and partitions
    input wire [(1<<`LVL_TID_W)*`LVL_SQ_POS_W-1:0] s_head,       // padded to every thread number
    input wire [ (1<<`LVL_TID_W)*`LVL_SQ_ID_W-1:0] s_part_base,
    input wire [            (1<<`LVL_TID_W)*7-1:0] s_part_size
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam IDX_W = `LVL_VADDR_IDX_W;

  // a is older than b in one partition
  function is_older;
    input [POS_W-1:0] a;
    input [POS_W-1:0] b;
    begin
      if (a[ID_W] == b[ID_W]) is_older = a[ID_W-1:0] < b[ID_W-1:0];
      else is_older = a[ID_W-1:0] >= b[ID_W-1:0];
    end
  endfunction

  // Youngest flagged entry below the tail, in circular order.
  function [N-1:0] youngest;
    input [N-1:0] flags;
    input [N-1:0] wrap;
    input [POS_W-1:0] tail;
    reg [N-1:0] near;
    reg [N-1:0] far;
    reg found;
    integer i;
    begin
      near = flags & ~(wrap ^{N{tail[ID_W]}});
      far = flags & (wrap ^ {N{tail[ID_W]}});
      youngest = {N{1'b0}};
      found = 1'b0;
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (near[i] && !found) begin
          youngest[i] = 1'b1;
          found = 1'b1;
        end
      end
      for (i = N - 1; i >= 0; i = i - 1) begin
        if (far[i] && !found) begin
          youngest[i] = 1'b1;
          found = 1'b1;
        end
      end
    end
  endfunction

  function [ID_W-1:0] encode;
    input [N-1:0] onehot;
    integer i;
    begin
      encode = {ID_W{1'b0}};
      for (i = 0; i < N; i = i + 1) if (onehot[i]) encode = encode | i[ID_W-1:0];
    end
  endfunction

  integer                   e;

  // ---------------------------------------------------------------------------
  // LS0 LOW-ADDRESS COMPARE
  // ---------------------------------------------------------------------------
  reg     [          N-1:0] ls0_match0;
  reg     [          N-1:0] ls0_match1;
  reg     [          N-1:0] ls0_cover0;
  reg     [          N-1:0] ls0_fence;
  reg                       ls0_own;
  reg                       bypass0;
  reg                       bypass1;
  reg     [      IDX_W-1:0] low0;
  reg     [      IDX_W-1:0] low1;
  reg     [`LVL_MASK_W-1:0] mask0;
  reg     [`LVL_MASK_W-1:0] mask1;

  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      ls0_own = s_ent_valid[e] && (s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W] == s_fwdq_tid) &&
          is_older({s_ent_wrap[e], e[ID_W-1:0]}, s_fwdq_tail);

      // SA2 bypass: the address written at the end of this cycle takes part in the compare.
      bypass0 = s_saw_valid && (s_saw_sq_id == e[ID_W-1:0]) && !s_saw_part;
      bypass1 = s_saw_valid && (s_saw_sq_id == e[ID_W-1:0]) && s_saw_part;
      low0 = bypass0 ? s_saw_low : s_ent_word0[e*`LVL_WORD_W+:IDX_W];
      low1 = bypass1 ? s_saw_low : s_ent_word1[e*`LVL_WORD_W+:IDX_W];
      mask0 = bypass0 ? s_saw_mask : s_ent_mask0[e*`LVL_MASK_W+:`LVL_MASK_W];
      mask1 = bypass1 ? s_saw_mask : s_ent_mask1[e*`LVL_MASK_W+:`LVL_MASK_W];

      ls0_match0[e] = ls0_own && (s_ent_part0[e] || bypass0) && (low0 == s_fwdq_idx) && |(mask0 & s_fwdq_mask);
      ls0_match1[e] = ls0_own && (s_ent_part1[e] || bypass1) && (low1 == s_fwdq_idx) && |(mask1 & s_fwdq_mask);
      ls0_cover0[e] = (s_fwdq_mask & ~mask0) == {`LVL_MASK_W{1'b0}};
      ls0_fence[e] = ls0_own && (s_ent_fence[e] || s_ent_sc[e]);
    end
  end

  // ---------------------------------------------------------------------------
  // LS1 AND LS2 REGISTERS
  // ---------------------------------------------------------------------------
  reg                   ls1_valid_reg;
  reg [          N-1:0] ls1_match0_reg;
  reg [          N-1:0] ls1_match1_reg;
  reg [          N-1:0] ls1_cover0_reg;
  reg [          N-1:0] ls1_fence_reg;
  reg [ `LVL_TID_W-1:0] ls1_tid_reg;
  reg [`LVL_MASK_W-1:0] ls1_mask_reg;
  reg [      POS_W-1:0] ls1_tail_reg;
  reg                   ls1_pred_valid_reg;
  reg [      POS_W-1:0] ls1_pred_pos_reg;

  reg                   ls2_valid_reg;
  reg [          N-1:0] ls2_match0_reg;
  reg [          N-1:0] ls2_match1_reg;
  reg [          N-1:0] ls2_cover0_reg;
  reg [          N-1:0] ls2_fence_reg;
  reg [ `LVL_TID_W-1:0] ls2_tid_reg;
  reg [`LVL_MASK_W-1:0] ls2_mask_reg;
  reg [      POS_W-1:0] ls2_tail_reg;
  reg                   ls2_pred_valid_reg;
  reg [      POS_W-1:0] ls2_pred_pos_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls1_valid_reg <= 1'b0;
      ls2_valid_reg <= 1'b0;
    end else begin
      ls1_valid_reg <= s_fwdq_valid;
      ls2_valid_reg <= ls1_valid_reg;
    end
    ls1_match0_reg     <= ls0_match0;
    ls1_match1_reg     <= ls0_match1;
    ls1_cover0_reg     <= ls0_cover0;
    ls1_fence_reg      <= ls0_fence;
    ls1_tid_reg        <= s_fwdq_tid;
    ls1_mask_reg       <= s_fwdq_mask;
    ls1_tail_reg       <= s_fwdq_tail;
    ls1_pred_valid_reg <= s_fwdq_pred_valid;
    ls1_pred_pos_reg   <= s_fwdq_pred_pos;
    ls2_match0_reg     <= ls1_match0_reg;
    ls2_match1_reg     <= ls1_match1_reg;
    ls2_cover0_reg     <= ls1_cover0_reg;
    ls2_fence_reg      <= ls1_fence_reg;
    ls2_tid_reg        <= ls1_tid_reg;
    ls2_mask_reg       <= ls1_mask_reg;
    ls2_tail_reg       <= ls1_tail_reg;
    ls2_pred_valid_reg <= ls1_pred_valid_reg;
    ls2_pred_pos_reg   <= ls1_pred_pos_reg;
  end

  // ---------------------------------------------------------------------------
  // LS2 HIGH-ADDRESS COMPARE AND YOUNGEST-OLDER SELECT
  // ---------------------------------------------------------------------------
  // The entry must still hold its address: one drained and refilled since LS0 has cleared it.
  reg [N-1:0] ls2_hit0;
  reg [N-1:0] ls2_hit1;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      ls2_hit0[e] = ls2_match0_reg[e] && s_ent_valid[e] && s_ent_part0[e] &&
                    (s_ent_word0[e*`LVL_WORD_W+IDX_W+:`LVL_TAG_W] == s_fwdq_pa_hi);
      ls2_hit1[e] = ls2_match1_reg[e] && s_ent_valid[e] && s_ent_part1[e] &&
                    (s_ent_word1[e*`LVL_WORD_W+IDX_W+:`LVL_TAG_W] == s_fwdq_pa_hi);
    end
  end

  // Bytes of every candidate still in the queue, for the partial-cover check in LS3. The union
  // is taken beside the upper-PA compare rather than behind it, so the compare drives no extra
  // load, and an alias 4 KiB away can only make a partial cover wait.
  reg [`LVL_MASK_W-1:0] ls2_hit_bytes;
  always @(*) begin
    ls2_hit_bytes = {`LVL_MASK_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      ls2_hit_bytes = ls2_hit_bytes |
          ({`LVL_MASK_W{ls2_match0_reg[e] && s_ent_valid[e] && s_ent_part0[e]}} &
           s_ent_mask0[e*`LVL_MASK_W+:`LVL_MASK_W]) |
          ({`LVL_MASK_W{ls2_match1_reg[e] && s_ent_valid[e] && s_ent_part1[e]}} &
           s_ent_mask1[e*`LVL_MASK_W+:`LVL_MASK_W]);
    end
  end

  wire [N-1:0] ls2_sel = youngest(ls2_hit0 | ls2_hit1, s_ent_wrap[N-1:0], ls2_tail_reg);
  wire [N-1:0] ls2_fence_sel = youngest(
      ls2_fence_reg & s_ent_valid[N-1:0], s_ent_wrap[N-1:0], ls2_tail_reg
  );

  reg ls3_valid_reg;
  reg [N-1:0] ls3_sel_reg;
  reg ls3_sel_part1_reg;
  reg ls3_sel_cover_reg;
  reg [`LVL_MASK_W-1:0] ls3_hit_bytes_reg;
  reg [N-1:0] ls3_fence_sel_reg;
  reg [`LVL_TID_W-1:0] ls3_tid_reg;
  reg [POS_W-1:0] ls3_tail_reg;
  reg ls3_pred_valid_reg;
  reg [POS_W-1:0] ls3_pred_pos_reg;

  always @(posedge clk) begin
    if (rst) ls3_valid_reg <= 1'b0;
    else ls3_valid_reg <= ls2_valid_reg && !s_fwdq_kill;
    ls3_sel_reg        <= ls2_sel;
    ls3_sel_part1_reg  <= |(ls2_sel & ls2_hit1);
    ls3_sel_cover_reg  <= |(ls2_sel & ls2_hit0 & ls2_cover0_reg);
    ls3_hit_bytes_reg  <= ls2_hit_bytes & ls2_mask_reg;
    ls3_fence_sel_reg  <= ls2_fence_sel;
    ls3_tid_reg        <= ls2_tid_reg;
    ls3_tail_reg       <= ls2_tail_reg;
    ls3_pred_valid_reg <= ls2_pred_valid_reg;
    ls3_pred_pos_reg   <= ls2_pred_pos_reg;
  end

  // ---------------------------------------------------------------------------
  // LS3 FLAGS AND DATA
  // ---------------------------------------------------------------------------
  reg                   sel_any;
  reg                   sel_amosc;
  reg                   sel_split;
  reg                   sel_ready;
  reg                   sel_shadowed;
  reg                   sel_usable;
  reg [  `LVL_XLEN-1:0] sel_data;
  reg [`LVL_MASK_W-1:0] sel_mask;
  reg [          N-1:0] shadowed;
  reg [       ID_W-1:0] sel_idx;
  reg [       ID_W-1:0] fence_idx;
  reg                   fence_wait;
  reg                   fence_sc;
  reg [      POS_W-1:0] fence_pos;
  reg [      POS_W-1:0] fence_prev;
  // The last index of a partition is below 64.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [            6:0] fence_last;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [      POS_W-1:0] head;
  reg [       ID_W-1:0] base;
  reg [            6:0] size;
  reg [       ID_W-1:0] pred_idx;
  reg                   pred_wait;
  reg                   data_wait;
  reg                   drain_wait;

  // A store that covers part of the load lends its bytes only when no other older store overlaps
  // the rest and it is cacheable. The term is formed per entry, so that it settles as early as
  // the other flags of the selected entry.
  always @(*) begin
    for (e = 0; e < N; e = e + 1)
    shadowed[e] = s_ent_mmio[e] || |(ls3_hit_bytes_reg & ~s_ent_mask0[e*`LVL_MASK_W+:`LVL_MASK_W]);
  end

  always @(*) begin
    sel_any   = |ls3_sel_reg;
    sel_amosc = |(ls3_sel_reg & s_ent_amosc);
    sel_split = |(ls3_sel_reg & s_ent_split) || ls3_sel_part1_reg;
    sel_ready = |(ls3_sel_reg & s_ent_data_ready);
    sel_data  = {`LVL_XLEN{1'b0}};
    sel_mask  = {`LVL_MASK_W{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      if (ls3_sel_reg[e]) sel_data = sel_data | s_ent_data[e*`LVL_XLEN+:`LVL_XLEN];
      if (ls3_sel_reg[e]) sel_mask = sel_mask | s_ent_mask0[e*`LVL_MASK_W+:`LVL_MASK_W];
    end
    sel_idx    = encode(ls3_sel_reg);

    // Fence marker not yet at the head: wait until the head reaches it. An older SC that has
    // not drained holds the load until it has, so that no younger LR moves the reservation
    // before the SC has checked it.
    head       = s_head[ls3_tid_reg*POS_W+:POS_W];
    base       = s_part_base[ls3_tid_reg*ID_W+:ID_W];
    size       = s_part_size[ls3_tid_reg*7+:7];
    fence_idx  = encode(ls3_fence_sel_reg);
    fence_pos  = {s_ent_wrap[fence_idx], fence_idx};
    fence_sc   = |(ls3_fence_sel_reg & s_ent_sc);
    fence_wait = |(ls3_fence_sel_reg & s_ent_valid[N-1:0]) && (fence_sc || fence_pos != head);
    fence_last = {1'b0, base} + size - 7'd1;
    if (fence_sc) fence_prev = fence_pos;
    else if (fence_idx == base) fence_prev = {~fence_pos[ID_W], fence_last[ID_W-1:0]};
    else fence_prev = {fence_pos[ID_W], fence_idx - 1'b1};

    // Predicted store whose address has not executed
    pred_idx = ls3_pred_pos_reg[ID_W-1:0];
    pred_wait = ls3_pred_valid_reg && s_ent_valid[pred_idx] &&
        (s_ent_wrap[pred_idx] == ls3_pred_pos_reg[ID_W]) &&
        (s_ent_tid[pred_idx*`LVL_TID_W+:`LVL_TID_W] == ls3_tid_reg) &&
        is_older(ls3_pred_pos_reg, ls3_tail_reg) && !s_ent_addr_done[pred_idx];

    sel_shadowed = |(ls3_sel_reg & shadowed);
    sel_usable = sel_any && !sel_amosc && !sel_split && (ls3_sel_cover_reg || !sel_shadowed);
    data_wait = sel_usable && !sel_ready;
    drain_wait = (sel_any && !sel_usable) || fence_wait;

    m_fwdr_hit = 1'b0;
    m_fwdr_wait_data = 1'b0;
    m_fwdr_wait_drain = 1'b0;
    m_fwdr_pred_wait = 1'b0;
    m_fwdr_wait_pos = {POS_W{1'b0}};
    m_fwdr_data = sel_data;
    m_fwdr_mask = {`LVL_MASK_W{ls3_valid_reg}} & sel_mask;
    m_fwdr_pos = {s_ent_wrap[sel_idx], sel_idx};
    if (ls3_valid_reg) begin
      if (data_wait) begin
        m_fwdr_wait_data = 1'b1;
        m_fwdr_wait_pos  = {s_ent_wrap[sel_idx], sel_idx};
      end else if (drain_wait) begin
        m_fwdr_wait_drain = 1'b1;
        if (sel_any && !sel_usable) m_fwdr_wait_pos = {s_ent_wrap[sel_idx], sel_idx};
        else m_fwdr_wait_pos = fence_prev;
      end else if (pred_wait) begin
        m_fwdr_pred_wait = 1'b1;
        m_fwdr_wait_pos  = ls3_pred_pos_reg;
      end else begin
        m_fwdr_hit = sel_any && ls3_sel_cover_reg;
      end
    end
  end

endmodule
