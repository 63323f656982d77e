// Dispatch-order age matrix of the load queue.
`include "lvl_defs.vh"

module lvl_lq_age #(
    parameter LQ_ENTRIES = 72
) (
    input clk,
    input rst,

    input [4*LQ_ENTRIES-1:0] s_alloc,  // one-hot entry per dispatch slot
    input [  LQ_ENTRIES-1:0] s_valid,

    // bit i*LQ_ENTRIES+j: entry j is older than entry i
    output [LQ_ENTRIES*LQ_ENTRIES-1:0] m_older
);

  localparam N = LQ_ENTRIES;

  reg  [N*N-1:0] older_reg;

  wire [  N-1:0] alloc0 = s_alloc[0+:N];
  wire [  N-1:0] alloc1 = s_alloc[N+:N];
  wire [  N-1:0] alloc2 = s_alloc[2*N+:N];
  wire [  N-1:0] alloc3 = s_alloc[3*N+:N];
  wire [  N-1:0] alloc_any = alloc0 | alloc1 | alloc2 | alloc3;

  // A new entry is younger than every valid entry and than the earlier slots
  // of its own group, and older than nothing.
  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      wire [N-1:0] row_new = s_valid | (alloc1[i] ? alloc0 : {N{1'b0}}) |
          (alloc2[i] ? (alloc0 | alloc1) : {N{1'b0}}) |
          (alloc3[i] ? (alloc0 | alloc1 | alloc2) : {N{1'b0}});
      always @(posedge clk) begin
        if (rst) older_reg[i*N+:N] <= {N{1'b0}};
        else if (alloc_any[i]) older_reg[i*N+:N] <= row_new & ~(({{(N - 1) {1'b0}}, 1'b1}) << i);
        else older_reg[i*N+:N] <= older_reg[i*N+:N] & ~alloc_any;
      end
    end
  endgenerate

  assign m_older = older_reg;

endmodule
