`include "lvl_defs.vh"

module lvl_miss_cov #(
    parameter MSHR_ENTRIES = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   s_l2prb_valid,
    input logic [                  `LVL_PA_W-1:0] s_l2prb_addr,
    input logic [               MSHR_ENTRIES-1:0] mshr_valid,
    input logic [             MSHR_ENTRIES*2-1:0] mshr_phase,
    input logic [   MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input logic [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    input logic [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    input logic                                   free,
    input logic                                   ack_ok,
    input logic                                   req_ok,
    input logic                                   send_ack,
    input logic                                   send_req,
    input logic                                   ack_valid,
    input logic                                   req_want,
    input logic [               MSHR_ENTRIES-1:0] mshr_mark,
    input logic                                   pf_v1,
    input logic [                           14:0] pf_drop,
    input logic                                   pf_alloc,
    input logic [               MSHR_ENTRIES-1:0] pf_join0,
    input logic [               MSHR_ENTRIES-1:0] pf_join1,
    input logic [               MSHR_ENTRIES-1:0] pf_join_wait,
    input logic                                   pf_grant_error
);

  localparam int LINE_W = `LVL_LINE_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PROBE AGAINST MSHR AND WRITEBACK STATE
  wire [LINE_W-1:0] probe_line = s_l2prb_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W];
  logic [3:0] probe_phase;
  logic [3:0] probe_wb;
  always_comb begin
    probe_phase = '0;
    probe_wb    = '0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_valid[i] && mshr_line[i*LINE_W+:LINE_W] == probe_line) probe_phase[mshr_phase[i*2+:2]] = 1'b1;
    end
    for (int i = 0; i < `LVL_WB_ENTRIES; i++)
    if (wb_line[i*LINE_W+:LINE_W] == probe_line) probe_wb[wb_state[i*2+:2]] = 1'b1;
  end

  c_probe_mshr_victim: cover property (s_l2prb_valid && probe_phase[0]);
  c_probe_mshr_wb: cover property (s_l2prb_valid && probe_phase[1]);
  c_probe_mshr_ready: cover property (s_l2prb_valid && probe_phase[2]);
  c_probe_mshr_sent: cover property (s_l2prb_valid && probe_phase[3]);
  c_probe_wb_read: cover property (s_l2prb_valid && probe_wb[1]);
  c_probe_wb_data: cover property (s_l2prb_valid && probe_wb[2]);
  c_probe_wb_addr: cover property (s_l2prb_valid && probe_wb[3]);

  // PREFETCH REQUESTS
  // pf_drop holds the reasons in the order of the labels below.
  logic probe_marked;
  always_comb begin
    probe_marked = 1'b0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (mshr_valid[i] && mshr_mark[i] && mshr_line[i*LINE_W+:LINE_W] == probe_line) probe_marked = 1'b1;
    end
  end

  c_pf_drop_present: cover property (pf_v1 && pf_drop[0]);
  c_pf_drop_mshr: cover property (pf_v1 && pf_drop[1]);
  c_pf_drop_fill: cover property (pf_v1 && pf_drop[2]);
  c_pf_drop_writeback: cover property (pf_v1 && pf_drop[3]);
  c_pf_drop_no_victim: cover property (pf_v1 && pf_drop[4]);
  c_pf_drop_dirty: cover property (pf_v1 && pf_drop[5]);
  c_pf_drop_reservation: cover property (pf_v1 && pf_drop[6]);
  c_pf_drop_reserve: cover property (pf_v1 && pf_drop[7]);
  c_pf_drop_waiter: cover property (pf_v1 && pf_drop[8]);
  c_pf_drop_wb_entries: cover property (pf_v1 && pf_drop[9]);
  c_pf_drop_credits: cover property (pf_v1 && pf_drop[10]);
  c_pf_drop_mmio: cover property (pf_v1 && pf_drop[11]);
  c_pf_drop_cancel: cover property (pf_v1 && pf_drop[12]);
  c_pf_drop_side_busy: cover property (pf_v1 && pf_drop[13]);
  c_pf_drop_channel_busy: cover property (pf_v1 && pf_drop[14]);
  c_pf_alloc: cover property (pf_alloc);
  c_pf_join_pipe0: cover property (|(mshr_mark & pf_join0));
  c_pf_join_pipe1: cover property (|(mshr_mark & pf_join1));
  c_pf_probe_marked: cover property (s_l2prb_valid && probe_marked);
  c_pf_grant_error: cover property (pf_grant_error);

  // L2 REQUEST CLASSES AND CREDITS
  c_l2_req_sent: cover property (send_req);
  c_l2_req_no_credit: cover property (free && req_want && !req_ok);
  c_l2_ack_sent: cover property (send_ack);

endmodule

bind lvl_miss lvl_miss_cov #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_lvl_miss_cov (
    .clk          (clk),
    .rst          (rst),
    .s_l2prb_valid(s_l2prb_valid),
    .s_l2prb_addr (s_l2prb_addr),
    .mshr_valid   (u_mshr.valid_reg),
    .mshr_phase   (u_mshr.phase_reg),
    .mshr_line    (u_mshr.line_reg),
    .wb_state     (wb_state),
    .wb_line      (wb_line),
    .free         (u_chan.free),
    .ack_ok       (u_chan.ack_ok),
    .req_ok       (u_chan.req_ok),
    .send_ack     (u_chan.send_ack),
    .send_req     (u_chan.send_req),
    .ack_valid    (u_chan.ack_valid || (|u_chan.gack_pend_reg)),
    .req_want     (u_chan.putm_found || (|u_chan.mshr_ready) || u_chan.new_valid ||
                   u_chan.ucr_pend_reg || u_chan.ucw_pend_reg),
    .mshr_mark    (u_mshr.mark_reg),
    .pf_v1        (u_mshr.u_pipe.v1_pfq_reg),
    .pf_drop      ({u_mshr.side_pfq && u_mshr.allocs && u_mshr.pfq_fit && !u_mshr.new_room,
                    u_mshr.side_own,
                    u_mshr.u_pipe.pfq_cancelled,
                    u_mshr.u_pipe.pfq_mmio,
                    u_mshr.u_pipe.pfq_credit_low,
                    u_mshr.u_pipe.pfq_wb_low,
                    u_mshr.u_pipe.pfq_waiter,
                    u_mshr.u_pipe.pfq_reserve_low,
                    u_mshr.u_pipe.pfq_reserved,
                    u_mshr.u_pipe.pfq_dirty,
                    u_mshr.u_pipe.pfq_no_victim,
                    u_mshr.side_pfq && u_mshr.wbs,
                    u_mshr.side_pfq && u_mshr.u_cam.fill_busy,
                    u_mshr.side_pfq && u_mshr.attachs,
                    u_mshr.u_pipe.pfq_present}),
    .pf_alloc     (u_mshr.pfq_alloc),
    .pf_join0     (u_mshr.join0),
    .pf_join1     (u_mshr.join1),
    .pf_join_wait (u_mshr.joins),
    .pf_grant_error(u_fill.rsp_grant && u_fill.rsp_beat && u_fill.err_any && u_fill.grant_pf)
);
