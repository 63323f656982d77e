// Dispatch allocation: LQ free list, per-thread LQ shares and SQ partitions.
`include "lvl_defs.vh"

module lvl_alloc #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72,
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // dispatch, cycle d
    input wire [          `LVL_DISP_W-1:0] s_disp_valid,
    input wire [           `LVL_TID_W-1:0] s_disp_tid,
    input wire [`LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,

    // SQ pointers
    input wire [THREADS*`LVL_SQ_POS_W-1:0] s_sq_head,
    input wire [THREADS*`LVL_SQ_POS_W-1:0] s_sq_tail,
    input wire [THREADS*`LVL_SQ_POS_W-1:0] s_sq_tail_raw,

    // LQ entries freed by commit or flush
    input wire [LQ_ENTRIES-1:0] s_lq_free_mask,

    input wire [THREADS*8-1:0] s_share_cap,
    input wire [  THREADS-1:0] s_active,

    // dispatch IDs, comb in cycle d
    output reg [ `LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_alloc_lq_id,
    output reg [ `LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_alloc_sq_id,
    output reg [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] m_alloc_sq_tail,

    output wire [  THREADS-1:0] m_disp_ready,
    output wire [THREADS*8-1:0] m_alloc_lq_count,
    output wire [  THREADS-1:0] m_alloc_refused,

    // SQ partitions
    output wire [ THREADS*`LVL_SQ_ID_W-1:0] m_alloc_sq_part_base,
    output wire [THREADS*`LVL_SQ_POS_W-1:0] m_alloc_sq_part_size,
    output wire [THREADS*`LVL_SQ_POS_W-1:0] m_alloc_sq_part_end,
    output wire [              THREADS-1:0] m_alloc_sq_part_upd,
    output wire [                      2:0] m_alloc_sq_parts
);

  localparam SLOTS = `LVL_DISP_W;
  localparam TID_W = `LVL_TID_W;
  localparam OP_W = `LVL_OP_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam SQ_ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam CNT_W = 8;
  localparam integer GUARANTEE_ENTRIES = `LVL_LQ_GUARANTEE_OF(LQ_ENTRIES, THREADS);
  localparam [CNT_W-1:0] GUARANTEE = GUARANTEE_ENTRIES[CNT_W-1:0];
  localparam GROUP = SLOTS;  // entries a ready thread may take at once
  localparam [CNT_W:0] GROUP_ENTRIES = GROUP;
  localparam integer THREAD_LAST = THREADS - 1;
  localparam [TID_W-1:0] THREAD_MASK = THREAD_LAST[TID_W-1:0];
  localparam integer PART_1_N = SQ_ENTRIES;
  localparam integer PART_2_N = SQ_ENTRIES / 2;
  localparam integer PART_4_N = SQ_ENTRIES / 4;
  localparam [POS_W-1:0] PART_1 = PART_1_N[POS_W-1:0];
  localparam [POS_W-1:0] PART_2 = PART_2_N[POS_W-1:0];
  localparam [POS_W-1:0] PART_4 = PART_4_N[POS_W-1:0];
  localparam integer LQ_N = LQ_ENTRIES;

  // SLOT CLASSES
  reg [SLOTS-1:0] takes_lq;
  reg [SLOTS-1:0] takes_sq;
  reg [2:0] lq_rank[0:SLOTS-1];
  reg [2:0] sq_rank[0:SLOTS-1];
  reg [2:0] lq_total;
  reg [2:0] sq_total;
  reg [OP_W-1:0] op;
  integer k;

  always @(*) begin
    lq_total = 3'd0;
    sq_total = 3'd0;
    for (k = 0; k < SLOTS; k = k + 1) begin
      op = s_disp_op[k*OP_W+:OP_W];
      takes_lq[k] = s_disp_valid[k] && (op == `LVL_OP_LOAD || op ==
      `LVL_OP_LR
      || op == `LVL_OP_SC || op == `LVL_OP_AMO);
      takes_sq[k] = s_disp_valid[k] && (op == `LVL_OP_STORE || op ==
      `LVL_OP_SC
      || op == `LVL_OP_AMO || op == `LVL_OP_FENCE);
      lq_rank[k] = lq_total;
      sq_rank[k] = sq_total;
      lq_total = lq_total + {2'd0, takes_lq[k]};
      sq_total = sq_total + {2'd0, takes_sq[k]};
    end
  end

  // LQ FREE LIST
  // Pick slot j holds a free ID of bank j (IDs equal to j modulo 4). The
  // group takes slots round robin from a start pointer, so the banks drain
  // evenly and the IDs of a dispatch come straight from flops.
  reg     [   LQ_ENTRIES-1:0] free_reg;
  reg     [        SLOTS-1:0] pick_valid_reg;
  reg     [SLOTS*LQ_ID_W-1:0] pick_id_reg;
  reg     [              1:0] pick_start_reg;
  reg     [   LQ_ENTRIES-1:0] freed_reg;
  reg     [        SLOTS-1:0] consumed;
  reg     [        SLOTS-1:0] bank_any;
  reg     [SLOTS*LQ_ID_W-1:0] bank_first;
  reg     [   LQ_ENTRIES-1:0] taken;
  reg     [        SLOTS-1:0] pick_valid_next;
  reg     [SLOTS*LQ_ID_W-1:0] pick_id_next;
  reg     [              1:0] slot;
  integer                     j;
  integer                     i;

  always @(*) begin
    consumed = {SLOTS{1'b0}};
    m_alloc_lq_id = {SLOTS * LQ_ID_W{1'b0}};
    for (k = 0; k < SLOTS; k = k + 1) begin
      slot = pick_start_reg + lq_rank[k][1:0];
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (slot == j[1:0]) begin
          m_alloc_lq_id[k*LQ_ID_W+:LQ_ID_W] = pick_id_reg[j*LQ_ID_W+:LQ_ID_W];
          if (takes_lq[k]) consumed[j] = 1'b1;
        end
      end
    end

    taken = {LQ_ENTRIES{1'b0}};
    bank_any = {SLOTS{1'b0}};
    bank_first = {SLOTS * LQ_ID_W{1'b0}};
    pick_valid_next = pick_valid_reg & ~consumed;
    pick_id_next = pick_id_reg;
    for (j = 0; j < SLOTS; j = j + 1) begin
      for (i = LQ_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (i % SLOTS == j && free_reg[i]) begin
          bank_any[j] = 1'b1;
          bank_first[j*LQ_ID_W+:LQ_ID_W] = i[LQ_ID_W-1:0];
        end
      end
      if (!pick_valid_next[j] && bank_any[j]) begin
        pick_valid_next[j] = 1'b1;
        pick_id_next[j*LQ_ID_W+:LQ_ID_W] = bank_first[j*LQ_ID_W+:LQ_ID_W];
        for (i = 0; i < LQ_ENTRIES; i = i + 1) begin
          if (bank_first[j*LQ_ID_W+:LQ_ID_W] == i[LQ_ID_W-1:0]) taken[i] = 1'b1;
        end
      end
    end
  end

  // OWNERS AND COUNTS
  // Frees reach the counts two cycles late, which only makes them
  // conservative.
  reg [LQ_ENTRIES*TID_W-1:0] owner_reg;
  reg [THREADS*CNT_W-1:0] count_reg;
  reg [THREADS*CNT_W-1:0] count_next;
  reg [THREADS*CNT_W-1:0] released_reg;
  reg [THREADS*CNT_W-1:0] released;
  reg [CNT_W-1:0] free_count_reg;
  reg [CNT_W-1:0] free_count_next;
  reg [CNT_W-1:0] released_total;
  integer t;

  always @(*) begin
    released = {THREADS * CNT_W{1'b0}};
    for (i = 0; i < LQ_ENTRIES; i = i + 1) begin
      for (t = 0; t < THREADS; t = t + 1) begin
        if (freed_reg[i] && owner_reg[i*TID_W+:TID_W] == t[TID_W-1:0]) begin
          released[t*CNT_W+:CNT_W] = released[t*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end

    released_total = {CNT_W{1'b0}};
    for (t = 0; t < THREADS; t = t + 1) begin
      released_total = released_total + released_reg[t*CNT_W+:CNT_W];
      count_next[t*CNT_W+:CNT_W] = count_reg[t*CNT_W+:CNT_W] - released_reg[t*CNT_W+:CNT_W]
          + ((s_disp_tid == t[TID_W-1:0]) ? {5'd0, lq_total} : {CNT_W{1'b0}});
    end
    free_count_next = free_count_reg + released_total - {5'd0, lq_total};
  end

  // SQ PARTITION LAYOUT
  // One partition for one active thread, two for two, four for three or
  // four. With two, the lower active thread takes the lower half.
  reg [2:0] active_count;
  reg [2:0] parts_want;
  reg [THREADS*SQ_ID_W-1:0] base_want;
  reg [THREADS*POS_W-1:0] size_want;
  reg [1:0] rank;

  always @(*) begin
    active_count = 3'd0;
    for (t = 0; t < THREADS; t = t + 1) active_count = active_count + {2'd0, s_active[t]};
    parts_want = (active_count <= 3'd1) ? 3'd1 : (active_count == 3'd2) ? 3'd2 : 3'd4;

    rank = 2'd0;
    for (t = 0; t < THREADS; t = t + 1) begin
      base_want[t*SQ_ID_W+:SQ_ID_W] = {SQ_ID_W{1'b0}};
      size_want[t*POS_W+:POS_W] = {POS_W{1'b0}};
      if (s_active[t]) begin
        case (parts_want)
          3'd1: size_want[t*POS_W+:POS_W] = PART_1;
          3'd2: begin
            size_want[t*POS_W+:POS_W] = PART_2;
            if (rank != 2'd0) base_want[t*SQ_ID_W+:SQ_ID_W] = PART_2[SQ_ID_W-1:0];
          end
          default: begin
            size_want[t*POS_W+:POS_W] = PART_4;
            base_want[t*SQ_ID_W+:SQ_ID_W] = PART_4[SQ_ID_W-1:0] * t[SQ_ID_W-1:0];
          end
        endcase
        rank = rank + 1'b1;
      end
    end
  end

  reg [THREADS*SQ_ID_W-1:0] part_base_reg;
  reg [THREADS*POS_W-1:0] part_size_reg;
  reg [THREADS*POS_W-1:0] part_end_reg;
  reg [THREADS-1:0] part_upd_reg;
  reg [2:0] parts_reg;

  // SQ OCCUPANCY
  // A partition moves only when its thread has no store and no load left,
  // so no LQ entry keeps an SQ position of the old range.
  reg [POS_W-1:0] head;
  reg [POS_W-1:0] tail;
  reg [POS_W-1:0] used;
  reg [THREADS-1:0] moving;
  reg [THREADS-1:0] drained;
  reg [THREADS-1:0] sq_room;
  reg [POS_W-1:0] taking;
  reg repartition;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      head = s_sq_head[t*POS_W+:POS_W];
      tail = s_sq_tail[t*POS_W+:POS_W];
      if (head[POS_W-1] == tail[POS_W-1])
        used = {1'b0, tail[SQ_ID_W-1:0]} - {1'b0, head[SQ_ID_W-1:0]};
      else
        used = part_size_reg[t*POS_W+:POS_W] + {1'b0, tail[SQ_ID_W-1:0]} - {1'b0, head[SQ_ID_W-1:0]};
      taking = (s_disp_tid == t[TID_W-1:0]) ? {4'd0, sq_total} : {POS_W{1'b0}};
      sq_room[t] = used + taking + GROUP[POS_W-1:0] <= part_size_reg[t*POS_W+:POS_W];
      drained[t] = used == {POS_W{1'b0}} && taking == {POS_W{1'b0}}
          && count_reg[t*CNT_W+:CNT_W] == {CNT_W{1'b0}}
          && !(s_disp_tid == t[TID_W-1:0] && lq_total != 3'd0);
      moving[t] = base_want[t*SQ_ID_W+:SQ_ID_W] != part_base_reg[t*SQ_ID_W+:SQ_ID_W]
          || size_want[t*POS_W+:POS_W] != part_size_reg[t*POS_W+:POS_W];
    end
    repartition = (|moving) && ((drained & moving) == moving) && active_count != 3'd0;
  end

  // DISPATCH SQ IDS
  // A slot's tail is the thread's tail advanced by the SQ entries that the
  // slots before it take, wrapping at the end of the partition. Every
  // thread's positions for ranks 0 to 3 are worked out ahead of the
  // dispatch, which only selects them.
  //
  // The queue's tail flops restart at the partition base in the first cycle
  // after reset and after a new range, so the positions are worked out from
  // both and the restart only selects.
  function [POS_W-1:0] rank_step;
    input [POS_W-1:0] pos;
    input [2:0] step;
    input [POS_W-1:0] part_end;
    input [POS_W-1:0] size;
    reg [POS_W-1:0] advanced;
    reg wrap;
    begin
      advanced = {1'b0, pos[SQ_ID_W-1:0]} + {{(POS_W - 3) {1'b0}}, step};
      wrap = advanced >= part_end;
      if (wrap) advanced = advanced - size;
      rank_step = {pos[POS_W-1] ^ wrap, advanced[SQ_ID_W-1:0]};
    end
  endfunction

  reg init_reg;
  reg [THREADS*SLOTS*POS_W-1:0] rank_pos;
  reg [TID_W-1:0] disp_thread;
  reg [POS_W-1:0] from_tail;
  reg [POS_W-1:0] from_base;
  integer r;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      for (r = 0; r < SLOTS; r = r + 1) begin
        from_tail = rank_step(
          s_sq_tail_raw[t*POS_W+:POS_W],
          r[2:0],
          part_end_reg[t*POS_W+:POS_W],
          part_size_reg[t*POS_W+:POS_W]
        );
        from_base = rank_step(
          {
            1'b0, part_base_reg[t*SQ_ID_W+:SQ_ID_W]
          },
          r[2:0],
          part_end_reg[t*POS_W+:POS_W],
          part_size_reg[t*POS_W+:POS_W]
        );
        rank_pos[(t*SLOTS+r)*POS_W+:POS_W] = (init_reg || part_upd_reg[t]) ? from_base : from_tail;
      end
    end

    disp_thread = s_disp_tid & THREAD_MASK;
    for (k = 0; k < SLOTS; k = k + 1) begin
      m_alloc_sq_tail[k*POS_W+:POS_W] = {POS_W{1'b0}};
      for (t = 0; t < THREADS; t = t + 1) begin
        for (r = 0; r < SLOTS; r = r + 1) begin
          if (disp_thread == t[TID_W-1:0] && sq_rank[k] == r[2:0])
            m_alloc_sq_tail[k*POS_W+:POS_W] = rank_pos[(t*SLOTS+r)*POS_W+:POS_W];
        end
      end
      m_alloc_sq_id[k*SQ_ID_W+:SQ_ID_W] = m_alloc_sq_tail[k*POS_W+:SQ_ID_W];
    end
  end

  // READY
  // A ready thread can take a whole group: four LQ IDs in the pick slots,
  // room under its cap, four entries beyond the guarantees that other active
  // threads have not yet used, and four SQ entries.
  //
  // The thread and the load count of this cycle's dispatch settle late, so
  // the LQ checks are worked out from registers for every dispatching thread
  // (THREADS stands for none) and every load count, and the dispatch only
  // selects the result.
  localparam CASES = THREADS + 1;
  localparam COUNTS = SLOTS + 1;

  reg [CASES*COUNTS*THREADS-1:0] lq_ok;  // by dispatching thread, load count and thread
  reg [THREADS*4-1:0] need;
  reg [6:0] need_total;
  reg [CNT_W-1:0] count;
  reg [CNT_W-1:0] free_after;
  reg [TID_W:0] dispatcher;
  reg [THREADS-1:0] lq_ready;
  reg [THREADS-1:0] ready_next;
  reg [THREADS-1:0] ready_reg;
  reg [THREADS-1:0] refused_reg;
  integer d;
  integer n;

  always @(*) begin
    for (d = 0; d < CASES; d = d + 1) begin
      for (n = 0; n < COUNTS; n = n + 1) begin
        need_total = 7'd0;
        for (t = 0; t < THREADS; t = t + 1) begin
          count = count_reg[t*CNT_W+:CNT_W] - released_reg[t*CNT_W+:CNT_W]
              + ((d == t) ? n[CNT_W-1:0] : {CNT_W{1'b0}});
          need[t*4+:4] = (s_active[t] && count < GUARANTEE) ? (GUARANTEE[3:0] - count[3:0]) : 4'd0;
          need_total = need_total + {3'd0, need[t*4+:4]};
        end
        free_after = free_count_reg + released_total - n[CNT_W-1:0];
        for (t = 0; t < THREADS; t = t + 1) begin
          count = count_reg[t*CNT_W+:CNT_W] - released_reg[t*CNT_W+:CNT_W]
              + ((d == t) ? n[CNT_W-1:0] : {CNT_W{1'b0}});
          lq_ok[(d*COUNTS+n)*THREADS+t] = {1'b0, count} + GROUP_ENTRIES <= {1'b0, s_share_cap[t*8+:8]}
              && {1'b0, free_after} >= {2'd0, need_total - {3'd0, need[t*4+:4]}} + GROUP_ENTRIES;
        end
      end
    end

    dispatcher = THREADS[TID_W:0];
    for (t = 0; t < THREADS; t = t + 1) begin
      if (s_disp_tid == t[TID_W-1:0]) dispatcher = t[TID_W:0];
    end
    lq_ready = {THREADS{1'b0}};
    for (d = 0; d < CASES; d = d + 1) begin
      for (n = 0; n < COUNTS; n = n + 1) begin
        if (dispatcher == d[TID_W:0] && lq_total == n[2:0])
          lq_ready = lq_ok[(d*COUNTS+n)*THREADS+:THREADS];
      end
    end

    for (t = 0; t < THREADS; t = t + 1) begin
      ready_next[t] = s_active[t] && (&pick_valid_next) && !moving[t] && !part_upd_reg[t]
          && sq_room[t] && lq_ready[t];
    end
  end

  assign m_disp_ready = ready_reg & {THREADS{~rst}};
  assign m_alloc_lq_count = count_reg;
  assign m_alloc_refused = refused_reg;
  assign m_alloc_sq_part_base = part_base_reg;
  assign m_alloc_sq_part_size = part_size_reg;
  assign m_alloc_sq_part_end = part_end_reg;
  assign m_alloc_sq_part_upd = part_upd_reg;
  assign m_alloc_sq_parts = parts_reg;

  // REGISTERS
  reg [THREADS*POS_W-1:0] end_want;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      end_want[t*POS_W+:POS_W] = {1'b0, base_want[t*SQ_ID_W+:SQ_ID_W]} + size_want[t*POS_W+:POS_W];
    end
  end

  always @(posedge clk) begin
    if (rst) init_reg <= 1'b1;
    else init_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst) begin
      free_reg <= {{(LQ_ENTRIES - SLOTS) {1'b1}}, {SLOTS{1'b0}}};
      for (j = 0; j < SLOTS; j = j + 1) pick_id_reg[j*LQ_ID_W+:LQ_ID_W] <= j[LQ_ID_W-1:0];
      pick_valid_reg <= {SLOTS{1'b1}};
      pick_start_reg <= 2'd0;
      freed_reg <= {LQ_ENTRIES{1'b0}};
      released_reg <= {THREADS * CNT_W{1'b0}};
      count_reg <= {THREADS * CNT_W{1'b0}};
      free_count_reg <= LQ_N[CNT_W-1:0];
      part_base_reg <= base_want;
      part_size_reg <= size_want;
      part_end_reg <= end_want;
      part_upd_reg <= {THREADS{1'b0}};
      parts_reg <= parts_want;
      ready_reg <= s_active;
      refused_reg <= {THREADS{1'b0}};
    end else begin
      free_reg <= (free_reg & ~taken) | freed_reg;
      pick_valid_reg <= pick_valid_next;
      pick_id_reg <= pick_id_next;
      pick_start_reg <= pick_start_reg + lq_total[1:0];
      freed_reg <= s_lq_free_mask;
      released_reg <= released;
      count_reg <= count_next;
      free_count_reg <= free_count_next;
      if (repartition) begin
        for (t = 0; t < THREADS; t = t + 1) begin
          if (moving[t]) begin
            part_base_reg[t*SQ_ID_W+:SQ_ID_W] <= base_want[t*SQ_ID_W+:SQ_ID_W];
            part_size_reg[t*POS_W+:POS_W] <= size_want[t*POS_W+:POS_W];
            part_end_reg[t*POS_W+:POS_W] <= end_want[t*POS_W+:POS_W];
          end
        end
        parts_reg <= parts_want;
      end
      part_upd_reg <= repartition ? moving : {THREADS{1'b0}};
      ready_reg <= ready_next;
      refused_reg <= s_active & ~ready_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LQ_ENTRIES; i = i + 1) begin
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (consumed[j] && pick_id_reg[j*LQ_ID_W+:LQ_ID_W] == i[LQ_ID_W-1:0]) begin
          owner_reg[i*TID_W+:TID_W] <= s_disp_tid;
        end
      end
    end
  end

endmodule
