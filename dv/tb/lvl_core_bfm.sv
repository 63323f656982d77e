`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_core_bfm
  import lvl_tb_pkg::*;
  import lvl_tso_pkg::*;
#(
    parameter int TID = 0
) (
    input  logic                                         clk,
    input  logic                                         rst,
    // readies and levels of the current cycle
    input  logic                                         disp_ready,
    input  logic          [                         1:0] ld_ready,
    input  logic                                         sta_ready,
    input  logic                                         std_ready,
    input  logic                                         squash_valid,
    input  logic          [              `LVL_ROB_W-1:0] squash_rob,
    // dispatch IDs, combinational in the dispatch cycle
    input  logic          [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] disp_lq_id,
    input  logic          [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] disp_sq_id,
    // LSU events
    input  logic          [                         1:0] ldres_valid,
    input  logic          [            2*`LVL_TID_W-1:0] ldres_tid,
    input  logic          [            2*`LVL_ROB_W-1:0] ldres_rob,
    input  logic          [             2*`LVL_XLEN-1:0] ldres_data,
    input  logic          [                         1:0] ldres_exc,
    input  logic          [            2*`LVL_EXC_W-1:0] ldres_cause,
    input  logic          [             2*`LVL_XLEN-1:0] ldres_tval,
    input  logic          [                         1:0] wake_valid,
    input  logic          [            2*`LVL_TID_W-1:0] wake_tid,
    input  logic          [            2*`LVL_ROB_W-1:0] wake_rob,
    input  logic          [                         1:0] replay_valid,
    input  logic          [            2*`LVL_TID_W-1:0] replay_tid,
    input  logic          [            2*`LVL_ROB_W-1:0] replay_rob,
    input  logic                                         stdone_valid,
    input  logic          [              `LVL_TID_W-1:0] stdone_tid,
    input  logic          [              `LVL_ROB_W-1:0] stdone_rob,
    input  logic                                         stdone_exc,
    input  logic          [              `LVL_EXC_W-1:0] stdone_cause,
    input  logic          [               `LVL_XLEN-1:0] stdone_tval,
    input  logic                                         started_valid,
    input  logic          [              `LVL_TID_W-1:0] started_tid,
    input  logic          [              `LVL_ROB_W-1:0] started_rob,
    // offers and grants
    output logic                                         disp_req,
    output disp_offer_t                                  disp_offer,
    input  logic                                         disp_gnt,
    output logic          [                         1:0] ld_req,
    output ld_offer_t                                    ld_offer     [2],
    input  logic          [                         1:0] ld_gnt,
    output logic                                         sta_req,
    output sta_offer_t                                   sta_offer,
    input  logic                                         sta_gnt,
    output logic                                         std_req,
    output std_offer_t                                   std_offer,
    input  logic                                         std_gnt,
    output logic                                         commit_req,
    output commit_offer_t                                commit_offer,
    input  logic                                         commit_gnt,
    output logic                                         flush_req,
    output logic          [              `LVL_ROB_W-1:0] flush_rob,
    input  logic                                         flush_gnt,
    // own ports
    output logic                                         turn_valid,
    output logic          [              `LVL_ROB_W-1:0] turn_rob,
    output logic                                         sfence_valid,
    output logic          [             `LVL_ASID_W-1:0] sfence_asid,
    output logic          [                        63:0] sfence_vaddr,
    output logic                                         sfence_all_addr,
    output logic                                         sfence_all_asid
);

  // STATE
  lvl_uop window[$];  // dispatched, in program order
  lvl_uop pending[$];  // to dispatch, flushed micro-ops first
  lvl_uop disp_group[$];
  lvl_uop ld_uop[2];
  lvl_uop sta_uop;
  lvl_uop std_uop;
  int commit_n;
  bit [`LVL_ROB_W-1:0] rob_tail;
  bit flush_is_exc;  // the offered flush drops the head after an exception
  longint squash_seen_at;
  longint last_flush_cycle;
  bit [`LVL_ROB_W-1:0] last_flush_rob;
  int turn_wait;
  int park_state;  // 0 run, 1 draining, 2 parked, 3 rejoining
  int park_timer;
  longint disp_wait_since;  // first cycle of a wait for dispatch ready, -1 when none
  bit [63:0] chase_last;  // result of the last committed chase load
  bit chase_seen;
  bit sfence_enter;  // the SFENCE.VMA at the head of pending enters the window
  bit sfence_waited;  // the SFENCE.VMA at the head found stores of the thread undrained

  bit [1:0] ready_hist[3];  // m_ld_ready of this cycle and the two before

  // wakeups of the last cycles, by port, for the wakeup and replay check
  bit wake_hist_valid[2][2];
  bit [`LVL_ROB_W-1:0] wake_hist_rob[2][2];

  localparam int TID_W = `LVL_TID_W;
  localparam int ROB_W = `LVL_ROB_W;

  function automatic bit younger_eq(bit [`LVL_ROB_W-1:0] a, bit [`LVL_ROB_W-1:0] b);
    return `LVL_ROB_YOUNGER_EQ(a, b);
  endfunction

  function automatic int find(bit [`LVL_ROB_W-1:0] rob);
    foreach (window[i]) if (window[i].rob == rob) return i;
    return -1;
  endfunction

  function automatic string who(lvl_uop u);
    return $sformatf("thread %0d %s", TID, u.name());
  endfunction

  // TRANSLATION OF AN ACCESS
  function automatic void access_pa(lvl_uop u, output bit [`LVL_PA_W-1:0] pa0,
                                    output bit [`LVL_PA_W-1:0] pa1,
                                    output bit [`LVL_PA_W-1:0] pa[8]);
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    int first = 8 - u.va[2:0];
    bit store = u.op == `LVL_OP_STORE || u.op == `LVL_OP_SC || u.op == `LVL_OP_AMO;
    translate(TID, u.va, store, exc, cause, pa0);
    pa1 = pa0;
    if (is_split(u.va, u.bytes())) translate(TID, part1_va(u.va), store, exc, cause, pa1);
    for (int b = 0; b < 8; b++) pa[b] = (b < first) ? pa0 + b : pa1 + (b - first);
  endfunction

  // The exception the specification gives for an access, if any.
  function automatic void expected_exception(
      lvl_uop u, output bit exc, output bit [`LVL_EXC_W-1:0] cause, output bit [63:0] tval);
    bit [`LVL_PA_W-1:0] pa;
    bit atomic = u.op == `LVL_OP_AMO || u.op == `LVL_OP_SC || u.op == `LVL_OP_LR;
    bit store = u.op == `LVL_OP_STORE || u.op == `LVL_OP_SC || u.op == `LVL_OP_AMO;
    exc   = 0;
    cause = 0;
    tval  = u.va;
    if (atomic && (u.va & (u.bytes() - 1)) != 0) begin
      exc   = 1;
      cause = u.op == `LVL_OP_LR ? `LVL_EXC_LD_MISALIGN : `LVL_EXC_ST_MISALIGN;
      return;
    end
    translate(TID, u.va, store, exc, cause, pa);
    if (exc) return;
    if (atomic && is_mmio(pa)) begin
      exc   = 1;
      cause = store ? `LVL_EXC_ST_ACCESS : `LVL_EXC_LD_ACCESS;
      return;
    end
    if (is_split(u.va, u.bytes())) begin
      bit [`LVL_PA_W-1:0] pa1;
      translate(TID, part1_va(u.va), store, exc, cause, pa1);
      if (exc) begin
        tval = part1_va(u.va);
        return;
      end
      // a split access cannot be one uncached access
      if (is_mmio(pa) || is_mmio(pa1)) begin
        exc   = 1;
        cause = store ? `LVL_EXC_ST_ACCESS : `LVL_EXC_LD_ACCESS;
        tval  = is_mmio(pa) ? u.va : part1_va(u.va);
      end
    end
  endfunction

  // The parts of an access, a bit each, whose access fault error injection explains.
  function automatic bit [1:0] injected_fault(lvl_uop u);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    bit [`LVL_VPN_W+1:0] key0 = {TID[1:0], u.va[47:12]};
    bit [`LVL_VPN_W+1:0] key1 = {TID[1:0], part1_va(u.va) [47:12]};
    bit split = is_split(u.va, u.bytes());
    bit [1:0] parts = 0;
    access_pa(u, pa0, pa1, pa);
    // a walk error leaves a faulting DTLB entry until SFENCE.VMA or replacement
    if (walk_err_at.exists(key0)) parts[0] = 1;
    if (split && walk_err_at.exists(key1)) parts[1] = 1;
    if (grant_err_at.exists(pa0[`LVL_PA_W-1:6]) && grant_err_at[pa0[`LVL_PA_W-1:6]] >= u.disp_cycle)
      parts[0] = 1;
    if (split && grant_err_at.exists(pa1[`LVL_PA_W-1:6]) &&
        grant_err_at[pa1[`LVL_PA_W-1:6]] >= u.disp_cycle)
      parts[1] = 1;
    if (uc_err_at.exists(
            {pa0[`LVL_PA_W-1:3], 3'b0}
        ) && uc_err_at[{pa0[`LVL_PA_W-1:3], 3'b0}] >= u.disp_cycle)
      parts[0] = 1;
    return parts;
  endfunction

  // A load or LR that takes a byte of a lost half, or an AMO on one, faults with the VA of
  // the part that holds the byte. An SC reads nothing and never faults for it.
  function automatic bit lost_fault(lvl_uop u, bit [63:0] tval);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    bit [7:0] bytes = 0;
    int first = 8 - u.va[2:0];
    bit split = is_split(u.va, u.bytes());
    if (u.op == `LVL_OP_SC || u.op == `LVL_OP_STORE) return 0;
    access_pa(u, pa0, pa1, pa);
    for (int b = 0; b < u.bytes(); b++)
    if (tval == u.va && (!split || b < first) || split && tval == part1_va(u.va) && b >= first)
      bytes[b] = 1;
    return model.loss_explains(pa, bytes, u.disp_ev);
  endfunction

  function automatic void check_exception(lvl_uop u, bit [`LVL_EXC_W-1:0] cause, bit [63:0] tval);
    bit exp_exc;
    bit [`LVL_EXC_W-1:0] exp_cause;
    bit [63:0] exp_tval;
    bit [`LVL_EXC_W-1:0] access = u.op == `LVL_OP_LOAD || u.op == `LVL_OP_LR ?
        `LVL_EXC_LD_ACCESS : `LVL_EXC_ST_ACCESS;
    bit [1:0] parts = injected_fault(u);
    expected_exception(u, exp_exc, exp_cause, exp_tval);
    stat_exceptions[TID]++;
    if (exp_exc && cause == exp_cause && tval == exp_tval) return;
    // an AMO or SC whose ownership request fails raises a store/AMO access fault at its VA
    if (cause == access && (parts[0] && tval == u.va || parts[1] && tval == part1_va(u.va))) return;
    if (cause == access && lost_fault(u, tval)) return;
    if (parts != 0)
      tb_error($sformatf(
               "%s: exception cause %0d tval %h, an injected error gives cause %0d tval %h",
               who(u), cause, tval, access, parts[0] ? u.va : part1_va(u.va)));
    else if (exp_exc)
      tb_error($sformatf(
               "%s: exception cause %0d tval %h, expected cause %0d tval %h",
               who(
                   u
               ),
               cause,
               tval,
               exp_cause,
               exp_tval
               ));
    else
      tb_error($sformatf(
               "%s: exception cause %0d tval %h where none is expected", who(u), cause, tval));
  endfunction

  // FORWARDING MODEL
  // The class that the specification gives a load from the older undrained stores of its
  // thread. Addresses and data count only once they were issued SETTLE cycles before the load.
  localparam int SETTLE = 4;

  typedef struct {
    bit [`LVL_PA_W-1:0] pa[8];
    int nbytes;
    bit refuses;  // split, AMO or SC
    bit data;
    lvl_uop uop;  // null once committed
  } fwd_store_t;

  function automatic bit [7:0] fwd_overlap(fwd_store_t store, bit [`LVL_PA_W-1:0] pa[8],
                                           int nbytes);
    bit [7:0] bytes = 0;
    for (int b = 0; b < nbytes; b++)
    for (int k = 0; k < store.nbytes; k++) if (store.pa[k] == pa[b]) bytes[b] = 1;
    return bytes;
  endfunction

  function automatic int fwd_classify(int index);
    lvl_uop u = window[index];
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    bit [7:0] all_bytes = 8'((1 << u.bytes()) - 1);
    bit [7:0] covered;
    fwd_store_t older[$];
    int youngest = -1;
    u.fwd_stores.delete();
    if (u.op != `LVL_OP_LOAD || is_split(u.va, u.bytes())) return FWD_OPEN;
    if (ctx_priv[TID] != `LVL_PRIV_M && ctx_mode[TID] != `LVL_SATP_BARE) return FWD_OPEN;
    access_pa(u, pa0, pa1, pa);
    if (is_mmio(pa0)) return FWD_OPEN;

    // committed stores first, then the window in program order
    foreach (model.stores[TID][i]) begin
      lvl_st_rec rec = model.stores[TID][i];
      fwd_store_t store;
      if (rec.mmio && rec.done < rec.nparts) return FWD_OPEN;
      store.nbytes = 0;
      for (int p = 0; p < rec.nparts; p++)
      if (!rec.visible[p])
        for (int b = 0; b < 8; b++) if (rec.mask[p][b]) store.pa[store.nbytes++] = rec.addr[p] + b;
      if (store.nbytes == 0) continue;
      store.refuses = rec.nparts == 2;
      store.data = 1;
      store.uop = null;
      older.push_back(store);
    end
    for (int i = 0; i < index; i++) begin
      lvl_uop w = window[i];
      fwd_store_t store;
      bit [`LVL_PA_W-1:0] spa0, spa1, spa[8];
      if (w.op == `LVL_OP_FENCE || w.op == `LVL_OP_SC || w.op == OP_SFENCE) return FWD_OPEN;
      if (!w.uses_st_ports()) continue;
      if (!w.sta_issued || w.sta_cycle > cycle - SETTLE) return FWD_OPEN;
      access_pa(w, spa0, spa1, spa);
      if (is_mmio(spa0) || is_mmio(spa1)) return FWD_OPEN;
      store.nbytes = w.bytes();
      for (int b = 0; b < w.bytes(); b++) store.pa[b] = spa[b];
      store.refuses = w.op != `LVL_OP_STORE || is_split(w.va, w.bytes());
      store.data = w.std_issued && w.std_cycle <= cycle - SETTLE;
      store.uop = w;
      older.push_back(store);
    end

    for (int i = older.size() - 1; i >= 0 && youngest < 0; i--)
    if (fwd_overlap(older[i], pa, u.bytes()) != 0) youngest = i;
    if (youngest < 0) return FWD_NONE;
    covered = fwd_overlap(older[youngest], pa, u.bytes());
    if (!older[youngest].refuses && covered == all_bytes)
      return older[youngest].data ? FWD_FULL : FWD_OPEN;
    if (!older[youngest].refuses) begin
      bit other = 0;
      for (int i = 0; i < youngest; i++)
      if ((fwd_overlap(older[i], pa, u.bytes()) & ~covered) != 0) other = 1;
      if (!other) return older[youngest].data ? FWD_PARTIAL : FWD_OPEN;
    end

    // a wait is checked only while every store it depends on is uncommitted
    for (int i = 0; i <= youngest; i++)
    if (fwd_overlap(older[i], pa, u.bytes()) != 0) begin
      if (older[i].uop == null) return FWD_OPEN;
      u.fwd_stores.push_back(older[i].uop);
    end
    return FWD_WAIT;
  endfunction

  function automatic bit fwd_stores_waiting(lvl_uop u);
    foreach (u.fwd_stores[i]) begin
      int index = find(u.fwd_stores[i].rob);
      if (index < 0 || window[index] != u.fwd_stores[i]) return 0;
    end
    return 1;
  endfunction

  // LOAD PASSES
  // A word of the access shares PA bits [11:3], which the SQ compares first, with a load word.
  function automatic bit aliases(lvl_uop u, bit [`LVL_PA_W-1:0] word0, bit [`LVL_PA_W-1:0] word1,
                                 int nwords);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    access_pa(u, pa0, pa1, pa);
    for (int k = 0; k < (is_split(u.va, u.bytes()) ? 2 : 1); k++) begin
      bit [`LVL_PA_W-1:0] word = k == 0 ? pa0 : pa1;
      if (word[11:3] == word0[11:3] || nwords > 1 && word[11:3] == word1[11:3]) return 1;
    end
    return 0;
  endfunction

  // An older store of the thread that is not yet visible and may share a word with the load, an
  // older store whose address was not issued four cycles before the pass, or an older fence,
  // AMO or SC can hold the load back instead of its miss.
  function automatic bit pass_held(int index, longint t);
    lvl_uop u = window[index];
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    int nwords = is_split(u.va, u.bytes()) ? 2 : 1;
    access_pa(u, pa0, pa1, pa);
    for (int i = 0; i < index; i++) begin
      lvl_uop w = window[i];
      if (w.op == `LVL_OP_FENCE || w.op == `LVL_OP_SC || w.op == `LVL_OP_AMO || w.op == OP_SFENCE)
        return 1;
      if (w.op != `LVL_OP_STORE) continue;
      if (!w.sta_issued || w.sta_cycle > t - SETTLE || aliases(w, pa0, pa1, nwords)) return 1;
    end
    if (model.fence_rec[TID] != null) return 1;
    foreach (model.stores[TID][i]) begin
      lvl_st_rec rec = model.stores[TID][i];
      if (rec.done == rec.nparts && rec.drain_cycle < t - 2) continue;
      for (int p = 0; p < rec.nparts; p++)
      if (rec.addr[p][11:3] == pa0[11:3] || nwords > 1 && rec.addr[p][11:3] == pa1[11:3]) return 1;
    end
    return 0;
  endfunction

  // A wakeup in this cycle: the load entered pipe p two cycles ago.
  function automatic void note_pass(int p, bit beside);
    int index = find(wake_rob[p*ROB_W+:ROB_W]);
    lvl_uop u;
    lvl_pass pass;
    if (index < 0) return;
    u = window[index];
    if (u.op != `LVL_OP_LOAD || cycle - 2 <= u.disp_cycle) return;
    if (u.passes.size() > 0 && u.passes[$].cycle == cycle - 2) begin
      u.passes[$].pipes[p] = 1;
      if (beside) u.passes[$].beside = 1;
      return;
    end
    pass = new();
    pass.cycle = cycle - 2;
    pass.pipes[p] = 1;
    pass.pair = is_split(u.va, u.bytes()) && pass.cycle != u.issue_cycle && ready_hist[2] == 2'b00;
    pass.beside = beside;
    pass.held = pass_held(index, cycle - 2);
    u.passes.push_back(pass);
  endfunction

  function automatic void note_outcome(int port, bit [`LVL_ROB_W-1:0] rob, bit result, bit replay);
    int index = find(rob);
    lvl_uop u;
    if (index < 0) return;
    u = window[index];
    if (u.passes.size() == 0 || u.passes[$].cycle != cycle - 4) return;
    if (result) u.passes[$].result = 1;
    if (replay) u.passes[$].replayed[port] = 1;
  endfunction

  // A load that returns a value must not have waited on a GETS whose GRANT failed.
  function automatic void check_failed_wait(lvl_uop u);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    bit split = is_split(u.va, u.bytes());
    bit [`LVL_LINE_W-1:0] line[2];
    bit [63:0] va[2];
    string waited;
    if (u.op != `LVL_OP_LOAD) return;
    access_pa(u, pa0, pa1, pa);
    if (is_mmio(pa0) || is_mmio(pa1)) return;
    line[0] = pa0[`LVL_PA_W-1:6];
    line[1] = split ? pa1[`LVL_PA_W-1:6] : line[0];
    va[0] = u.va;
    va[1] = split ? part1_va(u.va) : u.va;
    waited = model.failed_wait(TID, u, split, line, va,
                               ctx_priv[TID] != `LVL_PRIV_M && ctx_mode[TID] != `LVL_SATP_BARE);
    if (waited == "") return;
    stat_grant_fault_due++;
    if (split) stat_grant_fault_due_pair++;
    if (u.res_exc) return;
    stat_grant_fault_missed++;
    tb_error($sformatf("%s: returned %h instead of a load access fault; %s", who(u), u.res_data,
                       waited));
  endfunction

  // COMMIT CHECKS
  function automatic void retire(lvl_uop u);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    bit exp_exc;
    bit [`LVL_EXC_W-1:0] exp_cause;
    bit [63:0] exp_tval;
    longint tau_lo, tau_hi;
    if (u.op != `LVL_OP_FENCE) begin
      expected_exception(u, exp_exc, exp_cause, exp_tval);
      if (exp_exc && !(u.res_valid && u.res_exc))
        tb_error($sformatf(
                 "%s: completed without the expected exception cause %0d", who(u), exp_cause));
    end
    access_pa(u, pa0, pa1, pa);
    case (u.op)
      `LVL_OP_LOAD, `LVL_OP_LR: begin
        if (u.op == `LVL_OP_LOAD && u.uc_reads != (is_mmio(pa0) ? 1 : 0))
          tb_error($sformatf("%s: committed after %0d uncached reads", who(u), u.uc_reads));
        if (!u.res_exc)
          void'(model.check_load(
            TID,
            pa,
            u.bytes(),
            u.op == `LVL_OP_LR ? 1'b0 : u.uns,
            u.res_data,
            u.disp_ev,
            who(
                u
            ),
            tau_lo,
            tau_hi
        ));
        if (!u.res_exc) model.check_lost_read(TID, pa, u.bytes(), tau_lo, tau_hi, who(u));
        if (u.op == `LVL_OP_LR) model.commit_lr(TID, pa0, u.res_cycle, u.disp_cycle);
        if (u.chase) begin
          chase_last = u.res_data;
          chase_seen = 1;
        end
        stat_loads_committed[TID]++;
      end
      `LVL_OP_STORE: begin
        model.commit_store(TID, u, pa0, pa1, is_mmio(pa0));
        stat_stores_committed[TID]++;
      end
      `LVL_OP_FENCE: model.commit_fence(TID);
      `LVL_OP_AMO:
      if (u.res_exc) model.commit_atomic_fault(TID, u, who(u));
      else model.commit_amo(TID, u, pa0, u.res_data);
      `LVL_OP_SC:
      if (u.res_exc) model.commit_atomic_fault(TID, u, who(u));
      else model.commit_sc(TID, u, pa0, u.res_data);
      default: ;
    endcase
    if (u.has_expect && u.op != `LVL_OP_STORE && u.op != `LVL_OP_FENCE && u.res_data != u.expect_value)
      tb_error($sformatf("%s: returned %h, the trace has %h", who(u), u.res_data, u.expect_value));
    stat_commits[TID]++;
    last_commit_cycle = cycle;
    if (cfg_keep_retired) retired[TID].push_back(u);
  endfunction

  // A micro-op at the head that may commit now.
  function automatic bit complete(lvl_uop u, int slot);
    case (u.op)
      `LVL_OP_LOAD, `LVL_OP_LR, `LVL_OP_AMO, `LVL_OP_SC:
      return u.res_valid && (!u.res_exc || u.started) && cycle >= u.res_cycle + cfg_result_to_commit;
      `LVL_OP_STORE: return u.stdone && !u.res_exc;
      `LVL_OP_FENCE: return slot == 0;
      default: return 0;  // SFENCE.VMA leaves the window on its own
    endcase
  endfunction

  // A micro-op behind an SFENCE.VMA in the window is flushed with it, and until then it may
  // still translate with the entries that the fence will remove.
  function automatic bit behind_sfence(int index);
    for (int i = 0; i < index; i++) if (window[i].op == OP_SFENCE) return 1;
    return 0;
  endfunction

  function automatic bit faulted(lvl_uop u);
    return u.res_exc && (u.res_valid || u.stdone);
  endfunction

  // OFFERS
  task automatic clear_offers();
    disp_req = 0;
    disp_offer = '0;
    ld_req = 0;
    ld_offer[0] = '0;
    ld_offer[1] = '0;
    sta_req = 0;
    sta_offer = '0;
    std_req = 0;
    std_offer = '0;
    commit_req = 0;
    commit_offer = '0;
    flush_req = 0;
    flush_rob = 0;
    ld_uop[0] = null;
    ld_uop[1] = null;
    sta_uop = null;
    std_uop = null;
    disp_group.delete();
    commit_n = 0;
    flush_is_exc = 0;
    sfence_enter = 0;
    sfence_valid = 0;
    sfence_asid = 0;
    sfence_vaddr = 0;
    sfence_all_addr = 0;
    sfence_all_asid = 0;
  endtask

  task automatic offer_flush(bit [`LVL_ROB_W-1:0] rob, bit exc);
    flush_req = 1;
    flush_rob = rob;
    flush_is_exc = exc;
  endtask

  // The flush this cycle, if any: an exception at the head, a squash request, a random
  // flush or a park.
  task automatic plan_flush();
    lvl_uop head;
    int index;
    if (window.size() == 0) return;
    head = window[0];
    if (faulted(head) && !head.started) begin
      offer_flush(head.rob, 1);
      return;
    end
    if (squash_valid) begin
      index = find(squash_rob);
      if (squash_seen_at < 0) squash_seen_at = cycle;
      if (index < 0) begin
        tb_error($sformatf(
                 "thread %0d: squash request for ROB %0d, which is not in flight", TID, squash_rob
                 ));
        return;
      end
      if (window[index].started) begin
        tb_error($sformatf("%s: squash request for a started micro-op", who(window[index])));
        return;
      end
      if (cycle - squash_seen_at >= rnd(cfg_squash_delay_max + 1)) begin
        // answer at the squashed ROB or, sometimes, at an older unstarted one
        while (index > 0 && !window[index-1].started && !window[index-1].turn_given && chance(
            150
        ))
        index--;
        offer_flush(window[index].rob, 0);
        stat_squashes[TID]++;
      end
      return;
    end
    squash_seen_at = -1;
    if (park_state == 1 && !head.started && !head.turn_given) begin
      offer_flush(head.rob, 0);
      return;
    end
    if (flush_at_seq[TID] >= 0) begin
      foreach (window[i])
      if (window[i].seq == flush_at_seq[TID] && !window[i].started && !window[i].turn_given) begin
        offer_flush(window[i].rob, 0);
        return;
      end
    end
    if (cfg_flush_per_mille > 0 && window.size() > 1 && chance(cfg_flush_per_mille)) begin
      index = 1 + rnd(window.size() - 1);
      offer_flush(window[index].rob, 0);
    end
  endtask

  // SFENCE.VMA at the head is given once every store of the thread is visible. The younger
  // micro-ops are flushed in that cycle or later, and the fence leaves the window after them.
  task automatic plan_sfence();
    lvl_uop head;
    if (window.size() == 0 || window[0].op != OP_SFENCE || flush_req) return;
    head = window[0];
    if (!head.started) begin
      if (!model.fifo_empty(TID) || model.mmio_open[TID]) begin
        if (!sfence_waited) stat_sfence_waits++;
        sfence_waited = 1;
        return;
      end
      if (sfence_claimed == cycle) return;
      sfence_claimed = cycle;
      sfence_valid = 1;
      sfence_asid = ctx_asid[TID];
      sfence_vaddr = head.va;
      sfence_all_addr = head.fence_all_addr;
      sfence_all_asid = head.fence_all_asid;
    end
    if (window.size() > 1) offer_flush(window[1].rob, 0);
  endtask

  task automatic plan_dispatch();
    int space = cfg_window - window.size();
    int want;
    if (park_state != 0) disp_wait_since = -1;
    if (!flush_req && park_state == 0 && (pending.size() > 0 || stream[TID].size() > 0)) begin
      if (!disp_ready) stat_disp_blocked++;
      else if (space <= 0) stat_window_full++;
      if (!disp_ready && disp_wait_since < 0) disp_wait_since = cycle;
    end
    if (window.size() > 0 && window[0].op == OP_SFENCE) return;
    if (flush_req || park_state != 0 || space <= 0 || core_hold) return;
    if (pending.size() == 0 && stream[TID].size() > 0 && stream[TID][0].op == OP_SFENCE)
      pending.push_back(stream[TID].pop_front());
    if (pending.size() > 0 && pending[0].op == OP_SFENCE) begin
      sfence_enter = 1;
      return;
    end
    if (!disp_ready) return;
    if (chance(10 * cfg_disp_hold_pct)) return;
    while (pending.size() < `LVL_DISP_W && stream[TID].size() > 0)
      pending.push_back(stream[TID].pop_front());
    want = cfg_group_random ? 1 + rnd(cfg_group_max) : cfg_group_max;
    if (want > space) want = space;
    if (want > pending.size()) want = pending.size();
    for (int k = 0; k < want; k++)
    if (pending[k].op == OP_SFENCE) begin
      want = k;
      break;
    end
    for (int k = 0; k < want; k++) begin
      lvl_uop u = pending[k];
      bit [`LVL_ROB_W-1:0] rob = rob_tail + k[`LVL_ROB_W-1:0];
      disp_group.push_back(u);
      disp_offer.valid[k] = 1;
      disp_offer.op[k*`LVL_OP_W+:`LVL_OP_W] = u.op;
      disp_offer.size[k*`LVL_SIZE_W+:`LVL_SIZE_W] = u.size;
      disp_offer.uns[k] = u.uns;
      disp_offer.amo[k*`LVL_AMO_W+:`LVL_AMO_W] = u.amo;
      disp_offer.rob[k*`LVL_ROB_W+:`LVL_ROB_W] = rob;
      disp_offer.pch[k*`LVL_PCH_W+:`LVL_PCH_W] = u.pch;
    end
    disp_req = want > 0;
  endtask

  function automatic bit killed_now(lvl_uop u);
    return flush_req && younger_eq(u.rob, flush_rob);
  endfunction

  // POINTER CHASE
  // A chase load takes its address from the result of the previous load of the thread, so
  // it waits until that result is back. The first load of a chain keeps its own address.
  function automatic bit chase_ready(int index);
    lvl_uop u = window[index];
    bit [63:0] address = u.va;
    int previous = -1;
    for (int i = index - 1; i >= 0 && previous < 0; i--) if (window[i].uses_ld_port()) previous = i;
    if (previous >= 0) begin
      if (!window[previous].res_valid || window[previous].res_exc) return 0;
      address = window[previous].res_data;
    end else if (chase_seen) begin
      address = chase_last;
    end
    u.va = address;
    u.base = address;
    u.offset = 0;
    return 1;
  endfunction

  task automatic plan_issue();
    int pipe_order[2];
    int next = 0;
    if (park_state >= 2) return;
    pipe_order[0] = rnd(2);
    pipe_order[1] = 1 - pipe_order[0];
    foreach (window[i]) begin
      lvl_uop u = window[i];
      if (killed_now(u)) break;
      if (u.chase && !u.ld_issued && !chase_ready(i)) continue;
      if (u.uses_ld_port() && !u.ld_issued && !u.ld_hold && u.ld_at <= cycle) begin
        if (u.ld_pipe_only >= 0 && next < 2 && u.ld_pipe_only != pipe_order[next]) begin
          if (next == 0 && ld_ready[u.ld_pipe_only]) begin
            pipe_order[1] = pipe_order[0];
            pipe_order[0] = u.ld_pipe_only;
          end else begin
            continue;
          end
        end
        while (next < 2 && !ld_ready[pipe_order[next]]) begin
          stat_ld_blocked[pipe_order[next]]++;
          next++;
        end
        if (next < 2) begin
          int p = pipe_order[next];
          ld_req[p] = 1;
          ld_offer[p].lq_id = u.lq_id;
          ld_offer[p].base = u.base;
          ld_offer[p].offset = u.offset;
          ld_uop[p] = u;
          next++;
        end
      end
      if (u.uses_st_ports() && !u.sta_issued && !u.sta_hold && u.sta_at <= cycle && sta_uop == null &&
          !sta_ready)
        stat_sta_blocked++;
      if (u.uses_st_ports() && !u.sta_issued && !u.sta_hold && u.sta_at <= cycle && sta_uop == null &&
          sta_ready) begin
        sta_req = 1;
        sta_offer.sq_id = u.sq_id;
        sta_offer.base = u.base;
        sta_offer.offset = u.offset;
        sta_uop = u;
      end
      if (u.uses_st_ports() && !u.std_issued && !u.std_hold && u.std_at <= cycle && std_uop == null &&
          std_ready) begin
        std_req = 1;
        std_offer.sq_id = u.sq_id;
        std_offer.data = u.data;
        std_uop = u;
      end
    end
  endtask

  task automatic plan_commit();
    int lq_slot = 0;
    int sq_count = 0;
    if (flush_req || chance(10 * cfg_commit_hold_pct)) return;
    for (int k = 0; k < `LVL_DISP_W && k < window.size(); k++) begin
      lvl_uop u = window[k];
      if (squash_valid && younger_eq(u.rob, squash_rob)) break;
      if (!complete(u, k)) break;
      if (u.op == `LVL_OP_FENCE && k > 0) break;
      if (u.takes_lq()) begin
        commit_offer.lq_valid[lq_slot] = 1;
        commit_offer.lq_id[lq_slot*`LVL_LQ_ID_W+:`LVL_LQ_ID_W] = u.lq_id;
        lq_slot++;
      end
      if (u.takes_sq()) sq_count++;
      commit_n++;
    end
    commit_offer.sq_count = sq_count[`LVL_DISP_CNT_W-1:0];
    commit_req = commit_n > 0;
  endtask

  task automatic plan_turn();
    lvl_uop head;
    turn_valid = 0;
    turn_rob   = 0;
    if (window.size() == 0) return;
    head = window[0];
    if (squash_valid && younger_eq(head.rob, squash_rob)) return;
    if (killed_now(head)) return;
    if (!head.turn_given && park_state == 1) return;
    if (!head.turn_given && turn_wait > 0) begin
      turn_wait--;
      return;
    end
    turn_valid = 1;
    turn_rob = head.rob;
    head.turn_given = 1;
  endtask

  // NEGATIVE EDGE: decide what to drive in this cycle
  always @(negedge clk) begin
    clear_offers();
    turn_valid = 0;
    turn_rob   = 0;
    if (rst || !thread_on[TID]) begin
      // nothing is driven during reset
    end else begin
      if (squash_valid && last_flush_cycle == cycle - 1 && younger_eq(squash_rob, last_flush_rob))
        tb_error($sformatf(
                 "thread %0d: squash request at ROB %0d still pending the cycle after a flush at %0d",
                 TID,
                 squash_rob,
                 last_flush_rob
                 ));
      plan_flush();
      plan_sfence();
      plan_commit();
      plan_turn();
      plan_dispatch();
      plan_issue();
    end
    inflight[TID] = window.size() + pending.size() + stream[TID].size();
    publish_turn();
  end

  function automatic void publish_turn();
    turn_head[TID] = window.size() > 0 && window[0].turn_given ? window[0] : null;
    sq_held[TID] = 0;
    lq_held[TID] = 0;
    foreach (window[i]) begin
      if (window[i].takes_sq()) sq_held[TID]++;
      if (window[i].takes_lq()) lq_held[TID]++;
    end
  endfunction

  // A load result read every half of its access, except one of whose bytes a store of the
  // thread that is not yet visible may have given it.
  function automatic void log_result(lvl_uop u);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    ld_result_t entry;
    access_pa(u, pa0, pa1, pa);
    entry.cycle = cycle;
    for (int b = 0; b < u.bytes(); b++) begin
      bit forwarded = 0;
      for (int k = 0; k < u.bytes(); k++)
      if (pa[k][`LVL_PA_W-1:2] == pa[b][`LVL_PA_W-1:2] && model.own_byte(TID, pa[k], model.ev_count))
        forwarded = 1;
      if (!forwarded && !ld_result_reads(entry, pa[b][`LVL_PA_W-1:2]))
        entry.halves.push_back(pa[b][`LVL_PA_W-1:2]);
    end
    ld_results.push_back(entry);
  endfunction

  // POSITIVE EDGE: take the LSU's events of the cycle, then the granted transfers
  task automatic take_result(int port);
    bit [`LVL_ROB_W-1:0] rob = ldres_rob[port*ROB_W+:ROB_W];
    int index = find(rob);
    lvl_uop u;
    if (index < 0) begin
      tb_error($sformatf(
               "thread %0d: result on port %0d for ROB %0d, which is not in flight (data %h exc %0d cause %0d)",
               TID,
               port,
               rob,
               ldres_data[port*64+:64],
               ldres_exc[port],
               ldres_cause[port*`LVL_EXC_W+:`LVL_EXC_W]
               ));
      return;
    end
    u = window[index];
    if (u.uses_ld_port() ? !u.ld_issued : !(u.uses_st_ports() && u.sta_issued && u.std_issued)) begin
      tb_error($sformatf("%s: result before the micro-op was issued", who(u)));
      return;
    end
    if (u.res_valid || u.op == `LVL_OP_STORE || u.op == `LVL_OP_FENCE) begin
      tb_error($sformatf("%s: unexpected %sresult", who(u), u.res_valid ? "second " : ""));
      return;
    end
    u.res_valid = 1;
    u.res_cycle = cycle;
    u.res_data  = ldres_data[port*64+:64];
    u.res_exc   = ldres_exc[port];
    u.res_cause = ldres_cause[port*`LVL_EXC_W+:`LVL_EXC_W];
    u.res_tval  = ldres_tval[port*64+:64];
    tb_debug($sformatf(
             "%s: result port %0d data %h exc %0d cause %0d",
             who(
                 u
             ),
             port,
             u.res_data,
             u.res_exc,
             u.res_cause
             ));
    if (u.res_exc && !behind_sfence(index)) check_exception(u, u.res_cause, u.res_tval);
    if (!behind_sfence(index)) check_failed_wait(u);
    if (ld_result_logging && u.uses_ld_port() && !u.res_exc) log_result(u);
    if (u.expect_hit || u.fwd_hit) begin
      stat_hit_latency_checked++;
      if (cycle != u.issue_cycle + 4 || port != u.ld_pipe)
        tb_error($sformatf(
                 "%s: issued on pipe %0d at %0d, result on port %0d at %0d, expected t+4%s",
                 who(
                     u
                 ),
                 u.ld_pipe,
                 u.issue_cycle,
                 port,
                 cycle,
                 u.fwd_hit ? $sformatf(" (forwarding class %0d)", u.fwd_class) : ""
                 ));
    end
    if (u.fwd_class == FWD_WAIT && cycle == u.issue_cycle + 4 && fwd_stores_waiting(u))
      tb_error($sformatf(
               "%s: result at t+4, but the load must wait for the uncommitted %s", who(u),
               u.fwd_stores[u.fwd_stores.size()-1].name()));
  endtask

  task automatic take_stdone();
    int index = find(stdone_rob);
    lvl_uop u;
    if (index < 0) begin
      tb_error($sformatf(
               "thread %0d: store completion for ROB %0d, which is not in flight", TID, stdone_rob
               ));
      return;
    end
    u = window[index];
    if (u.op != `LVL_OP_STORE || u.stdone || !u.sta_issued || (!stdone_exc && !u.std_issued)) begin
      tb_error($sformatf(
               "%s: unexpected store completion (%s, sta %0d std %0d, exc %0d)",
               who(
                   u
               ),
               u.stdone ? "second" : "first",
               u.sta_issued,
               u.std_issued,
               stdone_exc
               ));
      return;
    end
    u.stdone = 1;
    u.res_exc = stdone_exc;
    u.res_cause = stdone_cause;
    u.res_tval = stdone_tval;
    tb_debug($sformatf("%s: store done exc %0d", who(u), stdone_exc));
    if (stdone_exc && !behind_sfence(index)) check_exception(u, stdone_cause, stdone_tval);
  endtask

  task automatic take_started();
    int index = find(started_rob);
    lvl_uop u;
    if (!thread_on[TID]) begin
      tb_error($sformatf("thread %0d: started for ROB %0d, but the thread runs nothing", TID,
                         started_rob));
      return;
    end
    if (index < 0) begin
      tb_error($sformatf("thread %0d: started for ROB %0d, which is not in flight", TID, started_rob
               ));
      return;
    end
    u = window[index];
    if (index != 0 || !u.turn_given || u.started || u.op == `LVL_OP_STORE || u.op == `LVL_OP_FENCE ||
        u.op == `LVL_OP_LR)
      tb_error($sformatf("%s: started out of turn or twice", who(u)));
    u.started = 1;
    u.start_cycle = cycle;
    if (u.op == `LVL_OP_LOAD) begin
      bit exp_exc;
      bit [`LVL_EXC_W-1:0] exp_cause;
      bit [63:0] exp_tval;
      expected_exception(u, exp_exc, exp_cause, exp_tval);
      if (!exp_exc) stat_mmio_started++;
    end
    tb_debug($sformatf("%s: started", who(u)));
  endtask

  // Every wakeup is followed two cycles later by a result or a replay on its port.
  task automatic check_wake(int port);
    bit [`LVL_ROB_W-1:0] rob = wake_hist_rob[port][1];
    bit result = ldres_valid[port] && ldres_tid[port*TID_W+:TID_W] == TID &&
        ldres_rob[port*ROB_W+:ROB_W] == rob;
    bit replay = replay_valid[port] && replay_tid[port*TID_W+:TID_W] == TID &&
        replay_rob[port*ROB_W+:ROB_W] == rob;
    bit flushed = last_flush_cycle >= cycle - 4 && last_flush_cycle < cycle && younger_eq(
        rob, last_flush_rob
    );
    if (!wake_hist_valid[port][1]) begin
      if (replay_valid[port] && replay_tid[port*TID_W+:TID_W] == TID)
        tb_error($sformatf(
                 "thread %0d: replay on port %0d for ROB %0d without a wakeup",
                 TID,
                 port,
                 replay_rob[port*ROB_W+:ROB_W]
                 ));
      return;
    end
    note_outcome(port, rob, result, replay);
    if (result && replay)
      tb_error($sformatf(
               "thread %0d: result and replay together for ROB %0d on port %0d", TID, rob, port));
    else if (!result && !replay && !flushed)
      tb_error(
          $sformatf(
          "thread %0d: wakeup for ROB %0d on port %0d got neither result nor replay", TID, rob, port
          ));
    if (replay) stat_replays++;
  endtask

  // A load result from a pipe had a wakeup; only MMIO loads come without one.
  task automatic check_result_wake(int port);
    bit [`LVL_ROB_W-1:0] rob = ldres_rob[port*ROB_W+:ROB_W];
    int index = find(rob);
    bit [`LVL_PA_W-1:0] pa0, pa1, pa[8];
    if (index < 0 || !window[index].uses_ld_port()) return;
    if (wake_hist_valid[port][1] && wake_hist_rob[port][1] == rob) return;
    access_pa(window[index], pa0, pa1, pa);
    if (window[index].op == `LVL_OP_LOAD && is_mmio(pa0)) return;
    tb_error($sformatf(
             "%s: result on port %0d without a wakeup two cycles before", who(window[index]), port
             ));
  endtask

  task automatic apply_flush(bit [`LVL_ROB_W-1:0] rob, bit exc);
    int index = find(rob);
    tb_debug($sformatf("thread %0d: flush at ROB %0d%s", TID, rob, exc ? " after an exception" : ""
             ));
    stat_flushes[TID]++;
    last_flush_cycle = cycle;
    last_flush_rob   = rob;
    if (index < 0) begin
      model.flush(TID, 0, 0);
      return;
    end
    begin
      bit killed_lr = 0;
      longint killed_lr_result = 0;
      bit killed_lr_issued = 0;
      for (int i = index; i < window.size(); i++) begin
        if (window[i].op == `LVL_OP_LR && window[i].res_valid && !window[i].res_exc &&
            window[i].res_cycle > killed_lr_result) begin
          killed_lr = 1;
          killed_lr_result = window[i].res_cycle;
        end
        if (window[i].op == `LVL_OP_LR && window[i].ld_issued) killed_lr_issued = 1;
        if (window[i].uc_reads > 0)
          tb_error($sformatf("%s: flushed after its uncached read", who(window[i])));
      end
      model.flush(TID, killed_lr, killed_lr_result, killed_lr_issued);
    end
    if (window[index].started)
      tb_error($sformatf("%s: flushed after it started", who(window[index])));
    for (int i = window.size() - 1; i >= index; i--) begin
      lvl_uop u = window[i];
      if (!(exc && i == index)) pending.push_front(u.copy());
    end
    while (window.size() > index) void'(window.pop_back());
    rob_tail = rob;
  endtask

  task automatic apply_dispatch();
    if (disp_wait_since >= 0 && cycle - disp_wait_since > stat_disp_wait_max[TID])
      stat_disp_wait_max[TID] = cycle - disp_wait_since;
    disp_wait_since = -1;
    for (int k = 0; k < disp_group.size(); k++) begin
      lvl_uop u = pending.pop_front();
      if (u != disp_group[k]) $fatal(1, "dispatch group out of step");
      u.rob = rob_tail;
      u.lq_id = disp_lq_id[k*`LVL_LQ_ID_W+:`LVL_LQ_ID_W];
      u.sq_id = disp_sq_id[k*`LVL_SQ_ID_W+:`LVL_SQ_ID_W];
      u.disp_cycle = cycle;
      u.disp_ev = model.ev_count;
      u.ld_at = cycle + 1 + (u.ld_delay >= 0 ? u.ld_delay : rnd(cfg_issue_delay_max + 1));
      u.sta_at = cycle + 1 + (u.sta_delay >= 0 ? u.sta_delay : rnd(cfg_issue_delay_max + 1));
      u.std_at = cycle + 1 + (u.std_delay >= 0 ? u.std_delay : rnd(cfg_issue_delay_max + 1));
      window.push_back(u);
      tb_debug($sformatf("%s: dispatched lq %0d sq %0d data %h", who(u), u.lq_id, u.sq_id, u.data));
      rob_tail++;
    end
  endtask

  task automatic apply_commit();
    for (int k = 0; k < commit_n; k++) begin
      tb_debug($sformatf("%s: commit", who(window[0])));
      retire(window.pop_front());
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      window.delete();
      rob_tail = 0;
      squash_seen_at = -1;
      last_flush_cycle = -10;
      last_flush_rob = 0;
      turn_wait = 0;
      disp_wait_since = -1;
      chase_seen = 0;
      park_state = 0;
      parked[TID] = 0;
      for (int p = 0; p < 2; p++) for (int k = 0; k < 2; k++) wake_hist_valid[p][k] = 0;
    end else if (thread_on[TID]) begin
      // events of this cycle, seen before the transfers the core drove in it
      for (int p = 0; p < 2; p++) begin
        if (ldres_valid[p] && ldres_tid[p*TID_W+:TID_W] == TID) check_result_wake(p);
        check_wake(p);
      end
      for (int p = 0; p < 2; p++)
      if (ldres_valid[p] && ldres_tid[p*TID_W+:TID_W] == TID) take_result(p);
      if (stdone_valid && stdone_tid == TID) take_stdone();
      if (started_valid && started_tid == TID) take_started();
      ready_hist[2] = ready_hist[1];
      ready_hist[1] = ready_hist[0];
      ready_hist[0] = ld_ready;
      for (int p = 0; p < 2; p++)
      if (wake_valid[p] && wake_tid[p*TID_W+:TID_W] == TID)
        note_pass(p, wake_valid[1-p] && (wake_tid[(1-p)*TID_W+:TID_W] != TID ||
                                         wake_rob[(1-p)*ROB_W+:ROB_W] != wake_rob[p*ROB_W+:ROB_W]));
      for (int p = 0; p < 2; p++) begin
        wake_hist_valid[p][1] = wake_hist_valid[p][0];
        wake_hist_rob[p][1]   = wake_hist_rob[p][0];
        wake_hist_valid[p][0] = wake_valid[p] && wake_tid[p*TID_W+:TID_W] == TID;
        wake_hist_rob[p][0]   = wake_rob[p*ROB_W+:ROB_W];
      end

      // granted transfers
      if ((ld_gnt[0] && ld_uop[0] == null) || (ld_gnt[1] && ld_uop[1] == null) || (sta_gnt && sta_uop == null) ||
          (std_gnt && std_uop == null) || (disp_gnt && disp_group.size() == 0))
        $fatal(
            1,
            "thread %0d: grant without an offer (ld %b sta %b std %b disp %b, requests ld %b sta %b std %b disp %b)",
            TID,
            ld_gnt,
            sta_gnt,
            std_gnt,
            disp_gnt,
            ld_req,
            sta_req,
            std_req,
            disp_req
        );
      for (int p = 0; p < 2; p++)
      if (ld_gnt[p]) begin
        ld_uop[p].ld_issued = 1;
        ld_uop[p].issue_cycle = cycle;
        ld_uop[p].ld_pipe = p;
        if (ld_issue_logging)
          ld_issue_log.push_back('{cycle: cycle, pipe: p, tid: TID, uop: ld_uop[p]});
        if (ld_uop[p].check_fwd) begin
          lvl_uop u;
          u = ld_uop[p];
          u.fwd_class = fwd_classify(find(u.rob));
          u.fwd_hit = u.fwd_class == FWD_FULL ||
              (u.resident && (u.fwd_class == FWD_PARTIAL || u.fwd_class == FWD_NONE));
          stat_fwd_class[u.fwd_class]++;
          tb_debug($sformatf("%s: forwarding class %0d", who(u), u.fwd_class));
        end
        tb_debug($sformatf("%s: load issue pipe %0d", who(ld_uop[p]), p));
      end
      if (sta_gnt) begin
        sta_uop.sta_issued = 1;
        sta_uop.sta_cycle = cycle;
        tb_debug($sformatf("%s: store-address issue", who(sta_uop)));
      end
      if (std_gnt) begin
        std_uop.std_issued = 1;
        std_uop.std_cycle = cycle;
        tb_debug($sformatf("%s: store-data issue", who(std_uop)));
      end
      if (squash_valid && debug)
        tb_debug($sformatf("thread %0d: squash request at ROB %0d", TID, squash_rob));
      for (int p = 0; p < 2; p++)
      if (replay_valid[p] && replay_tid[p*TID_W+:TID_W] == TID)
        tb_debug($sformatf("thread %0d: replay port %0d ROB %0d", TID, p, replay_rob[p*ROB_W+:ROB_W]
                 ));
      if (commit_gnt) apply_commit();
      if (flush_gnt) begin
        if (flush_at_seq[TID] >= 0 && find(
                flush_rob
            ) >= 0 && window[find(
                flush_rob
            )].seq == flush_at_seq[TID])
          flush_at_seq[TID] = -1;
        apply_flush(flush_rob, flush_is_exc);
      end
      if (disp_gnt) apply_dispatch();
      if (sfence_enter) begin
        lvl_uop u;
        u = pending.pop_front();
        u.rob = rob_tail++;
        u.disp_cycle = cycle;
        u.disp_ev = model.ev_count;
        window.push_back(u);
        sfence_waited = 0;
        tb_debug($sformatf("%s: entered the window", who(u)));
      end
      if (sfence_valid) begin
        window[0].started = 1;
        window[0].start_cycle = cycle;
        stat_sfences++;
        tb_debug($sformatf("%s: given", who(window[0])));
      end
      if (window.size() == 1 && window[0].op == OP_SFENCE && window[0].started) begin
        stat_commits[TID]++;
        last_commit_cycle = cycle;
        void'(window.pop_front());
      end
      if (window.size() > 0 && !window[0].turn_given && turn_wait == 0 && cfg_turn_delay_max > 0)
        turn_wait = rnd(cfg_turn_delay_max + 1);

      // parking
      case (park_state)
        0: if (park_req[TID]) park_state = 1;
        1:
        if (window.size() == 0) begin
          park_state = 2;
          park_timer = 2;
        end
        2: begin
          if (park_timer > 0) park_timer--;
          else parked[TID] = 1;
          if (!park_req[TID] && parked[TID]) begin
            parked[TID] = 0;
            park_state  = 3;
          end
        end
        default: if (disp_ready) park_state = 0;
      endcase
    end else if (started_valid === 1'b1 && started_tid === TID) begin
      take_started();
    end
    // a report that names no thread is checked once, by thread 0
    if (!rst && TID == 0 && started_valid === 1'b1 && $isunknown(started_tid))
      tb_error("started report with an unknown thread");
    inflight[TID] = window.size() + pending.size() + stream[TID].size();
    publish_turn();
  end

endmodule
