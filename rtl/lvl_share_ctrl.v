// Interval controller that sets the per-thread LQ caps from a table of thread load.
`include "lvl_defs.vh"

// The table follows the resource allocation table of "Design and
// Implementation of a High Performance Network Processor with Dynamic
// Workload Management", chapter 4 (Workload Management): a row of load
// figures per context, re-read at a fixed interval to move resources.
module lvl_share_ctrl #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input wire clk,
    input wire rst,

    input wire [THREADS*8-1:0] s_alloc_lq_count,
    input wire [  THREADS-1:0] s_alloc_refused,
    input wire [  THREADS-1:0] s_lq_miss_wait,
    input wire [  THREADS-1:0] s_active,
    input wire [         15:0] s_csr_share_thresh,

    output wire [THREADS*8-1:0] m_share_cap
);

  localparam CAP_W = 8;
  localparam INTERVAL = `LVL_SHARE_INTERVAL;
  localparam PHASE_W = 10;  // log2 of the interval
  localparam OCC_W = CAP_W + PHASE_W + 1;
  localparam CYC_W = PHASE_W + 1;
  localparam GUARANTEE = `LVL_LQ_GUARANTEE_OF(LQ_ENTRIES, THREADS);
  localparam MISS_SHARE = 4;  // extra entries of a miss-bound thread
  localparam [CYC_W-1:0] REFUSE_MIN = INTERVAL / 8;  // refused cycles that count as pressure
  localparam IDX_W = 8;
  localparam TABLE_ROWS = 1 << IDX_W;

  // SHARE TABLE
  // Indexed by {active threads - 1, miss-bound threads, pressed threads}. The
  // extra entries above the guarantee are fixed at elaboration, so the
  // update divides nothing.
  function [TABLE_ROWS*CAP_W-1:0] share_table;
    input integer entries;
    input integer miss_bound_row;
    integer index;
    integer active;
    integer bound;
    integer pressed;
    integer spare;
    // Shares are at most LQ_ENTRIES, so only the low bits are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    integer bound_extra;
    integer unit;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      share_table = {TABLE_ROWS * CAP_W{1'b0}};
      for (index = 0; index < TABLE_ROWS; index = index + 1) begin
        active  = (index >> 6) + 1;
        bound   = (index >> 3) & 7;
        pressed = index & 7;
        spare   = entries - GUARANTEE * active;
        if (spare < 0) spare = 0;
        bound_extra = 0;
        unit = 0;
        if (bound <= active && pressed <= active - bound) begin
          if (bound == active) begin
            bound_extra = spare / active;
          end else begin
            bound_extra = (spare / active < MISS_SHARE) ? spare / active : MISS_SHARE;
            unit = (spare - bound * bound_extra) / (active - bound + pressed);
          end
        end
        share_table[index*CAP_W+:CAP_W] = (miss_bound_row != 0) ? bound_extra[CAP_W-1:0] : unit[CAP_W-1:0];
      end
    end
  endfunction

  localparam [TABLE_ROWS*CAP_W-1:0] BOUND_TABLE = share_table(LQ_ENTRIES, 1);
  localparam [TABLE_ROWS*CAP_W-1:0] UNIT_TABLE = share_table(LQ_ENTRIES, 0);

  // LOAD TABLE
  reg     [      PHASE_W-1:0] phase_reg;
  reg     [THREADS*OCC_W-1:0] occupancy_reg;
  reg     [THREADS*CYC_W-1:0] miss_cycles_reg;
  reg     [THREADS*CYC_W-1:0] refused_cycles_reg;
  reg     [      THREADS-1:0] active_reg;
  wire                        interval_end = &phase_reg;
  wire                        active_change = active_reg != s_active;

  // UPDATE PIPELINE
  // The rows are snapshot, classified, looked up in the share table and
  // turned into caps in four cycles. The member and class bits move down the
  // pipeline with the table index. Taking them from the snapshot stage would
  // give the shares of one active set to the members of the next one when
  // the set changes again within the four cycles, and the caps would then sum
  // past LQ_ENTRIES.
  reg                         classify_reg;
  reg                         keep_reg;  // reuse the last classes for a new active set
  reg     [THREADS*OCC_W-1:0] occupancy_snap_reg;
  reg     [THREADS*CYC_W-1:0] miss_snap_reg;
  reg     [THREADS*CYC_W-1:0] refused_snap_reg;
  reg                         lookup_reg;
  reg     [      THREADS-1:0] bound_reg;
  reg     [      THREADS-1:0] pressed_reg;
  reg     [      THREADS-1:0] member_reg;
  reg     [        IDX_W-1:0] index_reg;
  reg     [      THREADS-1:0] class_member_reg;
  reg                         apply_reg;
  reg     [        CAP_W-1:0] bound_extra_reg;
  reg     [        CAP_W-1:0] unit_reg;
  reg     [      THREADS-1:0] cap_member_reg;
  reg     [      THREADS-1:0] cap_bound_reg;
  reg     [      THREADS-1:0] cap_pressed_reg;
  reg     [THREADS*CAP_W-1:0] cap_reg;

  reg     [      THREADS-1:0] bound;
  reg     [      THREADS-1:0] pressed;
  reg     [              2:0] active_count;
  reg     [              2:0] bound_count;
  reg     [              2:0] pressed_count;
  reg     [        IDX_W-1:0] index;
  reg     [        OCC_W-1:0] full_occupancy;
  integer                     t;

  always @(*) begin
    active_count  = 3'd0;
    bound_count   = 3'd0;
    pressed_count = 3'd0;
    for (t = 0; t < THREADS; t = t + 1) begin
      // average occupancy within four entries of the cap for half the interval
      full_occupancy = {{(OCC_W - CAP_W) {1'b0}}, cap_reg[t*CAP_W+:CAP_W] - 8'd4} << (PHASE_W - 1);
      if (keep_reg) begin
        bound[t]   = member_reg[t] && bound_reg[t];
        pressed[t] = member_reg[t] && pressed_reg[t];
      end else begin
        bound[t] = member_reg[t]
            && {{(16 - CYC_W) {1'b0}}, miss_snap_reg[t*CYC_W+:CYC_W]} > s_csr_share_thresh;
        pressed[t] = member_reg[t] && !bound[t]
            && refused_snap_reg[t*CYC_W+:CYC_W] > REFUSE_MIN
            && occupancy_snap_reg[t*OCC_W+:OCC_W] >= full_occupancy;
      end
      active_count  = active_count + {2'd0, member_reg[t]};
      bound_count   = bound_count + {2'd0, bound[t]};
      pressed_count = pressed_count + {2'd0, pressed[t]};
    end
    index = {active_count[1:0] - 2'd1, bound_count, pressed_count};
  end

  // equal shares for the active set at reset
  reg [2:0] reset_count;
  reg [IDX_W-1:0] reset_index;
  reg [THREADS*CAP_W-1:0] reset_cap;

  always @(*) begin
    reset_count = 3'd0;
    for (t = 0; t < THREADS; t = t + 1) reset_count = reset_count + {2'd0, s_active[t]};
    reset_index = {reset_count[1:0] - 2'd1, 3'd0, 3'd0};
    for (t = 0; t < THREADS; t = t + 1) begin
      reset_cap[t*CAP_W+:CAP_W] = s_active[t]
          ? GUARANTEE[CAP_W-1:0] + UNIT_TABLE[reset_index*CAP_W+:CAP_W] : {CAP_W{1'b0}};
    end
  end

  assign m_share_cap = cap_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= {PHASE_W{1'b0}};
      occupancy_reg <= {THREADS * OCC_W{1'b0}};
      miss_cycles_reg <= {THREADS * CYC_W{1'b0}};
      refused_cycles_reg <= {THREADS * CYC_W{1'b0}};
      active_reg <= s_active;
      classify_reg <= 1'b0;
      keep_reg <= 1'b0;
      lookup_reg <= 1'b0;
      apply_reg <= 1'b0;
      member_reg <= s_active;
      bound_reg <= {THREADS{1'b0}};
      pressed_reg <= {THREADS{1'b0}};
      index_reg <= {IDX_W{1'b0}};
      class_member_reg <= {THREADS{1'b0}};
      bound_extra_reg <= {CAP_W{1'b0}};
      unit_reg <= {CAP_W{1'b0}};
      cap_member_reg <= {THREADS{1'b0}};
      cap_bound_reg <= {THREADS{1'b0}};
      cap_pressed_reg <= {THREADS{1'b0}};
      cap_reg <= reset_cap;
    end else begin
      active_reg <= s_active;

      // accumulate, restarting on a change of the active set
      phase_reg  <= active_change ? {PHASE_W{1'b0}} : phase_reg + 1'b1;
      for (t = 0; t < THREADS; t = t + 1) begin
        if (active_change || interval_end) begin
          occupancy_reg[t*OCC_W+:OCC_W] <= {OCC_W{1'b0}};
          miss_cycles_reg[t*CYC_W+:CYC_W] <= {CYC_W{1'b0}};
          refused_cycles_reg[t*CYC_W+:CYC_W] <= {CYC_W{1'b0}};
        end else begin
          occupancy_reg[t*OCC_W+:OCC_W] <= occupancy_reg[t*OCC_W+:OCC_W]
              + {{(OCC_W - CAP_W) {1'b0}}, s_alloc_lq_count[t*CAP_W+:CAP_W]};
          miss_cycles_reg[t*CYC_W+:CYC_W] <= miss_cycles_reg[t*CYC_W+:CYC_W]
              + {{(CYC_W - 1) {1'b0}}, s_lq_miss_wait[t]};
          refused_cycles_reg[t*CYC_W+:CYC_W] <= refused_cycles_reg[t*CYC_W+:CYC_W]
              + {{(CYC_W - 1) {1'b0}}, s_alloc_refused[t]};
        end
      end

      // snapshot
      classify_reg <= active_change || interval_end;
      keep_reg <= active_change;
      if (active_change || interval_end) begin
        member_reg <= s_active;
        occupancy_snap_reg <= occupancy_reg;
        miss_snap_reg <= miss_cycles_reg;
        refused_snap_reg <= refused_cycles_reg;
      end

      // classify
      lookup_reg <= classify_reg;
      if (classify_reg) begin
        bound_reg <= bound;
        pressed_reg <= pressed;
        index_reg <= index;
        class_member_reg <= member_reg;
      end

      // share table
      apply_reg <= lookup_reg;
      if (lookup_reg) begin
        bound_extra_reg <= BOUND_TABLE[index_reg*CAP_W+:CAP_W];
        unit_reg <= UNIT_TABLE[index_reg*CAP_W+:CAP_W];
        cap_member_reg <= class_member_reg;
        cap_bound_reg <= bound_reg;
        cap_pressed_reg <= pressed_reg;
      end

      // caps
      if (apply_reg) begin
        for (t = 0; t < THREADS; t = t + 1) begin
          if (!cap_member_reg[t]) cap_reg[t*CAP_W+:CAP_W] <= {CAP_W{1'b0}};
          else if (cap_bound_reg[t])
            cap_reg[t*CAP_W+:CAP_W] <= GUARANTEE[CAP_W-1:0] + bound_extra_reg;
          else if (cap_pressed_reg[t])
            cap_reg[t*CAP_W+:CAP_W] <= GUARANTEE[CAP_W-1:0] + {unit_reg[CAP_W-2:0], 1'b0};
          else cap_reg[t*CAP_W+:CAP_W] <= GUARANTEE[CAP_W-1:0] + unit_reg;
        end
      end
    end
  end

endmodule
