// Per-thread LQ counts follow the entries each thread holds.
`include "lvl_defs.vh"

module lvl_lq_count_chk #(
    parameter THREADS    = 4,
    parameter LQ_ENTRIES = 72
) (
    input logic clk,
    input logic rst,

    input logic [             `LVL_DISP_W-1:0] s_disp_valid,
    input logic [              `LVL_TID_W-1:0] s_disp_tid,
    input logic [  `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_alloc_lq_id,
    input logic [              LQ_ENTRIES-1:0] s_lq_free_mask,
    input logic [               THREADS*8-1:0] m_alloc_lq_count
);

  localparam ID_W = `LVL_LQ_ID_W;
  localparam TID_W = `LVL_TID_W;

  // ENTRIES HELD
  logic [LQ_ENTRIES-1:0] taken;
  always_comb begin
    taken = '0;
    for (int k = 0; k < `LVL_DISP_W; k++) begin
      automatic logic [`LVL_OP_W-1:0] op = s_disp_op[k*`LVL_OP_W+:`LVL_OP_W];
      if (s_disp_valid[k] && (op == `LVL_OP_LOAD || op == `LVL_OP_LR || op == `LVL_OP_SC || op == `LVL_OP_AMO))
        taken[m_alloc_lq_id[k*ID_W+:ID_W]] = 1'b1;
    end
  end

  // A free reaches the count two cycles after the free mask.
  logic [LQ_ENTRIES-1:0] busy_reg;
  logic [LQ_ENTRIES-1:0] freed_reg;
  logic [LQ_ENTRIES-1:0] released_reg;
  logic [LQ_ENTRIES*TID_W-1:0] owner_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      busy_reg <= '0;
      freed_reg <= '0;
      released_reg <= '0;
    end else begin
      busy_reg <= (busy_reg & ~s_lq_free_mask) | taken;
      freed_reg <= s_lq_free_mask;
      released_reg <= freed_reg;
    end
    for (int e = 0; e < LQ_ENTRIES; e++) if (taken[e]) owner_reg[e*TID_W+:TID_W] <= s_disp_tid;
  end

  logic [THREADS*8-1:0] held;
  always_comb begin
    held = '0;
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      for (int t = 0; t < THREADS; t++) begin
        if ((busy_reg[e] || freed_reg[e] || released_reg[e]) && owner_reg[e*TID_W+:TID_W] == TID_W'(t))
          held[t*8+:8] += 8'd1;
      end
    end
  end

  a_lq_count :
  assert property (@(posedge clk) disable iff (rst) m_alloc_lq_count == held);

endmodule

bind lvl_alloc lvl_lq_count_chk #(
    .THREADS   (THREADS),
    .LQ_ENTRIES(LQ_ENTRIES)
) u_lq_count_chk (.*);
