// One load queue entry: its state, its waits and its event compares.
`include "lvl_defs.vh"

module lvl_lq_entry #(
    parameter THREADS = 4,
    parameter INDEX   = 0
) (
    input clk,
    input rst,

    // DISPATCH
    input [                3:0] s_disp_valid,
    input [     `LVL_TID_W-1:0] s_disp_tid,
    input [    4*`LVL_OP_W-1:0] s_disp_op,
    input [  4*`LVL_SIZE_W-1:0] s_disp_size,
    input [                3:0] s_disp_unsigned,
    input [   4*`LVL_ROB_W-1:0] s_disp_rob,
    input [   4*`LVL_PCH_W-1:0] s_disp_pch,
    input [ 4*`LVL_LQ_ID_W-1:0] s_alloc_lq_id,
    input [4*`LVL_SQ_POS_W-1:0] s_alloc_sq_tail,

    // PREDICTION, CYCLE AFTER DISPATCH
    input                     s_pred_write,
    input                     s_pred_valid,
    input [`LVL_SQ_POS_W-1:0] s_pred_pos,

    // LS1 ADDRESS WRITE
    input [               1:0] s_lqw_valid,
    input [2*`LVL_LQ_ID_W-1:0] s_lqw_lq_id,
    input [               1:0] s_lqw_part,
    input [ 2*`LVL_WORD_W-1:0] s_lqw_word,
    input [ 2*`LVL_MASK_W-1:0] s_lqw_mask,
    input [   2*`LVL_XLEN-1:0] s_lqw_va,

    // LS3 STATUS UPDATE
    input [                 1:0] s_lqu_valid,
    input [  2*`LVL_LQ_ID_W-1:0] s_lqu_lq_id,
    input [   2*`LVL_WAIT_W-1:0] s_lqu_wait,
    input [2*`LVL_WAKE_ID_W-1:0] s_lqu_wait_id,
    input [                 1:0] s_lqu_fwd_valid,
    input [ 2*`LVL_SQ_POS_W-1:0] s_lqu_fwd_pos,
    input [                 1:0] s_lqu_fwd_only,
    input [                 1:0] s_lqu_exc,
    input [                 1:0] s_lqu_trained,
    input                        s_lqu_watch_valid,  // pipe 0 only
    input [  `LVL_WAKE_ID_W-1:0] s_lqu_watch_id,

    // STORE-ADDRESS CHECK
    input                     s_chk_valid,
    input [   `LVL_TID_W-1:0] s_chk_tid,
    input [`LVL_SQ_POS_W-1:0] s_chk_sq_pos,
    input [  `LVL_WORD_W-1:0] s_chk_word,
    input [  `LVL_MASK_W-1:0] s_chk_mask,

    // SNOOP
    input [              2:0] s_snp_valid,
    input [3*`LVL_LINE_W-1:0] s_snp_line,
    input [ 3*`LVL_TID_W-1:0] s_snp_tid,
    input [              2:0] s_snp_all,

    // WAKE
    input [                 3:0] s_wk_valid,
    input [   4*`LVL_WAKE_W-1:0] s_wk_kind,
    input [4*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input [                 3:0] s_wk_err,
    input [      `LVL_END_W-1:0] s_ras_end,

    // COMMIT AND FLUSH
    input                      s_commit_valid,
    input [    `LVL_TID_W-1:0] s_commit_tid,
    input [               3:0] s_commit_lq_valid,
    input [4*`LVL_LQ_ID_W-1:0] s_commit_lq_id,
    input                      s_flush_valid,
    input [    `LVL_TID_W-1:0] s_flush_tid,
    input [    `LVL_ROB_W-1:0] s_flush_rob,
    input                      s_started_valid,
    input [    `LVL_TID_W-1:0] s_started_tid,
    input [    `LVL_ROB_W-1:0] s_started_rob,
    input                      s_ares_valid,
    input [    `LVL_TID_W-1:0] s_ares_tid,
    input [    `LVL_ROB_W-1:0] s_ares_rob,

    // STORE QUEUE POINTERS AND TURN
    input [THREADS*`LVL_SQ_POS_W-1:0] s_sq_head,
    input [THREADS*`LVL_SQ_POS_W-1:0] s_sq_tail,
    input [              THREADS-1:0] s_sq_moved,    // partition moved while empty
    input [              THREADS-1:0] s_turn_valid,
    input [   THREADS*`LVL_ROB_W-1:0] s_turn_rob,

    // CENTRAL DECISIONS
    input                          s_pick,
    input                          s_older_unperf,
    input [           THREADS-1:0] s_squash_pending,
    input [THREADS*`LVL_ROB_W-1:0] s_squash_rob,
    input                          s_mg_valid,
    input [      `LVL_LQ_ID_W-1:0] s_mg_lq_id,
    input [    `LVL_MSHR_ID_W-1:0] s_mg_mshr_id,
    input                          s_mm_start,

    // STATE TO THE CENTRE
    output                     m_valid,
    output [   `LVL_TID_W-1:0] m_tid,
    output [   `LVL_ROB_W-1:0] m_rob,
    output [    `LVL_OP_W-1:0] m_op,
    output [  `LVL_SIZE_W-1:0] m_size,
    output                     m_unsigned,
    output [`LVL_SQ_POS_W-1:0] m_sq_tail,
    output                     m_pred_valid,
    output [`LVL_SQ_POS_W-1:0] m_pred_pos,
    output [   `LVL_PCH_W-1:0] m_pch,
    output [              1:0] m_err,     // failed fill of part 0, part 1
    output                     m_trained,
    output [    `LVL_XLEN-1:0] m_va,
    output [  `LVL_WORD_W-1:0] m_word,
    output                     m_ready,
    output                     m_pair,
    output                     m_unperf,
    output                     m_cand,
    output                     m_chk_cand,
    output                     m_full_wait,
    output [  `LVL_LINE_W-1:0] m_full_line,
    output                     m_turn_ready,
    output                     m_miss_wait,
    output                     m_free
);

  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam WAIT_W = `LVL_WAIT_W;
  localparam WID_W = `LVL_WAKE_ID_W;
  localparam WAKE_W = `LVL_WAKE_W;
  localparam OP_W = `LVL_OP_W;
  localparam SIZE_W = `LVL_SIZE_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam XLEN = `LVL_XLEN;
  localparam MSHR_ID_W = `LVL_MSHR_ID_W;

  // PIPE WAIT CODES
  // The entry keeps one more bit than a pipe reports, for its own codes.
  localparam STATE_W = WAIT_W + 1;
  localparam [STATE_W-1:0] WAIT_NONE = {1'b0, `LVL_WAIT_NONE};
  localparam [STATE_W-1:0] WAIT_TLB = {1'b0, `LVL_WAIT_TLB};
  localparam [STATE_W-1:0] WAIT_TLB_ANY = {1'b0, `LVL_WAIT_TLB_ANY};
  localparam [STATE_W-1:0] WAIT_MISS = {1'b0, `LVL_WAIT_MISS};
  localparam [STATE_W-1:0] WAIT_MSHR_FULL = {1'b0, `LVL_WAIT_MSHR_FULL};
  localparam [STATE_W-1:0] WAIT_ST_DATA = {1'b0, `LVL_WAIT_ST_DATA};
  localparam [STATE_W-1:0] WAIT_ST_DRAIN = {1'b0, `LVL_WAIT_ST_DRAIN};
  localparam [STATE_W-1:0] WAIT_ST_ADDR = {1'b0, `LVL_WAIT_ST_ADDR};
  localparam [STATE_W-1:0] WAIT_TURN = {1'b0, `LVL_WAIT_TURN};
  localparam [STATE_W-1:0] WAIT_WB = {1'b0, `LVL_WAIT_WB};
  localparam [STATE_W-1:0] WAIT_PAIR = {1'b0, `LVL_WAIT_PAIR};
  localparam [STATE_W-1:0] WAIT_MAINT = {1'b0, `LVL_WAIT_MAINT};
  localparam [STATE_W-1:0] WAIT_REPAIR = {1'b0, `LVL_WAIT_REPAIR};
  localparam [STATE_W-1:0] WAIT_DONE = {1'b0, `LVL_WAIT_DONE};

  // Wait codes that only the LQ uses
  localparam [STATE_W-1:0] WAIT_ISSUE = 5'd16;  // dispatched, core issue pending
  localparam [STATE_W-1:0] WAIT_FLIGHT = 5'd17;  // in a load pipe
  localparam [STATE_W-1:0] WAIT_COMMIT = 5'd18;  // AMO, SC or started MMIO load

  localparam [LQ_ID_W-1:0] MY_ID = INDEX;

  // SQ position a strictly older than b, one wrap bit above the index
  function pos_older;
    input [POS_W-1:0] a;
    input [POS_W-1:0] b;
    begin
      if (a[POS_W-1] == b[POS_W-1]) pos_older = a[POS_W-2:0] < b[POS_W-2:0];
      else pos_older = a[POS_W-2:0] >= b[POS_W-2:0];
    end
  endfunction

  function automatic [THREADS-1:0] thread_bit;
    input [TID_W-1:0] id;
    integer k;
    begin
      thread_bit = {THREADS{1'b0}};
      for (k = 0; k < THREADS; k = k + 1) thread_bit[k] = (id == k[TID_W-1:0]);
    end
  endfunction

  // ENTRY STATE
  reg                     valid_reg;
  reg     [    TID_W-1:0] tid_reg;
  reg     [  THREADS-1:0] thread_reg;  // tid_reg, one-hot
  reg     [    ROB_W-1:0] rob_reg;
  reg     [     OP_W-1:0] op_reg;
  reg     [   SIZE_W-1:0] size_reg;
  reg                     unsigned_reg;
  reg     [    POS_W-1:0] sq_tail_reg;
  reg                     pred_valid_reg;
  reg     [    POS_W-1:0] pred_pos_reg;
  reg     [    PCH_W-1:0] pch_reg;
  reg                     amo_reg;  // AMO or SC, never issued to a load pipe
  reg                     result_reg;  // AMO, SC or MMIO result taken for the core
  reg                     split_reg;
  reg     [          1:0] err_reg;
  reg                     trained_reg;  // trained its thread's prefetcher
  reg                     exc_reg;
  reg                     started_reg;
  reg     [  STATE_W-1:0] wait_reg;
  reg     [    WID_W-1:0] wait_id_reg;
  reg     [          1:0] watch_valid_reg;  // part 1, part 0
  reg     [MSHR_ID_W-1:0] watch_mshr0_reg;
  reg     [MSHR_ID_W-1:0] watch_mshr1_reg;
  reg     [     XLEN-1:0] va_reg;
  reg     [          1:0] pa_valid_reg;
  reg     [   WORD_W-1:0] word0_reg;
  reg     [   WORD_W-1:0] word1_reg;
  reg     [   MASK_W-1:0] mask0_reg;
  reg     [   MASK_W-1:0] mask1_reg;
  reg     [          1:0] fwd_valid_reg;
  reg     [    POS_W-1:0] fwd_pos0_reg;
  reg     [    POS_W-1:0] fwd_pos1_reg;

  integer                 s;
  integer                 t;

  // DISPATCH SLOT DECODE
  reg                     alloc_hit;
  reg     [    TID_W-1:0] alloc_tid;
  reg     [    ROB_W-1:0] alloc_rob;
  reg     [     OP_W-1:0] alloc_op;
  reg     [   SIZE_W-1:0] alloc_size;
  reg                     alloc_unsigned;
  reg     [    POS_W-1:0] alloc_sq_tail;
  reg     [    PCH_W-1:0] alloc_pch;
  reg     [     OP_W-1:0] slot_op;

  // FIELD SELECTS
  localparam SLOT_W = PCH_W + POS_W + 1 + SIZE_W + OP_W + ROB_W;
  localparam VIEW_W = ROB_W + 1 + ROB_W + 1 + 1 + POS_W + POS_W;

  generate
    if (1) begin : g_slot_select
      localparam SELECT_WAYS = 4;
      localparam SELECT_WIDTH = SLOT_W;
      `include "lvl_select.vh"
    end
    if (1) begin : g_thread_select
      localparam SELECT_WAYS = THREADS;
      localparam SELECT_WIDTH = VIEW_W;
      `include "lvl_select.vh"
    end
  endgenerate

  // The allocator gives an entry to at most one slot of a group, so the
  // fields are merged by an AND-OR select rather than a priority chain, which
  // keeps the dispatch path to the entry registers short.
  reg [         3:0] slot_hit;
  reg [4*SLOT_W-1:0] slot_fields;

  always @* begin
    alloc_tid = s_disp_tid;
    for (s = 0; s < 4; s = s + 1) begin
      slot_op = s_disp_op[s*OP_W+:OP_W];
      slot_hit[s] = 1'b0;
      if (s_disp_valid[s] && s_alloc_lq_id[s*LQ_ID_W+:LQ_ID_W] == MY_ID &&
          (slot_op == `LVL_OP_LOAD || slot_op == `LVL_OP_LR ||
           slot_op == `LVL_OP_SC || slot_op == `LVL_OP_AMO)) begin
        slot_hit[s] = 1'b1;
      end
      slot_fields[s*SLOT_W+:SLOT_W] = {
        s_disp_pch[s*PCH_W+:PCH_W],
        s_alloc_sq_tail[s*POS_W+:POS_W],
        s_disp_unsigned[s],
        s_disp_size[s*SIZE_W+:SIZE_W],
        slot_op,
        s_disp_rob[s*ROB_W+:ROB_W]
      };
    end
    {alloc_pch, alloc_sq_tail, alloc_unsigned, alloc_size, alloc_op, alloc_rob} =
        g_slot_select.select_onehot(slot_hit, slot_fields);
    alloc_hit = |slot_hit;
  end

  // THREAD VIEWS
  // thread_reg is one-hot, so the views are AND-OR selects
  reg [         POS_W-1:0] head;
  reg [         POS_W-1:0] tail;
  reg                      moved;
  reg                      turn_valid;
  reg [         ROB_W-1:0] turn_rob;
  reg                      pending;
  reg [         ROB_W-1:0] pending_rob;
  reg [THREADS*VIEW_W-1:0] thread_fields;

  always @* begin
    for (t = 0; t < THREADS; t = t + 1) begin
      thread_fields[t*VIEW_W+:VIEW_W] = {
        s_squash_rob[t*ROB_W+:ROB_W],
        s_squash_pending[t],
        s_turn_rob[t*ROB_W+:ROB_W],
        s_turn_valid[t],
        s_sq_moved[t],
        s_sq_tail[t*POS_W+:POS_W],
        s_sq_head[t*POS_W+:POS_W]
      };
    end
    {pending_rob, pending, turn_rob, turn_valid, moved, tail, head} =
        g_thread_select.select_onehot(thread_reg, thread_fields);
  end

  // COMMIT AND FLUSH
  reg commit_hit;

  always @* begin
    commit_hit = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      if (s_commit_valid && |(thread_reg & thread_bit(
              s_commit_tid
          )) && s_commit_lq_valid[s] && s_commit_lq_id[s*LQ_ID_W+:LQ_ID_W] == MY_ID)
        commit_hit = 1'b1;
    end
  end

  wire started_now = s_started_valid && |(thread_reg & thread_bit(
      s_started_tid
  )) && s_started_rob == rob_reg;
  wire result_now = wait_reg == WAIT_COMMIT && s_ares_valid && |(thread_reg & thread_bit(
      s_ares_tid
  )) && s_ares_rob == rob_reg;
  wire flush_kill = valid_reg && s_flush_valid && |(thread_reg & thread_bit(
      s_flush_tid
  )) &&
  `LVL_ROB_YOUNGER_EQ(rob_reg, s_flush_rob)
  && !started_reg && !started_now;
  wire free = valid_reg && (commit_hit || flush_kill);

  // PIPE WRITES
  wire lqw_hit0 = s_lqw_valid[0] && s_lqw_lq_id[0+:LQ_ID_W] == MY_ID;
  wire lqw_hit1 = s_lqw_valid[1] && s_lqw_lq_id[LQ_ID_W+:LQ_ID_W] == MY_ID;
  wire lqu_hit0 = s_lqu_valid[0] && s_lqu_lq_id[0+:LQ_ID_W] == MY_ID;
  wire lqu_hit1 = s_lqu_valid[1] && s_lqu_lq_id[LQ_ID_W+:LQ_ID_W] == MY_ID;
  wire fwd_only_hit0 = s_lqu_fwd_only[0] && s_lqu_lq_id[0+:LQ_ID_W] == MY_ID;
  wire fwd_only_hit1 = s_lqu_fwd_only[1] && s_lqu_lq_id[LQ_ID_W+:LQ_ID_W] == MY_ID;
  wire lqu_hit = lqu_hit0 || lqu_hit1;

  wire [WAIT_W-1:0] lqu_wait = lqu_hit0 ? s_lqu_wait[0+:WAIT_W] : s_lqu_wait[WAIT_W+:WAIT_W];
  wire [WID_W-1:0] lqu_wait_id = lqu_hit0 ? s_lqu_wait_id[0+:WID_W] : s_lqu_wait_id[WID_W+:WID_W];
  wire lqu_exc = lqu_hit0 ? s_lqu_exc[0] : s_lqu_exc[1];
  wire lqu_trained = (lqu_hit0 && s_lqu_trained[0]) || (lqu_hit1 && s_lqu_trained[1]);

  // WAKE MATCH
  // The wait being recorded by a pipe this cycle is compared as well, so an
  // event that coincides with LS3 is not lost. The stored wait and the wait
  // of each pipe are matched apart, and the pipe's hit picks the result last,
  // because the pipe's wait arrives late.
  // A miss wait's ID holds the MSHR ID and, in bit MSHR_ID_W, the part.
  // An MSHR_FULL wait's ID names the part in bit 0.
  wire full_part = wait_id_reg[0];

  // Ends of one wait this cycle: {wake, failed fill}
  function automatic [1:0] wait_end;
    input [STATE_W-1:0] code;
    input [WID_W-1:0] id;
    input from_pipe;  // an MSHR_FULL wait from a pipe ends by a grant
    input [3:0] valid;
    input [4*WAKE_W-1:0] kinds;
    input [4*WID_W-1:0] ids;
    input [3:0] errs;
    input [`LVL_END_W-1:0] ras_end;
    input [POS_W-1:0] sq_head;
    input [POS_W-1:0] sq_tail;
    reg [WAKE_W-1:0] event_kind;
    reg [WID_W-1:0] event_id;
    reg walk_any, walk_hit, fill_hit, fill_bad, free_any, data_hit, addr_hit, ack_hit;
    reg event_wake, end_wake, drain_wake;
    integer k;
    begin
      walk_any = 1'b0;
      walk_hit = 1'b0;
      fill_hit = 1'b0;
      fill_bad = 1'b0;
      free_any = 1'b0;
      data_hit = 1'b0;
      addr_hit = 1'b0;
      ack_hit  = 1'b0;
      for (k = 0; k < 4; k = k + 1) begin
        event_kind = kinds[k*WAKE_W+:WAKE_W];
        event_id = ids[k*WID_W+:WID_W];
        if (valid[k]) begin
          if (event_kind == `LVL_WAKE_WALK) walk_any = 1'b1;
          if (event_kind == `LVL_WAKE_WALK && event_id == id) walk_hit = 1'b1;
          if (event_kind == `LVL_WAKE_FILL &&
              event_id == {{(WID_W - MSHR_ID_W) {1'b0}}, id[MSHR_ID_W-1:0]}) begin
            fill_hit = 1'b1;
            fill_bad = fill_bad | errs[k];
          end
          if (event_kind == `LVL_WAKE_MSHR_FREE) free_any = 1'b1;
          if (event_kind == `LVL_WAKE_ST_DATA && event_id == id) data_hit = 1'b1;
          if (event_kind == `LVL_WAKE_ST_ADDR && event_id == id) addr_hit = 1'b1;
          if (event_kind == `LVL_WAKE_PUT_ACK && event_id == id) ack_hit = 1'b1;
        end
      end

      // kind select
      event_wake = 1'b0;
      case (code)
        WAIT_TLB: event_wake = walk_hit;
        WAIT_TLB_ANY: event_wake = walk_any;
        WAIT_MISS: event_wake = fill_hit;
        WAIT_MSHR_FULL: event_wake = free_any && from_pipe;
        WAIT_ST_DATA: event_wake = data_hit;
        WAIT_ST_ADDR: event_wake = addr_hit;
        WAIT_WB: event_wake = ack_hit;
        default: ;
      endcase

      // end of a maintenance group or tag repair
      end_wake = (code == WAIT_MAINT && ras_end[`LVL_END_MAINT]) ||
          (code == WAIT_REPAIR && ras_end[`LVL_END_REPAIR]);

      // A store-position wait also ends once the head has passed that
      // position, or the partition is empty, which covers a repartition of
      // the thread.
      drain_wake = (code == WAIT_ST_DATA || code == WAIT_ST_DRAIN || code == WAIT_ST_ADDR) &&
          (pos_older(id[POS_W-1:0], sq_head) || sq_head == sq_tail);

      wait_end = {event_wake || end_wake || drain_wake, code == WAIT_MISS && fill_bad};
    end
  endfunction

  wire [1:0] stored_end = wait_end(
      wait_reg, wait_id_reg, 1'b0, s_wk_valid, s_wk_kind, s_wk_id, s_wk_err, s_ras_end, head, tail
  );
  wire [1:0] pipe0_end = wait_end(
      {1'b0, s_lqu_wait[0+:WAIT_W]}, s_lqu_wait_id[0+:WID_W], 1'b1,
      s_wk_valid, s_wk_kind, s_wk_id, s_wk_err, s_ras_end, head, tail
  );
  wire [1:0] pipe1_end = wait_end(
      {1'b0, s_lqu_wait[WAIT_W+:WAIT_W]}, s_lqu_wait_id[WID_W+:WID_W], 1'b1,
      s_wk_valid, s_wk_kind, s_wk_id, s_wk_err, s_ras_end, head, tail
  );

  // failed fill by part
  wire [1:0] stored_fill_err = {2{stored_end[0]}} &
      {wait_id_reg[MSHR_ID_W], !wait_id_reg[MSHR_ID_W]};
  wire [1:0] pipe0_fill_err = {2{pipe0_end[0]}} &
      {s_lqu_wait_id[MSHR_ID_W], !s_lqu_wait_id[MSHR_ID_W]};
  wire [1:0] pipe1_fill_err = {2{pipe1_end[0]}} &
      {s_lqu_wait_id[WID_W+MSHR_ID_W], !s_lqu_wait_id[WID_W+MSHR_ID_W]};

  wire pipe1_only = lqu_hit1 && !lqu_hit0;
  wire [1:0] fill_err_set = (lqu_hit0 ? pipe0_fill_err : 2'b00) |
      (pipe1_only ? pipe1_fill_err : 2'b00) | (lqu_hit ? 2'b00 : stored_fill_err);

  // The fill events are matched here against the miss watches as well, both
  // stored parts and the watch being written.
  reg [1:0] watch_fill;
  reg [1:0] watch_fill_err;
  reg new_end;
  reg new_err;
  reg [WAKE_W-1:0] kind;
  reg [WID_W-1:0] wid;
  reg mshr_fill;

  always @* begin
    watch_fill = 2'b00;
    watch_fill_err = 2'b00;
    new_end = 1'b0;
    new_err = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      kind = s_wk_kind[s*WAKE_W+:WAKE_W];
      wid  = s_wk_id[s*WID_W+:WID_W];
      mshr_fill = s_wk_valid[s] && kind == `LVL_WAKE_FILL &&
          wid[WID_W-1:MSHR_ID_W] == {(WID_W - MSHR_ID_W) {1'b0}};
      if (mshr_fill && wid[MSHR_ID_W-1:0] == watch_mshr0_reg) begin
        watch_fill[0] = 1'b1;
        watch_fill_err[0] = watch_fill_err[0] | s_wk_err[s];
      end
      if (mshr_fill && wid[MSHR_ID_W-1:0] == watch_mshr1_reg) begin
        watch_fill[1] = 1'b1;
        watch_fill_err[1] = watch_fill_err[1] | s_wk_err[s];
      end
      if (mshr_fill && wid[MSHR_ID_W-1:0] == s_lqu_watch_id[MSHR_ID_W-1:0]) begin
        new_end = 1'b1;
        new_err = new_err | s_wk_err[s];
      end
    end
  end

  // MISS WATCH
  // A pair records one wait, and the miss of its other part is watched here,
  // one watch per part, so that a later pass that names the other part cannot
  // drop a pending one. Only pipe 0 decides a pair and writes a watch. A watch
  // being written is compared with the events of its own cycle by logic that
  // uses no entry state.
  wire watch_write = lqu_hit0 && s_lqu_watch_valid;
  wire watch_part = s_lqu_watch_id[MSHR_ID_W];
  wire [1:0] watch_set = {watch_write && watch_part, watch_write && !watch_part};
  wire [1:0] watch_end = watch_valid_reg & watch_fill;

  // FAILED FILLS
  wire [1:0] err_set = fill_err_set |
      (watch_end & watch_fill_err) | (watch_set & {2{new_end && new_err}});

  // ADDRESS COMPARES
  wire [LINE_W-1:0] line0 = word0_reg[WORD_W-1:3];
  wire [LINE_W-1:0] line1 = word1_reg[WORD_W-1:3];
  wire is_load = !amo_reg;
  wire done = wait_reg == WAIT_DONE;

  reg snoop_hit;

  always @* begin
    snoop_hit = 1'b0;
    for (s = 0; s < 3; s = s + 1) begin
      if (s_snp_valid[s] && (s_snp_all[s] || !(|(thread_reg & thread_bit(
              s_snp_tid[s*TID_W+:TID_W]
          )))) && ((pa_valid_reg[0] && line0 == s_snp_line[s*LINE_W+:LINE_W]) ||
                   (pa_valid_reg[1] && line1 == s_snp_line[s*LINE_W+:LINE_W])))
        snoop_hit = 1'b1;
    end
  end

  // A part violates when it overlaps the store and its data came from the
  // cache or from a store older than the checked one.
  wire chk_part0 = pa_valid_reg[0] && word0_reg == s_chk_word && |(mask0_reg & s_chk_mask) &&
      (!fwd_valid_reg[0] || pos_older(
      fwd_pos0_reg, s_chk_sq_pos
  ));
  wire chk_part1 = pa_valid_reg[1] && word1_reg == s_chk_word && |(mask1_reg & s_chk_mask) &&
      (!fwd_valid_reg[1] || pos_older(
      fwd_pos1_reg, s_chk_sq_pos
  ));
  wire chk_hit = s_chk_valid && valid_reg && is_load && done && !exc_reg &&
      |(thread_reg & thread_bit(
      s_chk_tid
  )) && pos_older(
      s_chk_sq_pos, sq_tail_reg
  ) && (chk_part0 || chk_part1);

  wire snoop_squash = valid_reg && is_load && done && !exc_reg && snoop_hit && s_older_unperf;

  wire older_than_pending = !pending || !`LVL_ROB_YOUNGER_EQ(rob_reg, pending_rob);

  // WAIT STATE
  wire waiting = (wait_reg >= WAIT_TLB && wait_reg <= WAIT_WB) ||
      wait_reg == WAIT_MAINT || wait_reg == WAIT_REPAIR;
  wire snoop_reexec = waiting && wait_reg != WAIT_TURN && snoop_hit;
  wire wake = (lqu_hit0 && pipe0_end[1]) || (pipe1_only && pipe1_end[1]) ||
      (!lqu_hit && stored_end[1] && waiting && wait_reg != WAIT_TURN);
  wire mg_hit = s_mg_valid && s_mg_lq_id == MY_ID && wait_reg == WAIT_MSHR_FULL;

  reg [STATE_W-1:0] wait_next;
  reg [WID_W-1:0] wait_id_next;

  always @* begin
    wait_next = wait_reg;
    wait_id_next = wait_id_reg;
    if (s_pick) wait_next = WAIT_FLIGHT;
    if ((lqw_hit0 || lqw_hit1) && wait_reg == WAIT_ISSUE) wait_next = WAIT_FLIGHT;
    if (lqu_hit) begin
      wait_next = {1'b0, lqu_wait};
      wait_id_next = lqu_wait_id;
    end
    if (mg_hit) begin
      wait_next = WAIT_MISS;
      wait_id_next = {{(WID_W - MSHR_ID_W - 1) {1'b0}}, full_part, s_mg_mshr_id};
    end
    if (s_mm_start) wait_next = WAIT_COMMIT;
    if (wake || (snoop_reexec && !lqu_hit)) wait_next = WAIT_NONE;
  end

  // REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= 1'b0;
      wait_reg <= WAIT_ISSUE;
      wait_id_reg <= {WID_W{1'b0}};
      watch_valid_reg <= 2'b00;
      tid_reg <= {TID_W{1'b0}};
      thread_reg <= thread_bit({TID_W{1'b0}});
      rob_reg <= {ROB_W{1'b0}};
      amo_reg <= 1'b0;
      result_reg <= 1'b0;
      split_reg <= 1'b0;
      err_reg <= 2'b00;
      trained_reg <= 1'b0;
      exc_reg <= 1'b0;
      started_reg <= 1'b0;
      pred_valid_reg <= 1'b0;
      pa_valid_reg <= 2'b00;
      fwd_valid_reg <= 2'b00;
      sq_tail_reg <= {POS_W{1'b0}};
    end else if (alloc_hit) begin
      valid_reg <= 1'b1;
      wait_reg <= (alloc_op == `LVL_OP_AMO || alloc_op == `LVL_OP_SC) ? WAIT_COMMIT : WAIT_ISSUE;
      wait_id_reg <= {WID_W{1'b0}};
      watch_valid_reg <= 2'b00;
      tid_reg <= alloc_tid;
      thread_reg <= thread_bit(alloc_tid);
      rob_reg <= alloc_rob;
      amo_reg <= alloc_op == `LVL_OP_AMO || alloc_op == `LVL_OP_SC;
      result_reg <= 1'b0;
      split_reg <= 1'b0;
      err_reg <= 2'b00;
      trained_reg <= 1'b0;
      exc_reg <= 1'b0;
      started_reg <= 1'b0;
      pred_valid_reg <= 1'b0;
      pa_valid_reg <= 2'b00;
      fwd_valid_reg <= 2'b00;
      sq_tail_reg <= alloc_sq_tail;
    end else if (free) begin
      valid_reg <= 1'b0;
      wait_reg <= WAIT_ISSUE;
      watch_valid_reg <= 2'b00;
      started_reg <= 1'b0;
      trained_reg <= 1'b0;
    end else if (valid_reg) begin
      wait_reg <= wait_next;
      wait_id_reg <= wait_id_next;
      watch_valid_reg <= (watch_valid_reg & ~watch_end & ~watch_set) |
          (watch_set & {2{!new_end}});
      if (s_pred_write) begin
        pred_valid_reg <= s_pred_valid;
      end
      if (lqu_hit && lqu_wait == `LVL_WAIT_PAIR) split_reg <= 1'b1;
      if (lqu_hit) exc_reg <= lqu_exc;
      if (lqu_trained) trained_reg <= 1'b1;
      err_reg <= err_reg | err_set;
      if (s_mm_start || started_now) started_reg <= 1'b1;
      if (result_now) result_reg <= 1'b1;
      if (lqw_hit0) pa_valid_reg[s_lqw_part[0]] <= |s_lqw_mask[0+:MASK_W];
      if (lqw_hit1) pa_valid_reg[s_lqw_part[1]] <= |s_lqw_mask[MASK_W+:MASK_W];
      if (lqu_hit0 || lqu_hit1)
        fwd_valid_reg[0] <= lqu_hit0 ? s_lqu_fwd_valid[0] : s_lqu_fwd_valid[1];
      if (fwd_only_hit0 || fwd_only_hit1)
        fwd_valid_reg[1] <= fwd_only_hit1 ? s_lqu_fwd_valid[1] : s_lqu_fwd_valid[0];
      if (moved) sq_tail_reg <= tail;
    end
  end

  // Payload fields are written without reset, and only read while valid
  always @(posedge clk) begin
    if (alloc_hit) begin
      op_reg <= alloc_op;
      size_reg <= alloc_size;
      unsigned_reg <= alloc_unsigned;
      pch_reg <= alloc_pch;
    end
    if (s_pred_write) pred_pos_reg <= s_pred_pos;
    if (watch_set[0]) watch_mshr0_reg <= s_lqu_watch_id[MSHR_ID_W-1:0];
    if (watch_set[1]) watch_mshr1_reg <= s_lqu_watch_id[MSHR_ID_W-1:0];
    if (lqw_hit0) begin
      if (s_lqw_part[0]) begin
        word1_reg <= s_lqw_word[0+:WORD_W];
        mask1_reg <= s_lqw_mask[0+:MASK_W];
      end else begin
        word0_reg <= s_lqw_word[0+:WORD_W];
        mask0_reg <= s_lqw_mask[0+:MASK_W];
        va_reg <= s_lqw_va[0+:XLEN];
      end
    end
    if (lqw_hit1) begin
      if (s_lqw_part[1]) begin
        word1_reg <= s_lqw_word[WORD_W+:WORD_W];
        mask1_reg <= s_lqw_mask[MASK_W+:MASK_W];
      end else begin
        word0_reg <= s_lqw_word[WORD_W+:WORD_W];
        mask0_reg <= s_lqw_mask[MASK_W+:MASK_W];
        va_reg <= s_lqw_va[XLEN+:XLEN];
      end
    end
    if (lqu_hit0 || lqu_hit1)
      fwd_pos0_reg <= lqu_hit0 ? s_lqu_fwd_pos[0+:POS_W] : s_lqu_fwd_pos[POS_W+:POS_W];
    if (fwd_only_hit0 || fwd_only_hit1)
      fwd_pos1_reg <= fwd_only_hit1 ? s_lqu_fwd_pos[POS_W+:POS_W] : s_lqu_fwd_pos[0+:POS_W];
  end

  // OUTPUTS
  wire ready_state = wait_reg == WAIT_NONE || wait_reg == WAIT_PAIR;

  assign m_valid = valid_reg;
  assign m_tid = tid_reg;
  assign m_rob = rob_reg;
  assign m_op = op_reg;
  assign m_size = size_reg;
  assign m_unsigned = unsigned_reg;
  assign m_sq_tail = sq_tail_reg;
  assign m_pred_valid = pred_valid_reg;
  assign m_pred_pos = pred_pos_reg;
  assign m_pch = pch_reg;
  assign m_err = err_reg;
  assign m_trained = trained_reg;
  assign m_va = va_reg;
  assign m_word = word0_reg;
  assign m_ready = valid_reg && ready_state && !flush_kill;
  assign m_pair = split_reg || wait_reg == WAIT_PAIR;
  // An AMO, SC or started MMIO load counts as an unperformed older load
  // until its result is taken for the core, because its access completes
  // somewhere in between. A snoop in that cycle still raises its squash with
  // the result, and a later one must not, because the core may then commit
  // the younger loads.
  assign m_unperf = valid_reg && (wait_reg == WAIT_COMMIT ? !result_reg : !done);
  assign m_cand = (chk_hit || snoop_squash) && !free && older_than_pending;
  assign m_chk_cand = chk_hit;
  // The grant of this cycle is not applied here. The requests take the
  // entry out of the MSHR wait pick themselves, because the grant arrives late.
  assign m_full_wait = valid_reg && wait_reg == WAIT_MSHR_FULL && !free;
  assign m_full_line = full_part ? line1 : line0;
  assign m_turn_ready = valid_reg && wait_reg == WAIT_TURN && !flush_kill && turn_valid &&
      turn_rob == rob_reg && head == sq_tail_reg;
  assign m_miss_wait = valid_reg && (wait_reg == WAIT_MISS || wait_reg == WAIT_MSHR_FULL);
  assign m_free = free;

endmodule
