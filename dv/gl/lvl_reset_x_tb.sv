// Reset from unknown state: every control output must be known after reset.
`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_reset_x_tb #(
    parameter int RESET_CYCLES = 8,
    parameter int CHECK_CYCLES = 32
);

  localparam int T = 4;
  localparam int PERIOD = 2500;

  logic clk = 0;
  logic rst = 1;

  always #(PERIOD / 2) clk = ~clk;

  // INPUTS, HELD IDLE
  logic [`LVL_DISP_W-1:0] s_disp_valid = '0;
  logic [`LVL_TID_W-1:0] s_disp_tid = '0;
  logic [`LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op = '0;
  logic [`LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size = '0;
  logic [`LVL_DISP_W-1:0] s_disp_unsigned = '0;
  logic [`LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo = '0;
  logic [`LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob = '0;
  logic [`LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch = '0;
  logic [1:0] s_ld_valid = '0;
  logic [2*`LVL_LQ_ID_W-1:0] s_ld_lq_id = '0;
  logic [2*`LVL_XLEN-1:0] s_ld_base = '0;
  logic [2*`LVL_OFF_W-1:0] s_ld_offset = '0;
  logic s_sta_valid = 0;
  logic [`LVL_SQ_ID_W-1:0] s_sta_sq_id = '0;
  logic [`LVL_XLEN-1:0] s_sta_base = '0;
  logic [`LVL_OFF_W-1:0] s_sta_offset = '0;
  logic s_std_valid = 0;
  logic [`LVL_SQ_ID_W-1:0] s_std_sq_id = '0;
  logic [`LVL_XLEN-1:0] s_std_data = '0;
  logic s_commit_valid = 0;
  logic [`LVL_TID_W-1:0] s_commit_tid = '0;
  logic [`LVL_DISP_W-1:0] s_commit_lq_valid = '0;
  logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_commit_lq_id = '0;
  logic [`LVL_DISP_CNT_W-1:0] s_commit_sq_count = '0;
  logic s_flush_valid = 0;
  logic [`LVL_TID_W-1:0] s_flush_tid = '0;
  logic [`LVL_ROB_W-1:0] s_flush_rob = '0;
  logic [T-1:0] s_turn_valid = '0;
  logic [T*`LVL_ROB_W-1:0] s_turn_rob = '0;
  logic [T*`LVL_SATP_MODE_W-1:0] s_satp_mode = '0;
  logic [T*`LVL_ASID_W-1:0] s_satp_asid = '0;
  logic [T*`LVL_PPN_W-1:0] s_satp_ppn = '0;
  logic [T*`LVL_PRIV_W-1:0] s_priv = '0;
  logic [T-1:0] s_sum = '0;
  logic [T-1:0] s_mxr = '0;
  logic s_sfence_valid = 0;
  logic [`LVL_TID_W-1:0] s_sfence_tid = '0;
  logic [`LVL_ASID_W-1:0] s_sfence_asid = '0;
  logic [`LVL_XLEN-1:0] s_sfence_vaddr = '0;
  logic s_sfence_all_asid = 0;
  logic s_sfence_all_addr = 0;
  logic [T-1:0] s_active = '1;
  logic s_walk_ready = 1;
  logic s_walkres_valid = 0;
  logic [`LVL_WALK_ID_W-1:0] s_walkres_id = '0;
  logic [`LVL_PPN_W-1:0] s_walkres_ppn = '0;
  logic [`LVL_PGSZ_W-1:0] s_walkres_size = '0;
  logic [`LVL_PERM_W-1:0] s_walkres_perm = '0;
  logic s_walkres_fault = 0;
  logic s_walkres_error = 0;
  logic [`LVL_L2_CLASSES-1:0] s_l2req_credit = '0;
  logic s_l2rsp_valid = 0;
  logic [`LVL_L2RSP_W-1:0] s_l2rsp_op = '0;
  logic [`LVL_L2_ID_W-1:0] s_l2rsp_id = '0;
  logic s_l2rsp_state = 0;
  logic [`LVL_BEAT_W-1:0] s_l2rsp_data = '0;
  logic s_l2rsp_beat = 0;
  logic s_l2rsp_error = 0;
  logic s_l2prb_valid = 0;
  logic [`LVL_PA_W-1:0] s_l2prb_addr = '0;
  logic s_l2prb_op = 0;
  logic s_csr_valid = 0;
  logic s_csr_write = 0;
  logic [`LVL_CSR_ADDR_W-1:0] s_csr_addr = '0;
  logic [63:0] s_csr_wdata = '0;

  // OUTPUTS
  logic [T-1:0] m_disp_ready;
  logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_disp_lq_id;
  logic [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_disp_sq_id;
  logic [1:0] m_ld_ready;
  logic m_sta_ready;
  logic m_std_ready;
  logic [1:0] m_ldres_valid;
  logic [2*`LVL_TID_W-1:0] m_ldres_tid;
  logic [2*`LVL_ROB_W-1:0] m_ldres_rob;
  logic [2*`LVL_XLEN-1:0] m_ldres_data;
  logic [1:0] m_ldres_exc;
  logic [2*`LVL_EXC_W-1:0] m_ldres_cause;
  logic [2*`LVL_XLEN-1:0] m_ldres_tval;
  logic [1:0] m_wake_valid;
  logic [2*`LVL_TID_W-1:0] m_wake_tid;
  logic [2*`LVL_ROB_W-1:0] m_wake_rob;
  logic [1:0] m_replay_valid;
  logic [2*`LVL_TID_W-1:0] m_replay_tid;
  logic [2*`LVL_ROB_W-1:0] m_replay_rob;
  logic m_stdone_valid;
  logic [`LVL_TID_W-1:0] m_stdone_tid;
  logic [`LVL_ROB_W-1:0] m_stdone_rob;
  logic m_stdone_exc;
  logic [`LVL_EXC_W-1:0] m_stdone_cause;
  logic [`LVL_XLEN-1:0] m_stdone_tval;
  logic [T-1:0] m_squash_valid;
  logic [T*`LVL_ROB_W-1:0] m_squash_rob;
  logic m_started_valid;
  logic [`LVL_TID_W-1:0] m_started_tid;
  logic [`LVL_ROB_W-1:0] m_started_rob;
  logic [T-1:0] m_st_error;
  logic m_walk_valid;
  logic [`LVL_WALK_ID_W-1:0] m_walk_id;
  logic [`LVL_TID_W-1:0] m_walk_tid;
  logic [`LVL_VPN_W-1:0] m_walk_vpn;
  logic [`LVL_SATP_MODE_W-1:0] m_walk_mode;
  logic [`LVL_ASID_W-1:0] m_walk_asid;
  logic [`LVL_PPN_W-1:0] m_walk_root;
  logic m_l2req_valid;
  logic [`LVL_L2REQ_W-1:0] m_l2req_op;
  logic [`LVL_L2_ID_W-1:0] m_l2req_id;
  logic [`LVL_PA_W-1:0] m_l2req_addr;
  logic [`LVL_SIZE_W-1:0] m_l2req_size;
  logic [`LVL_MASK_W-1:0] m_l2req_mask;
  logic [`LVL_BEAT_W-1:0] m_l2req_data;
  logic m_l2req_beat;
  logic m_l2req_last;
  logic m_l2req_poison;
  logic m_l2prb_credit;
  logic m_csr_ready;
  logic m_csr_rvalid;
  logic [63:0] m_csr_rdata;
  logic [1:0] m_ras_irq;
  logic [1:0] m_vis_valid;
  logic [2*`LVL_TID_W-1:0] m_vis_tid;
  logic [2*`LVL_PA_W-1:0] m_vis_addr;
  logic [2*`LVL_MASK_W-1:0] m_vis_mask;
  logic [2*`LVL_XLEN-1:0] m_vis_data;

  // DESIGN UNDER TEST
  // The default build, so that the same bench runs the RTL and the netlist.
  lvl_top u_dut (.*);

  // CHECK
  // Valids, readies, credits and the store error flags. The fields that a
  // valid qualifies, flags and beat marks included, may stay unknown.
  int unknown_count = 0;
  bit reported[string];

  task automatic check(input string name, input logic [63:0] value, input int width);
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index]) && !reported.exists(name)) begin
        reported[name] = 1;
        unknown_count++;
        $error("%s is unknown after reset (bit %0d, %0t)", name, bit_index, $time);
      end
    end
  endtask

  task automatic check_controls();
    check("m_disp_ready", 64'(m_disp_ready), T);
    check("m_ld_ready", 64'(m_ld_ready), 2);
    check("m_sta_ready", 64'(m_sta_ready), 1);
    check("m_std_ready", 64'(m_std_ready), 1);
    check("m_ldres_valid", 64'(m_ldres_valid), 2);
    check("m_wake_valid", 64'(m_wake_valid), 2);
    check("m_replay_valid", 64'(m_replay_valid), 2);
    check("m_stdone_valid", 64'(m_stdone_valid), 1);
    check("m_squash_valid", 64'(m_squash_valid), T);
    check("m_started_valid", 64'(m_started_valid), 1);
    check("m_st_error", 64'(m_st_error), T);
    check("m_walk_valid", 64'(m_walk_valid), 1);
    check("m_l2req_valid", 64'(m_l2req_valid), 1);
    check("m_l2prb_credit", 64'(m_l2prb_credit), 1);
    check("m_csr_ready", 64'(m_csr_ready), 1);
    check("m_csr_rvalid", 64'(m_csr_rvalid), 1);
    check("m_vis_valid", 64'(m_vis_valid), 2);
    check("m_ras_irq", 64'(m_ras_irq), 2);
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 0;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_controls();
    end
    if (unknown_count != 0) begin
      $error("%0d control outputs unknown after reset", unknown_count);
    end else begin
      $display("every control output known in the %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
