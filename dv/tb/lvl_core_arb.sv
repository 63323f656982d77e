`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_core_arb
  import lvl_tb_pkg::*;
#(
    parameter int THREADS = 4
) (
    input logic clk,
    input logic rst,
    // offers
    input logic [THREADS-1:0] disp_req,
    input disp_offer_t disp_offer[THREADS],
    input logic [THREADS-1:0][1:0] ld_req,
    input ld_offer_t ld_offer[THREADS][2],
    input logic [THREADS-1:0] sta_req,
    input sta_offer_t sta_offer[THREADS],
    input logic [THREADS-1:0] std_req,
    input std_offer_t std_offer[THREADS],
    input logic [THREADS-1:0] commit_req,
    input commit_offer_t commit_offer[THREADS],
    input logic [THREADS-1:0] flush_req,
    input logic [THREADS-1:0][`LVL_ROB_W-1:0] flush_rob,
    // grants
    output logic [THREADS-1:0] disp_gnt,
    output logic [THREADS-1:0][1:0] ld_gnt,
    output logic [THREADS-1:0] sta_gnt,
    output logic [THREADS-1:0] std_gnt,
    output logic [THREADS-1:0] commit_gnt,
    output logic [THREADS-1:0] flush_gnt,
    // LSU ports
    output logic [`LVL_DISP_W-1:0] s_disp_valid,
    output logic [`LVL_TID_W-1:0] s_disp_tid,
    output logic [`LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    output logic [`LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size,
    output logic [`LVL_DISP_W-1:0] s_disp_unsigned,
    output logic [`LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo,
    output logic [`LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    output logic [`LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch,
    output logic [1:0] s_ld_valid,
    output logic [2*`LVL_LQ_ID_W-1:0] s_ld_lq_id,
    output logic [2*`LVL_XLEN-1:0] s_ld_base,
    output logic [2*`LVL_OFF_W-1:0] s_ld_offset,
    output logic s_sta_valid,
    output logic [`LVL_SQ_ID_W-1:0] s_sta_sq_id,
    output logic [`LVL_XLEN-1:0] s_sta_base,
    output logic [`LVL_OFF_W-1:0] s_sta_offset,
    output logic s_std_valid,
    output logic [`LVL_SQ_ID_W-1:0] s_std_sq_id,
    output logic [`LVL_XLEN-1:0] s_std_data,
    output logic s_commit_valid,
    output logic [`LVL_TID_W-1:0] s_commit_tid,
    output logic [`LVL_DISP_W-1:0] s_commit_lq_valid,
    output logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_commit_lq_id,
    output logic [`LVL_DISP_CNT_W-1:0] s_commit_sq_count,
    output logic s_flush_valid,
    output logic [`LVL_TID_W-1:0] s_flush_tid,
    output logic [`LVL_ROB_W-1:0] s_flush_rob
);

  int first;  // thread with the highest priority this cycle

  always @(posedge clk) begin
    if (rst) first <= 0;
    else first <= (first + 1) % THREADS;
  end

  function automatic int pick(logic [THREADS-1:0] req);
    for (int k = 0; k < THREADS; k++) if (req[(first+k)%THREADS]) return (first + k) % THREADS;
    return -1;
  endfunction

  always_comb begin
    int winner;
    logic [THREADS-1:0] pipe_req;

    disp_gnt = '0;
    ld_gnt = '0;
    sta_gnt = '0;
    std_gnt = '0;
    commit_gnt = '0;
    flush_gnt = '0;
    s_disp_valid = '0;
    s_disp_tid = '0;
    s_disp_op = '0;
    s_disp_size = '0;
    s_disp_unsigned = '0;
    s_disp_amo = '0;
    s_disp_rob = '0;
    s_disp_pch = '0;
    s_ld_valid = '0;
    s_ld_lq_id = '0;
    s_ld_base = '0;
    s_ld_offset = '0;
    s_sta_valid = 0;
    s_sta_sq_id = '0;
    s_sta_base = '0;
    s_sta_offset = '0;
    s_std_valid = 0;
    s_std_sq_id = '0;
    s_std_data = '0;
    s_commit_valid = 0;
    s_commit_tid = '0;
    s_commit_lq_valid = '0;
    s_commit_lq_id = '0;
    s_commit_sq_count = '0;
    s_flush_valid = 0;
    s_flush_tid = '0;
    s_flush_rob = '0;

    // DISPATCH
    winner = pick(disp_req);
    if (winner >= 0) begin
      disp_gnt[winner] = 1;
      s_disp_valid = disp_offer[winner].valid;
      s_disp_tid = winner[`LVL_TID_W-1:0];
      s_disp_op = disp_offer[winner].op;
      s_disp_size = disp_offer[winner].size;
      s_disp_unsigned = disp_offer[winner].uns;
      s_disp_amo = disp_offer[winner].amo;
      s_disp_rob = disp_offer[winner].rob;
      s_disp_pch = disp_offer[winner].pch;
    end

    // LOAD PIPES
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < THREADS; t++) pipe_req[t] = ld_req[t][p];
      winner = pick(pipe_req);
      if (winner >= 0) begin
        ld_gnt[winner][p] = 1;
        s_ld_valid[p] = 1;
        s_ld_lq_id[p*`LVL_LQ_ID_W+:`LVL_LQ_ID_W] = ld_offer[winner][p].lq_id;
        s_ld_base[p*`LVL_XLEN+:`LVL_XLEN] = ld_offer[winner][p].base;
        s_ld_offset[p*`LVL_OFF_W+:`LVL_OFF_W] = ld_offer[winner][p].offset;
      end
    end

    // STORE ADDRESS AND DATA
    winner = pick(sta_req);
    if (winner >= 0) begin
      sta_gnt[winner] = 1;
      s_sta_valid = 1;
      s_sta_sq_id = sta_offer[winner].sq_id;
      s_sta_base = sta_offer[winner].base;
      s_sta_offset = sta_offer[winner].offset;
    end
    winner = pick(std_req);
    if (winner >= 0) begin
      std_gnt[winner] = 1;
      s_std_valid = 1;
      s_std_sq_id = std_offer[winner].sq_id;
      s_std_data = std_offer[winner].data;
    end

    // COMMIT AND FLUSH
    winner = pick(commit_req);
    if (winner >= 0) begin
      commit_gnt[winner] = 1;
      s_commit_valid = 1;
      s_commit_tid = winner[`LVL_TID_W-1:0];
      s_commit_lq_valid = commit_offer[winner].lq_valid;
      s_commit_lq_id = commit_offer[winner].lq_id;
      s_commit_sq_count = commit_offer[winner].sq_count;
    end
    winner = pick(flush_req);
    if (winner >= 0) begin
      flush_gnt[winner] = 1;
      s_flush_valid = 1;
      s_flush_tid = winner[`LVL_TID_W-1:0];
      s_flush_rob = flush_rob[winner];
    end
  end

endmodule
