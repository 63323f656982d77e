`include "lvl_defs.vh"

module lvl_pf_drop_chk #(
    parameter MSHR_ENTRIES = 16
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic                                    s_pfq_valid,
    input logic [                 `LVL_LINE_W-1:0] s_pfq_line,
    input logic                                    m_pfq_ready,
    input logic                                    s_pfq_cancel,
    input logic [              `LVL_MSHR_ID_W-1:0] s_pfq_reserve,
    input logic [                 2*`LVL_PA_W-1:0] s_mmio_base,
    input logic [                 2*`LVL_PA_W-1:0] s_mmio_mask,
    input logic [                            1:0] s_mmio_en,
    input logic [            `LVL_MAX_THREADS-1:0] s_resv_valid,
    input logic [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] s_resv_line,
    input logic                                    s_mw_valid,
    input logic                                    own_pend,
    input logic [               MSHR_ENTRIES-1:0] mshr_valid,
    input logic [             MSHR_ENTRIES*2-1:0] mshr_phase,
    input logic [   MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input logic [               MSHR_ENTRIES-1:0] mshr_mark,
    input logic [             `LVL_WB_ENTRIES-1:0] wb_busy,
    input logic [                            5:0] req_credit,
    input logic                                    evict_valid,
    input logic [                 `LVL_LINE_W-1:0] evict_line,
    input logic                                    wba_valid,
    input logic [                            3:0] m_mr_status,
    input logic [            2*`LVL_MSHR_ID_W-1:0] m_mr_id,
    input logic                                    m_mg_valid,
    input logic [              `LVL_MSHR_ID_W-1:0] m_mg_mshr_id,
    input logic                                    m_pfq_sent,
    input logic                                    m_l2req_valid,
    input logic [                `LVL_L2REQ_W-1:0] m_l2req_op,
    input logic [                `LVL_L2_ID_W-1:0] m_l2req_id,
    input logic [                   `LVL_PA_W-1:0] m_l2req_addr
);

  localparam int N = MSHR_ENTRIES;
  localparam int LINE_W = `LVL_LINE_W;
  localparam int PA_W = `LVL_PA_W;
  localparam int OFF_W = `LVL_LINE_OFF_W;
  localparam logic [1:0] MR_ALLOC = 2'd1;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // RULES OF THE CURRENT CYCLE
  localparam logic [1:0] PHASE_SENT = 2'd3;

  int free_mshrs;
  int unsent;
  int free_wb;
  logic victim_reserved;

  always_comb begin
    free_mshrs = 0;
    unsent = 0;
    for (int i = 0; i < N; i++) begin
      free_mshrs += !mshr_valid[i];
      unsent += mshr_valid[i] && (mshr_phase[i*2+:2] != PHASE_SENT);
    end
    free_wb = 0;
    for (int b = 0; b < `LVL_WB_ENTRIES; b++) free_wb += !wb_busy[b];
    victim_reserved = 1'b0;
    for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
      if (evict_valid && s_resv_valid[t] && s_resv_line[t*LINE_W+:LINE_W] == evict_line) victim_reserved = 1'b1;
    end
  end

  wire rules_ok = (free_mshrs > int'(s_pfq_reserve)) && (free_wb >= 2) && (int'(req_credit) >= unsent + 2) && !s_mw_valid &&
                  !own_pend && !wba_valid && !victim_reserved;

  // PREFETCH ALLOCATIONS
  // An entry that becomes valid with its mark set was allocated by a
  // prefetch request in the cycle before.
  logic [N-1:0] pf_new;
  logic [N-1:0] load_new;
  logic         rules_ok_q;
  logic         cancel_q;
  logic         cancel_qq;
  logic [N-1:0] mmio_q;
  logic [N-1:0] valid_q;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      pf_new[i] = mshr_valid[i] && !valid_q[i] && mshr_mark[i];
    end
  end

  always_ff @(posedge clk) begin
    valid_q    <= rst ? '0 : mshr_valid;
    rules_ok_q <= rules_ok;
    cancel_q   <= s_pfq_cancel;
    cancel_qq  <= cancel_q;
  end

  // The MMIO registers of the allocation cycle, in which the GetS is sent,
  // are compared with the line of the message one cycle later.
  logic [2*PA_W-1:0] base_q;
  logic [2*PA_W-1:0] mask_q;
  logic [1:0] en_q;

  always_ff @(posedge clk) begin
    base_q <= s_mmio_base;
    mask_q <= s_mmio_mask;
    en_q   <= s_mmio_en;
  end

  wire [LINE_W-1:0] req_line = m_l2req_addr[PA_W-1:OFF_W];
  logic req_mmio_q;

  always_comb begin
    req_mmio_q = 1'b0;
    for (int i = 0; i < N; i++) begin
      mmio_q[i] = 1'b0;
      for (int r = 0; r < 2; r++) begin
        if (en_q[r] && (((mshr_line[i*LINE_W+:LINE_W] ^ base_q[r*PA_W+OFF_W+:LINE_W]) &
                         mask_q[r*PA_W+OFF_W+:LINE_W]) == '0))
          mmio_q[i] = 1'b1;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (en_q[r] && (((req_line ^ base_q[r*PA_W+OFF_W+:LINE_W]) & mask_q[r*PA_W+OFF_W+:LINE_W]) == '0))
        req_mmio_q = 1'b1;
    end
  end

  // PREFETCH GETS
  // An entry allocated by a prefetch stays owned by it until it is freed.
  // Its only request is the GetS of its allocation cycle, which is on the
  // channel in the cycle after.
  logic [N-1:0] pf_owned;

  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      pf_owned[i] <= rst ? 1'b0 : pf_new[i] || (pf_owned[i] && mshr_valid[i]);
    end
  end

  wire req_get = m_l2req_valid && (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM);
  wire req_pf_gets = req_get && (m_l2req_id < N) && pf_new[m_l2req_id];

  genvar e;
  generate
    for (e = 0; e < N; e = e + 1) begin : g_entry
      a_pf_alloc_rules :
      assert property (pf_new[e] |-> rules_ok_q);

      a_pf_alloc_not_mmio :
      assert property (pf_new[e] |-> !mmio_q[e] && !cancel_q && !cancel_qq);

      a_pf_gets_at_alloc :
      assert property (pf_new[e] |-> req_get && (m_l2req_op == `LVL_L2REQ_GETS) &&
                       (m_l2req_id == e) && (req_line == mshr_line[e*LINE_W+:LINE_W]));

      a_pf_gets_once :
      assert property (req_get && (m_l2req_id == e) |-> !pf_owned[e]);

      // Taken in V0, allocated in V1: a prefetch never waits in the pipe.
      a_pf_alloc_in_v1 :
      assert property (pf_new[e] |-> $past(
          m_pfq_ready, 2
      ) && (mshr_line[e*LINE_W+:LINE_W] == $past(
          s_pfq_line, 2
      )));
    end
  endgenerate

  a_pf_one_alloc :
  assert property ($onehot0(pf_new));

  // A prefetch never takes the allocation of a load miss in LS1.
  a_pf_no_load_alloc :
  assert property ((|pf_new) |-> (m_mr_status[1:0] != MR_ALLOC) && (m_mr_status[3:2] != MR_ALLOC));

  a_pf_gets_not_mmio :
  assert property (req_pf_gets |-> !req_mmio_q);

  // PERF_PF_GETS counts each prefetch GetS, joined or not.
  a_pf_sent_count :
  assert property (m_pfq_sent == req_pf_gets);

  a_pf_ready_valid :
  assert property (m_pfq_ready |-> s_pfq_valid);

  // A marked MSHR is never a load's primary miss.
  a_pf_mark_load_alloc0 :
  assert property (m_mr_status[1:0] == MR_ALLOC |-> !mshr_mark[m_mr_id[0+:`LVL_MSHR_ID_W]]);

  a_pf_mark_load_alloc1 :
  assert property (m_mr_status[3:2] == MR_ALLOC |-> !mshr_mark[m_mr_id[`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W]]);

  a_pf_mark_waiting_load :
  assert property (m_mg_valid |=> !mshr_mark[$past(m_mg_mshr_id)]);

endmodule

bind lvl_miss lvl_pf_drop_chk #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_lvl_pf_drop_chk (
    .clk          (clk),
    .rst          (rst),
    .s_pfq_valid  (s_pfq_valid),
    .s_pfq_line   (s_pfq_line),
    .m_pfq_ready  (m_pfq_ready),
    .s_pfq_cancel (s_pfq_cancel),
    .s_pfq_reserve(s_pfq_reserve),
    .s_mmio_base  (s_mmio_base),
    .s_mmio_mask  (s_mmio_mask),
    .s_mmio_en    (s_mmio_en),
    .s_resv_valid (s_resv_valid),
    .s_resv_line  (s_resv_line),
    .s_mw_valid   (s_mw_valid),
    .own_pend     (u_mshr.own_pend_reg),
    .mshr_valid   (u_mshr.valid_reg),
    .mshr_phase   (u_mshr.phase_reg),
    .mshr_line    (u_mshr.line_reg),
    .mshr_mark    (u_mshr.mark_reg),
    .wb_busy      (wb_busy),
    .req_credit   (u_chan.req_credit_reg),
    .evict_valid  (evict_valid),
    .evict_line   (evict_line),
    .wba_valid    (wba_valid),
    .m_mr_status  (m_mr_status),
    .m_mr_id      (m_mr_id),
    .m_mg_valid   (m_mg_valid),
    .m_mg_mshr_id (m_mg_mshr_id),
    .m_pfq_sent   (m_pfq_sent),
    .m_l2req_valid(m_l2req_valid),
    .m_l2req_op   (m_l2req_op),
    .m_l2req_id   (m_l2req_id),
    .m_l2req_addr (m_l2req_addr)
);
