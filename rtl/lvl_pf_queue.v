// Prefetch request queues of the threads and their round-robin arbiter.
`include "lvl_defs.vh"

module lvl_pf_queue #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // targets of both load pipes' records
    input wire [              1:0] s_tgt_valid,
    input wire [ 2*`LVL_TID_W-1:0] s_tgt_tid,
    input wire [2*`LVL_LINE_W-1:0] s_tgt_line,

    // thread clears
    input wire [THREADS-1:0] s_clear,

    // MMIO regions
    // A region is compared on whole lines, so the mask's offset bits are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [2*`LVL_PA_W-1:0] s_mmio_base,
    input wire [2*`LVL_PA_W-1:0] s_mmio_mask,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            1:0] s_mmio_en,
    input wire                   s_mmio_write,

    // requests to the miss pipe
    output wire                   m_pfq_valid,
    output wire [`LVL_LINE_W-1:0] m_pfq_line,
    input  wire                   s_pfq_ready,
    output wire                   m_pfq_cancel
);

  localparam TID_W = `LVL_TID_W;
  localparam PA_W = `LVL_PA_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam LINE_OFF_W = `LVL_LINE_OFF_W;
  localparam DEPTH = `LVL_PF_QUEUE;
  localparam COUNT_W = `LVL_PF_COUNT_W;
  localparam [COUNT_W-1:0] FULL = DEPTH;

  integer p;
  integer t;
  integer j;
  integer r;

  // ---------------------------------------------------------------------------
  // MMIO DROP
  // ---------------------------------------------------------------------------
  // A line is dropped when any of its bytes can lie in a region.
  reg [1:0] mmio;

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      mmio[p] = 1'b0;
      for (r = 0; r < 2; r = r + 1) begin
        if (s_mmio_en[r] &&
            ~|((s_tgt_line[p*LINE_W+:LINE_W] ^ s_mmio_base[r*PA_W+LINE_OFF_W+:LINE_W]) &
               s_mmio_mask[r*PA_W+LINE_OFF_W+:LINE_W]))
          mmio[p] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  // Entry 0 is the head. The head stays in its queue while it is offered, so
  // that a new target of the same line is still seen as a duplicate.
  reg  [THREADS*DEPTH*LINE_W-1:0] line_reg;
  reg  [     THREADS*COUNT_W-1:0] count_reg;
  reg                             offer_valid_reg;
  reg  [               TID_W-1:0] offer_tid_reg;
  reg  [              LINE_W-1:0] offer_line_reg;
  reg  [               TID_W-1:0] last_tid_reg;

  wire                            taken = m_pfq_valid & s_pfq_ready;

  reg  [             THREADS-1:0] cand;  // a target of the thread survives the MMIO check
  reg  [             THREADS-1:0] cand_pipe1;
  reg  [      THREADS*LINE_W-1:0] cand_line;
  reg  [             THREADS-1:0] dup;
  reg  [             THREADS-1:0] full;
  reg  [             THREADS-1:0] push;
  reg  [             THREADS-1:0] pop;
  reg  [                     1:0] dup_pipe;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      cand[t] = 1'b0;
      cand_pipe1[t] = 1'b0;
      cand_line[t*LINE_W+:LINE_W] = s_tgt_line[0+:LINE_W];
      for (p = 1; p >= 0; p = p - 1) begin
        if (s_tgt_valid[p] && !mmio[p] && s_tgt_tid[p*TID_W+:TID_W] == t[TID_W-1:0]) begin
          cand[t] = 1'b1;
          cand_pipe1[t] = p == 1;
          cand_line[t*LINE_W+:LINE_W] = s_tgt_line[p*LINE_W+:LINE_W];
        end
      end

      // Both pipes' lines are compared at once, and the pipe is chosen after.
      for (p = 0; p < 2; p = p + 1) begin
        dup_pipe[p] = 1'b0;
        for (j = 0; j < DEPTH; j = j + 1) begin
          if (j < count_reg[t*COUNT_W+:COUNT_W] && line_reg[(t*DEPTH+j)*LINE_W+:LINE_W] == s_tgt_line[p*LINE_W+:LINE_W])
            dup_pipe[p] = 1'b1;
        end
      end
      dup[t]  = cand_pipe1[t] ? dup_pipe[1] : dup_pipe[0];
      full[t] = count_reg[t*COUNT_W+:COUNT_W] == FULL;
      push[t] = cand[t] && !dup[t] && !full[t] && !s_clear[t] && !s_mmio_write;
      pop[t]  = taken && offer_tid_reg == t[TID_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(THREADS * COUNT_W) {1'b0}};
    end else begin
      for (t = 0; t < THREADS; t = t + 1) begin
        if (s_clear[t] || s_mmio_write) count_reg[t*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        else
          count_reg[t*COUNT_W+:COUNT_W] <= count_reg[t*COUNT_W+:COUNT_W] + {{(COUNT_W - 1) {1'b0}}, push[t]}
              - {{(COUNT_W - 1) {1'b0}}, pop[t]};
      end
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (pop[t] && j < DEPTH - 1)
          line_reg[(t*DEPTH+j)*LINE_W+:LINE_W] <= line_reg[(t*DEPTH+j+1)*LINE_W+:LINE_W];
        if (push[t] && j[COUNT_W-1:0] == count_reg[t*COUNT_W+:COUNT_W] - {{(COUNT_W - 1) {1'b0}}, pop[t]})
          line_reg[(t*DEPTH+j)*LINE_W+:LINE_W] <= cand_line[t*LINE_W+:LINE_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ARBITER
  // ---------------------------------------------------------------------------
  // The next offer is chosen as if the present one were taken: the offered
  // thread shows its second entry. The ready input then only selects between
  // holding the offer and loading the choice.
  reg [THREADS-1:0] ready;
  reg [THREADS*LINE_W-1:0] head;
  reg pick_valid;
  reg [TID_W-1:0] pick_tid;
  reg [LINE_W-1:0] pick_line;
  integer turn;
  reg hold;

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      if (offer_valid_reg && offer_tid_reg == t[TID_W-1:0]) begin
        ready[t] = count_reg[t*COUNT_W+:COUNT_W] > {{(COUNT_W - 1) {1'b0}}, 1'b1};
        head[t*LINE_W+:LINE_W] = line_reg[(t*DEPTH+1)*LINE_W+:LINE_W];
      end else begin
        ready[t] = count_reg[t*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
        head[t*LINE_W+:LINE_W] = line_reg[(t*DEPTH)*LINE_W+:LINE_W];
      end
      ready[t] = ready[t] && !s_clear[t];
    end

    // round robin from the thread after the last offered one
    pick_valid = 1'b0;
    pick_tid   = {TID_W{1'b0}};
    pick_line  = head[0+:LINE_W];
    for (j = THREADS; j >= 1; j = j - 1) begin
      turn = ({{(32 - TID_W) {1'b0}}, last_tid_reg} + j) & (THREADS - 1);
      for (t = 0; t < THREADS; t = t + 1) begin
        if (t == turn && ready[t]) begin
          pick_valid = 1'b1;
          pick_tid   = t[TID_W-1:0];
          pick_line  = head[t*LINE_W+:LINE_W];
        end
      end
    end

    hold = 1'b0;
    for (t = 0; t < THREADS; t = t + 1)
    if (offer_tid_reg == t[TID_W-1:0]) hold = offer_valid_reg && !s_pfq_ready && !s_clear[t];
  end

  always @(posedge clk) begin
    if (rst) begin
      offer_valid_reg <= 1'b0;
      offer_tid_reg <= {TID_W{1'b0}};
      last_tid_reg <= {TID_W{1'b0}};
    end else if (s_mmio_write) begin
      offer_valid_reg <= 1'b0;
    end else if (!hold) begin
      offer_valid_reg <= pick_valid;
      if (pick_valid) begin
        offer_tid_reg <= pick_tid;
        last_tid_reg  <= pick_tid;
      end
    end
  end

  always @(posedge clk) begin
    if (!hold && pick_valid) offer_line_reg <= pick_line;
  end

  // An offer checked against the MMIO registers before a write is withheld
  // in the cycle of the write, and the miss pipe cancels one it has taken.
  assign m_pfq_valid  = offer_valid_reg & ~s_mmio_write;
  assign m_pfq_line   = offer_line_reg;
  assign m_pfq_cancel = s_mmio_write;

endmodule
