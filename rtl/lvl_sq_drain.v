// Store queue drain: group pick, tag lookup, merge reads, ordered writes and line locks.
`include "lvl_defs.vh"

module lvl_sq_drain #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // partitions and turn
    input wire [THREADS*`LVL_SQ_ID_W-1:0] s_part_base,
    input wire [           THREADS*7-1:0] s_part_size,
    input wire [             THREADS-1:0] s_part_reset,
    input wire [           THREADS*7-1:0] s_part_free,
    input wire [             THREADS-1:0] s_turn_valid,
    input wire [  THREADS*`LVL_ROB_W-1:0] s_turn_rob,
    input wire                            s_flush_valid,
    input wire [          `LVL_TID_W-1:0] s_flush_tid,

    // entry state
    input wire [            SQ_ENTRIES-1:0] s_ent_valid,
    input wire [            SQ_ENTRIES-1:0] s_ent_wrap,
    input wire [ SQ_ENTRIES*`LVL_TID_W-1:0] s_ent_tid,
    input wire [  SQ_ENTRIES*`LVL_OP_W-1:0] s_ent_op,
    input wire [SQ_ENTRIES*`LVL_SIZE_W-1:0] s_ent_size,
    input wire [ SQ_ENTRIES*`LVL_AMO_W-1:0] s_ent_amo,
    input wire [ SQ_ENTRIES*`LVL_ROB_W-1:0] s_ent_rob,
    input wire [            SQ_ENTRIES-1:0] s_ent_committed,
    input wire [            SQ_ENTRIES-1:0] s_ent_started,
    input wire [            SQ_ENTRIES-1:0] s_ent_split,
    input wire [            SQ_ENTRIES-1:0] s_ent_addr_done,
    input wire [            SQ_ENTRIES-1:0] s_ent_data_ready,
    input wire [            SQ_ENTRIES-1:0] s_ent_mmio,
    input wire [            SQ_ENTRIES-1:0] s_ent_err,
    input wire [SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [SQ_ENTRIES*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask0,
    input wire [SQ_ENTRIES*`LVL_MASK_W-1:0] s_ent_mask1,
    input wire [          SQ_ENTRIES*3-1:0] s_ent_offset,
    input wire [  SQ_ENTRIES*`LVL_XLEN-1:0] s_ent_data,

    // queue updates
    output reg [THREADS*`LVL_SQ_POS_W-1:0] m_head,
    output reg [           SQ_ENTRIES-1:0] m_free,
    output reg [           SQ_ENTRIES-1:0] m_start,
    output reg [              THREADS-1:0] m_ahead_set,
    output reg                             m_res_valid,
    output reg [           `LVL_TID_W-1:0] m_res_tid,
    output reg [           `LVL_ROB_W-1:0] m_res_rob,
    output reg [            `LVL_XLEN-1:0] m_res_data,
    output reg                             m_res_exc,

    // third tag copy
    output reg                              m_t3q_valid,
    output reg  [           `LVL_SET_W-1:0] m_t3q_set,
    input  wire                             s_t3_gnt,
    input  wire [ `LVL_WAYS*`LVL_TAG_W-1:0] s_t3r_tags,
    input  wire [`LVL_WAYS*`LVL_MESI_W-1:0] s_t3r_state,

    // bank requests
    output reg  [          `LVL_HALVES-1:0] m_drb_rd_halves,
    output wire [          `LVL_HALVES-1:0] m_drb_wr_halves,
    output wire                             m_drb_urgent,
    input  wire [          `LVL_HALVES-1:0] s_drg_gnt,
    output wire [           `LVL_SET_W-1:0] m_drb_set,
    output wire [           `LVL_WAY_W-1:0] m_drb_way,
    output wire [       `LVL_HALVES*32-1:0] m_drb_wdata,
    output wire [          `LVL_HALVES-1:0] m_drb_wr_use,
    output wire [`LVL_BANKS*`LVL_SET_W-1:0] m_drb_bank_set,
    output wire [`LVL_BANKS*`LVL_WAY_W-1:0] m_drb_bank_way,
    input  wire [       `LVL_HALVES*32-1:0] s_drr_data,

    // line state write
    output wire                  m_dsw_valid,
    output wire [`LVL_SET_W-1:0] m_dsw_set,
    output wire [`LVL_WAY_W-1:0] m_dsw_way,

    // ownership request
    output reg                       m_own_valid,
    output reg  [   `LVL_LINE_W-1:0] m_own_line,
    output reg  [    `LVL_SET_W-1:0] m_own_set,
    output reg  [    `LVL_TID_W-1:0] m_own_tid,
    input  wire [               1:0] s_own_status,
    input  wire [`LVL_MSHR_ID_W-1:0] s_own_id,

    // wake slot 0
    input wire                      s_wk_valid,
    input wire [   `LVL_WAKE_W-1:0] s_wk_kind,
    input wire [`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire                      s_wk_err,

    // lock list
    output reg [            6-1:0] m_lk_valid,
    output reg [6*`LVL_LINE_W-1:0] m_lk_line,
    output reg [ 6*`LVL_SET_W-1:0] m_lk_set,
    output reg [ 6*`LVL_WAY_W-1:0] m_lk_way,
    output reg [            6-1:0] m_lk_way_valid,

    // visibility
    output wire [            2-1:0] m_vis_valid,
    output wire [ 2*`LVL_TID_W-1:0] m_vis_tid,
    output wire [  2*`LVL_PA_W-1:0] m_vis_addr,
    output wire [2*`LVL_MASK_W-1:0] m_vis_mask,
    output wire [  2*`LVL_XLEN-1:0] m_vis_data,

    // uncached write
    output wire                   m_ucw_valid,
    output wire [  `LVL_PA_W-1:0] m_ucw_addr,
    output wire [`LVL_SIZE_W-1:0] m_ucw_size,
    output wire [`LVL_MASK_W-1:0] m_ucw_mask,
    output wire [  `LVL_XLEN-1:0] m_ucw_data,
    input  wire                   s_ucw_ready,
    input  wire                   s_ucw_rsp_valid,
    input  wire                   s_ucw_rsp_error,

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
    output wire                   m_sqst_valid,
    output wire [ `LVL_TID_W-1:0] m_sqst_tid,
    output wire [ `LVL_ROB_W-1:0] m_sqst_rob,

    output reg [THREADS-1:0] m_st_err_set
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;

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
  localparam POS_W = `LVL_SQ_POS_W;
  localparam SLOTS = 6;  // one lock per group in flight
  localparam UNITS = 4;  // word writes per group
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam HALVES = `LVL_HALVES;
  localparam [THREADS-1:0] RR_FIRST = 1;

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

  // Group kinds
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;

  // Thread drain waits
  localparam [2:0] W_NONE = 3'd0;
  localparam [2:0] W_STATUS = 3'd1;
  localparam [2:0] W_FILL = 3'd2;
  localparam [2:0] W_FREE = 3'd3;
  localparam [2:0] W_PUT = 3'd4;

  // Ownership status
  localparam [1:0] OWN_ATTACH = 2'd0;
  localparam [1:0] OWN_ALLOC = 2'd1;
  localparam [1:0] OWN_FULL = 2'd2;

  // Uncached write states
  localparam [1:0] UC_IDLE = 2'd0;
  localparam [1:0] UC_REQ = 2'd1;
  localparam [1:0] UC_RSP = 2'd2;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function [POS_W-1:0] pos_add;
    input [POS_W-1:0] pos;
    input [2:0] count;
    input [ID_W-1:0] base;
    input [6:0] size;
    reg [7:0] offset;
    begin
      offset = {2'b00, pos[ID_W-1:0]} - {2'b00, base} + {5'd0, count};
      if (offset >= {1'b0, size})
        pos_add = {~pos[ID_W], pos[ID_W-1:0] + {3'd0, count} - size[ID_W-1:0]};
      else pos_add = {pos[ID_W], pos[ID_W-1:0] + {3'd0, count}};
    end
  endfunction

  function [1:0] halves_of;
    input [`LVL_MASK_W-1:0] mask;
    begin
      halves_of = {|mask[7:4], |mask[3:0]};
    end
  endfunction

  function [XLEN-1:0] byte_mask;
    input [`LVL_MASK_W-1:0] mask;
    integer b;
    begin
      for (b = 0; b < `LVL_MASK_W; b = b + 1) byte_mask[b*8+:8] = {8{mask[b]}};
    end
  endfunction

  function [HALVES-1:0] unit_halves;
    input [2:0] bank;
    input [`LVL_MASK_W-1:0] mask;
    begin
      unit_halves = {{(HALVES - 2) {1'b0}}, halves_of(mask)} << {bank, 1'b0};
    end
  endfunction

  function [2:0] first_byte;
    input [`LVL_MASK_W-1:0] mask;
    integer b;
    begin
      first_byte = 3'd0;
      for (b = `LVL_MASK_W - 1; b >= 0; b = b - 1) if (mask[b]) first_byte = b[2:0];
    end
  endfunction

  integer                              s;
  integer                              j;
  integer                              u;
  integer                              t;

  // ---------------------------------------------------------------------------
  // THREAD STATE
  // ---------------------------------------------------------------------------
  reg     [         THREADS*POS_W-1:0] head_reg;
  reg     [         THREADS*POS_W-1:0] dptr_reg;
  reg     [               THREADS-1:0] dpart_reg;  // part 0 of a split entry already written
  reg     [             THREADS*3-1:0] wait_reg;
  reg     [THREADS*`LVL_MSHR_ID_W-1:0] wait_id_reg;
  reg     [               THREADS-1:0] own_alloc_reg;
  reg     [               THREADS-1:0] drop_reg;  // ownership failed: drop the next group
  reg     [               THREADS-1:0] rr_reg;
  reg     [         THREADS*POS_W-1:0] head_cur;
  reg     [         THREADS*POS_W-1:0] dptr_cur;
  reg     [               THREADS-1:0] dpart_cur;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      head_cur[t*POS_W+:POS_W] = s_part_reset[t] ? {1'b0, s_part_base[t*ID_W+:ID_W]} : head_reg[t*POS_W+:POS_W];
      dptr_cur[t*POS_W+:POS_W] = s_part_reset[t] ? {1'b0, s_part_base[t*ID_W+:ID_W]} : dptr_reg[t*POS_W+:POS_W];
      dpart_cur[t] = dpart_reg[t] && !s_part_reset[t];
    end
  end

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
  reg [POS_W-1:0] sl_start_reg[0:SLOTS-1];
  reg sl_start_part_reg[0:SLOTS-1];
  reg [`LVL_ROB_W-1:0] sl_rob_reg[0:SLOTS-1];
  reg [`LVL_AMO_W-1:0] sl_func_reg[0:SLOTS-1];
  reg [`LVL_SIZE_W-1:0] sl_size_reg[0:SLOTS-1];
  reg [2:0] sl_offset_reg[0:SLOTS-1];
  reg [XLEN-1:0] sl_old_reg[0:SLOTS-1];  // AMO old word, then the result
  reg [SLOTS*SLOTS-1:0] older_reg;  // [i*SLOTS+j]: slot i holds an older group of its thread than slot j

  reg [SLOTS-1:0] sl_busy;
  reg [SLOTS-1:0] sl_locked;
  reg [THREADS-1:0] thread_busy;
  always @(*) begin
    thread_busy = {THREADS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      sl_busy[s]   = sl_state_reg[s] != S_IDLE;
      sl_locked[s] = (sl_state_reg[s] != S_IDLE) && (sl_state_reg[s] != S_LOOK);
      if (sl_busy[s]) thread_busy[thread(sl_tid_reg[s])] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // UNCACHED WRITE
  // ---------------------------------------------------------------------------
  reg [1:0] uc_state_reg;
  reg [`LVL_TID_W-1:0] uc_tid_reg;
  reg [ID_W-1:0] uc_idx_reg;
  reg uc_part_reg;
  wire uc_busy = uc_state_reg != UC_IDLE;
  wire [`LVL_MASK_W-1:0] uc_mask = uc_part_reg ? s_ent_mask1[uc_idx_reg*`LVL_MASK_W+:`LVL_MASK_W] :
                                                s_ent_mask0[uc_idx_reg*`LVL_MASK_W+:`LVL_MASK_W];
  wire [`LVL_WORD_W-1:0] uc_word = uc_part_reg ? s_ent_word1[uc_idx_reg*`LVL_WORD_W+:`LVL_WORD_W] :
                                                s_ent_word0[uc_idx_reg*`LVL_WORD_W+:`LVL_WORD_W];
  wire uc_more = !uc_part_reg && s_ent_split[entry(uc_idx_reg)];
  wire uc_done = (uc_state_reg == UC_RSP) && s_ucw_rsp_valid && !uc_more;

  assign m_ucw_valid = uc_state_reg == UC_REQ;
  assign m_ucw_addr  = {uc_word, first_byte(uc_mask)};
  assign m_ucw_size  = s_ent_size[uc_idx_reg*`LVL_SIZE_W+:`LVL_SIZE_W];
  assign m_ucw_mask  = uc_mask;
  assign m_ucw_data  = s_ent_data[uc_idx_reg*XLEN+:XLEN];

  // ---------------------------------------------------------------------------
  // D0 PICK
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] cancel_slot;
  reg [THREADS-1:0] cancel_thread;
  reg slot_free_any;
  reg [2:0] free_slot;
  reg [THREADS-1:0] thread_waiting;
  always @(*) begin
    slot_free_any = 1'b0;
    free_slot = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (!sl_busy[s]) begin
        slot_free_any = 1'b1;
        free_slot = s[2:0];
      end
    end
    for (t = 0; t < THREADS; t = t + 1) thread_waiting[t] = wait_reg[t*3+:3] != W_NONE;
  end

  wire pick_valid;
  wire [`LVL_TID_W-1:0] pick;
  wire d0_group;
  wire d0_amo;
  wire d0_amo_drop;
  wire d0_fence;
  wire d0_drop;
  wire d0_mmio;
  wire [POS_W-1:0] g_dp;
  wire g_dpart;
  wire [ID_W-1:0] g_e0;
  wire [1:0] g_kind;
  wire [LINE_W-1:0] g_line;
  wire [2:0] g_count;
  wire [2:0] g_entries;
  wire g_pair;
  wire g_next_part;
  wire [UNITS*3-1:0] g_bank;
  wire [UNITS*`LVL_MASK_W-1:0] g_mask;
  wire [UNITS*ID_W-1:0] g_idx_all;
  wire [UNITS-1:0] g_last;
  wire [ID_W-1:0] g_base = s_part_base[pick*ID_W+:ID_W];
  wire [6:0] g_size = s_part_size[pick*7+:7];

  lvl_sq_pick #(
      .THREADS   (THREADS),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_pick (
      .s_ent_valid     (s_ent_valid),
      .s_ent_wrap      (s_ent_wrap),
      .s_ent_tid       (s_ent_tid),
      .s_ent_op        (s_ent_op),
      .s_ent_rob       (s_ent_rob),
      .s_ent_committed (s_ent_committed),
      .s_ent_split     (s_ent_split),
      .s_ent_addr_done (s_ent_addr_done),
      .s_ent_data_ready(s_ent_data_ready),
      .s_ent_mmio      (s_ent_mmio),
      .s_ent_err       (s_ent_err),
      .s_ent_word0     (s_ent_word0),
      .s_ent_word1     (s_ent_word1),
      .s_ent_mask0     (s_ent_mask0),
      .s_ent_mask1     (s_ent_mask1),
      .s_part_base     (s_part_base),
      .s_part_size     (s_part_size),
      .s_part_reset    (s_part_reset),
      .s_turn_valid    (s_turn_valid),
      .s_turn_rob      (s_turn_rob),
      .s_flush_valid   (s_flush_valid),
      .s_flush_tid     (s_flush_tid),
      .s_dptr          (dptr_cur),
      .s_dpart         (dpart_cur),
      .s_head          (head_cur),
      .s_waiting       (thread_waiting),
      .s_drop          (drop_reg),
      .s_busy          (thread_busy),
      .s_cancel        (cancel_thread),
      .s_rr            (rr_reg),
      .s_uc_busy       (uc_busy),
      .s_uc_tid        (uc_tid_reg),
      .s_slot_free     (slot_free_any),
      .m_pick_valid    (pick_valid),
      .m_pick          (pick),
      .m_group         (d0_group),
      .m_amo           (d0_amo),
      .m_amo_drop      (d0_amo_drop),
      .m_fence         (d0_fence),
      .m_drop          (d0_drop),
      .m_mmio          (d0_mmio),
      .m_dp            (g_dp),
      .m_dpart         (g_dpart),
      .m_e0            (g_e0),
      .m_kind          (g_kind),
      .m_line          (g_line),
      .m_count         (g_count),
      .m_entries       (g_entries),
      .m_pair          (g_pair),
      .m_next_part     (g_next_part),
      .m_bank          (g_bank),
      .m_mask          (g_mask),
      .m_idx           (g_idx_all),
      .m_last          (g_last)
  );

  wire d0_slot = d0_group || d0_amo || d0_amo_drop;

  // Start report, seen by the core one cycle later together with the started flag
  assign m_sqst_valid = d0_amo && !s_ent_started[entry(g_e0)];
  assign m_sqst_tid   = pick;
  assign m_sqst_rob   = s_ent_rob[g_e0*`LVL_ROB_W+:`LVL_ROB_W];

  // ---------------------------------------------------------------------------
  // FRESH SLOT FILL
  // ---------------------------------------------------------------------------
  // The slot allocated last cycle reads its store data and works out the merge masks.
  reg fill_valid;
  reg [2:0] fill_slot;
  reg [UNITS*XLEN-1:0] fill_data;
  reg [UNITS*`LVL_MASK_W-1:0] fill_cmask;
  reg [HALVES-1:0] fill_rdneed;
  reg [XLEN-1:0] unit_data;
  reg [XLEN-1:0] cum;
  reg [`LVL_MASK_W-1:0] cmask;
  always @(*) begin
    fill_valid = 1'b0;
    fill_slot  = 3'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_busy[s] && sl_fresh_reg[s]) begin
        fill_valid = 1'b1;
        fill_slot  = s[2:0];
      end
    end
    fill_data   = {UNITS * XLEN{1'b0}};
    fill_cmask  = {UNITS * `LVL_MASK_W{1'b0}};
    fill_rdneed = {HALVES{1'b0}};
    for (u = 0; u < UNITS; u = u + 1) begin
      cum   = {XLEN{1'b0}};
      cmask = {`LVL_MASK_W{1'b0}};
      for (j = 0; j <= u; j = j + 1) begin
        unit_data = s_ent_data[sl_idx_reg[fill_slot][j*ID_W+:ID_W]*XLEN+:XLEN];
        if (j < sl_count_reg[fill_slot] && sl_bank_reg[fill_slot][j*3+:3] == sl_bank_reg[fill_slot][u*3+:3]) begin
          cum = (cum & ~byte_mask(sl_mask_reg[fill_slot][j*`LVL_MASK_W+:`LVL_MASK_W])) |
              (unit_data & byte_mask(sl_mask_reg[fill_slot][j*`LVL_MASK_W+:`LVL_MASK_W]));
          cmask = cmask | sl_mask_reg[fill_slot][j*`LVL_MASK_W+:`LVL_MASK_W];
        end
      end
      fill_data[u*XLEN+:XLEN] = cum;
      fill_cmask[u*`LVL_MASK_W+:`LVL_MASK_W] = cmask;
      if (u < sl_count_reg[fill_slot]) begin
        if (sl_kind_reg[fill_slot] == K_AMO)
          fill_rdneed = fill_rdneed | unit_halves(sl_bank_reg[fill_slot][u*3+:3], cmask);
        else if (sl_kind_reg[fill_slot] == K_STORE)
          fill_rdneed = fill_rdneed | unit_halves(
            sl_bank_reg[fill_slot][u*3+:3],
            {{4{cmask[7:4] != 4'hf && sl_mask_reg[fill_slot][u*`LVL_MASK_W+4+:4] != 4'h0}},
                                                    {4{cmask[3:0] != 4'hf && sl_mask_reg[fill_slot][u*`LVL_MASK_W+:4] != 4'h0}}}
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
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      look_ok[s] = sl_state_reg[s] == S_LOOK;
      for (j = 0; j < SLOTS; j = j + 1) begin
        // Lookups run in order per thread, so a thread's locked groups are always its oldest.
        if (j != s && sl_state_reg[j] == S_LOOK && sl_tid_reg[j] == sl_tid_reg[s] && older_reg[j*SLOTS+s])
          look_ok[s] = 1'b0;
        // A younger group of the same thread that reads nothing may share the line, because
        // its writes follow the older group's in program order anyway.
        if (j != s && sl_locked[j] && sl_state_reg[j] != S_FAIL && sl_line_reg[j] == sl_line_reg[s] &&
            !(sl_tid_reg[j] == sl_tid_reg[s] && !sl_fresh_reg[s] && sl_kind_reg[s] == K_STORE &&
              sl_rdneed_reg[s] == {HALVES{1'b0}}))
          look_ok[s] = 1'b0;
      end
    end
    look_valid = |look_ok;
    look_slot  = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) if (look_ok[s]) look_slot = s[2:0];
    m_t3q_valid = look_valid;
    m_t3q_set   = sl_line_reg[look_slot][`LVL_SET_W-1:0];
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
  always @(*) begin
    tag_valid = 1'b0;
    tag_slot  = 3'd0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_state_reg[s] == S_TAG) begin
        tag_valid = 1'b1;
        tag_slot  = s[2:0];
      end
    end
  end

  always @(*) begin
    tag_unique = 1'b0;
    tag_way = {`LVL_WAY_W{1'b0}};
    for (j = 0; j < `LVL_WAYS; j = j + 1) begin
      way_state = s_t3r_state[j*`LVL_MESI_W+:`LVL_MESI_W];
      if (s_t3r_tags[j*`LVL_TAG_W+:`LVL_TAG_W] == sl_line_reg[tag_slot][LINE_W-1:`LVL_SET_W] &&
          (way_state == `LVL_MESI_E || way_state == `LVL_MESI_M)) begin
        tag_unique = 1'b1;
        tag_way = j[`LVL_WAY_W-1:0];
      end
    end
    tag_sc_fail = tag_valid && sl_kind_reg[tag_slot] == K_SC && !s_sc_ok;
    tag_miss = tag_valid && !tag_sc_fail && !tag_unique;

    m_scq_valid = tag_valid && sl_kind_reg[tag_slot] == K_SC && (tag_sc_fail || tag_unique);

    m_own_valid = tag_miss;
    m_own_line = sl_line_reg[tag_slot];
    m_own_set = sl_line_reg[tag_slot][`LVL_SET_W-1:0];
    m_own_tid = sl_tid_reg[tag_slot];

    // A miss cancels the group and every younger group of its thread, none of which has written.
    cancel_slot = {SLOTS{1'b0}};
    cancel_thread = {THREADS{1'b0}};
    if (tag_miss) begin
      cancel_thread[thread(sl_tid_reg[tag_slot])] = 1'b1;
      for (s = 0; s < SLOTS; s = s + 1)
      if (sl_busy[s] && sl_tid_reg[s] == sl_tid_reg[tag_slot] && (s[2:0] == tag_slot || older_reg[tag_slot*SLOTS+s]))
        cancel_slot[s] = 1'b1;
    end
  end

  // The SC query leaves from the slot registers alone, to keep the answer out of a loop.
  assign m_scq_tid  = sl_tid_reg[tag_slot];
  assign m_scq_line = sl_line_reg[tag_slot];
  assign m_scq_rob  = sl_rob_reg[tag_slot];

  // ---------------------------------------------------------------------------
  // LOCK LIST
  // ---------------------------------------------------------------------------
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      m_lk_valid[s] = sl_busy[s] && (sl_state_reg[s] != S_FAIL);
      m_lk_line[s*LINE_W+:LINE_W] = sl_line_reg[s];
      m_lk_set[s*`LVL_SET_W+:`LVL_SET_W] = sl_line_reg[s][`LVL_SET_W-1:0];
      // The lock takes the hit way in the lookup result cycle, to keep victim selection off it.
      m_lk_way[s*`LVL_WAY_W+:`LVL_WAY_W] = (sl_state_reg[s] == S_TAG) ? tag_way : sl_way_reg[s];
      m_lk_way_valid[s] = sl_busy[s] && (sl_state_reg[s] != S_LOOK) && (sl_state_reg[s] != S_FAIL);
    end
  end

  // ---------------------------------------------------------------------------
  // MERGE READ
  // ---------------------------------------------------------------------------
  reg rd_valid;
  reg [2:0] rd_slot;
  reg rd_granted;
  reg [2:0] rd1_slot;
  reg [2:0] rd2_slot;
  always @(*) begin
    rd_valid = 1'b0;
    rd_slot  = 3'd0;
    rd1_slot = 3'd0;
    rd2_slot = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (sl_state_reg[s] == S_RDREQ) begin
        rd_valid = 1'b1;
        rd_slot  = s[2:0];
      end
      if (sl_state_reg[s] == S_RD1) begin
        rd1_slot = s[2:0];
      end
      if (sl_state_reg[s] == S_RD2) begin
        rd2_slot = s[2:0];
      end
    end
    // Reads and writes share one access address, so a read waits for a cycle without a write.
    m_drb_rd_halves = (rd_valid && m_drb_wr_halves == {HALVES{1'b0}}) ? sl_rdneed_reg[rd_slot] : {HALVES{1'b0}};
    rd_granted = rd_valid && (m_drb_wr_halves == {HALVES{1'b0}}) &&
                 ((sl_rdneed_reg[rd_slot] & ~s_drg_gnt) == {HALVES{1'b0}});
  end

  // Merge of the old word under the group's bytes
  reg [UNITS*XLEN-1:0] merged;
  reg [XLEN-1:0] old_word;
  always @(*) begin
    for (u = 0; u < UNITS; u = u + 1) begin
      old_word = s_drr_data[sl_bank_reg[rd2_slot][u*3+:3]*XLEN+:XLEN];
      merged[u*XLEN+:XLEN] =
          (old_word & ~byte_mask(sl_cmask_reg[rd2_slot][u*`LVL_MASK_W+:`LVL_MASK_W])) |
          (sl_data_reg[rd2_slot][u*XLEN+:XLEN] &
           byte_mask(sl_cmask_reg[rd2_slot][u*`LVL_MASK_W+:`LVL_MASK_W]));
    end
  end

  // ---------------------------------------------------------------------------
  // AMO COMPUTE
  // ---------------------------------------------------------------------------
  reg [2:0] calc_slot;
  reg [XLEN-1:0] calc_old;
  reg [XLEN-1:0] calc_result;
  reg [XLEN-1:0] calc_new_lanes;
  always @(*) begin
    calc_slot = 3'd0;
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (sl_state_reg[s] == S_CALC) begin
        calc_slot = s[2:0];
      end
    end
    calc_old   = sl_old_reg[calc_slot] >> {sl_offset_reg[calc_slot], 3'b000};
    m_alu_func = sl_func_reg[calc_slot];
    m_alu_size = sl_size_reg[calc_slot];
    m_alu_old  = calc_old;
    m_alu_opnd = sl_data_reg[calc_slot][XLEN-1:0] >> {sl_offset_reg[calc_slot], 3'b000};
    if (sl_size_reg[calc_slot] == `LVL_SIZE_D) calc_result = calc_old;
    else calc_result = {{32{calc_old[31]}}, calc_old[31:0]};
    calc_new_lanes = s_alu_new << {sl_offset_reg[calc_slot], 3'b000};
  end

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
      fl_data[s*UNITS*XLEN+:UNITS*XLEN] = sl_data_reg[s];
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
  wire [1:0] wf_valid;
  wire [2*ID_W-1:0] wf_idx;
  wire [2*`LVL_TID_W-1:0] wf_tid;
  wire wr_res_valid;
  wire [`LVL_TID_W-1:0] wr_res_tid;
  wire [`LVL_ROB_W-1:0] wr_res_rob;
  wire [XLEN-1:0] wr_res_data;
  wire wr_res_exc;
  wire rd_denied = (m_drb_rd_halves != {HALVES{1'b0}}) && !rd_granted;

  lvl_sq_write #(
      .THREADS(THREADS),
      .SLOTS  (SLOTS),
      .UNITS  (UNITS)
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
      .m_drb_wr_use   (m_drb_wr_use),
      .m_drb_bank_set (m_drb_bank_set),
      .m_drb_bank_way (m_drb_bank_way),
      .m_vis_valid    (m_vis_valid),
      .m_vis_tid      (m_vis_tid),
      .m_vis_addr     (m_vis_addr),
      .m_vis_mask     (m_vis_mask),
      .m_vis_data     (m_vis_data),
      .m_free_valid   (wf_valid),
      .m_free_idx     (wf_idx),
      .m_free_tid     (wf_tid),
      .m_res_valid    (wr_res_valid),
      .m_res_tid      (wr_res_tid),
      .m_res_rob      (wr_res_rob),
      .m_res_data     (wr_res_data),
      .m_res_exc      (wr_res_exc)
  );

  // Merge read address
  assign m_drb_set = sl_line_reg[rd1_slot][`LVL_SET_W-1:0];
  assign m_drb_way = sl_way_reg[rd1_slot];

  // Line state E to M in the cycle after a successful lookup, because the write that follows is
  // certain and two lines can be written in one cycle.
  reg dsw_valid_reg;
  reg [`LVL_SET_W-1:0] dsw_set_reg;
  reg [`LVL_WAY_W-1:0] dsw_way_reg;
  always @(posedge clk) begin
    if (rst) dsw_valid_reg <= 1'b0;
    else dsw_valid_reg <= tag_valid && tag_unique && !tag_sc_fail && !sl_drop_reg[tag_slot];
    dsw_set_reg <= sl_line_reg[tag_slot][`LVL_SET_W-1:0];
    dsw_way_reg <= tag_way;
  end
  assign m_dsw_valid = dsw_valid_reg;
  assign m_dsw_set   = dsw_set_reg;
  assign m_dsw_way   = dsw_way_reg;

  // ---------------------------------------------------------------------------
  // QUEUE OUTPUTS
  // ---------------------------------------------------------------------------
  reg [THREADS*3-1:0] free_count;
  always @(*) begin
    m_free = {N{1'b0}};
    m_start = {N{1'b0}};
    m_ahead_set = {THREADS{1'b0}};
    free_count = {THREADS * 3{1'b0}};

    // Write access cycle
    for (j = 0; j < 2; j = j + 1) begin
      if (wf_valid[j]) begin
        m_free[entry(wf_idx[j*ID_W+:ID_W])] = 1'b1;
        free_count[wf_tid[j*`LVL_TID_W+:`LVL_TID_W]*3+:3] =
            free_count[wf_tid[j*`LVL_TID_W+:`LVL_TID_W]*3+:3] + 3'd1;
      end
    end
    if (wr_res_valid) m_ahead_set[thread(wr_res_tid)] = 1'b1;

    // Entries leaving at D0 without a write
    if (d0_fence) begin
      m_free[entry(g_e0)]   = 1'b1;
      free_count[pick*3+:3] = free_count[pick*3+:3] + 3'd1;
    end
    if (d0_drop) begin
      for (u = 0; u < UNITS; u = u + 1)
      if (g_last[u] && u < g_count) m_free[entry(g_idx_all[u*ID_W+:ID_W])] = 1'b1;
      free_count[pick*3+:3] = free_count[pick*3+:3] + g_entries;
    end
    if (d0_amo || d0_amo_drop) m_start[entry(g_e0)] = 1'b1;

    // Uncached write response
    if (uc_done) begin
      m_free[entry(uc_idx_reg)]   = 1'b1;
      free_count[uc_tid_reg*3+:3] = free_count[uc_tid_reg*3+:3] + 3'd1;
    end

    m_res_valid = wr_res_valid;
    m_res_tid   = wr_res_tid;
    m_res_rob   = wr_res_rob;
    m_res_data  = wr_res_data;
    m_res_exc   = wr_res_exc;
  end

  // ---------------------------------------------------------------------------
  // THREAD STATE UPDATE
  // ---------------------------------------------------------------------------
  reg own_pending_reg;
  reg [`LVL_TID_W-1:0] own_tid_reg;
  reg last_wk_valid_reg;
  reg [`LVL_WAKE_W-1:0] last_wk_kind_reg;
  reg [`LVL_WAKE_ID_W-1:0] last_wk_id_reg;

  function wake_match;
    input valid;
    input [`LVL_WAKE_W-1:0] kind;
    input [`LVL_WAKE_ID_W-1:0] id;
    input [2:0] wait_kind;
    input [`LVL_MSHR_ID_W-1:0] wait_id;
    begin
      wake_match = valid && (((wait_kind == W_FILL) && (kind == `LVL_WAKE_FILL) &&
                              (id == {{(`LVL_WAKE_ID_W - `LVL_MSHR_ID_W) {1'b0}}, wait_id})) ||
                             ((wait_kind == W_FREE) && (kind == `LVL_WAKE_MSHR_FREE)) ||
                             ((wait_kind == W_PUT) && (kind == `LVL_WAKE_PUT_ACK) &&
                              (id == {{(`LVL_WAKE_ID_W - `LVL_MSHR_ID_W) {1'b0}}, wait_id})));
    end
  endfunction

  reg [2:0] status_wait;
  always @(*) begin
    case (s_own_status)
      OWN_ATTACH, OWN_ALLOC: status_wait = W_FILL;
      OWN_FULL: status_wait = W_FREE;
      default: status_wait = W_PUT;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      head_reg <= {THREADS * POS_W{1'b0}};
      dptr_reg <= {THREADS * POS_W{1'b0}};
      dpart_reg <= {THREADS{1'b0}};
      wait_reg <= {THREADS * 3{1'b0}};
      own_alloc_reg <= {THREADS{1'b0}};
      drop_reg <= {THREADS{1'b0}};
      rr_reg <= RR_FIRST;
      own_pending_reg <= 1'b0;
      last_wk_valid_reg <= 1'b0;
      m_st_err_set <= {THREADS{1'b0}};
    end else begin
      own_pending_reg <= tag_miss;
      last_wk_valid_reg <= s_wk_valid;
      m_st_err_set <= {THREADS{1'b0}};
      if (uc_state_reg == UC_RSP && s_ucw_rsp_valid && s_ucw_rsp_error)
        m_st_err_set[thread(uc_tid_reg)] <= 1'b1;

      if (pick_valid)
        rr_reg <= (thread(pick) == THREADS - 1) ? RR_FIRST : (RR_FIRST << (thread(pick) + 1));

      for (t = 0; t < THREADS; t = t + 1) begin
        head_reg[t*POS_W+:POS_W] <= pos_add(
            head_cur[t*POS_W+:POS_W],
            free_count[t*3+:3],
            s_part_base[t*ID_W+:ID_W],
            s_part_size[t*7+:7]
        );

        // Drain waits
        case (wait_reg[t*3+:3])
          W_STATUS: begin
            if (own_pending_reg && own_tid_reg == t[`LVL_TID_W-1:0]) begin
              wait_id_reg[t*`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W] <= s_own_id;
              own_alloc_reg[t] <= s_own_status == OWN_ALLOC;
              if (wake_match(
                      s_wk_valid, s_wk_kind, s_wk_id, status_wait, s_own_id
                  ) || wake_match(
                      last_wk_valid_reg, last_wk_kind_reg, last_wk_id_reg, status_wait, s_own_id
                  ))
                wait_reg[t*3+:3] <= W_NONE;
              else wait_reg[t*3+:3] <= status_wait;
            end
          end
          W_FILL, W_FREE, W_PUT: begin
            if (wake_match(
                    s_wk_valid,
                    s_wk_kind,
                    s_wk_id,
                    wait_reg[t*3+:3],
                    wait_id_reg[t*`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W]
                )) begin
              wait_reg[t*3+:3] <= W_NONE;
              if (wait_reg[t*3+:3] == W_FILL && s_wk_err && own_alloc_reg[t]) drop_reg[t] <= 1'b1;
            end
          end
          default: ;
        endcase

        if (cancel_thread[t]) begin
          wait_reg[t*3+:3] <= W_STATUS;
          dptr_reg[t*POS_W+:POS_W] <= sl_start_reg[tag_slot];
          dpart_reg[t] <= sl_start_part_reg[tag_slot];
        end

        if (s_part_reset[t]) begin
          dptr_reg[t*POS_W+:POS_W] <= dptr_cur[t*POS_W+:POS_W];
          dpart_reg[t] <= 1'b0;
          wait_reg[t*3+:3] <= W_NONE;
          drop_reg[t] <= 1'b0;
        end
      end

      // D0 pointer advance
      if (d0_group || d0_drop || d0_fence || d0_amo || d0_amo_drop) begin
        dptr_reg[pick*POS_W+:POS_W] <= pos_add(g_dp, g_entries, g_base, g_size);
        dpart_reg[thread(pick)] <= g_next_part;
      end
      if (d0_drop && !s_ent_err[entry(g_e0)]) begin
        drop_reg[thread(pick)] <= 1'b0;
        m_st_err_set[thread(pick)] <= 1'b1;
      end
      if (d0_amo_drop) begin
        drop_reg[thread(pick)] <= 1'b0;
        m_st_err_set[thread(pick)] <= 1'b1;
      end
      if (uc_done)
        dptr_reg[uc_tid_reg*POS_W+:POS_W] <= pos_add(
            dptr_cur[uc_tid_reg*POS_W+:POS_W],
            3'd1,
            s_part_base[uc_tid_reg*ID_W+:ID_W],
            s_part_size[uc_tid_reg*7+:7]
        );
    end
    own_tid_reg <= m_own_tid;
    last_wk_kind_reg <= s_wk_kind;
    last_wk_id_reg <= s_wk_id;
  end

  always @(*) m_head = head_cur;

  // ---------------------------------------------------------------------------
  // UNCACHED WRITE SEQUENCE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) uc_state_reg <= UC_IDLE;
    else begin
      case (uc_state_reg)
        UC_IDLE:
        if (d0_mmio) begin
          uc_state_reg <= UC_REQ;
          uc_tid_reg   <= pick;
          uc_idx_reg   <= g_e0;
          uc_part_reg  <= 1'b0;
        end
        UC_REQ:  if (s_ucw_ready) uc_state_reg <= UC_RSP;
        UC_RSP:
        if (s_ucw_rsp_valid) begin
          if (uc_more) begin
            uc_state_reg <= UC_REQ;
            uc_part_reg  <= 1'b1;
          end else uc_state_reg <= UC_IDLE;
        end
        default: uc_state_reg <= UC_IDLE;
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
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (sl_fresh_reg[s]) sl_fresh_reg[s] <= 1'b0;
        case (sl_state_reg[s])
          S_LOOK:  if (look_valid && look_slot == s[2:0] && s_t3_gnt) sl_state_reg[s] <= S_TAG;
          S_TAG: begin
            sl_way_reg[s] <= tag_way;
            if (sl_kind_reg[s] == K_SC && !s_sc_ok) sl_state_reg[s] <= S_FAIL;
            else if (!tag_unique) sl_state_reg[s] <= S_IDLE;
            else if (sl_rdneed_reg[s] != {HALVES{1'b0}}) sl_state_reg[s] <= S_RDREQ;
            else sl_state_reg[s] <= S_WRITE;
          end
          S_RDREQ: if (rd_granted && rd_slot == s[2:0]) sl_state_reg[s] <= S_RD1;
          S_RD1:   sl_state_reg[s] <= S_RD2;
          S_RD2: begin
            sl_data_reg[s]  <= merged;
            sl_old_reg[s]   <= s_drr_data[sl_bank_reg[s][2:0]*XLEN+:XLEN];
            sl_state_reg[s] <= (sl_kind_reg[s] == K_AMO) ? S_CALC : S_WRITE;
          end
          S_CALC: begin
            sl_data_reg[s][XLEN-1:0] <= calc_new_lanes;
            sl_old_reg[s] <= calc_result;
            sl_state_reg[s] <= S_WRITE;
          end
          S_WRITE:
          if (wa_slot == s[2:0] && wa_go) begin
            sl_wptr_reg[s] <= sl_wptr_reg[s] + (wa_two ? 3'd2 : 3'd1);
            if (wa_done) sl_state_reg[s] <= S_LAST;
          end else if (wb_slot == s[2:0] && wb_go) begin
            sl_wptr_reg[s] <= sl_wptr_reg[s] + 3'd1;
            if (wb_done) sl_state_reg[s] <= S_LAST;
          end
          S_LAST:  sl_state_reg[s] <= S_IDLE;
          S_FAIL:  if (wa_fail && wa_slot == s[2:0]) sl_state_reg[s] <= S_IDLE;
          default: ;
        endcase

        // Fresh slot fill
        if (fill_valid && fill_slot == s[2:0]) begin
          sl_data_reg[s]   <= fill_data;
          sl_cmask_reg[s]  <= fill_cmask;
          sl_rdneed_reg[s] <= fill_rdneed;
        end

        if (cancel_slot[s]) sl_state_reg[s] <= S_IDLE;
      end

      // D0 slot allocation
      if (d0_slot && !cancel_thread[thread(pick)]) begin
        sl_state_reg[free_slot] <= d0_amo_drop ? S_FAIL : S_LOOK;
        sl_fresh_reg[free_slot] <= !d0_amo_drop;
        sl_tid_reg[free_slot] <= pick;
        sl_kind_reg[free_slot] <= g_kind;
        sl_line_reg[free_slot] <= g_line;
        sl_count_reg[free_slot] <= g_count;
        sl_wptr_reg[free_slot] <= 3'd0;
        sl_pair_reg[free_slot] <= g_pair;
        sl_drop_reg[free_slot] <= d0_amo_drop;
        sl_bank_reg[free_slot] <= g_bank;
        sl_mask_reg[free_slot] <= g_mask;
        sl_idx_reg[free_slot] <= g_idx_all;
        sl_last_reg[free_slot] <= g_last;
        sl_start_reg[free_slot] <= g_dp;
        sl_start_part_reg[free_slot] <= g_dpart;
        sl_rob_reg[free_slot] <= s_ent_rob[g_e0*`LVL_ROB_W+:`LVL_ROB_W];
        sl_func_reg[free_slot] <= s_ent_amo[g_e0*`LVL_AMO_W+:`LVL_AMO_W];
        sl_size_reg[free_slot] <= s_ent_size[g_e0*`LVL_SIZE_W+:`LVL_SIZE_W];
        sl_offset_reg[free_slot] <= s_ent_offset[g_e0*3+:3];
        for (s = 0; s < SLOTS; s = s + 1) begin
          older_reg[s*SLOTS+{29'd0, free_slot}] <= sl_busy[s] && !cancel_slot[s] && (s[2:0] != free_slot);
          older_reg[{29'd0, free_slot}*SLOTS+s] <= 1'b0;
        end
      end
    end
  end

endmodule
