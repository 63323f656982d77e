`include "lvl_defs.vh"

module lvl_top_cov #(
    parameter THREADS = 4
) (
    input logic                                clk,
    input logic                                rst,
    input logic [             `LVL_DISP_W-1:0] s_disp_valid,
    input logic [              `LVL_TID_W-1:0] s_disp_tid,
    input logic [  `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input logic [`LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size,
    input logic [ `LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo,
    input logic [ `LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    input logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_disp_lq_id,
    input logic [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_disp_sq_id,
    input logic [                         1:0] s_ld_valid,
    input logic [          2*`LVL_LQ_ID_W-1:0] s_ld_lq_id,
    input logic [            2*`LVL_XLEN-1:0] s_ld_base,
    input logic [           2*`LVL_OFF_W-1:0] s_ld_offset,
    input logic [                         1:0] m_ld_ready,
    input logic                                s_sta_valid,
    input logic [            `LVL_SQ_ID_W-1:0] s_sta_sq_id,
    input logic [               `LVL_XLEN-1:0] s_sta_base,
    input logic [              `LVL_OFF_W-1:0] s_sta_offset,
    input logic                                m_sta_ready,
    input logic [                         1:0] m_ldres_valid,
    input logic [            2*`LVL_TID_W-1:0] m_ldres_tid,
    input logic [            2*`LVL_ROB_W-1:0] m_ldres_rob,
    input logic [             2*`LVL_XLEN-1:0] m_ldres_data,
    input logic [                         1:0] m_ldres_exc,
    input logic [            2*`LVL_EXC_W-1:0] m_ldres_cause,
    input logic                                m_stdone_valid,
    input logic                                m_stdone_exc,
    input logic [              `LVL_EXC_W-1:0] m_stdone_cause,
    input logic                                s_walkres_valid,
    input logic [             `LVL_PGSZ_W-1:0] s_walkres_size,
    input logic                                s_walkres_fault,
    input logic                                s_walkres_error,
    input logic                                m_l2req_valid,
    input logic [             `LVL_L2REQ_W-1:0] m_l2req_op,
    input logic                                m_l2req_beat,
    input logic                                s_l2rsp_valid,
    input logic [             `LVL_L2RSP_W-1:0] s_l2rsp_op,
    input logic                                s_l2rsp_state,
    input logic                                s_l2rsp_beat,
    input logic                                s_l2rsp_error,
    input logic                                s_l2prb_valid,
    input logic                                s_l2prb_op,
    input logic                                m_l2prb_credit,
    input logic [                         2:0] alloc_sq_parts
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // MICRO-OPS BY ID
  // Results name only the thread and ROB ID, and issues only the queue ID, so
  // the class and size are kept from dispatch.
  logic [`LVL_OP_W-1:0] rob_op[4][256];
  logic [`LVL_AMO_W-1:0] rob_amo[4][256];
  logic [`LVL_SIZE_W-1:0] lq_size[128];
  logic [`LVL_SIZE_W-1:0] sq_size[64];

  always_ff @(posedge clk) begin
    for (int k = 0; k < `LVL_DISP_W; k++) begin
      if (s_disp_valid[k]) begin
        automatic logic [`LVL_OP_W-1:0] op = s_disp_op[k*`LVL_OP_W+:`LVL_OP_W];
        automatic logic [`LVL_SIZE_W-1:0] size = s_disp_size[k*`LVL_SIZE_W+:`LVL_SIZE_W];
        rob_op[s_disp_tid][s_disp_rob[k*`LVL_ROB_W+:`LVL_ROB_W]] <= op;
        rob_amo[s_disp_tid][s_disp_rob[k*`LVL_ROB_W+:`LVL_ROB_W]] <= s_disp_amo[k*`LVL_AMO_W+:`LVL_AMO_W];
        if (op == `LVL_OP_LOAD || op == `LVL_OP_LR) lq_size[m_disp_lq_id[k*`LVL_LQ_ID_W+:`LVL_LQ_ID_W]] <= size;
        if (op == `LVL_OP_STORE || op == `LVL_OP_SC || op == `LVL_OP_AMO)
          sq_size[m_disp_sq_id[k*`LVL_SQ_ID_W+:`LVL_SQ_ID_W]] <= size;
      end
    end
  end

  // RESULTS BY CLASS
  logic [8:0] amo_done;
  logic sc_pass;
  logic sc_fail;
  logic lr_done;
  logic [31:0] ld_causes;
  always_comb begin
    amo_done  = '0;
    sc_pass   = 1'b0;
    sc_fail   = 1'b0;
    lr_done   = 1'b0;
    ld_causes = '0;
    for (int p = 0; p < 2; p++) begin
      if (m_ldres_valid[p]) begin
        automatic logic [`LVL_TID_W-1:0] tid = m_ldres_tid[p*`LVL_TID_W+:`LVL_TID_W];
        automatic logic [`LVL_ROB_W-1:0] rob = m_ldres_rob[p*`LVL_ROB_W+:`LVL_ROB_W];
        if (m_ldres_exc[p]) begin
          ld_causes[m_ldres_cause[p*`LVL_EXC_W+:`LVL_EXC_W]] = 1'b1;
        end else begin
          case (rob_op[tid][rob])
            `LVL_OP_AMO: if (rob_amo[tid][rob] < 9) amo_done[rob_amo[tid][rob]] = 1'b1;
            `LVL_OP_SC: begin
              sc_pass = sc_pass || m_ldres_data[p*`LVL_XLEN+:`LVL_XLEN] == '0;
              sc_fail = sc_fail || m_ldres_data[p*`LVL_XLEN+:`LVL_XLEN] != '0;
            end
            `LVL_OP_LR: lr_done = 1'b1;
            default: ;
          endcase
        end
      end
    end
  end

  c_amo_swap: cover property (amo_done[`LVL_AMO_SWAP]);
  c_amo_add: cover property (amo_done[`LVL_AMO_ADD]);
  c_amo_xor: cover property (amo_done[`LVL_AMO_XOR]);
  c_amo_and: cover property (amo_done[`LVL_AMO_AND]);
  c_amo_or: cover property (amo_done[`LVL_AMO_OR]);
  c_amo_min: cover property (amo_done[`LVL_AMO_MIN]);
  c_amo_max: cover property (amo_done[`LVL_AMO_MAX]);
  c_amo_minu: cover property (amo_done[`LVL_AMO_MINU]);
  c_amo_maxu: cover property (amo_done[`LVL_AMO_MAXU]);
  c_sc_pass: cover property (sc_pass);
  c_sc_fail: cover property (sc_fail);
  c_lr: cover property (lr_done);

  // EXCEPTIONS
  c_exc_ld_page: cover property (ld_causes[`LVL_EXC_LD_PAGE]);
  c_exc_ld_access: cover property (ld_causes[`LVL_EXC_LD_ACCESS]);
  c_exc_ld_misalign: cover property (ld_causes[`LVL_EXC_LD_MISALIGN]);
  c_exc_st_page: cover property (ld_causes[`LVL_EXC_ST_PAGE] || m_stdone_valid && m_stdone_exc &&
                                 m_stdone_cause == `LVL_EXC_ST_PAGE);
  c_exc_st_access: cover property (ld_causes[`LVL_EXC_ST_ACCESS] || m_stdone_valid && m_stdone_exc &&
                                   m_stdone_cause == `LVL_EXC_ST_ACCESS);
  c_exc_st_misalign: cover property (ld_causes[`LVL_EXC_ST_MISALIGN]);

  // PAGE-CROSSING ISSUES
  function automatic logic crosses(input logic [`LVL_XLEN-1:0] base, input logic [`LVL_OFF_W-1:0] offset,
                                   input logic [`LVL_SIZE_W-1:0] size);
    logic [`LVL_XLEN-1:0] va = base + {{(`LVL_XLEN - `LVL_OFF_W) {offset[`LVL_OFF_W-1]}}, offset};
    return ({1'b0, va[11:0]} + (13'd1 << size)) > 13'd4096;
  endfunction

  logic ld_cross;
  always_comb begin
    ld_cross = 1'b0;
    for (int p = 0; p < 2; p++)
    if (s_ld_valid[p] && m_ld_ready[p])
      ld_cross = ld_cross || crosses(s_ld_base[p*`LVL_XLEN+:`LVL_XLEN], s_ld_offset[p*`LVL_OFF_W+:`LVL_OFF_W],
                                     lq_size[s_ld_lq_id[p*`LVL_LQ_ID_W+:`LVL_LQ_ID_W]]);
  end

  c_page_cross_load: cover property (ld_cross);
  c_page_cross_store: cover property (s_sta_valid && m_sta_ready && crosses(s_sta_base, s_sta_offset, sq_size[s_sta_sq_id]));

  // DTLB WALK RESULTS
  wire walk_ok = s_walkres_valid && !s_walkres_fault && !s_walkres_error;
  c_walk_4k: cover property (walk_ok && s_walkres_size == `LVL_PGSZ_4K);
  c_walk_2m: cover property (walk_ok && s_walkres_size == `LVL_PGSZ_2M);
  c_walk_1g: cover property (walk_ok && s_walkres_size == `LVL_PGSZ_1G);
  c_walk_fault: cover property (s_walkres_valid && s_walkres_fault);
  c_walk_error: cover property (s_walkres_valid && s_walkres_error);

  // L2 CHANNELS
  wire req_first = m_l2req_valid && !m_l2req_beat;
  c_l2req_gets: cover property (req_first && m_l2req_op == `LVL_L2REQ_GETS);
  c_l2req_getm: cover property (req_first && m_l2req_op == `LVL_L2REQ_GETM);
  c_l2req_putm: cover property (req_first && m_l2req_op == `LVL_L2REQ_PUTM);
  c_l2req_mmio_load: cover property (req_first && m_l2req_op == `LVL_L2REQ_UC_RD);
  c_l2req_mmio_store: cover property (req_first && m_l2req_op == `LVL_L2REQ_UC_WR);
  c_l2req_probe_ack: cover property (req_first && m_l2req_op == `LVL_L2REQ_PROBE_ACK);
  c_l2req_probe_ack_data: cover property (req_first && m_l2req_op == `LVL_L2REQ_PROBE_ACK_DATA);
  c_l2req_grant_ack: cover property (req_first && m_l2req_op == `LVL_L2REQ_GRANT_ACK);

  wire rsp_first = s_l2rsp_valid && !s_l2rsp_beat;
  c_l2rsp_grant_shared: cover property (rsp_first && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_state == `LVL_GRANT_SHARED);
  c_l2rsp_grant_unique: cover property (rsp_first && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_state == `LVL_GRANT_UNIQUE);
  c_l2rsp_put_ack: cover property (rsp_first && s_l2rsp_op == `LVL_L2RSP_PUT_ACK);
  c_l2rsp_mmio_load: cover property (rsp_first && s_l2rsp_op == `LVL_L2RSP_UC_RD);
  c_l2rsp_mmio_store: cover property (rsp_first && s_l2rsp_op == `LVL_L2RSP_UC_WR);
  c_l2rsp_error: cover property (s_l2rsp_valid && s_l2rsp_error);

  // Probe credits held by the L2: it may send a probe only while it has one.
  int probe_credits;
  always_ff @(posedge clk) begin
    if (rst) probe_credits <= `LVL_PROBE_CREDITS;
    else probe_credits <= probe_credits - int'(s_l2prb_valid) + int'(m_l2prb_credit);
  end

  c_probe_to_i: cover property (s_l2prb_valid && s_l2prb_op == `LVL_PROBE_TO_I);
  c_probe_to_s: cover property (s_l2prb_valid && s_l2prb_op == `LVL_PROBE_TO_S);
  c_probe_no_credit: cover property (probe_credits == 0);

  // SQ PARTITION LAYOUTS
  c_sq_parts_1: cover property (|s_disp_valid && alloc_sq_parts == 3'd1);
  c_sq_parts_2: cover property (|s_disp_valid && alloc_sq_parts == 3'd2);
  c_sq_parts_4: cover property (|s_disp_valid && alloc_sq_parts == 3'd4);

endmodule

bind lvl_top lvl_top_cov #(
    .THREADS(THREADS)
) u_lvl_top_cov (
    .alloc_sq_parts(alloc_sq_parts),
    .*
);
