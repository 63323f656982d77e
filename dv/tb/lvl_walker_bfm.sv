`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_walker_bfm
  import lvl_tb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst,
    input  logic                        m_walk_valid,
    input  logic [  `LVL_WALK_ID_W-1:0] m_walk_id,
    input  logic [      `LVL_TID_W-1:0] m_walk_tid,
    input  logic [      `LVL_VPN_W-1:0] m_walk_vpn,
    input  logic [`LVL_SATP_MODE_W-1:0] m_walk_mode,
    input  logic [     `LVL_ASID_W-1:0] m_walk_asid,
    input  logic [      `LVL_PPN_W-1:0] m_walk_root,
    output logic                        s_walk_ready,
    output logic                        s_walkres_valid,
    output logic [  `LVL_WALK_ID_W-1:0] s_walkres_id,
    output logic [      `LVL_PPN_W-1:0] s_walkres_ppn,
    output logic [     `LVL_PGSZ_W-1:0] s_walkres_size,
    output logic [     `LVL_PERM_W-1:0] s_walkres_perm,
    output logic                        s_walkres_fault,
    output logic                        s_walkres_error
);

  localparam int MAX_WALKS = 4;

  class lvl_walk;
    int id;
    int tid;
    bit [`LVL_VPN_W-1:0] vpn;
    bit [`LVL_PPN_W-1:0] ppn;
    bit [`LVL_PGSZ_W-1:0] size;
    bit [`LVL_PERM_W-1:0] perm;
    bit fault;
    bit error;
    longint due;
  endclass

  lvl_walk walks[$];

  task automatic take_request();
    lvl_walk walk = new();
    bit fault;
    bit [63:0] leaf;
    int level;
    int tid = m_walk_tid;
    stat_walks++;
    foreach (walks[i])
      if (walks[i].id == m_walk_id)
        tb_error($sformatf("walker: ID %0d reused while outstanding", m_walk_id));
    if (walks.size() >= MAX_WALKS) tb_error("walker: more than four walks outstanding");
    if (m_walk_mode != ctx_mode[tid] || m_walk_root != ctx_root[tid] || m_walk_asid != ctx_asid[tid])
      tb_error($sformatf(
               "walker: thread %0d walk with mode %0d root %h ASID %h, the thread has %0d %h %h",
               tid,
               m_walk_mode,
               m_walk_root,
               m_walk_asid,
               ctx_mode[tid],
               ctx_root[tid],
               ctx_asid[tid]
               ));
    // memory as it stands at the request, stores visible in the L1D included
    pt_walk(m_walk_root, m_walk_mode, m_walk_vpn, fault, leaf, level);
    walk.id = m_walk_id;
    walk.tid = tid;
    walk.vpn = m_walk_vpn;
    walk.fault = fault;
    walk.error = chance(cfg_walk_err_per_mille);
    walk.perm = leaf[7:1];
    walk.ppn = leaf[53:10];
    case (level)
      0: walk.size = `LVL_PGSZ_4K;
      1: walk.size = `LVL_PGSZ_2M;
      2: walk.size = `LVL_PGSZ_1G;
      default: begin
        // a 512 GiB leaf comes back as the 1 GiB page that holds the address
        walk.size = `LVL_PGSZ_1G;
        walk.ppn  = {leaf[53:37], m_walk_vpn[26:18], 18'b0};
      end
    endcase
    if (walk.error) walk_err_at[{m_walk_tid, m_walk_vpn}] = cycle;
    walk.due = cycle + cfg_walk_latency + rnd(cfg_walk_jitter + 1);
    tb_debug($sformatf(
             "walker: id %0d thread %0d vpn %h fault %0d error %0d level %0d ppn %h perm %b",
             walk.id,
             tid,
             m_walk_vpn,
             walk.fault,
             walk.error,
             level,
             walk.ppn,
             walk.perm
             ));
    walks.push_back(walk);
  endtask

  always @(negedge clk) begin
    automatic int best = -1;
    s_walk_ready = 0;
    s_walkres_valid = 0;
    s_walkres_id = 0;
    s_walkres_ppn = 0;
    s_walkres_size = 0;
    s_walkres_perm = 0;
    s_walkres_fault = 0;
    s_walkres_error = 0;
    if (!rst) begin
      s_walk_ready = rnd(100) < cfg_walk_ready_pct;
      foreach (walks[i])
      if (walks[i].due <= cycle && (best < 0 || walks[i].due < walks[best].due)) best = i;
      if (best >= 0) begin
        s_walkres_valid = 1;
        s_walkres_id = walks[best].id;
        s_walkres_ppn = walks[best].ppn;
        s_walkres_size = walks[best].size;
        s_walkres_perm = walks[best].perm;
        s_walkres_fault = walks[best].fault;
        s_walkres_error = walks[best].error;
        walk_fills.push_back('{cycle: cycle, tid: walks[best].tid, vpn: walks[best].vpn,
                               size: walks[best].size});
        walks.delete(best);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) walks.delete();
    else if (m_walk_valid && s_walk_ready) take_request();
    walker_idle = walks.size() == 0;
  end

endmodule
