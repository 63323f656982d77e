// Load queue requests to other units: squash, predictor training, MSHR wait and MMIO load.
`include "lvl_defs.vh"

module lvl_lq_requests #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input clk,
    input rst,

    // ENTRY STATE
    input [ LQ_ENTRIES*LQ_ENTRIES-1:0] s_older,
    input [ LQ_ENTRIES*LQ_ENTRIES-1:0] s_older_same,
    input [            LQ_ENTRIES-1:0] s_cand,
    input [            LQ_ENTRIES-1:0] s_chk_cand,
    input [            LQ_ENTRIES-1:0] s_full_wait,
    input [LQ_ENTRIES*`LVL_LINE_W-1:0] s_full_line,
    input [            LQ_ENTRIES-1:0] s_turn_ready,
    input [ LQ_ENTRIES*`LVL_TID_W-1:0] s_tid,
    input [ LQ_ENTRIES*`LVL_ROB_W-1:0] s_rob,
    input [ LQ_ENTRIES*`LVL_PCH_W-1:0] s_pch,
    input [LQ_ENTRIES*`LVL_WORD_W-1:0] s_word,
    input [  LQ_ENTRIES*`LVL_XLEN-1:0] s_va,
    input [LQ_ENTRIES*`LVL_SIZE_W-1:0] s_size,
    input [            LQ_ENTRIES-1:0] s_unsigned,

    // MSHR GRANT
    input                    s_mg_valid,
    input [`LVL_LQ_ID_W-1:0] s_mg_lq_id,

    // STORE-ADDRESS CHECK AND FLUSH
    input [`LVL_TID_W-1:0] s_chk_tid,
    input [`LVL_PCH_W-1:0] s_chk_pch,
    input                  s_flush_valid,
    input [`LVL_TID_W-1:0] s_flush_tid,
    input [`LVL_ROB_W-1:0] s_flush_rob,

    // SQUASH REQUESTS
    output [           THREADS-1:0] m_squash_pending,
    output [           THREADS-1:0] m_squash_valid,
    output [THREADS*`LVL_ROB_W-1:0] m_squash_rob,

    // PREDICTOR TRAINING
    output                  m_train_valid,
    output [`LVL_TID_W-1:0] m_train_tid,
    output [`LVL_PCH_W-1:0] m_train_ld_pch,
    output [`LVL_PCH_W-1:0] m_train_st_pch,

    // MSHR WAIT
    output                    m_mw_valid,
    output [`LVL_LQ_ID_W-1:0] m_mw_lq_id,
    output [ `LVL_LINE_W-1:0] m_mw_line,
    output [  `LVL_SET_W-1:0] m_mw_set,

    // MMIO LOAD
    output                    m_mm_valid,
    output [`LVL_LQ_ID_W-1:0] m_mm_lq_id,
    output [  `LVL_TID_W-1:0] m_mm_tid,
    output [  `LVL_ROB_W-1:0] m_mm_rob,
    output [   `LVL_PA_W-1:0] m_mm_pa,
    output [   `LVL_XLEN-1:0] m_mm_va,
    output [ `LVL_SIZE_W-1:0] m_mm_size,
    output                    m_mm_unsigned,
    input                     s_mm_ready,
    output [  LQ_ENTRIES-1:0] m_mm_start
);

  localparam N = LQ_ENTRIES;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam SIZE_W = `LVL_SIZE_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam XLEN = `LVL_XLEN;
  localparam SET_W = `LVL_SET_W;

  localparam FULL_W = LINE_W + LQ_ID_W;
  localparam MM_W = 1 + SIZE_W + WORD_W + TID_W;

  integer i;
  integer t;

  // FIELD SELECTS
  generate
    if (1) begin : g_rob_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = ROB_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_pch_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = PCH_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_full_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = FULL_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_mm_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = MM_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_va_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = XLEN;
      `include "lvl_select.vh"
    end
    if (1) begin : g_id_select
      localparam SELECT_WAYS = N;
      localparam SELECT_WIDTH = LQ_ID_W;
      `include "lvl_select.vh"
    end
  endgenerate

  wire [N*FULL_W-1:0] full_fields;
  wire [N*MM_W-1:0] mm_fields;
  wire [N*LQ_ID_W-1:0] ids;

  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_fields
      wire [LQ_ID_W-1:0] id = e;

      assign ids[e*LQ_ID_W+:LQ_ID_W] = id;
      assign full_fields[e*FULL_W+:FULL_W] = {s_full_line[e*LINE_W+:LINE_W], id};
      assign mm_fields[e*MM_W+:MM_W] = {
        s_unsigned[e], s_size[e*SIZE_W+:SIZE_W], s_word[e*WORD_W+:WORD_W], s_tid[e*TID_W+:TID_W]
      };
    end
  endgenerate

  // SQUASH REQUEST STATE
  reg [      THREADS-1:0] squash_valid_reg;
  reg [THREADS*ROB_W-1:0] squash_rob_reg;
  reg [      THREADS-1:0] squash_pending;

  always @* begin
    for (t = 0; t < THREADS; t = t + 1) begin
      squash_pending[t] = squash_valid_reg[t] && !(s_flush_valid && s_flush_tid == t[TID_W-1:0] &&
      `LVL_ROB_YOUNGER_EQ(squash_rob_reg[t*ROB_W+:ROB_W], s_flush_rob)
      );
    end
  end

  // SQUASH SELECTION
  // Store checks and snoops are compared in their own cycle and the request
  // is registered, so it is visible in the next cycle, before any load that
  // had not returned data at the event can return it. This compare and
  // selection is the longest path of the unit.
  reg [N-1:0] squash_sel;
  reg [N-1:0] train_sel;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      squash_sel[i] = s_cand[i] && !(|(s_older_same[i*N+:N] & s_cand));
      train_sel[i]  = s_chk_cand[i] && !(|(s_older[i*N+:N] & s_chk_cand));
    end
  end

  reg [            N-1:0] squash_thread;
  reg [      THREADS-1:0] squash_hit;
  reg [THREADS*ROB_W-1:0] squash_new_rob;

  always @* begin
    for (t = 0; t < THREADS; t = t + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        squash_thread[i] = squash_sel[i] && s_tid[i*TID_W+:TID_W] == t[TID_W-1:0];
      end
      squash_hit[t] = |squash_thread;
      squash_new_rob[t*ROB_W+:ROB_W] = g_rob_select.select_onehot(squash_thread, s_rob);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      squash_valid_reg <= {THREADS{1'b0}};
      squash_rob_reg   <= {THREADS * ROB_W{1'b0}};
    end else begin
      squash_valid_reg <= squash_pending | squash_hit;
      for (t = 0; t < THREADS; t = t + 1) begin
        if (squash_hit[t]) squash_rob_reg[t*ROB_W+:ROB_W] <= squash_new_rob[t*ROB_W+:ROB_W];
      end
    end
  end

  // PREDICTOR TRAINING
  reg             train_valid_reg;
  reg [TID_W-1:0] train_tid_reg;
  reg [PCH_W-1:0] train_ld_pch_reg;
  reg [PCH_W-1:0] train_st_pch_reg;

  always @(posedge clk) begin
    if (rst) begin
      train_valid_reg <= 1'b0;
      train_tid_reg <= {TID_W{1'b0}};
      train_ld_pch_reg <= {PCH_W{1'b0}};
      train_st_pch_reg <= {PCH_W{1'b0}};
    end else begin
      train_valid_reg <= |train_sel;
      if (|train_sel) begin
        train_tid_reg <= s_chk_tid;
        train_st_pch_reg <= s_chk_pch;
      end
      // The load's PC hash is taken every cycle, because the predictor
      // reads it only with the valid bit and the enable was on the check's
      // critical path.
      train_ld_pch_reg <= g_pch_select.select_onehot(train_sel, s_pch);
    end
  end

  // MSHR WAIT
  // The oldest waiting entry is picked twice, with and without the entry
  // that the miss unit grants in this cycle. The grant's valid bit arrives
  // late, so it only chooses between the two picks at the register.
  reg [N-1:0] granted;
  reg [N-1:0] kept_wait;
  reg [N-1:0] full_sel;
  reg [N-1:0] kept_sel;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      granted[i] = s_mg_lq_id == i[LQ_ID_W-1:0];
    end
    kept_wait = s_full_wait & ~granted;
    for (i = 0; i < N; i = i + 1) begin
      full_sel[i] = s_full_wait[i] && !(|(s_older[i*N+:N] & s_full_wait));
      kept_sel[i] = kept_wait[i] && !(|(s_older[i*N+:N] & kept_wait));
    end
  end

  reg               mw_valid_reg;
  reg [LQ_ID_W-1:0] mw_lq_id_reg;
  reg [ LINE_W-1:0] mw_line_reg;
  reg [LQ_ID_W-1:0] full_id;
  reg [ LINE_W-1:0] full_line;
  reg [LQ_ID_W-1:0] kept_id;
  reg [ LINE_W-1:0] kept_line;

  always @* begin
    {full_line, full_id} = g_full_select.select_onehot(full_sel, full_fields);
    {kept_line, kept_id} = g_full_select.select_onehot(kept_sel, full_fields);
  end

  always @(posedge clk) begin
    if (rst) begin
      mw_valid_reg <= 1'b0;
      mw_lq_id_reg <= {LQ_ID_W{1'b0}};
      mw_line_reg  <= {LINE_W{1'b0}};
    end else if (s_mg_valid) begin
      mw_valid_reg <= |kept_sel;
      mw_lq_id_reg <= kept_id;
      mw_line_reg  <= kept_line;
    end else begin
      mw_valid_reg <= |full_sel;
      mw_lq_id_reg <= full_id;
      mw_line_reg  <= full_line;
    end
  end

  // MMIO OFFER
  reg mm_valid_reg;
  reg [LQ_ID_W-1:0] mm_lq_id_reg;
  reg [TID_W-1:0] mm_tid_reg;
  reg [ROB_W-1:0] mm_rob_reg;
  reg [WORD_W-1:0] mm_word_reg;
  reg [2:0] mm_offset_reg;
  reg [XLEN-1:0] mm_va_reg;
  reg [SIZE_W-1:0] mm_size_reg;
  reg mm_unsigned_reg;
  reg [LQ_ID_W-1:0] mm_id;
  reg [TID_W-1:0] mm_tid;
  reg [ROB_W-1:0] mm_rob;
  reg [WORD_W-1:0] mm_word;
  reg [XLEN-1:0] mm_va;
  reg [SIZE_W-1:0] mm_size;
  reg mm_unsigned;

  wire mm_found = |s_turn_ready;
  wire mm_kill = s_flush_valid && s_flush_tid == mm_tid_reg &&
  `LVL_ROB_YOUNGER_EQ(mm_rob_reg, s_flush_rob)
  ;
  wire mm_fire = mm_valid_reg && !mm_kill && s_mm_ready;

  // The lowest ready entry wins. x & (~x + 1) keeps only its bit, so the
  // fields are AND-OR selects rather than a priority chain over the queue.
  wire [N-1:0] mm_first = s_turn_ready & (~s_turn_ready + {{(N - 1) {1'b0}}, 1'b1});

  always @* begin
    {mm_unsigned, mm_size, mm_word, mm_tid} = g_mm_select.select_onehot(mm_first, mm_fields);
    mm_va = g_va_select.select_onehot(mm_first, s_va);
    mm_rob = g_rob_select.select_onehot(mm_first, s_rob);
    mm_id = g_id_select.select_onehot(mm_first, ids);
  end

  always @(posedge clk) begin
    if (rst) begin
      mm_valid_reg <= 1'b0;
      mm_lq_id_reg <= {LQ_ID_W{1'b0}};
      mm_tid_reg <= {TID_W{1'b0}};
      mm_rob_reg <= {ROB_W{1'b0}};
      mm_word_reg <= {WORD_W{1'b0}};
      mm_offset_reg <= 3'd0;
      mm_va_reg <= {XLEN{1'b0}};
      mm_size_reg <= {SIZE_W{1'b0}};
      mm_unsigned_reg <= 1'b0;
    end else if (mm_valid_reg) begin
      if (mm_fire || mm_kill) mm_valid_reg <= 1'b0;
    end else begin
      // The fields load whenever the offer is empty, so the wide OR of the
      // ready entries drives only the valid bit.
      mm_valid_reg <= mm_found;
      mm_lq_id_reg <= mm_id;
      mm_tid_reg <= mm_tid;
      mm_rob_reg <= mm_rob;
      mm_word_reg <= mm_word;
      mm_offset_reg <= mm_va[2:0];
      mm_va_reg <= mm_va;
      mm_size_reg <= mm_size;
      mm_unsigned_reg <= mm_unsigned;
    end
  end

  generate
    for (e = 0; e < N; e = e + 1) begin : g_start
      assign m_mm_start[e] = mm_fire && mm_lq_id_reg == e;
    end
  endgenerate

  // OUTPUTS
  assign m_squash_pending = squash_pending;
  assign m_squash_valid = squash_valid_reg;
  assign m_squash_rob = squash_rob_reg;

  assign m_train_valid = train_valid_reg;
  assign m_train_tid = train_tid_reg;
  assign m_train_ld_pch = train_ld_pch_reg;
  assign m_train_st_pch = train_st_pch_reg;

  assign m_mw_valid = mw_valid_reg;
  assign m_mw_lq_id = mw_lq_id_reg;
  assign m_mw_line = mw_line_reg;
  assign m_mw_set = mw_line_reg[SET_W-1:0];

  assign m_mm_valid = mm_valid_reg && !mm_kill;
  assign m_mm_lq_id = mm_lq_id_reg;
  assign m_mm_tid = mm_tid_reg;
  assign m_mm_rob = mm_rob_reg;
  assign m_mm_pa = {mm_word_reg, mm_offset_reg};
  assign m_mm_va = mm_va_reg;
  assign m_mm_size = mm_size_reg;
  assign m_mm_unsigned = mm_unsigned_reg;

endmodule
