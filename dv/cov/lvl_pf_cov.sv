`include "lvl_defs.vh"

module lvl_pf_cov #(
    parameter THREADS = 4
) (
    input logic                               clk,
    input logic                               rst,
    input logic [                        1:0] upd_valid,
    input logic [                        1:0] upd_hit,
    input logic [                        1:0] upd_zero,
    input logic [                        1:0] upd_match,
    input logic [                        3:0] upd_conf,
    input logic [                        1:0] tgt_valid,
    input logic [                        1:0] tgt_stride,
    input logic [                        1:0] tgt_take,
    input logic [                        1:0] tgt_repeat,
    input logic [                        1:0] tgt_in_page,
    input logic [                        1:0] enq_valid,
    input logic [                        1:0] enq_mmio,
    input logic [                THREADS-1:0] cand,
    input logic [                THREADS-1:0] full,
    input logic [                THREADS-1:0] dup,
    input logic [                THREADS-1:0] push,
    input logic [THREADS*`LVL_PF_COUNT_W-1:0] count_reg,
    input logic [                THREADS-1:0] s_csr_pf_clear,
    input logic                               s_csr_mmio_write,
    input logic [                THREADS-1:0] active_fall,
    input logic                               m_pfq_valid,
    input logic                               s_pfq_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // TRAINING
  c_trained: cover property (|(upd_valid & upd_hit & ~upd_zero));
  wire confirmed = (upd_valid[0] && upd_match[0] && upd_conf[1:0] == 2'd1) ||
      (upd_valid[1] && upd_match[1] && upd_conf[3:2] == 2'd1);
  c_confirmed: cover property (confirmed);

  // TARGETS
  c_stride_request: cover property (|(tgt_take & tgt_stride));
  c_next_request: cover property (|(tgt_take & ~tgt_stride));
  c_repeat_drop: cover property (|(tgt_valid & tgt_repeat));
  c_page_stop: cover property (|(tgt_valid & ~tgt_in_page));

  // QUEUES
  c_mmio_drop: cover property (|(enq_valid & enq_mmio));
  c_full_drop: cover property (|(cand & full));
  c_duplicate_drop: cover property (|(cand & dup & ~full));
  c_push_behind: cover property (|push && count_reg != '0);
  c_offer_held: cover property (m_pfq_valid && !s_pfq_ready);

  // CLEARS
  c_clear_ctrl: cover property (|s_csr_pf_clear);
  c_clear_mmio: cover property (s_csr_mmio_write && count_reg != '0);
  c_clear_active: cover property (|active_fall);

endmodule

bind lvl_pf lvl_pf_cov #(
    .THREADS(THREADS)
) u_lvl_pf_cov (
    .clk             (clk),
    .rst             (rst),
    .upd_valid       (upd_valid_reg),
    .upd_hit         (upd_hit_reg),
    .upd_zero        (upd_zero_reg),
    .upd_match       ({g_upd[1].match, g_upd[0].match}),
    .upd_conf        ({g_upd[1].conf, g_upd[0].conf}),
    .tgt_valid       (tgt_valid_reg),
    .tgt_stride      (tgt_stride_reg),
    .tgt_take        (tgt_take),
    .tgt_repeat      (tgt_repeat),
    .tgt_in_page     ({g_tgt[1].in_page, g_tgt[0].in_page}),
    .enq_valid       (enq_valid_reg),
    .enq_mmio        (u_queue.mmio),
    .cand            (u_queue.cand),
    .full            (u_queue.full),
    .dup             (u_queue.dup),
    .push            (u_queue.push),
    .count_reg       (u_queue.count_reg),
    .s_csr_pf_clear  (s_csr_pf_clear),
    .s_csr_mmio_write(s_csr_mmio_write),
    .active_fall     (active_reg & ~s_active),
    .m_pfq_valid     (m_pfq_valid),
    .s_pfq_ready     (s_pfq_ready)
);
