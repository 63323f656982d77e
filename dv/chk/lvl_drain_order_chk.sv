// Each thread's stores reach the L1D in program order, exactly once, and leave the queue after.
`include "lvl_defs.vh"

module lvl_drain_order_chk #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input logic clk,
    input logic rst,

    input logic [THREADS*`LVL_SQ_ID_W-1:0] s_part_base,
    input logic [           THREADS*7-1:0] s_part_size,
    input logic [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_valid,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_TID_W-1:0] s_ent_tid,
    input logic [ (1<<`LVL_SQ_ID_W)*`LVL_OP_W-1:0] s_ent_op,
    input logic [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_split,
    input logic [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_mmio,
    input logic [           (1<<`LVL_SQ_ID_W)-1:0] s_ent_err,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word0,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word1,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask0,
    input logic [(1<<`LVL_SQ_ID_W)*`LVL_MASK_W-1:0] s_ent_mask1,
    input logic [ (1<<`LVL_SQ_ID_W)*`LVL_XLEN-1:0] s_ent_data,
    input logic [THREADS*`LVL_SQ_POS_W-1:0] m_head,
    input logic [            SQ_ENTRIES-1:0] m_free,
    input logic [                       1:0] m_vis_valid,
    input logic [            2*`LVL_TID_W-1:0] m_vis_tid,
    input logic [             2*`LVL_PA_W-1:0] m_vis_addr,
    input logic [           2*`LVL_MASK_W-1:0] m_vis_mask,
    input logic [             2*`LVL_XLEN-1:0] m_vis_data,
    input logic [                THREADS-1:0] m_st_err_set
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;

  // Records seen per entry, cleared when the entry is allocated again
  logic [1:0] seen_reg[N];
  logic [N-1:0] valid_reg;

  function automatic logic writes(input int e);
    automatic logic [`LVL_OP_W-1:0] op = s_ent_op[e*`LVL_OP_W+:`LVL_OP_W];
    return !s_ent_err[e] && ((op == `LVL_OP_STORE && !s_ent_mmio[e]) || op == `LVL_OP_AMO || op == `LVL_OP_SC);
  endfunction

  // NEXT EXPECTED RECORD
  // The oldest entry of the record's thread that writes the L1D and still
  // owes a record must be the one recorded.
  logic [1:0] rec_ok;
  logic [1:0] seen_add[N];
  always_comb begin
    for (int e = 0; e < N; e++) seen_add[e] = '0;
    for (int r = 0; r < 2; r++) begin
      rec_ok[r] = 1'b1;
      if (m_vis_valid[r]) begin
        automatic int t = m_vis_tid[r*`LVL_TID_W+:`LVL_TID_W];
        automatic int base = s_part_base[t*ID_W+:ID_W];
        automatic int size = s_part_size[t*7+:7];
        automatic int head = m_head[t*`LVL_SQ_POS_W+:ID_W];
        automatic logic found = 1'b0;
        rec_ok[r] = 1'b0;
        for (int k = 0; k < N; k++) begin
          automatic int e = base + ((head - base + k) % (size == 0 ? 1 : size));
          if (k < size && !found && s_ent_valid[e] && writes(e)
              && seen_reg[e] + seen_add[e] < (s_ent_split[e] ? 2'd2 : 2'd1)) begin
            automatic logic second = (seen_reg[e] + seen_add[e]) != 2'd0;
            found = 1'b1;
            rec_ok[r] = m_vis_addr[r*`LVL_PA_W+3+:`LVL_WORD_W]
                == (second ? s_ent_word1[e*`LVL_WORD_W+:`LVL_WORD_W] : s_ent_word0[e*`LVL_WORD_W+:`LVL_WORD_W])
                && m_vis_mask[r*8+:8]
                == (second ? s_ent_mask1[e*8+:8] : s_ent_mask0[e*8+:8]);
            if (s_ent_op[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE && !s_ent_split[e]) begin
              for (int b = 0; b < 8; b++)
                if (m_vis_mask[r*8+b] && m_vis_data[r*64+b*8+:8] != s_ent_data[e*64+b*8+:8]) rec_ok[r] = 1'b0;
            end
            seen_add[e] = seen_add[e] + 2'd1;
          end
        end
      end
    end
  end

  // An entry leaves only while allocated, and a store owes no record then
  // unless its write was dropped for an ownership error. An AMO or SC whose
  // ownership failed reports on the load result port and sets no error bit.
  logic [N-1:0] owed;
  logic [THREADS-1:0] dropped;
  always_comb begin
    dropped = '0;
    for (int e = 0; e < N; e++) begin
      owed[e] = s_ent_valid[e] && writes(e) && s_ent_op[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE
          && seen_reg[e] + seen_add[e] < (s_ent_split[e] ? 2'd2 : 2'd1);
      if (m_free[e] && owed[e]) dropped[s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < N; e++) begin
      if (rst || (s_ent_valid[e] && !valid_reg[e]) || m_free[e]) seen_reg[e] <= '0;
      else seen_reg[e] <= seen_reg[e] + seen_add[e];
    end
    valid_reg <= rst ? '0 : s_ent_valid;
  end

  a_store_order :
  assert property (@(posedge clk) disable iff (rst) &rec_ok);
  a_free_valid :
  assert property (@(posedge clk) disable iff (rst) (m_free & ~s_ent_valid) == '0);
  a_free_recorded :
  assert property (@(posedge clk) disable iff (rst) dropped != '0 |=> (m_st_err_set & $past(dropped)) == $past(dropped));

  // A store that has given all its records leaves within two cycles.
  logic [N-1:0] done;
  logic [1:0] done_age_reg[N];
  always_comb begin
    for (int e = 0; e < N; e++)
      done[e] = s_ent_valid[e] && writes(e) && s_ent_op[e*`LVL_OP_W+:`LVL_OP_W] == `LVL_OP_STORE
          && seen_reg[e] >= (s_ent_split[e] ? 2'd2 : 2'd1);
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < N; e++) begin
      if (rst || !done[e] || m_free[e]) done_age_reg[e] <= '0;
      else if (done_age_reg[e] != 2'd3) done_age_reg[e] <= done_age_reg[e] + 2'd1;
    end
  end

  for (genvar e = 0; e < N; e++) begin : g_done
    a_free_after_record :
    assert property (@(posedge clk) disable iff (rst) done_age_reg[e] <= 2'd2);
  end

endmodule

bind lvl_sq_drain lvl_drain_order_chk #(
    .THREADS   (THREADS),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_drain_order_chk (.*);

// The drain group selects the fields of its fresh slot by an OR over the slots.
module lvl_sq_group_chk #(
    parameter SLOTS = 6
) (
    input logic             clk,
    input logic             rst,
    input logic [SLOTS-1:0] sl_busy,
    input logic             sl_fresh_reg[0:SLOTS-1]
);

  logic [SLOTS-1:0] fresh;
  always_comb for (int s = 0; s < SLOTS; s++) fresh[s] = sl_fresh_reg[s];

  a_one_fresh_slot :
  assert property (@(posedge clk) disable iff (rst) $countones(fresh) <= 1);

  a_fresh_slot_busy :
  assert property (@(posedge clk) disable iff (rst) (fresh & ~sl_busy) == '0);

endmodule

bind lvl_sq_group lvl_sq_group_chk #(.SLOTS(SLOTS)) u_sq_group_chk (.*);
