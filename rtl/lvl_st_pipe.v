// Store-address pipe SA0 to SA2 with its translation retry buffer, and the store-data port.
`include "lvl_defs.vh"

module lvl_st_pipe #(
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // DISPATCH
    input wire [              `LVL_DISP_W-1:0] s_disp_valid,
    input wire [    `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input wire [   `LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    input wire [ `LVL_DISP_W*`LVL_SQ_ID_W-1:0] s_alloc_sq_id,
    input wire [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] s_alloc_sq_tail,

    // STORE ADDRESS ISSUE
    input  wire                    s_sta_valid,
    input  wire [`LVL_SQ_ID_W-1:0] s_sta_sq_id,
    input  wire [   `LVL_XLEN-1:0] s_sta_base,
    input  wire [  `LVL_OFF_W-1:0] s_sta_offset,
    output wire                    m_sta_ready,

    // STORE DATA ISSUE
    input  wire                    s_std_valid,
    input  wire [`LVL_SQ_ID_W-1:0] s_std_sq_id,
    input  wire [   `LVL_XLEN-1:0] s_std_data,
    output wire                    m_std_ready,

    // SQ ENTRY READ
    output wire [ `LVL_SQ_ID_W-1:0] m_sqe_sq_id,
    input  wire [   `LVL_TID_W-1:0] s_sqe_tid,
    input  wire [`LVL_SQ_POS_W-1:0] s_sqe_pos,
    input  wire [    `LVL_OP_W-1:0] s_sqe_op,
    input  wire [  `LVL_SIZE_W-1:0] s_sqe_size,
    input  wire [   `LVL_PCH_W-1:0] s_sqe_pch,

    // DTLB
    output wire                      m_tlbq_valid,
    output wire [    `LVL_TID_W-1:0] m_tlbq_tid,
    output wire [     `LVL_XLEN-1:0] m_tlbq_base,
    output wire [    `LVL_OFF_W-1:0] m_tlbq_offset,
    output wire [     `LVL_XLEN-1:0] m_tlbq_va,
    output wire                      m_tlbq_store,
    output wire                      m_tlbq_kill,
    input  wire                      s_tlbr_hit,
    input  wire [     `LVL_PA_W-1:0] s_tlbr_pa,
    input  wire                      s_tlbr_miss,
    input  wire [`LVL_WALK_ID_W-1:0] s_tlbr_walk_id,
    input  wire                      s_tlbr_mq_full,
    input  wire                      s_tlbr_pf,
    input  wire                      s_tlbr_af,

    // SQ ADDRESS WRITE
    output wire                    m_saw_valid,
    output wire [`LVL_SQ_ID_W-1:0] m_saw_sq_id,
    output wire                    m_saw_part,
    output wire [ `LVL_WORD_W-1:0] m_saw_word,
    output wire [ `LVL_MASK_W-1:0] m_saw_mask,
    output wire                    m_saw_mmio,
    output wire                    m_saw_exc,
    output wire [  `LVL_EXC_W-1:0] m_saw_cause,
    output wire [   `LVL_XLEN-1:0] m_saw_tval,
    output wire                    m_saw_last,

    // STORE-ADDRESS CHECK
    output wire                     m_chk_valid,
    output wire [   `LVL_TID_W-1:0] m_chk_tid,
    output wire [`LVL_SQ_POS_W-1:0] m_chk_sq_pos,
    output wire [  `LVL_WORD_W-1:0] m_chk_word,
    output wire [  `LVL_MASK_W-1:0] m_chk_mask,
    output wire [   `LVL_PCH_W-1:0] m_chk_pch,

    // OWNERSHIP PREFETCH
    output wire                   m_pf_valid,
    output wire [`LVL_LINE_W-1:0] m_pf_line,

    // SQ DATA WRITE
    output reg                    m_sdw_valid,
    output reg [`LVL_SQ_ID_W-1:0] m_sdw_sq_id,
    output reg [   `LVL_XLEN-1:0] m_sdw_data,

    // WAKE SLOTS 2 (ST_DATA) AND 3 (ST_ADDR)
    output wire [               2-1:0] m_wk_valid,
    output wire [   2*`LVL_WAKE_W-1:0] m_wk_kind,
    output wire [2*`LVL_WAKE_ID_W-1:0] m_wk_id,
    output wire [               2-1:0] m_wk_err,

    // EVENTS
    input wire [                 3:0] s_wk_valid,
    input wire [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input wire [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire                        s_flush_valid,
    input wire [      `LVL_TID_W-1:0] s_flush_tid,
    input wire [      `LVL_ROB_W-1:0] s_flush_rob,

    // MMIO REGIONS
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_base,
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_mask,
    input wire [            1:0] s_csr_mmio_en
);

  localparam XLEN = `LVL_XLEN;
  localparam PA_W = `LVL_PA_W;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam KIND_W = `LVL_WAKE_W;
  localparam WID_W = `LVL_WAKE_ID_W;
  localparam WALK_W = `LVL_WALK_ID_W;
  localparam RETRY = 4;  // retry buffer entries
  localparam RETRY_W = 2;

  function automatic flush_hit;
    input flush_valid;
    input [TID_W-1:0] flush_tid;
    input [ROB_W-1:0] flush_rob;
    input [TID_W-1:0] tid;
    input [ROB_W-1:0] rob;
    begin
      flush_hit = flush_valid && (tid == flush_tid) && `LVL_ROB_YOUNGER_EQ(rob, flush_rob);
    end
  endfunction

  // A walk that fills the DTLB in the SA0 cycle of a lookup still lets that
  // lookup miss, so an insert also compares the previous cycle's wakes.
  reg [3:0] wk_prev_valid_reg;
  reg [4*KIND_W-1:0] wk_prev_kind_reg;
  reg [4*WID_W-1:0] wk_prev_id_reg;

  function automatic walk_done;
    input any;
    input [WALK_W-1:0] walk_id;
    input [7:0] ev_valid;
    input [8*KIND_W-1:0] ev_kind;
    input [8*WID_W-1:0] ev_id;
    integer e;
    begin
      walk_done = 1'b0;
      for (e = 0; e < 8; e = e + 1) begin
        if (ev_valid[e] && ev_kind[e*KIND_W+:KIND_W] == `LVL_WAKE_WALK &&
            (any || ev_id[e*WID_W+:WID_W] == {{(WID_W - WALK_W) {1'b0}}, walk_id}))
          walk_done = 1'b1;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      wk_prev_valid_reg <= 4'b0000;
    end else begin
      wk_prev_valid_reg <= s_wk_valid;
    end
  end

  always @(posedge clk) begin
    wk_prev_kind_reg <= s_wk_kind;
    wk_prev_id_reg   <= s_wk_id;
  end

  wire [7:0] wk_now_valid = {4'b0000, s_wk_valid};
  wire [7:0] wk_both_valid = {wk_prev_valid_reg, s_wk_valid};
  wire [8*KIND_W-1:0] wk_both_kind = {wk_prev_kind_reg, s_wk_kind};
  wire [8*WID_W-1:0] wk_both_id = {wk_prev_id_reg, s_wk_id};

  // ROB AND WRAP OF EVERY SQ ENTRY

  // Written at dispatch. The ROB ID lets a flush drop a store in flight
  // before its SQ entry is given out again.
  reg [SQ_ENTRIES*ROB_W-1:0] ent_rob_reg;
  reg [SQ_ENTRIES-1:0] ent_wrap_reg;

  integer e;
  integer k;
  integer std_e;
  integer sa0_e;
  always @(posedge clk) begin
    for (e = 0; e < SQ_ENTRIES; e = e + 1) begin
      for (k = 0; k < `LVL_DISP_W; k = k + 1) begin
        if (s_disp_valid[k] && (s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE ||
                                s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_SC ||
                                s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_AMO ||
                                s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_FENCE) &&
            s_alloc_sq_id[k*ID_W+:ID_W] == e[ID_W-1:0]) begin
          ent_rob_reg[e*ROB_W+:ROB_W] <= s_disp_rob[k*ROB_W+:ROB_W];
          ent_wrap_reg[e] <= s_alloc_sq_tail[k*POS_W+POS_W-1];
        end
      end
    end
  end

  // STORE DATA

  // A flushed store's data write needs no kill. Its entry is free from the
  // cycle after the flush and is not valid again before the write is done.
  reg std_ready_reg;
  reg [POS_W-1:0] std_wake_pos_reg;
  reg std_wrap;

  always @(*) begin
    std_wrap = 1'b0;
    for (std_e = 0; std_e < SQ_ENTRIES; std_e = std_e + 1) begin
      if (s_std_sq_id == std_e[ID_W-1:0]) std_wrap = ent_wrap_reg[std_e];
    end
  end

  assign m_std_ready = std_ready_reg && !rst;
  wire std_take = s_std_valid && m_std_ready;

  always @(posedge clk) begin
    if (rst) begin
      std_ready_reg <= 1'b1;
      m_sdw_valid   <= 1'b0;
    end else begin
      std_ready_reg <= 1'b1;
      m_sdw_valid   <= std_take;
    end
  end

  always @(posedge clk) begin
    m_sdw_sq_id <= s_std_sq_id;
    m_sdw_data <= s_std_data;
    std_wake_pos_reg <= {std_wrap, s_std_sq_id};
  end

  // SA0

  // Part 1 of a split store follows its part 0 in the next cycle
  reg p1_valid_reg;
  reg [ID_W-1:0] p1_sq_id_reg;
  reg [XLEN-1:0] p1_base_reg;
  reg [2:0] p1_offset_reg;

  // Retry issue, picked from the buffer in the previous cycle
  reg rt_valid_reg;
  reg [ID_W-1:0] rt_sq_id_reg;
  reg [XLEN-1:0] rt_va_reg;
  reg [2:0] rt_offset_reg;
  reg rt_part_reg;

  reg sta_ready_reg;
  assign m_sta_ready = sta_ready_reg && !rst;
  wire sta_take = s_sta_valid && m_sta_ready;

  wire sa0_valid = p1_valid_reg || rt_valid_reg || sta_take;
  wire [ID_W-1:0] sa0_sq_id = p1_valid_reg ? p1_sq_id_reg : rt_valid_reg ? rt_sq_id_reg : s_sta_sq_id;
  wire sa0_part = p1_valid_reg || (rt_valid_reg && rt_part_reg);
  wire [XLEN-1:0] agu_base = p1_valid_reg ? p1_base_reg : rt_valid_reg ? rt_va_reg : s_sta_base;
  wire [`LVL_OFF_W-1:0] agu_offset = p1_valid_reg ? 12'd8 : rt_valid_reg ? 12'd0 : s_sta_offset;
  wire [XLEN-1:0] sa0_va = agu_base + {{(XLEN - `LVL_OFF_W) {agu_offset[`LVL_OFF_W-1]}}, agu_offset};
  wire [2:0] sa0_offset = p1_valid_reg ? p1_offset_reg : rt_valid_reg ? rt_offset_reg : sa0_va[2:0];

  assign m_sqe_sq_id = sa0_sq_id;
  reg [ROB_W-1:0] sa0_rob;
  always @(*) begin
    sa0_rob = {ROB_W{1'b0}};
    for (sa0_e = 0; sa0_e < SQ_ENTRIES; sa0_e = sa0_e + 1) begin
      if (sa0_sq_id == sa0_e[ID_W-1:0]) sa0_rob = ent_rob_reg[sa0_e*ROB_W+:ROB_W];
    end
  end
  wire sa0_atomic = (s_sqe_op == `LVL_OP_AMO) || (s_sqe_op == `LVL_OP_SC);

  wire [MASK_W-1:0] mask_lo;
  wire [MASK_W-1:0] mask_hi;
  wire sa0_cross;
  wire sa0_unaligned;
  // The store side uses only the masks of the shared split logic
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XLEN-1:0] unused_merge;
  /* verilator lint_on UNUSEDSIGNAL */

  lvl_misalign u_misalign (
      .s_req_offset   (sa0_offset),
      .s_req_size     (s_sqe_size),
      .m_req_mask_lo  (mask_lo),
      .m_req_mask_hi  (mask_hi),
      .m_req_cross    (sa0_cross),
      .m_req_unaligned(sa0_unaligned),
      .s_mrg_offset   (3'd0),
      .s_mrg_size     (`LVL_SIZE_D),
      .s_mrg_unsigned (1'b1),
      .s_mrg_lo       ({XLEN{1'b0}}),
      .s_mrg_hi       ({XLEN{1'b0}}),
      .m_mrg_data     (unused_merge)
  );

  wire sa0_misaligned = sa0_atomic && sa0_unaligned;
  wire sa0_split = !sa0_atomic && sa0_cross;
  wire sa0_last = sa0_part || !sa0_split;
  wire [MASK_W-1:0] sa0_mask = sa0_part ? mask_hi : mask_lo;
  wire sa0_alive = sa0_valid && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, s_sqe_tid, sa0_rob
  );

  assign m_tlbq_valid = sa0_valid && !sa0_misaligned;
  assign m_tlbq_tid = s_sqe_tid;
  assign m_tlbq_base = agu_base;
  assign m_tlbq_offset = agu_offset;

  // SA1

  reg sa1_valid_reg;
  reg sa1_req_reg;
  reg sa1_drop_reg;  // part 1 whose part 0 did not translate
  reg [ID_W-1:0] sa1_sq_id_reg;
  reg [TID_W-1:0] sa1_tid_reg;
  reg [ROB_W-1:0] sa1_rob_reg;
  reg [POS_W-1:0] sa1_pos_reg;
  reg [`LVL_PCH_W-1:0] sa1_pch_reg;
  reg sa1_atomic_reg;
  reg sa1_part_reg;
  reg sa1_split_reg;
  reg sa1_last_reg;
  reg sa1_misaligned_reg;
  reg [XLEN-1:0] sa1_va_reg;
  reg [2:0] sa1_offset_reg;
  reg [MASK_W-1:0] sa1_mask_reg;

  wire sa1_alive = sa1_valid_reg && !sa1_drop_reg && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, sa1_tid_reg, sa1_rob_reg
  );
  wire sa1_miss = !sa1_misaligned_reg && (s_tlbr_miss || !s_tlbr_hit);
  wire p1_drop;

  always @(posedge clk) begin
    if (rst) begin
      sa1_valid_reg <= 1'b0;
      sa1_req_reg   <= 1'b0;
      sa1_drop_reg  <= 1'b0;
    end else begin
      sa1_valid_reg <= sa0_alive;
      sa1_req_reg   <= m_tlbq_valid;
      sa1_drop_reg  <= p1_valid_reg && p1_drop;
    end
  end

  always @(posedge clk) begin
    sa1_sq_id_reg      <= sa0_sq_id;
    sa1_tid_reg        <= s_sqe_tid;
    sa1_rob_reg        <= sa0_rob;
    sa1_pos_reg        <= s_sqe_pos;
    sa1_pch_reg        <= s_sqe_pch;
    sa1_atomic_reg     <= sa0_atomic;
    sa1_part_reg       <= sa0_part;
    sa1_split_reg      <= sa0_split;
    sa1_last_reg       <= sa0_last;
    sa1_misaligned_reg <= sa0_misaligned;
    sa1_va_reg         <= sa0_va;
    sa1_offset_reg     <= sa0_offset;
    sa1_mask_reg       <= sa0_mask;
  end

  assign m_tlbq_va = sa1_va_reg;
  assign m_tlbq_store = 1'b1;
  assign m_tlbq_kill = sa1_req_reg && !sa1_alive;

  // MMIO REGIONS
  wire [1:0] region_hit;
  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_region
      wire [PA_W-1:0] base = s_csr_mmio_base[r*PA_W+:PA_W];
      wire [PA_W-1:0] mask = s_csr_mmio_mask[r*PA_W+:PA_W];
      assign region_hit[r] = s_csr_mmio_en[r] && ~|((s_tlbr_pa ^ base) & mask);
    end
  endgenerate
  wire sa1_mmio = |region_hit;

  // EXCEPTIONS
  // An MMIO store is one uncached write of one word, so a split store and
  // an AMO or SC to an MMIO region take an access fault.
  reg sa1_exc;
  reg [`LVL_EXC_W-1:0] sa1_cause;
  always @(*) begin
    sa1_exc   = 1'b1;
    sa1_cause = `LVL_EXC_ST_ACCESS;
    if (sa1_misaligned_reg) begin
      sa1_cause = `LVL_EXC_ST_MISALIGN;
    end else if (s_tlbr_pf) begin
      sa1_cause = `LVL_EXC_ST_PAGE;
    end else if (s_tlbr_af) begin
      sa1_cause = `LVL_EXC_ST_ACCESS;
    end else if (sa1_mmio && (sa1_atomic_reg || sa1_split_reg)) begin
      sa1_cause = `LVL_EXC_ST_ACCESS;
    end else begin
      sa1_exc = 1'b0;
    end
  end

  assign p1_drop = sa1_valid_reg && !sa1_part_reg && sa1_split_reg && (sa1_miss || sa1_exc);

  // SA2

  reg sa2_valid_reg;
  reg [ID_W-1:0] sa2_sq_id_reg;
  reg [TID_W-1:0] sa2_tid_reg;
  reg [ROB_W-1:0] sa2_rob_reg;
  reg [POS_W-1:0] sa2_pos_reg;
  reg [`LVL_PCH_W-1:0] sa2_pch_reg;
  reg sa2_part_reg;
  reg sa2_last_reg;
  reg [XLEN-1:0] sa2_va_reg;
  reg [MASK_W-1:0] sa2_mask_reg;
  reg [`LVL_WORD_W-1:0] sa2_word_reg;
  reg sa2_mmio_reg;
  reg sa2_exc_reg;
  reg [`LVL_EXC_W-1:0] sa2_cause_reg;

  always @(posedge clk) begin
    if (rst) begin
      sa2_valid_reg <= 1'b0;
    end else begin
      sa2_valid_reg <= sa1_alive && !sa1_miss;
    end
  end

  // A part 0 that faults ends the store, so it is its last part
  always @(posedge clk) begin
    sa2_sq_id_reg <= sa1_sq_id_reg;
    sa2_tid_reg   <= sa1_tid_reg;
    sa2_rob_reg   <= sa1_rob_reg;
    sa2_pos_reg   <= sa1_pos_reg;
    sa2_pch_reg   <= sa1_pch_reg;
    sa2_part_reg  <= sa1_part_reg;
    sa2_last_reg  <= sa1_last_reg || sa1_exc;
    sa2_va_reg    <= sa1_va_reg;
    sa2_mask_reg  <= sa1_mask_reg;
    sa2_word_reg  <= s_tlbr_pa[PA_W-1:3];
    sa2_mmio_reg  <= sa1_mmio;
    sa2_exc_reg   <= sa1_exc;
    sa2_cause_reg <= sa1_cause;
  end

  wire sa2_alive = sa2_valid_reg && !flush_hit(
      s_flush_valid, s_flush_tid, s_flush_rob, sa2_tid_reg, sa2_rob_reg
  );
  wire sa2_clean = sa2_alive && !sa2_exc_reg && !sa2_mmio_reg;

  assign m_saw_valid = sa2_alive;
  assign m_saw_sq_id = sa2_sq_id_reg;
  assign m_saw_part = sa2_part_reg;
  assign m_saw_word = sa2_word_reg;
  assign m_saw_mask = sa2_mask_reg;
  assign m_saw_mmio = sa2_mmio_reg;
  assign m_saw_exc = sa2_exc_reg;
  assign m_saw_cause = sa2_cause_reg;
  assign m_saw_tval = sa2_va_reg;
  assign m_saw_last = sa2_last_reg;

  assign m_chk_valid = sa2_clean;
  assign m_chk_tid = sa2_tid_reg;
  assign m_chk_sq_pos = sa2_pos_reg;
  assign m_chk_word = sa2_word_reg;
  assign m_chk_mask = sa2_mask_reg;
  assign m_chk_pch = sa2_pch_reg;

  // OWNERSHIP PREFETCH
  // Consecutive stores to one line send one prefetch
  reg pf_last_valid_reg;
  reg [`LVL_LINE_W-1:0] pf_last_line_reg;
  wire [`LVL_LINE_W-1:0] sa2_line = sa2_word_reg[`LVL_WORD_W-1:3];

  assign m_pf_valid = sa2_clean && !(pf_last_valid_reg && pf_last_line_reg == sa2_line);
  assign m_pf_line  = sa2_line;

  always @(posedge clk) begin
    if (rst) begin
      pf_last_valid_reg <= 1'b0;
    end else if (sa2_clean) begin
      pf_last_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sa2_clean) pf_last_line_reg <= sa2_line;
  end

  // WAKE EVENTS
  assign m_wk_valid = {sa2_alive && sa2_last_reg, m_sdw_valid};
  assign m_wk_kind = {`LVL_WAKE_ST_ADDR, `LVL_WAKE_ST_DATA};
  assign m_wk_id = {sa2_pos_reg, std_wake_pos_reg};
  assign m_wk_err = 2'b00;

  // RETRY BUFFER

  reg [RETRY-1:0] rb_valid_reg;
  reg [RETRY-1:0] rb_ready_reg;
  reg [RETRY-1:0] rb_any_reg;
  reg [RETRY*WALK_W-1:0] rb_walk_reg;
  reg [RETRY*ID_W-1:0] rb_sq_id_reg;
  reg [RETRY*TID_W-1:0] rb_tid_reg;
  reg [RETRY*ROB_W-1:0] rb_rob_reg;
  reg [RETRY*XLEN-1:0] rb_va_reg;
  reg [RETRY*3-1:0] rb_offset_reg;
  reg [RETRY-1:0] rb_part_reg;

  wire rb_insert = sa1_alive && sa1_miss;
  wire insert_ready = walk_done(
      s_tlbr_mq_full, s_tlbr_walk_id, wk_both_valid, wk_both_kind, wk_both_id
  );

  // Free slot for the insert
  reg [RETRY_W-1:0] free_slot;
  integer f;
  always @(*) begin
    free_slot = {RETRY_W{1'b0}};
    for (f = RETRY - 1; f >= 0; f = f - 1) begin
      if (!rb_valid_reg[f]) free_slot = f[RETRY_W-1:0];
    end
  end

  // Per-entry state after this cycle's wakes and flush
  reg [RETRY-1:0] rb_live;
  reg [RETRY-1:0] rb_woken;
  integer i;
  always @(*) begin
    for (i = 0; i < RETRY; i = i + 1) begin
      rb_live[i] = rb_valid_reg[i] && !flush_hit(
        s_flush_valid,
        s_flush_tid,
        s_flush_rob,
        rb_tid_reg[i*TID_W+:TID_W],
        rb_rob_reg[i*ROB_W+:ROB_W]
      );
      rb_woken[i] = rb_ready_reg[i] || walk_done(rb_any_reg[i], rb_walk_reg[i*WALK_W+:WALK_W],
                                                 wk_now_valid, wk_both_kind, wk_both_id);
    end
  end

  // Lowest ready entry goes next
  reg pick_valid;
  reg [RETRY_W-1:0] pick_slot;
  integer q;
  always @(*) begin
    pick_valid = 1'b0;
    pick_slot  = {RETRY_W{1'b0}};
    for (q = RETRY - 1; q >= 0; q = q - 1) begin
      if (rb_live[q] && rb_ready_reg[q]) begin
        pick_valid = 1'b1;
        pick_slot  = q[RETRY_W-1:0];
      end
    end
  end

  // Part 1 of a split store in SA0 takes the next cycle first
  wire p1_next = sa0_alive && sa0_split && !sa0_part;
  wire rt_next = pick_valid && !p1_next;

  reg [RETRY-1:0] rb_valid_next;
  integer n;
  always @(*) begin
    rb_valid_next = rb_live;
    if (rt_next) rb_valid_next[pick_slot] = 1'b0;
    if (rb_insert) rb_valid_next[free_slot] = 1'b1;
  end

  // Every store now in SA0 may still miss, so the port opens only while the
  // buffer keeps room for that store and for one more.
  reg [2:0] rb_count_next;
  always @(*) begin
    rb_count_next = 3'd0;
    for (n = 0; n < RETRY; n = n + 1) rb_count_next = rb_count_next + {2'b00, rb_valid_next[n]};
  end
  wire sta_ready_next = !p1_next && !rt_next && (rb_count_next + {2'b00, sa0_valid} < 3'd4);

  always @(posedge clk) begin
    if (rst) begin
      rb_valid_reg  <= {RETRY{1'b0}};
      rb_ready_reg  <= {RETRY{1'b0}};
      p1_valid_reg  <= 1'b0;
      rt_valid_reg  <= 1'b0;
      sta_ready_reg <= 1'b1;
    end else begin
      rb_valid_reg <= rb_valid_next;
      rb_ready_reg <= rb_woken;
      if (rb_insert) rb_ready_reg[free_slot] <= insert_ready;
      p1_valid_reg  <= p1_next;
      rt_valid_reg  <= rt_next;
      sta_ready_reg <= sta_ready_next;
    end
  end

  always @(posedge clk) begin
    if (rb_insert) begin
      rb_any_reg[free_slot] <= s_tlbr_mq_full;
      rb_walk_reg[free_slot*WALK_W+:WALK_W] <= s_tlbr_walk_id;
      rb_sq_id_reg[free_slot*ID_W+:ID_W] <= sa1_sq_id_reg;
      rb_tid_reg[free_slot*TID_W+:TID_W] <= sa1_tid_reg;
      rb_rob_reg[free_slot*ROB_W+:ROB_W] <= sa1_rob_reg;
      rb_va_reg[free_slot*XLEN+:XLEN] <= sa1_va_reg;
      rb_offset_reg[free_slot*3+:3] <= sa1_offset_reg;
      rb_part_reg[free_slot] <= sa1_part_reg;
    end
    p1_sq_id_reg  <= sa0_sq_id;
    p1_base_reg   <= {sa0_va[XLEN-1:3], 3'b000};
    p1_offset_reg <= sa0_offset;
    rt_sq_id_reg  <= rb_sq_id_reg[pick_slot*ID_W+:ID_W];
    rt_va_reg     <= rb_va_reg[pick_slot*XLEN+:XLEN];
    rt_offset_reg <= rb_offset_reg[pick_slot*3+:3];
    rt_part_reg   <= rb_part_reg[pick_slot];
  end

endmodule
