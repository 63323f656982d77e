// Formal harness of one forwarding pipe over a model of the store queue entries.
`include "lvl_defs.vh"

module lvl_sq_fwd_formal (
    input logic clk,

    // queue events
    input logic [2:0] disp_count,
    input logic       disp_tid,
    input logic       saw_valid,
    input logic [2:0] saw_entry,
    input logic [2:0] saw_line,
    input logic [2:0] saw_low,
    input logic [7:0] saw_mask,
    input logic       sdw_valid,
    input logic [2:0] sdw_entry,
    input logic [1:0] drain_valid,
    input logic       flush_valid,
    input logic       flush_tid,
    input logic [2:0] flush_at,

    // load query
    input logic                        fwdq_valid,
    input logic                        fwdq_tid,
    input logic [`LVL_VADDR_IDX_W-1:0] fwdq_idx,
    input logic [     `LVL_MASK_W-1:0] fwdq_mask,
    input logic [                 2:0] fwdq_age,
    input logic [      `LVL_TAG_W-1:0] fwdq_pa_hi,
    input logic                        fwdq_kill
);

  localparam T = 2;
  localparam N = 8;
  localparam PART = 4;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam IDS = 1 << ID_W;  // entry numbers, to which the entry inputs are padded
  localparam TIDS = 1 << `LVL_TID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam WORD_W = `LVL_WORD_W;
  localparam IDX_W = `LVL_VADDR_IDX_W;

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // ---------------------------------------------------------------------------
  // ENTRY MODEL
  // ---------------------------------------------------------------------------
  // Each thread owns four entries as a ring. head is the oldest entry still in
  // the queue and tail the next free one, both counted modulo eight.
  logic [2:0] head_reg[T];
  logic [2:0] tail_reg[T];
  logic [N-1:0] part0_reg;
  logic [N-1:0] ready_reg;
  logic [N*6-1:0] addr_reg;  // {line, low} of the word
  logic [N*8-1:0] mask_reg;
  logic [N*2-1:0] gen_reg;  // occupant of the entry, bumped at dispatch
  logic [N*2-1:0] dgen_reg;  // occupant whose data the entry holds

  function automatic int thread_of(input int e);
    return e / PART;
  endfunction

  function automatic [1:0] dist_of(input int e, input [2:0] head);
    return 2'(e % PART) - head[1:0];
  endfunction

  function automatic [7:0] tag_of(input int e, input [1:0] gen);
    return {3'(e), gen, 3'b101};
  endfunction

  logic [2:0] count[T];
  logic [N-1:0] live;
  logic [N-1:0] wrap;
  always_comb begin
    for (int t = 0; t < T; t++) count[t] = tail_reg[t] - head_reg[t];
    for (int e = 0; e < N; e++) begin
      automatic logic [2:0] ring = head_reg[thread_of(e)] + 3'(dist_of(e, head_reg[thread_of(e)]));
      live[e] = {1'b0, dist_of(e, head_reg[thread_of(e)])} < count[thread_of(e)];
      wrap[e] = ring[2];
    end
  end

  // word of a model address: three line bits above the CAM index, three index bits
  function automatic [WORD_W-1:0] word_of(input [5:0] addr);
    return {{(WORD_W - IDX_W - 3) {1'b0}}, addr[5:3], {(IDX_W - 3) {1'b0}}, addr[2:0]};
  endfunction

  logic [N-1:0] ent_valid;
  logic [N*`LVL_TID_W-1:0] ent_tid;
  logic [N*WORD_W-1:0] ent_word0;
  logic [N*`LVL_XLEN-1:0] ent_data;
  logic [T*POS_W-1:0] head_pos;
  always_comb begin
    for (int e = 0; e < N; e++) begin
      ent_valid[e] = live[e];
      ent_tid[e*`LVL_TID_W+:`LVL_TID_W] = `LVL_TID_W'(thread_of(e));
      ent_word0[e*WORD_W+:WORD_W] = word_of(addr_reg[e*6+:6]);
      ent_data[e*64+:64] = {8{tag_of(e, dgen_reg[e*2+:2])}};
    end
    for (int t = 0; t < T; t++)
      head_pos[t*POS_W+:POS_W] = {head_reg[t][2], ID_W'(t * PART) + ID_W'(head_reg[t][1:0])};
  end

  // load position: at or after the oldest store not yet committed
  logic [2:0] query_ring;
  logic [POS_W-1:0] fwdq_tail;
  assign query_ring = head_reg[fwdq_tid] + fwdq_age;
  assign fwdq_tail = {query_ring[2], ID_W'(fwdq_tid * PART) + ID_W'(query_ring[1:0])};

  // ---------------------------------------------------------------------------
  // FORWARDING PIPE
  // ---------------------------------------------------------------------------
  logic fwdr_hit;
  logic [`LVL_MASK_W-1:0] fwdr_mask;
  logic [`LVL_XLEN-1:0] fwdr_data;
  logic [2:0] fwdr_wait;

  lvl_sq_fwd u_fwd (
      .clk              (clk),
      .rst              (init),
      .s_fwdq_valid     (fwdq_valid),
      .s_fwdq_tid       ({1'b0, fwdq_tid}),
      .s_fwdq_idx       (fwdq_idx),
      .s_fwdq_mask      (fwdq_mask),
      .s_fwdq_tail      (fwdq_tail),
      .s_fwdq_pred_valid(1'b0),
      .s_fwdq_pred_pos  ('0),
      .s_fwdq_pa_hi     (fwdq_pa_hi),
      .s_fwdq_kill      (fwdq_kill),
      .m_fwdr_hit       (fwdr_hit),
      .m_fwdr_mask      (fwdr_mask),
      .m_fwdr_data      (fwdr_data),
      .m_fwdr_pos       (),
      .m_fwdr_wait_data (fwdr_wait[0]),
      .m_fwdr_wait_drain(fwdr_wait[1]),
      .m_fwdr_pred_wait (fwdr_wait[2]),
      .m_fwdr_wait_pos  (),
      .s_saw_valid      (saw_valid),
      .s_saw_sq_id      (ID_W'(saw_entry)),
      .s_saw_part       (1'b0),
      .s_saw_low        (word_of({saw_line, saw_low})),
      .s_saw_mask       (saw_mask),
      .s_ent_valid      (IDS'(ent_valid)),
      .s_ent_wrap       (IDS'(wrap)),
      .s_ent_tid        ((IDS * `LVL_TID_W)'(ent_tid)),
      .s_ent_amosc      ('0),
      .s_ent_fence      ('0),
      .s_ent_sc         ('0),
      .s_ent_mmio       ('0),
      .s_ent_part0      (part0_reg),
      .s_ent_part1      ('0),
      .s_ent_split      ('0),
      .s_ent_addr_done  (IDS'(part0_reg)),
      .s_ent_data_ready (ready_reg),
      .s_ent_word0      (ent_word0),
      .s_ent_word1      ('0),
      .s_ent_mask0      (mask_reg),
      .s_ent_mask1      ('0),
      .s_ent_data       (ent_data),
      .s_head           ((TIDS * POS_W)'(head_pos)),
      .s_part_base      ((TIDS * ID_W)'({ID_W'(PART), ID_W'(0)})),
      .s_part_size      ((TIDS * 7)'({7'(PART), 7'(PART)}))
  );

  // ---------------------------------------------------------------------------
  // QUERIES IN FLIGHT
  // ---------------------------------------------------------------------------
  logic [N-1:0] older;
  always_comb begin
    for (int e = 0; e < N; e++)
      older[e] = thread_of(e) == int'(fwdq_tid) && live[e]
          && {1'b0, dist_of(e, head_reg[fwdq_tid])} < fwdq_age;
  end

  logic [2:0] q_valid_reg;
  logic [2:0] q_tid_reg;
  logic [8:0] q_ring_reg;
  logic [3*N-1:0] q_older_reg;
  logic [3*N*2-1:0] q_gen_reg;
  logic [3*8-1:0] q_mask_reg;

  // a flush from ring position f kills a load whose position lies after f
  function automatic logic killed(input logic tid, input [2:0] ring);
    return flush_valid && flush_tid == tid
        && 3'(head_reg[tid] + flush_at - head_reg[tid]) < 3'(ring - head_reg[tid]);
  endfunction

  always_ff @(posedge clk) begin
    if (init) q_valid_reg <= '0;
    else begin
      q_valid_reg[0] <= fwdq_valid && !killed(fwdq_tid, query_ring);
      q_valid_reg[1] <= q_valid_reg[0] && !killed(q_tid_reg[0], q_ring_reg[2:0]);
      q_valid_reg[2] <= q_valid_reg[1] && !fwdq_kill && !killed(q_tid_reg[1], q_ring_reg[5:3]);
    end
    q_tid_reg   <= {q_tid_reg[1:0], fwdq_tid};
    q_ring_reg  <= {q_ring_reg[5:0], query_ring};
    q_older_reg <= {q_older_reg[2*N-1:0], older};
    q_gen_reg   <= {q_gen_reg[2*N*2-1:0], gen_reg};
    q_mask_reg  <= {q_mask_reg[15:0], fwdq_mask};
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The oldest stores drain in order. A store younger than a load in flight
  // has not committed, so it cannot drain before the load leaves LS3.
  logic [2:0] drained[T];
  always_comb begin
    drained[0] = {2'b00, drain_valid[0]};
    drained[1] = {2'b00, drain_valid[1]};
  end

  always_comb begin
    if (!init) begin
      assume (4'(count[disp_tid]) + 4'(disp_count) <= 4'(PART));
      assume (!(flush_valid && flush_tid == disp_tid && disp_count != 3'd0));
      assume (!saw_valid || (live[saw_entry] && !part0_reg[saw_entry]));
      assume (!sdw_valid || (live[sdw_entry] && !ready_reg[sdw_entry]));
      assume (saw_mask != 8'h00);
      for (int t = 0; t < T; t++) begin
        assume (drained[t] <= count[t]);
        if (drain_valid[t]) assume (part0_reg[t*PART+head_reg[t][1:0]] && ready_reg[t*PART+head_reg[t][1:0]]);
      end
      assume (!flush_valid || flush_at <= count[flush_tid]);
      assume (!flush_valid || flush_at >= drained[flush_tid]);
      assume (!fwdq_valid || fwdq_age <= count[fwdq_tid]);
      assume (fwdq_mask != 8'h00);

      // loads in flight hold back the drain of younger stores
      if (fwdq_valid) assume (drained[fwdq_tid] <= fwdq_age);
      for (int s = 0; s < 3; s++)
        if (q_valid_reg[s]) assume (drained[q_tid_reg[s]] <= 3'(q_ring_reg[s*3+:3] - head_reg[q_tid_reg[s]]));
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      for (int t = 0; t < T; t++) begin
        head_reg[t] <= 3'd0;
        tail_reg[t] <= 3'd0;
      end
    end else begin
      for (int t = 0; t < T; t++) head_reg[t] <= head_reg[t] + drained[t];
      if (disp_count != 3'd0) begin
        tail_reg[disp_tid] <= tail_reg[disp_tid] + disp_count;
        for (int k = 0; k < 4; k++) begin
          if (3'(k) < disp_count) begin
            automatic int e = disp_tid * PART + 2'(tail_reg[disp_tid][1:0] + 2'(k));
            part0_reg[e] <= 1'b0;
            ready_reg[e] <= 1'b0;
            gen_reg[e*2+:2] <= gen_reg[e*2+:2] + 2'd1;
          end
        end
      end
      if (flush_valid) tail_reg[flush_tid] <= head_reg[flush_tid] + flush_at;
      if (saw_valid) begin
        part0_reg[saw_entry] <= 1'b1;
        addr_reg[saw_entry*6+:6] <= {saw_line, saw_low};
        mask_reg[saw_entry*8+:8] <= saw_mask;
      end
      if (sdw_valid) begin
        ready_reg[sdw_entry] <= 1'b1;
        dgen_reg[sdw_entry*2+:2] <= gen_reg[sdw_entry*2+:2];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY
  // ---------------------------------------------------------------------------
  // The bytes a load takes from the queue, all of them on a hit and those of
  // the selected store on a partial cover, come from one store of its own
  // thread that was in the queue and older than the load when the load
  // looked it up.
  logic [7:0] taken;
  logic fwd_ok;
  always_comb begin
    taken = fwdr_hit ? q_mask_reg[16+:8] : fwdr_wait != '0 ? 8'h00 : fwdr_mask & q_mask_reg[16+:8];
    fwd_ok = 1'b0;
    for (int e = 0; e < N; e++) begin
      if (q_older_reg[2*N+e]) begin
        automatic logic match = 1'b1;
        for (int b = 0; b < 8; b++)
          if (taken[b]) match = match && fwdr_data[b*8+:8] == tag_of(e, q_gen_reg[2*N*2+e*2+:2]);
        if (match) fwd_ok = 1'b1;
      end
    end
    if (!init && q_valid_reg[2] && taken != 8'h00) assert (fwd_ok);
  end

endmodule
