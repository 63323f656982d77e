// Assertions on dispatch, the LQ free list and the SQ partitions.
`include "lvl_defs.vh"

module lvl_alloc_chk #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72,
    parameter SQ_ENTRIES = 48
) (
    input logic clk,
    input logic rst,

    input logic [             `LVL_DISP_W-1:0] s_disp_valid,
    input logic [              `LVL_TID_W-1:0] s_disp_tid,
    input logic [             `LVL_DISP_W-1:0] takes_lq,
    input logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_alloc_lq_id,
    input logic [              LQ_ENTRIES-1:0] s_lq_free_mask,
    input logic [                 THREADS-1:0] m_disp_ready,
    input logic [                 THREADS-1:0] s_active,
    input logic [               THREADS*8-1:0] count_reg,
    input logic [                         7:0] free_count_reg,
    input logic [    THREADS*`LVL_SQ_ID_W-1:0] part_base_reg,
    input logic [   THREADS*`LVL_SQ_POS_W-1:0] part_size_reg,
    input logic [                 THREADS-1:0] part_upd_reg,
    input logic [   THREADS*`LVL_SQ_POS_W-1:0] s_sq_head,
    input logic [   THREADS*`LVL_SQ_POS_W-1:0] s_sq_tail,
    input logic [               THREADS*8-1:0] s_share_cap,
    input logic [                 THREADS-1:0] lq_ready,
    input logic [             `LVL_DISP_W-1:0] pick_valid_next
);

  localparam SLOTS = `LVL_DISP_W;
  localparam ID_W = `LVL_LQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam SQ_ID_W = `LVL_SQ_ID_W;

  // SHADOW OF ALLOCATED LQ ENTRIES
  logic [LQ_ENTRIES-1:0] busy_reg;
  logic [LQ_ENTRIES-1:0] granted;
  logic [SLOTS-1:0] reused;
  logic [SLOTS-1:0] repeated;
  logic [SLOTS-1:0] outside;
  logic [7:0] busy_count;
  logic [8:0] counted;

  always_comb begin
    granted  = '0;
    reused   = '0;
    repeated = '0;
    outside  = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (takes_lq[k]) begin
        if (m_alloc_lq_id[k*ID_W+:ID_W] >= LQ_ENTRIES) outside[k] = 1'b1;
        if (busy_reg[m_alloc_lq_id[k*ID_W+:ID_W]]) reused[k] = 1'b1;
        if (granted[m_alloc_lq_id[k*ID_W+:ID_W]]) repeated[k] = 1'b1;
        granted[m_alloc_lq_id[k*ID_W+:ID_W]] = 1'b1;
      end
    end
    busy_count = '0;
    for (int i = 0; i < LQ_ENTRIES; i++) busy_count += busy_reg[i];
    counted = free_count_reg;
    for (int t = 0; t < THREADS; t++) counted += count_reg[t*8+:8];
  end

  always_ff @(posedge clk) begin
    if (rst) busy_reg <= '0;
    else busy_reg <= (busy_reg & ~s_lq_free_mask) | granted;
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // DISPATCH
  a_dispatch_ready :
  assert property (|s_disp_valid |-> m_disp_ready[s_disp_tid]);
  a_dispatch_contiguous :
  assert property (s_disp_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});
  a_ready_active :
  assert property (|m_disp_ready |-> ($past(s_active) & m_disp_ready) == m_disp_ready);

  // FREE LIST
  a_alloc_free :
  assert property (reused == '0);
  a_alloc_distinct :
  assert property (repeated == '0);
  a_id_range :
  assert property (outside == '0);
  a_free_allocated :
  assert property ((s_lq_free_mask & ~busy_reg) == '0);
  a_counts_total :
  assert property (counted == LQ_ENTRIES);
  a_counts_cover_busy :
  assert property (LQ_ENTRIES - free_count_reg >= busy_count);

  // LQ ALLOCATION BOUND
  // The longest LQ entry lifetime includes the age of every entry still
  // allocated, so the bound only bites once those entries have drained.
  localparam BOUND_PIPE = 8;

  logic [31:0] now_reg;
  logic [31:0] born_reg[LQ_ENTRIES];
  logic [31:0] life_max_reg;
  logic [31:0] life_max_next;
  logic [31:0] life;
  logic [31:0] hold_reg[THREADS];
  logic [THREADS-1:0] active_reg;
  logic [THREADS-1:0] lq_clear;
  logic [THREADS-1:0] lq_held;
  logic joined;

  always_comb begin
    life_max_next = life_max_reg;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (busy_reg[i] && s_lq_free_mask[i] && now_reg - born_reg[i] > life_max_next)
        life_max_next = now_reg - born_reg[i];
    end
    life = life_max_next;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (busy_reg[i] && now_reg - born_reg[i] > life) life = now_reg - born_reg[i];
    end
    lq_clear = lq_ready & {THREADS{&pick_valid_next}};
    lq_held  = s_active & ~lq_clear;
    joined   = |(s_active & ~active_reg);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      now_reg <= '0;
      life_max_reg <= '0;
      active_reg <= s_active;
      for (int t = 0; t < THREADS; t++) hold_reg[t] <= '0;
    end else begin
      now_reg <= now_reg + 1;
      life_max_reg <= life_max_next;
      active_reg <= s_active;
      for (int i = 0; i < LQ_ENTRIES; i++) if (granted[i]) born_reg[i] <= now_reg;
      for (int t = 0; t < THREADS; t++) begin
        hold_reg[t] <= !lq_held[t] ? '0 : joined ? 32'd1 : hold_reg[t] + 1;
      end
    end
  end

  // CAPS
  // A change of the active set reaches the caps in the fourth cycle after it.
  localparam GUARANTEE = `LVL_LQ_GUARANTEE_OF(LQ_ENTRIES, THREADS);
  localparam CAP_DELAY = 4;

  logic [2:0] settled_reg;
  logic settled;
  logic [9:0] cap_total;

  always_comb begin
    cap_total = '0;
    for (int t = 0; t < THREADS; t++) cap_total += s_share_cap[t*8+:8];
    settled = settled_reg == CAP_DELAY && s_active == active_reg;
  end

  always_ff @(posedge clk) begin
    if (rst || s_active != active_reg) settled_reg <= '0;
    else if (settled_reg != CAP_DELAY) settled_reg <= settled_reg + 1;
  end

  a_caps_total :
  assert property (cap_total <= LQ_ENTRIES);

  generate
    for (genvar h = 0; h < THREADS; h++) begin : g_lq_wait
      a_lq_wait_bound :
      assert property (lq_held[h] && !joined |-> hold_reg[h] < 2 * life + BOUND_PIPE);
      a_cap_active :
      assert property (settled && s_active[h] |-> s_share_cap[h*8+:8] >= GUARANTEE);
      a_cap_inactive :
      assert property (settled && !s_active[h] |-> s_share_cap[h*8+:8] == 0);
    end
  endgenerate

  // SQ PARTITIONS
  genvar t;
  genvar u;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire [POS_W:0] part_end = part_base_reg[t*SQ_ID_W+:SQ_ID_W] + part_size_reg[t*POS_W+:POS_W];
      a_part_inside :
      assert property (part_end <= SQ_ENTRIES);
      a_part_drained :
      assert property (part_upd_reg[t] |-> $past(
          s_sq_head[t*POS_W+:POS_W] == s_sq_tail[t*POS_W+:POS_W]
      ));
      for (u = t + 1; u < THREADS; u = u + 1) begin : g_other
        wire [POS_W:0] other_end = part_base_reg[u*SQ_ID_W+:SQ_ID_W] + part_size_reg[u*POS_W+:POS_W];
        a_part_disjoint :
        assert property (part_size_reg[t*POS_W+:POS_W] == 0 || part_size_reg[u*POS_W+:POS_W] == 0
            || part_end <= part_base_reg[u*SQ_ID_W+:SQ_ID_W]
            || other_end <= part_base_reg[t*SQ_ID_W+:SQ_ID_W]);
      end
    end
  endgenerate

endmodule

bind lvl_alloc lvl_alloc_chk #(
    .THREADS   (THREADS),
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_alloc_chk (.*);
