// Store queue checker: allocation, queue bounds, locks, bank requests and result handshakes.
`include "lvl_defs.vh"

module lvl_sq_chk #(
    parameter THREADS    = 4,
    parameter SQ_ENTRIES = 48
) (
    input logic clk,
    input logic rst,

    input logic [              `LVL_DISP_W-1:0] disp_sq,
    input logic [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] disp_pos,
    input logic [ `LVL_DISP_W*`LVL_SQ_ID_W-1:0] s_alloc_sq_id,
    input logic [                          1:0] s_disp_tid,
    input logic                                 s_flush_valid,
    input logic [                          1:0] s_flush_tid,

    input logic [           SQ_ENTRIES-1:0] ent_valid_reg,
    input logic [           SQ_ENTRIES-1:0] ent_wrap_reg,
    input logic [           SQ_ENTRIES-1:0] ent_started_reg,
    input logic [SQ_ENTRIES*`LVL_TID_W-1:0] ent_tid_reg,
    input logic [           SQ_ENTRIES-1:0] flush_kill,
    input logic [THREADS*`LVL_SQ_POS_W-1:0] m_sq_head,
    input logic [THREADS*`LVL_SQ_POS_W-1:0] m_sq_tail,
    input logic [            THREADS*7-1:0] sq_free,
    input logic [            THREADS*7-1:0] part_size,
    input logic [              THREADS-1:0] part_reset,

    input logic [2-1:0] m_fwdr_hit,
    input logic [2-1:0] m_fwdr_wait_data,
    input logic [2-1:0] m_fwdr_wait_drain,
    input logic [2-1:0] m_fwdr_pred_wait,

    input logic [            6-1:0] m_lk_valid,
    input logic [            6-1:0] lk_locked,
    input logic [6*`LVL_LINE_W-1:0] m_lk_line,
    input logic [            2-1:0] m_vis_valid,
    input logic [  2*`LVL_PA_W-1:0] m_vis_addr,
    input logic [  `LVL_HALVES-1:0] m_drb_rd_halves,
    input logic [  `LVL_HALVES-1:0] m_drb_wr_halves,
    input logic [  `LVL_HALVES-1:0] m_drb_wr_use,
    input logic                     m_dsw_valid,
    input logic [   `LVL_SET_W-1:0] m_dsw_set,
    input logic [   `LVL_WAY_W-1:0] m_dsw_way,
    input logic [ 6*`LVL_SET_W-1:0] m_lk_set,
    input logic [ 6*`LVL_WAY_W-1:0] m_lk_way,

    input logic                 m_ucw_valid,
    input logic                 s_ucw_ready,
    input logic [`LVL_PA_W-1:0] m_ucw_addr,
    input logic [`LVL_XLEN-1:0] m_ucw_data,
    input logic                 m_amores_valid,
    input logic                 s_amores_ready,
    input logic [          2:0] res_count_reg,
    input logic                 m_stdone_valid,
    input logic                 m_own_valid,

    input logic                             drain_res_valid,
    input logic [           `LVL_TID_W-1:0] drain_res_tid,
    input logic [           `LVL_ROB_W-1:0] drain_res_rob,
    input logic [           SQ_ENTRIES-1:0] drain_free,
    input logic [           SQ_ENTRIES-1:0] ent_is_amosc,
    input logic [SQ_ENTRIES*`LVL_ROB_W-1:0] ent_rob_reg,

    input logic [           5:0] grp_busy,
    input logic [           5:0] grp_mnt,
    input logic [       6*4-1:0] grp_state,
    input logic [       6*2-1:0] grp_kind,
    input logic [6*`LVL_TID_W-1:0] grp_tid,
    input logic [         6*6-1:0] grp_older,
    input logic                  grp_stop  // a group stops in D3
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;

  function automatic bit older(input logic [POS_W-1:0] a, input logic [POS_W-1:0] b);
    older = (a[ID_W] == b[ID_W]) ? (a[ID_W-1:0] < b[ID_W-1:0]) : (a[ID_W-1:0] >= b[ID_W-1:0]);
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // ALLOCATION
  generate
    for (genvar k = 0; k < `LVL_DISP_W; k++) begin : g_slot
      a_alloc_id :
      assert property (disp_sq[k] |-> s_alloc_sq_id[k*ID_W+:ID_W] == disp_pos[k*POS_W+:ID_W])
      else $error("SQ ID of dispatch slot %0d differs from the allocator's", k);

      a_alloc_free :
      assert property (disp_sq[k] |-> !ent_valid_reg[disp_pos[k*POS_W+:ID_W]])
      else $error("dispatch slot %0d lands on a valid entry", k);
    end
  endgenerate

  a_no_disp_in_flush :
  assert property (s_flush_valid && disp_sq != 0 |-> s_disp_tid != s_flush_tid)
  else $error("dispatch of a thread in the cycle of its flush");

  // QUEUE BOUNDS
  generate
    for (genvar e = 0; e < N; e++) begin : g_entry
      wire [1:0] tid = ent_tid_reg[e*`LVL_TID_W+:`LVL_TID_W];
      wire [POS_W-1:0] pos = {ent_wrap_reg[e], ID_W'(e)};
      a_between :
      assert property (ent_valid_reg[e] && !part_reset[tid] |-> !older(
          pos, m_sq_head[tid*POS_W+:POS_W]
      ) && older(
          pos, m_sq_tail[tid*POS_W+:POS_W]
      ))
      else $error("entry %0d lies outside its thread's head and tail", e);

      a_started_kept :
      assert property (ent_started_reg[e] && ent_valid_reg[e] |-> !flush_kill[e])
      else $error("flush removes started entry %0d", e);
    end
    for (genvar t = 0; t < THREADS; t++) begin : g_thread
      a_free :
      assert property (sq_free[t*7+:7] <= part_size[t*7+:7])
      else $error("free count of thread %0d above its partition", t);
    end
  endgenerate

  // FORWARDING
  generate
    for (genvar p = 0; p < 2; p++) begin : g_pipe
      a_one_answer :
      assert property ($onehot0(
          {m_fwdr_hit[p], m_fwdr_wait_data[p], m_fwdr_wait_drain[p], m_fwdr_pred_wait[p]}
      ))
      else $error("pipe %0d gets more than one forwarding answer", p);
    end
  endgenerate

  // LOCKS AND WRITES
  // A lock names its way once the lookup has found the line.
  wire [5:0] m_lk_way_valid = lk_locked & m_lk_valid;

  // Lock state is passed in so that the property sees sampled values.
  function automatic bit vis_locked(input logic [`LVL_LINE_W-1:0] line, input logic [5:0] way_valid,
                                    input logic [6*`LVL_LINE_W-1:0] lines);
    vis_locked = 0;
    for (int i = 0; i < 6; i++)
    if (way_valid[i] && lines[i*`LVL_LINE_W+:`LVL_LINE_W] == line) vis_locked = 1;
  endfunction

  a_vis_order :
  assert property (m_vis_valid[1] |-> m_vis_valid[0])
  else $error("visibility slot 1 without slot 0");

  a_vis_locked :
  assert property (m_vis_valid[0] |-> vis_locked(
      m_vis_addr[`LVL_PA_W-1:6], m_lk_way_valid, m_lk_line
  ))
  else $error("store visible on a line that is not locked");

  function automatic bit way_locked(input logic [`LVL_SET_W-1:0] set,
                                    input logic [`LVL_WAY_W-1:0] way, input logic [5:0] way_valid,
                                    input logic [6*`LVL_SET_W-1:0] sets,
                                    input logic [6*`LVL_WAY_W-1:0] ways);
    way_locked = 0;
    for (int i = 0; i < 6; i++)
    if (way_valid[i] && sets[i*`LVL_SET_W+:`LVL_SET_W] == set && ways[i*`LVL_WAY_W+:`LVL_WAY_W] == way)
      way_locked = 1;
  endfunction
  a_vis1_locked :
  assert property (m_vis_valid[1] |-> vis_locked(
      m_vis_addr[`LVL_PA_W+`LVL_PA_W-1:`LVL_PA_W+6], m_lk_way_valid, m_lk_line
  ))
  else $error("store visible in slot 1 on a line that is not locked");
  a_state_write_locked :
  assert property (m_dsw_valid |-> way_locked(
      m_dsw_set, m_dsw_way, m_lk_way_valid, m_lk_set, m_lk_way
  ))
  else $error("line state written to M on a way that is not locked");

  a_vis_with_write :
  assert property (m_vis_valid[0] |-> m_drb_wr_use != 0)
  else $error("visibility record without a bank write");

  a_read_apart :
  assert property ((m_drb_rd_halves & m_drb_wr_halves) == 0)
  else $error("merge read requested in a half that a write uses");

  // HANDSHAKES
  a_ucw_hold :
  assert property (m_ucw_valid && !s_ucw_ready |=> m_ucw_valid && $stable(
      m_ucw_addr
  ) && $stable(
      m_ucw_data
  ))
  else $error("uncached write dropped or changed before it was taken");

  a_amores_ready :
  assert property (m_amores_valid |-> $past(s_amores_ready))
  else $error("atomic result sent without ready");

  a_res_depth :
  assert property (res_count_reg <= 3'd4)
  else $error("atomic result queue overflow");

  // ATOMIC RESULTS
  // The access fault of a Grant error rebuilds the virtual address from the thread's head entry,
  // which must be the AMO or SC whose result this is, freed in the same cycle.
  wire [ID_W-1:0] res_idx = m_sq_head[drain_res_tid*POS_W+:ID_W];

  a_res_head :
  assert property (drain_res_valid |-> ent_valid_reg[res_idx] && ent_is_amosc[res_idx] &&
                   ent_tid_reg[res_idx*`LVL_TID_W+:`LVL_TID_W] == drain_res_tid &&
                   ent_rob_reg[res_idx*`LVL_ROB_W+:`LVL_ROB_W] == drain_res_rob &&
                   drain_free[res_idx])
  else $error("atomic result of thread %0d is not its head entry %0d", drain_res_tid, res_idx);

  // DRAIN GROUPS AND THE D3 STOP
  // The stop cancels the groups that the age relation names. An AMO or SC group drains alone in
  // its thread and no group is in D2 beside a stop, so no SC query or D2 state write comes from a
  // group that the stop cancels.
  localparam [3:0] S_TAG = 4'd2;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_SC = 2'd2;

  function automatic bit atomic_alone(input logic [5:0] busy, input logic [5:0] mnt,
                                      input logic [6*2-1:0] kind,
                                      input logic [6*`LVL_TID_W-1:0] tid);
    atomic_alone = 1;
    for (int s = 0; s < 6; s++)
    if (busy[s] && (kind[s*2+:2] == K_AMO || kind[s*2+:2] == K_SC))
      for (int j = 0; j < 6; j++)
      if (j != s && busy[j] && !mnt[j] && tid[j*`LVL_TID_W+:`LVL_TID_W] == tid[s*`LVL_TID_W+:`LVL_TID_W])
        atomic_alone = 0;
  endfunction

  function automatic bit older_own(input logic [5:0] busy, input logic [6*6-1:0] older,
                                   input logic [6*`LVL_TID_W-1:0] tid);
    older_own = 1;
    for (int s = 0; s < 6; s++)
    for (int j = 0; j < 6; j++)
    if (busy[s] && busy[j] && older[s*6+j] &&
        tid[s*`LVL_TID_W+:`LVL_TID_W] != tid[j*`LVL_TID_W+:`LVL_TID_W])
      older_own = 0;
  endfunction

  function automatic bit any_tag(input logic [6*4-1:0] state);
    any_tag = 0;
    for (int s = 0; s < 6; s++) if (state[s*4+:4] == S_TAG) any_tag = 1;
  endfunction

  a_older_own_thread :
  assert property (older_own(grp_busy, grp_older, grp_tid))
  else $error("drain groups of two threads are ordered");

  a_atomic_alone :
  assert property (atomic_alone(grp_busy, grp_mnt, grp_kind, grp_tid))
  else $error("an AMO or SC group drains beside another group of its thread");

  a_no_lookup_at_stop :
  assert property (grp_stop |-> !any_tag(grp_state))
  else $error("a group is in D2 in the cycle of a stop in D3");

  // COVERAGE
  c_two_vis :
  cover property (m_vis_valid == 2'b11);
  c_own :
  cover property (m_own_valid);
  c_all_locks :
  cover property (&m_lk_valid);
  c_fwd_hit :
  cover property (m_fwdr_hit[0] && m_fwdr_hit[1]);
  c_stdone_amores :
  cover property (m_stdone_valid && m_amores_valid);

endmodule

bind lvl_sq lvl_sq_chk #(
    .THREADS   (THREADS),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_lvl_sq_chk (
    .lk_locked(u_drain.u_group.sl_locked),
    .grp_busy(u_drain.u_group.sl_busy),
    .grp_mnt(u_drain.u_group.sl_mnt),
    .grp_state(u_drain.u_group.fl_state),
    .grp_kind(u_drain.u_group.fl_kind),
    .grp_tid(u_drain.u_group.fl_tid),
    .grp_older(u_drain.u_group.older_reg),
    .grp_stop(u_drain.u_group.kill_next),
    .res_count_reg(u_report.res_count_reg),
    .*
);
