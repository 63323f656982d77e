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
    input logic                                   req_want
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
                   u_chan.ucr_pend_reg || u_chan.ucw_pend_reg)
);
