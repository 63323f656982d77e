// Store queue pointers: partition restarts, dispatch positions, flush, commit and free counts.
`include "lvl_defs.vh"

module lvl_sq_ptr #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // dispatch
    input wire [          `LVL_DISP_W-1:0] s_disp_valid,
    input wire [           `LVL_TID_W-1:0] s_disp_tid,
    input wire [`LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,

    // partitions, padded to every thread number
    input wire [(1<<`LVL_TID_W)*`LVL_SQ_ID_W-1:0] s_part_base,
    input wire [           (1<<`LVL_TID_W)*7-1:0] s_part_size,
    input wire [                     THREADS-1:0] s_part_upd,

    // commit and flush
    input wire                       s_commit_valid,
    input wire [     `LVL_TID_W-1:0] s_commit_tid,
    input wire [`LVL_DISP_CNT_W-1:0] s_commit_sq_count,
    input wire                       s_flush_valid,
    input wire [     `LVL_TID_W-1:0] s_flush_tid,
    input wire [     `LVL_ROB_W-1:0] s_flush_rob,

    // entry state
    input wire [           SQ_ENTRIES-1:0] s_ent_valid,
    input wire [           SQ_ENTRIES-1:0] s_ent_wrap,
    input wire [           SQ_ENTRIES-1:0] s_ent_committed,
    input wire [           SQ_ENTRIES-1:0] s_ent_started,
    input wire [SQ_ENTRIES*`LVL_TID_W-1:0] s_ent_tid,
    input wire [SQ_ENTRIES*`LVL_ROB_W-1:0] s_ent_rob,

    // drain
    input wire [THREADS*`LVL_SQ_POS_W-1:0] s_head,
    input wire [              THREADS-1:0] s_ahead_set, // an AMO or SC left before its commit

    // pointers and queue updates
    output wire [                  THREADS-1:0] m_part_reset,
    output reg  [    THREADS*`LVL_SQ_POS_W-1:0] m_tail,
    output reg  [    THREADS*`LVL_SQ_POS_W-1:0] m_tail_raw,    // tail flops, ahead of a restart
    output reg  [              `LVL_DISP_W-1:0] m_disp_sq,
    output reg  [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] m_disp_pos,
    output reg  [               SQ_ENTRIES-1:0] m_flush_kill,
    output reg  [               SQ_ENTRIES-1:0] m_commit_set,
    output reg  [                THREADS*7-1:0] m_part_free
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam TIDS = 1 << `LVL_TID_W;
  localparam TPAD = TIDS - THREADS;

  // ---------------------------------------------------------------------------
  // POSITION ARITHMETIC
  // ---------------------------------------------------------------------------
  function [POS_W-1:0] pos_add;
    input [POS_W-1:0] pos;
    input [6:0] count;
    input [ID_W-1:0] base;
    input [6:0] size;
    reg [7:0] offset;
    begin
      offset = {2'b00, pos[ID_W-1:0]} - {2'b00, base} + {1'b0, count};
      if (offset >= {1'b0, size})
        pos_add = {~pos[ID_W], pos[ID_W-1:0] + count[ID_W-1:0] - size[ID_W-1:0]};
      else pos_add = {pos[ID_W], pos[ID_W-1:0] + count[ID_W-1:0]};
    end
  endfunction

  function [POS_W-1:0] pos_sub;
    input [POS_W-1:0] pos;
    input [6:0] count;
    input [ID_W-1:0] base;
    input [6:0] size;
    reg [7:0] offset;
    // The wrapped index is below 64, so its upper bits are always zero.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [7:0] wrapped;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      offset  = {2'b00, pos[ID_W-1:0]} - {2'b00, base};
      wrapped = {2'b00, pos[ID_W-1:0]} + {1'b0, size} - {1'b0, count};
      if (offset < {1'b0, count}) pos_sub = {~pos[ID_W], wrapped[ID_W-1:0]};
      else pos_sub = {pos[ID_W], pos[ID_W-1:0] - count[ID_W-1:0]};
    end
  endfunction

  function [6:0] occupancy;
    input [POS_W-1:0] head;
    input [POS_W-1:0] tail;
    input [6:0] size;
    begin
      if (head[ID_W] == tail[ID_W]) occupancy = {1'b0, tail[ID_W-1:0]} - {1'b0, head[ID_W-1:0]};
      else occupancy = size - ({1'b0, head[ID_W-1:0]} - {1'b0, tail[ID_W-1:0]});
    end
  endfunction

  integer e;
  integer k;
  integer t;

  // ---------------------------------------------------------------------------
  // PARTITIONS
  // ---------------------------------------------------------------------------
  // Pointers of a thread restart at its base in the first cycle after reset and in the cycle
  // a new range arrives, so the allocator never sees a stale tail.
  reg init_reg;
  assign m_part_reset = s_part_upd | {THREADS{init_reg}};

  always @(posedge clk) begin
    if (rst) init_reg <= 1'b1;
    else init_reg <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  reg [THREADS*POS_W-1:0] tail_reg;
  reg [THREADS*POS_W-1:0] commit_reg;
  reg [THREADS*POS_W-1:0] tail_cur;
  reg [THREADS*POS_W-1:0] commit_cur;
  reg [      THREADS-1:0] ahead_reg;  // an AMO or SC left before its commit
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      tail_cur[t*POS_W+:POS_W] = m_part_reset[t] ? {1'b0, s_part_base[t*ID_W+:ID_W]} :
                                                   tail_reg[t*POS_W+:POS_W];
      commit_cur[t*POS_W+:POS_W] = m_part_reset[t] ? {1'b0, s_part_base[t*ID_W+:ID_W]} :
                                                     commit_reg[t*POS_W+:POS_W];
    end
  end

  // Pointers read by thread number, padded like the partitions
  wire [TIDS*POS_W-1:0] tail_rd = {{(TPAD * POS_W) {1'b0}}, tail_cur};
  wire [TIDS*POS_W-1:0] commit_rd = {{(TPAD * POS_W) {1'b0}}, commit_cur};
  wire [      TIDS-1:0] ahead_rd = {{TPAD{1'b0}}, ahead_reg};

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  reg  [           2:0] disp_count;
  reg  [     POS_W-1:0] disp_tail;
  reg  [      ID_W-1:0] disp_base;
  reg  [           6:0] disp_size;
  always @(*) begin
    disp_tail  = tail_rd[s_disp_tid*POS_W+:POS_W];
    disp_base  = s_part_base[s_disp_tid*ID_W+:ID_W];
    disp_size  = s_part_size[s_disp_tid*7+:7];
    disp_count = 3'd0;
    m_disp_pos = {`LVL_DISP_W * POS_W{1'b0}};
    for (k = 0; k < `LVL_DISP_W; k = k + 1) begin
      m_disp_sq[k] = s_disp_valid[k] &&
                     ((s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE) ||
                      (s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_SC) ||
                      (s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_AMO) ||
                      (s_disp_op[k*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_FENCE));
      m_disp_pos[k*POS_W+:POS_W] = pos_add(disp_tail, {4'd0, disp_count}, disp_base, disp_size);
      if (m_disp_sq[k]) disp_count = disp_count + 3'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // FLUSH
  // ---------------------------------------------------------------------------
  reg [6:0] flush_count;
  always @(*) begin
    flush_count = 7'd0;
    for (e = 0; e < N; e = e + 1) begin
      m_flush_kill[e] = s_flush_valid && s_ent_valid[e] && !s_ent_committed[e] && !s_ent_started[e] &&
                        (s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W] == s_flush_tid) &&
                        `LVL_ROB_YOUNGER_EQ(
          s_ent_rob[e*`LVL_ROB_W+:`LVL_ROB_W], s_flush_rob);
      flush_count = flush_count + {6'd0, m_flush_kill[e]};
    end
  end

  // ---------------------------------------------------------------------------
  // COMMIT
  // ---------------------------------------------------------------------------
  reg [      2:0] commit_count;
  reg [POS_W-1:0] commit_pos;
  reg [POS_W-1:0] commit_at;
  always @(*) begin
    m_commit_set = {N{1'b0}};
    commit_count = 3'd0;
    commit_pos   = commit_rd[s_commit_tid*POS_W+:POS_W];
    if (s_commit_valid && (s_commit_sq_count != 3'd0))
      commit_count = s_commit_sq_count - {2'b00, ahead_rd[s_commit_tid]};
    for (k = 0; k < `LVL_DISP_W; k = k + 1) begin
      commit_at = pos_add(commit_pos, k[6:0], s_part_base[s_commit_tid*ID_W+:ID_W],
                          s_part_size[s_commit_tid*7+:7]);
      for (e = 0; e < N; e = e + 1) begin
        if (k < commit_count && commit_at[ID_W-1:0] == e[ID_W-1:0] &&
            s_ent_wrap[e] == commit_at[ID_W])
          m_commit_set[e] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // POINTER UPDATE
  // ---------------------------------------------------------------------------
  reg [THREADS*POS_W-1:0] tail_next;
  reg [THREADS*POS_W-1:0] commit_next;
  reg [      THREADS-1:0] ahead_next;
  reg [    THREADS*7-1:0] free_next;
  always @(*) begin
    tail_next   = tail_cur;
    commit_next = commit_cur;
    ahead_next  = ahead_reg;
    for (t = 0; t < THREADS; t = t + 1) begin
      if (s_disp_tid == t[`LVL_TID_W-1:0] && disp_count != 3'd0)
        tail_next[t*POS_W+:POS_W] = pos_add(
          tail_cur[t*POS_W+:POS_W],
          {
            4'd0, disp_count
          },
          s_part_base[t*ID_W+:ID_W],
          s_part_size[t*7+:7]
        );
      if (s_flush_valid && s_flush_tid == t[`LVL_TID_W-1:0])
        tail_next[t*POS_W+:POS_W] = pos_sub(
          tail_cur[t*POS_W+:POS_W], flush_count, s_part_base[t*ID_W+:ID_W], s_part_size[t*7+:7]
        );
      if (s_commit_valid && s_commit_tid == t[`LVL_TID_W-1:0] && s_commit_sq_count != 3'd0) begin
        commit_next[t*POS_W+:POS_W] = pos_add(
          commit_cur[t*POS_W+:POS_W],
          {
            4'd0, commit_count
          },
          s_part_base[t*ID_W+:ID_W],
          s_part_size[t*7+:7]
        );
        ahead_next[t] = 1'b0;
      end

      // A drained AMO or SC counts as committed at once, and its later commit is absorbed.
      if (s_ahead_set[t]) begin
        commit_next[t*POS_W+:POS_W] = pos_add(commit_cur[t*POS_W+:POS_W], 7'd1,
                                              s_part_base[t*ID_W+:ID_W], s_part_size[t*7+:7]);
        ahead_next[t] = 1'b1;
      end
      free_next[t*7+:7] = s_part_size[t*7+:7] -
          occupancy(s_head[t*POS_W+:POS_W], tail_cur[t*POS_W+:POS_W], s_part_size[t*7+:7]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_reg   <= {THREADS * POS_W{1'b0}};
      commit_reg <= {THREADS * POS_W{1'b0}};
      ahead_reg  <= {THREADS{1'b0}};
    end else begin
      tail_reg   <= tail_next;
      commit_reg <= commit_next;
      ahead_reg  <= ahead_next;
    end
  end

  // Pointer outputs
  always @(*) begin
    m_tail = tail_cur;
    m_tail_raw = tail_reg;
  end

  // Free entries per thread, for the urgent drain. A restarted partition is empty.
  reg [THREADS*7-1:0] free_reg;
  always @(posedge clk) begin
    if (rst) free_reg <= {THREADS * 7{1'b0}};
    else free_reg <= free_next;
  end

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1)
    m_part_free[t*7+:7] = m_part_reset[t] ? s_part_size[t*7+:7] : free_reg[t*7+:7];
  end

endmodule
