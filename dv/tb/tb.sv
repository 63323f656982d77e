`timescale 1ps / 1ps
`include "lvl_defs.vh"
`include "lvl_ram_paths.svh"

module tb
  import lvl_tb_pkg::*;
  import lvl_tso_pkg::*;
  import lvl_pf_pkg::*;
#(
    parameter int THREADS = 4,
    parameter int LQ_ENTRIES = 72,
    parameter int SQ_ENTRIES = 48,
    parameter int MSHR_ENTRIES = 16
);

  localparam int T = THREADS;
  localparam int PERIOD = 2500;

  // CLOCK AND RESET
  logic   clk = 0;
  logic   rst = 1;
  longint reset_until = 8;  // rst is high in the cycles before this one

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst   <= cycle + 1 < reset_until;
    if (rst) begin
      model.reset();
      walk_err_at.delete();
      st_error_seen = '{default: 0};
    end
  end

  // LSU PORTS
  logic [`LVL_DISP_W-1:0] s_disp_valid;
  logic [`LVL_TID_W-1:0] s_disp_tid;
  logic [`LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op;
  logic [`LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size;
  logic [`LVL_DISP_W-1:0] s_disp_unsigned;
  logic [`LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo;
  logic [`LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob;
  logic [`LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch;
  logic [T-1:0] m_disp_ready;
  logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_disp_lq_id;
  logic [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_disp_sq_id;
  logic [1:0] s_ld_valid;
  logic [2*`LVL_LQ_ID_W-1:0] s_ld_lq_id;
  logic [2*`LVL_XLEN-1:0] s_ld_base;
  logic [2*`LVL_OFF_W-1:0] s_ld_offset;
  logic [1:0] m_ld_ready;
  logic s_sta_valid;
  logic [`LVL_SQ_ID_W-1:0] s_sta_sq_id;
  logic [`LVL_XLEN-1:0] s_sta_base;
  logic [`LVL_OFF_W-1:0] s_sta_offset;
  logic m_sta_ready;
  logic s_std_valid;
  logic [`LVL_SQ_ID_W-1:0] s_std_sq_id;
  logic [`LVL_XLEN-1:0] s_std_data;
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
  logic s_commit_valid;
  logic [`LVL_TID_W-1:0] s_commit_tid;
  logic [`LVL_DISP_W-1:0] s_commit_lq_valid;
  logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_commit_lq_id;
  logic [`LVL_DISP_CNT_W-1:0] s_commit_sq_count;
  logic s_flush_valid;
  logic [`LVL_TID_W-1:0] s_flush_tid;
  logic [`LVL_ROB_W-1:0] s_flush_rob;
  logic [T-1:0] m_squash_valid;
  logic [T*`LVL_ROB_W-1:0] m_squash_rob;
  logic [T-1:0] s_turn_valid;
  logic [T*`LVL_ROB_W-1:0] s_turn_rob;
  logic m_started_valid;
  logic [`LVL_TID_W-1:0] m_started_tid;
  logic [`LVL_ROB_W-1:0] m_started_rob;
  logic [T*`LVL_SATP_MODE_W-1:0] s_satp_mode;
  logic [T*`LVL_ASID_W-1:0] s_satp_asid;
  logic [T*`LVL_PPN_W-1:0] s_satp_ppn;
  logic [T*`LVL_PRIV_W-1:0] s_priv;
  logic [T-1:0] s_sum;
  logic [T-1:0] s_mxr;
  logic s_sfence_valid;
  logic [`LVL_TID_W-1:0] s_sfence_tid;
  logic [`LVL_ASID_W-1:0] s_sfence_asid;
  logic [`LVL_XLEN-1:0] s_sfence_vaddr;
  logic s_sfence_all_asid;
  logic s_sfence_all_addr;
  logic [T-1:0] s_active;
  logic [T-1:0] m_st_error;
  logic m_walk_valid;
  logic [`LVL_WALK_ID_W-1:0] m_walk_id;
  logic [`LVL_TID_W-1:0] m_walk_tid;
  logic [`LVL_VPN_W-1:0] m_walk_vpn;
  logic [`LVL_SATP_MODE_W-1:0] m_walk_mode;
  logic [`LVL_ASID_W-1:0] m_walk_asid;
  logic [`LVL_PPN_W-1:0] m_walk_root;
  logic s_walk_ready;
  logic s_walkres_valid;
  logic [`LVL_WALK_ID_W-1:0] s_walkres_id;
  logic [`LVL_PPN_W-1:0] s_walkres_ppn;
  logic [`LVL_PGSZ_W-1:0] s_walkres_size;
  logic [`LVL_PERM_W-1:0] s_walkres_perm;
  logic s_walkres_fault;
  logic s_walkres_error;
  logic m_l2req_valid;
  logic [`LVL_L2REQ_W-1:0] m_l2req_op;
  logic [`LVL_L2_ID_W-1:0] m_l2req_id;
  logic [`LVL_PA_W-1:0] m_l2req_addr;
  logic [`LVL_SIZE_W-1:0] m_l2req_size;
  logic [`LVL_MASK_W-1:0] m_l2req_mask;
  logic [`LVL_BEAT_W-1:0] m_l2req_data;
  logic m_l2req_beat;
  logic m_l2req_last;
  logic [`LVL_L2_CLASSES-1:0] s_l2req_credit;
  logic s_l2rsp_valid;
  logic [`LVL_L2RSP_W-1:0] s_l2rsp_op;
  logic [`LVL_L2_ID_W-1:0] s_l2rsp_id;
  logic s_l2rsp_state;
  logic [`LVL_BEAT_W-1:0] s_l2rsp_data;
  logic s_l2rsp_beat;
  logic s_l2rsp_error;
  logic s_l2prb_valid;
  logic [`LVL_PA_W-1:0] s_l2prb_addr;
  logic s_l2prb_op;
  logic m_l2prb_credit;
  logic s_csr_valid;
  logic s_csr_write;
  logic [`LVL_CSR_ADDR_W-1:0] s_csr_addr;
  logic [63:0] s_csr_wdata;
  logic m_csr_ready;
  logic m_csr_rvalid;
  logic [63:0] m_csr_rdata;
  logic [1:0] m_vis_valid;
  logic [2*`LVL_TID_W-1:0] m_vis_tid;
  logic [2*`LVL_PA_W-1:0] m_vis_addr;
  logic [2*`LVL_MASK_W-1:0] m_vis_mask;
  logic [2*`LVL_XLEN-1:0] m_vis_data;
  logic [1:0] m_ras_irq;
  logic m_l2req_poison;

  // DESIGN UNDER TEST
  // A synthesized netlist has no parameters, so LVL_NETLIST leaves them off
  // and the bench runs with its default build.
`ifdef LVL_NETLIST
  lvl_top u_dut (
`else
  lvl_top #(
      .THREADS(THREADS),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_dut (
`endif
      .clk(clk),
      .rst(rst),
      .s_disp_valid(s_disp_valid),
      .s_disp_tid(s_disp_tid),
      .s_disp_op(s_disp_op),
      .s_disp_size(s_disp_size),
      .s_disp_unsigned(s_disp_unsigned),
      .s_disp_amo(s_disp_amo),
      .s_disp_rob(s_disp_rob),
      .s_disp_pch(s_disp_pch),
      .m_disp_ready(m_disp_ready),
      .m_disp_lq_id(m_disp_lq_id),
      .m_disp_sq_id(m_disp_sq_id),
      .s_ld_valid(s_ld_valid),
      .s_ld_lq_id(s_ld_lq_id),
      .s_ld_base(s_ld_base),
      .s_ld_offset(s_ld_offset),
      .m_ld_ready(m_ld_ready),
      .s_sta_valid(s_sta_valid),
      .s_sta_sq_id(s_sta_sq_id),
      .s_sta_base(s_sta_base),
      .s_sta_offset(s_sta_offset),
      .m_sta_ready(m_sta_ready),
      .s_std_valid(s_std_valid),
      .s_std_sq_id(s_std_sq_id),
      .s_std_data(s_std_data),
      .m_std_ready(m_std_ready),
      .m_ldres_valid(m_ldres_valid),
      .m_ldres_tid(m_ldres_tid),
      .m_ldres_rob(m_ldres_rob),
      .m_ldres_data(m_ldres_data),
      .m_ldres_exc(m_ldres_exc),
      .m_ldres_cause(m_ldres_cause),
      .m_ldres_tval(m_ldres_tval),
      .m_wake_valid(m_wake_valid),
      .m_wake_tid(m_wake_tid),
      .m_wake_rob(m_wake_rob),
      .m_replay_valid(m_replay_valid),
      .m_replay_tid(m_replay_tid),
      .m_replay_rob(m_replay_rob),
      .m_stdone_valid(m_stdone_valid),
      .m_stdone_tid(m_stdone_tid),
      .m_stdone_rob(m_stdone_rob),
      .m_stdone_exc(m_stdone_exc),
      .m_stdone_cause(m_stdone_cause),
      .m_stdone_tval(m_stdone_tval),
      .s_commit_valid(s_commit_valid),
      .s_commit_tid(s_commit_tid),
      .s_commit_lq_valid(s_commit_lq_valid),
      .s_commit_lq_id(s_commit_lq_id),
      .s_commit_sq_count(s_commit_sq_count),
      .s_flush_valid(s_flush_valid),
      .s_flush_tid(s_flush_tid),
      .s_flush_rob(s_flush_rob),
      .m_squash_valid(m_squash_valid),
      .m_squash_rob(m_squash_rob),
      .s_turn_valid(s_turn_valid),
      .s_turn_rob(s_turn_rob),
      .m_started_valid(m_started_valid),
      .m_started_tid(m_started_tid),
      .m_started_rob(m_started_rob),
      .s_satp_mode(s_satp_mode),
      .s_satp_asid(s_satp_asid),
      .s_satp_ppn(s_satp_ppn),
      .s_priv(s_priv),
      .s_sum(s_sum),
      .s_mxr(s_mxr),
      .s_sfence_valid(s_sfence_valid),
      .s_sfence_tid(s_sfence_tid),
      .s_sfence_asid(s_sfence_asid),
      .s_sfence_vaddr(s_sfence_vaddr),
      .s_sfence_all_asid(s_sfence_all_asid),
      .s_sfence_all_addr(s_sfence_all_addr),
      .s_active(s_active),
      .m_st_error(m_st_error),
      .m_walk_valid(m_walk_valid),
      .m_walk_id(m_walk_id),
      .m_walk_tid(m_walk_tid),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_mode(m_walk_mode),
      .m_walk_asid(m_walk_asid),
      .m_walk_root(m_walk_root),
      .s_walk_ready(s_walk_ready),
      .s_walkres_valid(s_walkres_valid),
      .s_walkres_id(s_walkres_id),
      .s_walkres_ppn(s_walkres_ppn),
      .s_walkres_size(s_walkres_size),
      .s_walkres_perm(s_walkres_perm),
      .s_walkres_fault(s_walkres_fault),
      .s_walkres_error(s_walkres_error),
      .m_l2req_valid(m_l2req_valid),
      .m_l2req_op(m_l2req_op),
      .m_l2req_id(m_l2req_id),
      .m_l2req_addr(m_l2req_addr),
      .m_l2req_size(m_l2req_size),
      .m_l2req_mask(m_l2req_mask),
      .m_l2req_data(m_l2req_data),
      .m_l2req_beat(m_l2req_beat),
      .m_l2req_last(m_l2req_last),
`ifdef LVL_RAS
      .m_l2req_poison(m_l2req_poison),
      .m_ras_irq(m_ras_irq),
`endif
      .s_l2req_credit(s_l2req_credit),
      .s_l2rsp_valid(s_l2rsp_valid),
      .s_l2rsp_op(s_l2rsp_op),
      .s_l2rsp_id(s_l2rsp_id),
      .s_l2rsp_state(s_l2rsp_state),
      .s_l2rsp_data(s_l2rsp_data),
      .s_l2rsp_beat(s_l2rsp_beat),
      .s_l2rsp_error(s_l2rsp_error),
      .s_l2prb_valid(s_l2prb_valid),
      .s_l2prb_addr(s_l2prb_addr),
      .s_l2prb_op(s_l2prb_op),
      .m_l2prb_credit(m_l2prb_credit),
      .s_csr_valid(s_csr_valid),
      .s_csr_write(s_csr_write),
      .s_csr_addr(s_csr_addr),
      .s_csr_wdata(s_csr_wdata),
      .m_csr_ready(m_csr_ready),
      .m_csr_rvalid(m_csr_rvalid),
      .m_csr_rdata(m_csr_rdata),
      .m_vis_valid(m_vis_valid),
      .m_vis_tid(m_vis_tid),
      .m_vis_addr(m_vis_addr),
      .m_vis_mask(m_vis_mask),
      .m_vis_data(m_vis_data)
  );

  // ERROR PROTECTION
  // Without LVL_RAS the error ports read 0, and every test of the protection
  // fails at its start.
`ifdef LVL_RAS
  localparam bit RAS_BUILT = 1;

  // The fault module names the RAM instances of the RTL, which a netlist
  // does not have, so the netlist run leaves it out.
`ifndef LVL_NETLIST
  lvl_ram_faults u_ram_faults (.clk(clk));
`endif
`else
  localparam bit RAS_BUILT = 0;

  assign m_ras_irq = 2'b00;
  assign m_l2req_poison = 1'b0;
`endif

  // CORE
  logic [T-1:0] disp_req;
  disp_offer_t disp_offer[T];
  logic [T-1:0][1:0] ld_req;
  ld_offer_t ld_offer[T][2];
  logic [T-1:0] sta_req;
  sta_offer_t sta_offer[T];
  logic [T-1:0] std_req;
  std_offer_t std_offer[T];
  logic [T-1:0] commit_req;
  commit_offer_t commit_offer[T];
  logic [T-1:0] flush_req;
  logic [T-1:0][`LVL_ROB_W-1:0] flush_rob;
  logic [T-1:0] disp_gnt;
  logic [T-1:0][1:0] ld_gnt;
  logic [T-1:0] sta_gnt;
  logic [T-1:0] std_gnt;
  logic [T-1:0] commit_gnt;
  logic [T-1:0] flush_gnt;
  logic [T-1:0] turn_valid;
  logic [T-1:0][`LVL_ROB_W-1:0] turn_rob;
  logic [T-1:0] core_sfence;
  logic [T-1:0][`LVL_ASID_W-1:0] core_sfence_asid;
  logic [T-1:0][63:0] core_sfence_vaddr;
  logic [T-1:0] core_sfence_all_addr;
  logic [T-1:0] core_sfence_all_asid;

  for (genvar t = 0; t < T; t++) begin : g_core
    lvl_core_bfm #(
        .TID(t)
    ) u_core (
        .clk(clk),
        .rst(rst),
        .disp_ready(m_disp_ready[t]),
        .ld_ready(m_ld_ready),
        .sta_ready(m_sta_ready),
        .std_ready(m_std_ready),
        .squash_valid(m_squash_valid[t]),
        .squash_rob(m_squash_rob[t*`LVL_ROB_W+:`LVL_ROB_W]),
        .disp_lq_id(m_disp_lq_id),
        .disp_sq_id(m_disp_sq_id),
        .ldres_valid(m_ldres_valid),
        .ldres_tid(m_ldres_tid),
        .ldres_rob(m_ldres_rob),
        .ldres_data(m_ldres_data),
        .ldres_exc(m_ldres_exc),
        .ldres_cause(m_ldres_cause),
        .ldres_tval(m_ldres_tval),
        .wake_valid(m_wake_valid),
        .wake_tid(m_wake_tid),
        .wake_rob(m_wake_rob),
        .replay_valid(m_replay_valid),
        .replay_tid(m_replay_tid),
        .replay_rob(m_replay_rob),
        .stdone_valid(m_stdone_valid),
        .stdone_tid(m_stdone_tid),
        .stdone_rob(m_stdone_rob),
        .stdone_exc(m_stdone_exc),
        .stdone_cause(m_stdone_cause),
        .stdone_tval(m_stdone_tval),
        .started_valid(m_started_valid),
        .started_tid(m_started_tid),
        .started_rob(m_started_rob),
        .disp_req(disp_req[t]),
        .disp_offer(disp_offer[t]),
        .disp_gnt(disp_gnt[t]),
        .ld_req(ld_req[t]),
        .ld_offer(ld_offer[t]),
        .ld_gnt(ld_gnt[t]),
        .sta_req(sta_req[t]),
        .sta_offer(sta_offer[t]),
        .sta_gnt(sta_gnt[t]),
        .std_req(std_req[t]),
        .std_offer(std_offer[t]),
        .std_gnt(std_gnt[t]),
        .commit_req(commit_req[t]),
        .commit_offer(commit_offer[t]),
        .commit_gnt(commit_gnt[t]),
        .flush_req(flush_req[t]),
        .flush_rob(flush_rob[t]),
        .flush_gnt(flush_gnt[t]),
        .turn_valid(turn_valid[t]),
        .turn_rob(turn_rob[t]),
        .sfence_valid(core_sfence[t]),
        .sfence_asid(core_sfence_asid[t]),
        .sfence_vaddr(core_sfence_vaddr[t]),
        .sfence_all_addr(core_sfence_all_addr[t]),
        .sfence_all_asid(core_sfence_all_asid[t])
    );

    assign s_turn_valid[t] = turn_valid[t];
    assign s_turn_rob[t*`LVL_ROB_W+:`LVL_ROB_W] = turn_rob[t];
  end

  lvl_core_arb #(
      .THREADS(T)
  ) u_arb (
      .clk(clk),
      .rst(rst),
      .disp_req(disp_req),
      .disp_offer(disp_offer),
      .ld_req(ld_req),
      .ld_offer(ld_offer),
      .sta_req(sta_req),
      .sta_offer(sta_offer),
      .std_req(std_req),
      .std_offer(std_offer),
      .commit_req(commit_req),
      .commit_offer(commit_offer),
      .flush_req(flush_req),
      .flush_rob(flush_rob),
      .disp_gnt(disp_gnt),
      .ld_gnt(ld_gnt),
      .sta_gnt(sta_gnt),
      .std_gnt(std_gnt),
      .commit_gnt(commit_gnt),
      .flush_gnt(flush_gnt),
      .s_disp_valid(s_disp_valid),
      .s_disp_tid(s_disp_tid),
      .s_disp_op(s_disp_op),
      .s_disp_size(s_disp_size),
      .s_disp_unsigned(s_disp_unsigned),
      .s_disp_amo(s_disp_amo),
      .s_disp_rob(s_disp_rob),
      .s_disp_pch(s_disp_pch),
      .s_ld_valid(s_ld_valid),
      .s_ld_lq_id(s_ld_lq_id),
      .s_ld_base(s_ld_base),
      .s_ld_offset(s_ld_offset),
      .s_sta_valid(s_sta_valid),
      .s_sta_sq_id(s_sta_sq_id),
      .s_sta_base(s_sta_base),
      .s_sta_offset(s_sta_offset),
      .s_std_valid(s_std_valid),
      .s_std_sq_id(s_std_sq_id),
      .s_std_data(s_std_data),
      .s_commit_valid(s_commit_valid),
      .s_commit_tid(s_commit_tid),
      .s_commit_lq_valid(s_commit_lq_valid),
      .s_commit_lq_id(s_commit_lq_id),
      .s_commit_sq_count(s_commit_sq_count),
      .s_flush_valid(s_flush_valid),
      .s_flush_tid(s_flush_tid),
      .s_flush_rob(s_flush_rob)
  );

  // L2 AND WALKER
  lvl_l2_bfm u_l2 (
      .clk(clk),
      .rst(rst),
      .m_l2req_valid(m_l2req_valid),
      .m_l2req_op(m_l2req_op),
      .m_l2req_id(m_l2req_id),
      .m_l2req_addr(m_l2req_addr),
      .m_l2req_size(m_l2req_size),
      .m_l2req_mask(m_l2req_mask),
      .m_l2req_data(m_l2req_data),
      .m_l2req_beat(m_l2req_beat),
      .m_l2req_last(m_l2req_last),
      .m_l2req_poison(m_l2req_poison),
      .s_l2req_credit(s_l2req_credit),
      .s_l2rsp_valid(s_l2rsp_valid),
      .s_l2rsp_op(s_l2rsp_op),
      .s_l2rsp_id(s_l2rsp_id),
      .s_l2rsp_state(s_l2rsp_state),
      .s_l2rsp_data(s_l2rsp_data),
      .s_l2rsp_beat(s_l2rsp_beat),
      .s_l2rsp_error(s_l2rsp_error),
      .s_l2prb_valid(s_l2prb_valid),
      .s_l2prb_addr(s_l2prb_addr),
      .s_l2prb_op(s_l2prb_op),
      .m_l2prb_credit(m_l2prb_credit),
      .m_vis_valid(m_vis_valid),
      .m_vis_tid(m_vis_tid),
      .m_vis_addr(m_vis_addr),
      .m_vis_mask(m_vis_mask),
      .m_vis_data(m_vis_data)
  );

  lvl_walker_bfm u_walker (
      .clk(clk),
      .rst(rst),
      .m_walk_valid(m_walk_valid),
      .m_walk_id(m_walk_id),
      .m_walk_tid(m_walk_tid),
      .m_walk_vpn(m_walk_vpn),
      .m_walk_mode(m_walk_mode),
      .m_walk_asid(m_walk_asid),
      .m_walk_root(m_walk_root),
      .s_walk_ready(s_walk_ready),
      .s_walkres_valid(s_walkres_valid),
      .s_walkres_id(s_walkres_id),
      .s_walkres_ppn(s_walkres_ppn),
      .s_walkres_size(s_walkres_size),
      .s_walkres_perm(s_walkres_perm),
      .s_walkres_fault(s_walkres_fault),
      .s_walkres_error(s_walkres_error)
  );

  // CONTEXT, ACTIVE SET AND REGISTER PORT
  logic csr_go;
  logic csr_write;
  logic [`LVL_CSR_ADDR_W-1:0] csr_addr;
  logic [63:0] csr_wdata;
  logic [63:0] csr_rdata;
  logic csr_done;
  logic sfence_go;
  logic [`LVL_TID_W-1:0] sfence_tid;
  logic [`LVL_ASID_W-1:0] sfence_asid;
  logic [63:0] sfence_vaddr;
  logic sfence_all_asid;
  logic sfence_all_addr;

  always @(negedge clk) begin
    for (int t = 0; t < T; t++) begin
      s_satp_mode[t*`LVL_SATP_MODE_W+:`LVL_SATP_MODE_W] = ctx_mode[t];
      s_satp_asid[t*`LVL_ASID_W+:`LVL_ASID_W] = ctx_asid[t];
      s_satp_ppn[t*`LVL_PPN_W+:`LVL_PPN_W] = ctx_root[t];
      s_priv[t*`LVL_PRIV_W+:`LVL_PRIV_W] = ctx_priv[t];
      s_sum[t] = ctx_sum[t];
      s_mxr[t] = ctx_mxr[t];
      s_active[t] = thread_on[t] && !parked[t];
    end
  end

  assign s_csr_valid = !rst && csr_go;
  assign s_csr_write = csr_write;
  assign s_csr_addr = csr_addr;
  assign s_csr_wdata = csr_wdata;
  // A fence of the sfence task and one of a core BFM never fall in one cycle.
  always_comb begin
    s_sfence_valid = !rst && (sfence_go || core_sfence != 0);
    s_sfence_tid = sfence_tid;
    s_sfence_asid = sfence_asid;
    s_sfence_vaddr = sfence_vaddr;
    s_sfence_all_asid = sfence_all_asid;
    s_sfence_all_addr = sfence_all_addr;
    for (int t = 0; t < T; t++)
    if (core_sfence[t]) begin
      s_sfence_tid = t[`LVL_TID_W-1:0];
      s_sfence_asid = core_sfence_asid[t];
      s_sfence_vaddr = core_sfence_vaddr[t];
      s_sfence_all_asid = core_sfence_all_asid[t];
      s_sfence_all_addr = core_sfence_all_addr[t];
    end
  end

  // Register access: one transfer, then the read data a cycle later.
  task automatic csr_access(bit write, bit [`LVL_CSR_ADDR_W-1:0] addr, bit [63:0] wdata,
                            output bit [63:0] rdata);
    /*verilator no_inline_task*/
    @(negedge clk);
    csr_write = write;
    csr_addr = addr;
    csr_wdata = wdata;
    csr_go = 1;
    do @(posedge clk); while (!(m_csr_ready && s_csr_valid));
    @(negedge clk);
    csr_go = 0;
    rdata  = 0;
    if (!write) begin
      @(posedge clk);
      if (!m_csr_rvalid)
        tb_error($sformatf("register read of %h: no read data the cycle after", addr));
      rdata = m_csr_rdata;
    end
  endtask

  task automatic csr_write_reg(bit [`LVL_CSR_ADDR_W-1:0] addr, bit [63:0] value);
    /*verilator no_inline_task*/
    bit [63:0] unused;
    csr_access(1, addr, value, unused);
  endtask

  task automatic csr_read_reg(bit [`LVL_CSR_ADDR_W-1:0] addr, output bit [63:0] value);
    /*verilator no_inline_task*/
    csr_access(0, addr, 0, value);
  endtask

  // LOAD PASSES
  always @(posedge clk) begin
    if (!rst && ld_issue_logging)
      for (int p = 0; p < 2; p++) begin
        if (m_wake_valid[p])
          ld_pass_log.push_back('{cycle: cycle - 2, pipe: p, tid: m_wake_tid[p*`LVL_TID_W+:`LVL_TID_W],
                                  rob: m_wake_rob[p*`LVL_ROB_W+:`LVL_ROB_W], outcome: PASS_OPEN});
        if (m_ldres_valid[p] || m_replay_valid[p])
          for (int i = ld_pass_log.size() - 1; i >= 0 && ld_pass_log[i].cycle >= cycle - 6; i--)
          if (ld_pass_log[i].cycle == cycle - 4 && ld_pass_log[i].pipe == p &&
              ld_pass_log[i].outcome == PASS_OPEN &&
              ld_pass_log[i].rob == (m_replay_valid[p] ? m_replay_rob[p*`LVL_ROB_W+:`LVL_ROB_W] :
                                     m_ldres_rob[p*`LVL_ROB_W+:`LVL_ROB_W]))
            ld_pass_log[i].outcome = m_replay_valid[p] ? PASS_REPLAY :
                m_ldres_exc[p] ? PASS_EXCEPTION : PASS_RESULT;
      end
  end

  // MMIO REGISTER IMAGE
  always @(posedge clk) begin
    if (rst) begin
      mmio_reg_base <= '{default: 0};
      mmio_reg_mask <= '{default: 0};
      mmio_reg_prev_base <= '{default: 0};
      mmio_reg_prev_mask <= '{default: 0};
    end else begin
      mmio_reg_prev_base <= mmio_reg_base;
      mmio_reg_prev_mask <= mmio_reg_mask;
      if (s_csr_valid && m_csr_ready && s_csr_write)
        case (s_csr_addr)
          8'h10: mmio_reg_base[0] <= s_csr_wdata;
          8'h18: mmio_reg_mask[0] <= s_csr_wdata;
          8'h20: mmio_reg_base[1] <= s_csr_wdata;
          8'h28: mmio_reg_mask[1] <= s_csr_wdata;
          REG_RAS_INJECT: if (s_csr_wdata[1:0] == 2'b11) tag_fault_armed = 1;
          default: ;
        endcase
    end
  end

  // MONITORS
  // Sticky store errors need an injected error; the watchdog needs commits while work is in flight.
  always @(posedge clk) begin
    if (!rst) begin
      for (int t = 0; t < T; t++) begin
        if (m_st_error[t]) begin
          if (!st_error_seen[t] && grant_err_at.size() == 0 && uc_err_at.size() == 0)
            tb_error($sformatf("thread %0d: sticky store error with no error injected", t));
          st_error_seen[t] = 1;
        end
      end
      for (int t = 0; t < T; t++) stat_committed_stores += model.fifo_depth(t);
      begin
        automatic bit busy = 0;
        for (int t = 0; t < T; t++) if (inflight[t] > 0 && !parked[t]) busy = 1;
        if (!busy) last_commit_cycle = cycle;
        else if (cycle - last_commit_cycle > cfg_watchdog)
          $fatal(1, "[%0d] watchdog: no micro-op committed for %0d cycles", cycle, cfg_watchdog);
      end
    end else begin
      last_commit_cycle = cycle;
    end
  end

  // Sampled on the falling edge so that a load committed on the next rising edge already sees
  // the lost store dropped.
  logic [T-1:0] st_error_prev = 0;
  always @(negedge clk) begin
    if (!rst)
      for (int t = 0; t < T; t++) if (m_st_error[t] && !st_error_prev[t]) model.st_error_rise(t);
    if (!rst)
      for (int t = 0; t < T; t++) if (!m_st_error[t] && st_error_prev[t]) model.st_error_fall(t);
    st_error_prev <= rst ? '0 : m_st_error;
  end

  // No port takes or offers a transfer while reset holds.
  logic rst_seen = 0;
  always @(posedge clk) begin
    if (rst_seen) begin
      if (m_ldres_valid !== 0 || m_wake_valid !== 0 || m_replay_valid !== 0 || m_stdone_valid !== 0 ||
          m_started_valid !== 0 || m_squash_valid !== 0 || m_walk_valid !== 0 || m_l2req_valid !== 0 ||
          m_l2prb_credit !== 0 || m_csr_rvalid !== 0 || m_vis_valid !== 0)
        tb_error($sformatf(
                 "%s reset: valid outputs ldres %b wake %b replay %b stdone %b started %b squash %b walk %b l2req %b probe credit %b csr %b vis %b",
                 rst ? "during" : "first cycle after",
                 m_ldres_valid,
                 m_wake_valid,
                 m_replay_valid,
                 m_stdone_valid,
                 m_started_valid,
                 m_squash_valid,
                 m_walk_valid,
                 m_l2req_valid,
                 m_l2prb_credit,
                 m_csr_rvalid,
                 m_vis_valid
                 ));
      if (rst && (m_disp_ready !== 0 || m_ld_ready !== 0 || m_sta_ready !== 0 || m_std_ready !== 0 ||
                  m_csr_ready !== 0))
        tb_error($sformatf(
                 "during reset: readies disp %b ld %b sta %b std %b csr %b",
                 m_disp_ready,
                 m_ld_ready,
                 m_sta_ready,
                 m_std_ready,
                 m_csr_ready
                 ));
    end
    rst_seen <= rst;
  end

  `include "lvl_litmus_run.svh"
  `include "lvl_dir_tests.svh"
  `include "lvl_dir_miss.svh"
  `include "lvl_dir_mdp.svh"
  `include "lvl_dir_proto.svh"
  `include "lvl_dir_pf_proto.svh"
  `include "lvl_tb_tests.svh"
  `include "lvl_stress_tests.svh"
  `include "lvl_dir_cov.svh"
  `include "lvl_dir_err.svh"
  `include "lvl_dir_err_coalesce.svh"
  `include "rv_tests.sv"
  `include "lvl_dir_pf.svh"
  `include "lvl_dir_prefetch.svh"
  `include "lvl_dir_ecc.svh"
  `include "lvl_dir_ecc_meet.svh"
  `include "lvl_dir_ecc_rules.svh"
  `include "lvl_dir_ecc_mut.svh"
  `include "lvl_dir_fix_store.svh"
  `include "lvl_dir_fix_miss.svh"
  `include "lvl_dir_recover_probe.svh"
  `include "lvl_dir_stop_miss.svh"
  `include "lvl_dir_pair_err.svh"
  `include "lvl_dir_repair_meet.svh"

endmodule
