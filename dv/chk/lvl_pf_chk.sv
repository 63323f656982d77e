// Prefetcher checker: request queues, clears and the miss pipe handshake.
`include "lvl_defs.vh"

module lvl_pf_chk #(
    parameter THREADS = 4
) (
    input logic                                         clk,
    input logic                                         rst,
    input logic [           THREADS*`LVL_PF_CTRL_W-1:0] s_csr_pf_ctrl,
    input logic                                         s_csr_mmio_write,
    input logic                                         m_pfq_valid,
    input logic [                      `LVL_LINE_W-1:0] m_pfq_line,
    input logic                                         s_pfq_ready,
    input logic                                         m_pfq_cancel,
    input logic [                          THREADS-1:0] clear,
    input logic [                          THREADS-1:0] push,
    input logic [          THREADS*`LVL_PF_COUNT_W-1:0] count_reg,
    input logic [THREADS*`LVL_PF_QUEUE*`LVL_LINE_W-1:0] line_reg,
    input logic [                       `LVL_TID_W-1:0] offer_tid_reg,
    input logic [            THREADS*`LVL_PF_TABLE-1:0] tab_valid_reg
);

  localparam int LINE_W = `LVL_LINE_W;
  localparam int DEPTH = `LVL_PF_QUEUE;
  localparam int COUNT_W = `LVL_PF_COUNT_W;
  localparam int CTRL_W = `LVL_PF_CTRL_W;
  localparam int TABLE = `LVL_PF_TABLE;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // QUEUES
  generate
    for (genvar t = 0; t < THREADS; t++) begin : g_thread
      wire [COUNT_W-1:0] count = count_reg[t*COUNT_W+:COUNT_W];
      wire enabled = s_csr_pf_ctrl[t*CTRL_W+`LVL_PF_STRIDE_BIT] ||
          s_csr_pf_ctrl[t*CTRL_W+`LVL_PF_NEXT_BIT];
      logic duplicate;

      always_comb begin
        duplicate = 1'b0;
        for (int i = 0; i < DEPTH; i++)
        for (int j = i + 1; j < DEPTH; j++)
        if (j < count && line_reg[(t*DEPTH+i)*LINE_W+:LINE_W] == line_reg[(t*DEPTH+j)*LINE_W+:LINE_W])
          duplicate = 1'b1;
      end

      a_depth :
      assert property (count <= DEPTH)
      else $error("prefetch queue of thread %0d holds %0d lines", t, count);

      a_no_duplicate :
      assert property (!duplicate)
      else $error("prefetch queue of thread %0d holds one line twice", t);

      a_clear_empties :
      assert property (clear[t] || s_csr_mmio_write |=> count == '0)
      else $error("prefetch queue of thread %0d not empty after its clear", t);

      a_clear_table :
      assert property (clear[t] |=> tab_valid_reg[t*TABLE+:TABLE] == '0)
      else $error("stride table of thread %0d not empty after its clear", t);

      a_push_enabled :
      assert property (push[t] |-> enabled)
      else $error("prefetch queued for thread %0d with its prefetcher off", t);

      a_offer_enabled :
      assert property (m_pfq_valid && offer_tid_reg == t && !enabled |-> count != '0)
      else $error("prefetch offered for thread %0d with its prefetcher off and its queue empty", t);
    end
  endgenerate

  // OFFER
  // The offered line is the head of its thread's queue until the miss pipe
  // takes it, and it stays there unless a clear removes it.
  wire [COUNT_W-1:0] offer_count = count_reg[offer_tid_reg*COUNT_W+:COUNT_W];
  wire [ LINE_W-1:0] offer_head = line_reg[offer_tid_reg*DEPTH*LINE_W+:LINE_W];

  a_offer_is_head :
  assert property (m_pfq_valid |-> offer_count != '0 && offer_head == m_pfq_line)
  else $error("offered prefetch is not the head of its queue");

  a_hold :
  assert property (m_pfq_valid && !s_pfq_ready && !clear[offer_tid_reg] |=>
      (m_pfq_valid || m_pfq_cancel) && $stable(
      m_pfq_line
  ))
  else $error("offered prefetch changed before the miss pipe took it");

  a_cancel_withholds :
  assert property (m_pfq_cancel |-> !m_pfq_valid)
  else $error("prefetch offered in the cycle of its cancel");

  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) $past(rst) |-> !m_pfq_valid)
  else $error("prefetch offered during reset");

endmodule

bind lvl_pf lvl_pf_chk #(
    .THREADS(THREADS)
) u_lvl_pf_chk (
    .clk             (clk),
    .rst             (rst),
    .s_csr_pf_ctrl   (s_csr_pf_ctrl),
    .s_csr_mmio_write(s_csr_mmio_write),
    .m_pfq_valid     (m_pfq_valid),
    .m_pfq_line      (m_pfq_line),
    .s_pfq_ready     (s_pfq_ready),
    .m_pfq_cancel    (m_pfq_cancel),
    .clear           (clear),
    .push            (u_queue.push),
    .count_reg       (u_queue.count_reg),
    .line_reg        (u_queue.line_reg),
    .offer_tid_reg   (u_queue.offer_tid_reg),
    .tab_valid_reg   (tab_valid_reg)
);
