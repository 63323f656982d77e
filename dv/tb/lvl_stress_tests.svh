// ADDRESS MAP
localparam bit [63:0] LRSC_BASE = 64'h8400_0000;  // 32 lines
localparam bit [63:0] MDP_BASE = 64'h8500_0000;
localparam bit [63:0] PARK_BASE = 64'h8600_0000;  // cold lines, 64 per step

// RANDOM SETUPS
// Four threads on four hot lines and twelve lines of one set, so the set evicts.
function automatic void setup_shared();
  regions.delete();
  add_region(HOT_BASE, 4, 64, 2);
  add_region(SET_BASE, 12, 4096, 1);
  mix_amo = 10;
  mix_lrsc = 10;
  mix_fence = 4;
  cfg_ext_per_mille = 20;
  cfg_ext_read_pct = 40;
  cfg_flush_per_mille = 10;
  cfg_squash_delay_max = 8;
  cfg_turn_delay_max = 4;
endfunction

// Four threads drain stores side by side while double flips go into clean lines, each into a
// half that a coming store or AMO reads. The group that reads the half stops in D3 with the
// groups of other threads behind it. Loads take most lines exclusive, and other cores read
// dirty lines back to S, so that clean lines are common.
function automatic void setup_ecc_drain();
  regions.delete();
  add_region(WARM_BASE, 256, 64, 1);
  ecc_flip_period = 2;
  ecc_double_clean = 1;
  ecc_flip_writers = 1;
  mix_store = 40;
  mix_amo = 12;
  mix_lrsc = 4;
  cfg_exclusive_pct = 90;
  cfg_ext_per_mille = 100;
  cfg_ext_read_pct = 60;
endfunction

// Loads that cross from line A into line A+64 of one of 576 pairs. The pairs fill sets 0 to 47
// with 24 lines each, so the sets evict, and the few stores go to lines of sets 48 to 63.
// Loads come in bursts of one to three on a pair, the later ones issued 4 to 19 cycles after
// dispatch, so that they meet the misses of the first. On most pairs part 1's line is answered
// fast and part 0's slowly, and one burst in three makes the next Grant of one of its lines fail,
// so the request after it is clean. With four MSHRs most misses wait for one and send their GETS
// after the load's last pass, so those rows take fewer pairs.
localparam bit [63:0] SPLIT_ERR_BASE = 64'h9800_0000;  // 64 KiB used by no other test
int split_err_pairs = 576;  // +split_pairs=N takes the first N

function automatic bit [63:0] err_split_line(int pair, int part);
  return SPLIT_ERR_BASE + 64'(pair % 24) * 128 + 64'(pair / 24) * 4096 + 64'(part) * 64;
endfunction

function automatic void setup_err_split();
  void'($value$plusargs("split_pairs=%d", split_err_pairs));
  regions.delete();
  add_region(SPLIT_ERR_BASE + 48 * 64, 16, 4096, 1);
  cfg_allow_st_error = 1;
  cfg_ext_per_mille = 5;
  for (int pair = 0; pair < split_err_pairs; pair++) begin
    bit part0_slow = rnd(4) != 0;
    for (int part = 0; part < 2; part++) begin
      bit [63:0] pa = err_split_line(pair, part);
      l2_line_latency[pa[`LVL_PA_W-1:6]] = (part == 0) == part0_slow ? 60 + rnd(40) : 20 + rnd(16);
    end
  end
endfunction

function automatic void gen_err_split(int tid);
  int pick = rnd(100);
  int pair = rnd(split_err_pairs);
  if (pick < 8) begin
    int nbytes = pick_size();
    push(tid, make_uop(tid, `LVL_OP_STORE, nbytes, pick_va(nbytes, 1)));
  end else if (pick < 9) begin
    push(tid, make_uop(tid, `LVL_OP_FENCE, 8, 0));
  end else begin
    if (rnd(3) == 0) begin
      bit [63:0] failed = err_split_line(pair, rnd(4) != 0);
      l2_grant_error_next[failed[`LVL_PA_W-1:6]] = 1;
    end
    for (int k = 0; k < 1 + rnd(3); k++) begin
      int nbytes = 2 << rnd(3);
      bit [63:0] va = rnd(5) == 0 ? err_split_line(pair, rnd(2)) + 64'(rnd(64 / nbytes) * nbytes) :
          err_split_line(pair, 1) - 64'(1 + rnd(nbytes - 1));
      lvl_uop u = make_uop(tid, `LVL_OP_LOAD, nbytes, va);
      if (k > 0) u.ld_delay = 4 + rnd(16);
      push(tid, u);
    end
  end
endfunction

// Both MMIO regions, with cacheable lines right behind each of them.
function automatic void setup_mmio2();
  mix_mmio = 12;
  mmio_regions_used = 2;
  add_region(MMIO_BASE + 4096, 16, 64, 10);
  add_region(MMIO1_BASE + 8192, 16, 64, 10);
  cfg_flush_per_mille = 10;
endfunction

// Everything at once: four threads on shared and evicting lines, atomics, MMIO, other cores,
// flushes, injected errors, scarce credits held back on every L2 channel, a slow and jittery
// core, and resets under traffic from mix_driver.
function automatic void setup_mix();
  regions.delete();
  add_region(HOT_BASE, 8, 64, 3);
  add_region(SET_BASE, 12, 4096, 1);
  add_region(WARM_BASE, 64, 64, 2);
  add_region(COLD_BASE, 8192, 64, 1);
  mix_amo = 8;
  mix_lrsc = 8;
  mix_fence = 3;
  mix_misalign = 6;
  mix_cross_page = 2;
  mix_mmio = 5;
  mix_mmio_odd = 20;
  cfg_ext_per_mille = 20;
  cfg_ext_read_pct = 40;
  cfg_flush_per_mille = 8;
  cfg_squash_delay_max = 8;
  cfg_turn_delay_max = 4;
  cfg_grant_err_per_mille = 4;
  cfg_uc_err_per_mille = 20;
  cfg_allow_st_error = 1;
  cfg_req_credits = 2 + rnd(4);
  cfg_ack_credits = 1 + rnd(3);
  cfg_credit_hold_pct = 25;
  cfg_credit_delay_max = 12;
  cfg_l2_jitter = 40;
  cfg_put_ack_delay = 40;
  cfg_issue_delay_max = 6;
  cfg_disp_hold_pct = 15;
  cfg_commit_hold_pct = 15;
  cfg_result_to_commit = 1 + rnd(4);
  void'($value$plusargs("grant_err=%d", cfg_grant_err_per_mille));
endfunction

// Reset every few thousand cycles with traffic in flight. Dispatch stops first, and the MMIO
// region is written again before it resumes, because the registers reset with the block.
task automatic mix_driver();
  forever begin
    wait_cycles(1500 + rnd(2500));
    core_hold = 1;
    reset_until = cycle + 3 + rnd(4);
    wait_reset_done();
    // an MMIO load that started before the reset may never send its read
    stat_mmio_started = stat_uc_reads;
    enable_mmio();
    core_hold = 0;
  end
endtask

// Region 0 is 4 KiB and region 1 8 KiB. Every register written is read back.
task automatic program_mmio_regions();
  bit [`LVL_CSR_ADDR_W-1:0] addr[4] = '{8'h10, 8'h18, 8'h20, 8'h28};
  bit [63:0] value[4];
  bit [63:0] back;
  mmio_base[0] = MMIO_BASE;
  mmio_mask[0] = 64'h00ff_ffff_ffff_f000;
  mmio_base[1] = MMIO1_BASE;
  mmio_mask[1] = 64'h00ff_ffff_ffff_e000;
  value = '{mmio_base[0], mmio_mask[0], mmio_base[1], mmio_mask[1]};
  for (int i = 0; i < 4; i++) csr_write_reg(addr[i], value[i]);
  for (int i = 0; i < 4; i++) begin
    csr_read_reg(addr[i], back);
    if (back != value[i])
      tb_error($sformatf("register %h reads %h after a write of %h", addr[i], back, value[i]));
  end
  wait_cycles(2);
endtask

// UNCONTENDED LR AND SC
// Two threads run LR and SC pairs on their own resident lines, with loads and stores to
// other own lines between them and sometimes a flush of the micro-ops after the LR.
// Nothing can clear a reservation, so every SC must succeed.
task automatic dir_lrsc();
  int pairs = 0;
  int flushed = 0;
  longint fails = stat_sc_fail;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  warm_lines(LRSC_BASE, 32);
  for (int round = 0; round < 60; round++) begin
    for (int t = 0; t < 2; t++) begin
      bit [63:0] line = LRSC_BASE + 64 * (16 * t + rnd(8));
      int lr_bytes = rnd(2) ? 8 : 4;
      int sc_bytes = rnd(2) ? 8 : 4;
      lvl_uop lr = dir_uop(t, `LVL_OP_LR, lr_bytes, line + lr_bytes * rnd(64 / lr_bytes));
      lvl_uop between[$];
      push(t, lr);
      for (int k = rnd(4); k > 0; k--) begin
        bit [63:0] other = LRSC_BASE + 64 * (16 * t + 8 + rnd(8)) + 8 * rnd(8);
        between.push_back(dir_uop(t, rnd(2) ? `LVL_OP_STORE : `LVL_OP_LOAD, 8, other, rnd64()));
        push(t, between[between.size()-1]);
      end
      push(t, dir_uop(t, `LVL_OP_SC, sc_bytes, line + sc_bytes * rnd(64 / sc_bytes), rnd64()));
      if (between.size() > 0 && round % 3 == 0) begin
        flush_at_seq[t] = between[0].seq;
        flushed++;
      end
      pairs++;
    end
    dir_quiet_all();
    flush_at_seq[0] = -1;
    flush_at_seq[1] = -1;
  end
  if (stat_sc_fail != fails)
    tb_error($sformatf("dir_lrsc: %0d of %0d uncontended SCs failed", stat_sc_fail - fails, pairs));
  dir_require(pairs == 120, $sformatf("%0d uncontended LR and SC pairs, %0d with a flush between",
                                      pairs, flushed));
endtask

// PREDICTOR AFTER RESET
// A store-address squash trains a store set whose store was dispatched before the set existed.
// Later loads of the set, with no older store of their thread in flight or with the set's store
// long drained, hit the L1D and must return at t+4.
task automatic dir_mdp_reset();
  int squashed = 0;
  cfg_keep_retired = 1;
  warm_lines(MDP_BASE, 16);
  for (int round = 0; round < 6; round++) begin
    bit [63:0] x = MDP_BASE + 64 * round;
    bit [`LVL_PCH_W-1:0] store_pc = 8'(40 + 2 * round);
    bit [`LVL_PCH_W-1:0] load_pc = 8'(41 + 2 * round);
    longint squashes = stat_squashes[0];
    lvl_uop st = dir_uop(0, `LVL_OP_STORE, 8, x, 64'h5a5a_0000 + round);
    lvl_uop ld = dir_uop(0, `LVL_OP_LOAD, 8, x);
    st.pch = store_pc;
    st.sta_hold = 1;
    ld.pch = load_pc;
    push(0, st);
    push(0, ld);
    dir_wait_result(ld, "load before the store address");
    @(posedge clk);
    st.sta_hold = 0;
    dir_quiet(0);
    if (stat_squashes[0] != squashes) squashed++;

    // thirty older stores of other store sets, addresses held, on every SQ position over the rounds
    begin
      lvl_uop held[$];
      lvl_uop probe = dir_uop(0, `LVL_OP_LOAD, 8, x + 8 * rnd(8));
      for (int k = 0; k < 30; k++) begin
        held.push_back(dir_uop(0, `LVL_OP_STORE, 8, MDP_BASE + 64 * (8 + k % 8) + 8 * rnd(8), rnd64()));
        held[k].pch = 8'(200 + k);
        held[k].sta_hold = 1;
        push(0, held[k]);
      end
      probe.pch = load_pc;
      probe.expect_hit = 1;
      probe.ld_delay = 0;
      push(0, probe);
      dir_wait_result(probe, "load behind held store addresses");
      foreach (held[k]) held[k].sta_hold = 0;
      dir_quiet(0);
    end

    // no older store in flight
    for (int k = 0; k < 4; k++) begin
      lvl_uop probe = dir_uop(0, `LVL_OP_LOAD, 8, x + 8 * rnd(8));
      probe.pch = load_pc;
      probe.expect_hit = 1;
      probe.ld_delay = 0;
      push(0, probe);
      dir_quiet(0);
    end

    // the set's store has drained
    begin
      lvl_uop again = dir_uop(0, `LVL_OP_STORE, 8, x + 8, 64'h6b6b_0000 + round);
      again.pch = store_pc;
      push(0, again);
      dir_quiet(0);
    end
    for (int k = 0; k < 4; k++) begin
      lvl_uop probe = dir_uop(0, `LVL_OP_LOAD, 8, x + 8 * rnd(8));
      probe.pch = load_pc;
      probe.expect_hit = 1;
      probe.ld_delay = 0;
      push(0, probe);
      dir_quiet(0);
    end
  end
  if (stat_hit_latency_checked != 54)
    tb_error($sformatf("dir_mdp_reset: %0d of 54 load-to-use latencies checked",
                       stat_hit_latency_checked));
  dir_require(squashed > 0, $sformatf("store sets trained by a squash in %0d of 6 rounds", squashed));
endtask

// MISALIGNED ATOMICS
// Every misaligned AMO, LR and SC raises address-misaligned and touches no memory.
task automatic dir_atomic_misalign();
  int count = 0;
  longint exceptions = stat_exceptions[0];
  bit [`LVL_OP_W-1:0] ops[3] = '{`LVL_OP_AMO, `LVL_OP_LR, `LVL_OP_SC};
  warm_lines(MDP_BASE + 4096, 2);
  foreach (ops[o])
  for (int nbytes = 4; nbytes <= 8; nbytes *= 2)
  for (int offset = 1; offset < nbytes; offset++) begin
    bit [63:0] va = MDP_BASE + 4096 + 64 * rnd(2) + 8 * rnd(7) + offset;
    lvl_uop u = dir_uop(0, ops[o], nbytes, va, rnd64());
    u.amo = rnd(9);
    push(0, u);
    if (rnd(2)) push(0, dir_uop(0, `LVL_OP_LOAD, 8, MDP_BASE + 4096 + 8 * rnd(8)));
    count++;
    dir_quiet(0);
  end
  if (stat_exceptions[0] - exceptions != count)
    tb_error($sformatf("dir_atomic_misalign: %0d exceptions for %0d misaligned atomics",
                       stat_exceptions[0] - exceptions, count));
  dir_require(count == 30, $sformatf("%0d misaligned AMO, LR and SC", count));
endtask

// PARKING
// Each step parks or rejoins one thread while the others have committed stores draining to
// slow lines, an AMO holding a slow line, a sibling store waiting on that line and loads
// waiting on misses. The thread that parks has committed stores still draining too.
int park_wait_max = 0;
int park_bound = 0;
lvl_uop park_amo;
lvl_uop park_loads[$];
int park_reached[4] = '{default: 0};  // own stores draining, sibling stores draining, AMO pending, loads missing

task automatic park_monitor();
  int waiting[`LVL_MAX_THREADS] = '{default: 0};
  forever begin
    bit empty = 1;
    @(posedge clk);
    for (int t = 0; t < T; t++) if (sq_held[t] != 0 || !model.fifo_empty(t)) empty = 0;
    for (int t = 0; t < T; t++) begin
      if (s_active[t] && !m_disp_ready[t] && empty && lq_held[t] <= 4) waiting[t]++;
      else waiting[t] = 0;
      if (waiting[t] > park_wait_max) park_wait_max = waiting[t];
      if (park_bound > 0 && waiting[t] == park_bound + 1)
        tb_error($sformatf("thread %0d: dispatch not ready %0d cycles after every partition was empty",
                           t, waiting[t]));
    end
  end
endtask

task automatic park_load(int step, int t, bit lock);
  bit [63:0] base = PARK_BASE + 64'(step) * 64'h1_0000 + 64'(t) * 64'h1000;
  for (int k = 0; k < 10; k++) begin
    l2_line_latency[(base + 64 * k) >> 6] = 120 + rnd(200);
    push(t, dir_uop(t, `LVL_OP_STORE, 8, base + 64 * k + 8 * rnd(8), rnd64()));
  end
  for (int k = 0; k < 4; k++) begin
    l2_line_latency[(base + 64 * (16 + k)) >> 6] = 200 + rnd(200);
    park_loads.push_back(dir_uop(t, `LVL_OP_LOAD, 8, base + 64 * (16 + k)));
    push(t, park_loads[park_loads.size()-1]);
  end
  if (lock) begin
    bit [63:0] amo_line = PARK_BASE + 64'(step) * 64'h1_0000 + 64'h8000;
    l2_line_latency[amo_line >> 6] = 150 + rnd(150);
    park_amo = dir_amo(t, `LVL_AMO_ADD, 8, amo_line, 1);
    push(t, park_amo);
    push(t, dir_uop(t, `LVL_OP_LOAD, 8, base + 64 * 20));
  end
endtask

task automatic park_step(int step, int victim, bit park);
  int waited = 0;
  int locker = -1;
  park_amo = null;
  park_loads.delete();
  for (int t = 0; t < T; t++) if (t != victim && thread_on[t] && !parked[t] && locker < 0) locker = t;
  for (int t = 0; t < T; t++) if (thread_on[t] && !parked[t]) park_load(step, t, t == locker);
  // a sibling store to the AMO's line waits behind its lock
  for (int t = 0; t < T; t++)
  if (t != locker && thread_on[t] && !parked[t]) begin
    push(t, dir_uop(t, `LVL_OP_STORE, 8, PARK_BASE + 64'(step) * 64'h1_0000 + 64'h8008, rnd64()));
    break;
  end
  wait_cycles(60 + rnd(120));
  park_req[victim] = park;
  if (park && !model.fifo_empty(victim)) park_reached[0]++;
  for (int t = 0; t < T; t++) if (t != victim && !parked[t] && !model.fifo_empty(t)) begin
    park_reached[1]++;
    break;
  end
  if (park_amo != null && !park_amo.res_valid) park_reached[2]++;
  foreach (park_loads[i]) if (park_loads[i].disp_cycle > 0 && !park_loads[i].res_valid) begin
    park_reached[3]++;
    break;
  end
  if (park) begin
    while (!parked[victim]) begin
      @(posedge clk);
      if (++waited > 20000) begin
        tb_error($sformatf("dir_park step %0d: thread %0d did not park", step, victim));
        return;
      end
    end
  end else begin
    while (parked[victim] || !m_disp_ready[victim]) begin
      @(posedge clk);
      if (++waited > 20000) begin
        tb_error($sformatf("dir_park step %0d: thread %0d did not rejoin", step, victim));
        return;
      end
    end
    park_load(step, victim, 0);
  end
  tb_info($sformatf("dir_park step %0d: thread %0d %s after %0d cycles", step, victim,
                    park ? "parked" : "rejoined", waited));
  for (int t = 0; t < T; t++) if (thread_on[t] && !parked[t]) dir_quiet(t);
endtask

task automatic dir_park();
  int step = 0;
  dir_need_threads(T);
  if (test_name == "dir_park_ready" && !$value$plusargs("park_bound=%d", park_bound))
    tb_error("dir_park_ready: the specification states no bound on dispatch ready after a repartition");
  fork
    park_monitor();
  join_none
  for (int victim = T - 1; victim > 0; victim--) park_step(step++, victim, 1);
  for (int victim = 1; victim < T; victim++) park_step(step++, victim, 0);
  for (int victim = T - 1; victim > 0; victim--) park_step(step++, victim, 1);
  for (int victim = T - 1; victim > 0; victim--) park_step(step++, victim, 0);
  disable fork;
  tb_info($sformatf("MEASURE %s %0d cycles of dispatch not ready with every partition empty",
                    test_name, park_wait_max));
  dir_require(step == 4 * (T - 1), $sformatf("%0d changes of the active set", step));
  dir_require(park_reached[0] > 0, $sformatf("park with own committed stores draining (%0d steps)",
                                             park_reached[0]));
  dir_require(park_reached[1] > 0, $sformatf("change with other threads' stores draining (%0d steps)",
                                             park_reached[1]));
  dir_require(park_reached[2] > 0, $sformatf("change while an AMO waits on its line (%0d steps)",
                                             park_reached[2]));
  dir_require(park_reached[3] > 0, $sformatf("change while loads wait on misses (%0d steps)",
                                             park_reached[3]));
endtask

// SFENCE.VMA AFTER STORES TO PTES
// Thread 0 rewrites the leaf PTEs of eight pages with ordinary stores through a
// window page mapped onto the leaf table, then gives an SFENCE.VMA, which the
// core BFM holds until those stores are visible. Accesses after the fence must
// use the new PTE: the other frame, a page fault once the PTE is invalid, or a
// store page fault once it is read-only. The walker reads the tables from data
// memory, so only the stores change them.
localparam bit [63:0] PTE_VA = 64'h28_0000_0000;  // page i at PTE_VA + 8 * 4096 * i
localparam bit [63:0] PTE_PA = 64'h3_4000_0000;  // two frames per page, 64 KiB apart
localparam bit [63:0] PTE_WIN_VA = 64'h29_0000_0000;  // the leaf table

function automatic lvl_uop sfence_uop(int tid, bit [63:0] vaddr, bit all_addr, bit all_asid);
  lvl_uop u = make_uop(tid, OP_SFENCE, 8, vaddr);
  u.fence_all_addr = all_addr;
  u.fence_all_asid = all_asid;
  return u;
endfunction

// Physical address of the PTE of the given level that maps va.
function automatic bit [`LVL_PA_W-1:0] pt_entry_addr(int tid, bit [63:0] va, int level);
  bit [`LVL_PPN_W-1:0] table_ppn = ctx_root[tid];
  bit [63:0] pte;
  for (int lvl = pt_levels(ctx_mode[tid]) - 1; lvl > level; lvl--) begin
    pte = pt_read({table_ppn, 12'b0} + 8 * va[12+9*lvl+:9]);
    table_ppn = pte[53:10];
  end
  return {table_ppn, 12'b0} + 8 * va[12+9*level+:9];
endfunction

function automatic bit [63:0] pte_value(bit [`LVL_PA_W-1:0] pa, bit [7:0] flags);
  bit [63:0] pte = 0;
  pte[53:10] = pa[`LVL_PA_W-1:12];
  pte[7:0] = flags;
  return pte;
endfunction

function automatic void pte_access(int page, int count, bit loads_only = 0);
  for (int k = 0; k < count; k++) begin
    bit [63:0] va = PTE_VA + 64'(8 * 4096 * page) + 8 * rnd(512);
    push(0, dir_uop(0, loads_only || rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, va, rnd64()));
  end
endfunction

task automatic dir_sfence_pte();
  bit [`LVL_PA_W-1:0] leaf;
  int frame[8] = '{default: 0};
  int faults = 0;
  int slow = 0;
  longint exceptions = stat_exceptions[0];
  longint fences = stat_sfences;
  set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
  for (int page = 0; page < 8; page++)
  pt_map(ctx_root[0], ctx_mode[0], PTE_VA + 64'(8 * 4096 * page), PTE_PA + 64'(4096 * page), 0,
         8'hcf);
  leaf = pt_entry_addr(0, PTE_VA, 0);
  pt_map(ctx_root[0], ctx_mode[0], PTE_WIN_VA, leaf, 0, 8'hc7);  // D A W R
  wait_cycles(2);

  for (int round = 0; round < 64; round++) begin
    int page = rnd(8);
    int kind = rnd(4);
    int form = rnd(3);
    bit [63:0] entry_va = PTE_WIN_VA + 64'(64 * page);
    bit [`LVL_PA_W-1:0] line = leaf + 64 * page;
    bit [63:0] pte;

    // the old translation is in use, and sometimes the PTE line is taken away and slow to return
    pte_access(page, 1 + rnd(3));
    if (rnd(3) == 0) begin
      ext_req_t request = '{line: line[`LVL_PA_W-1:6], mask: 64'hff00, data: 0, read: 0};
      l2_line_latency[line[`LVL_PA_W-1:6]] = 100 + rnd(100);
      ext_reqs.push_back(request);
      slow++;
    end else begin
      l2_line_latency.delete(line[`LVL_PA_W-1:6]);
    end

    // new PTE: the other frame, invalid, read-only, or the same frame again
    case (kind)
      0: frame[page] = 1 - frame[page];
      default: ;
    endcase
    pte = pte_value(PTE_PA + 64'(4096 * page) + 64'(64'h1_0000 * frame[page]),
                    kind == 2 ? 8'hc3 : 8'hcf);
    if (kind == 1) pte = rnd(2) ? 0 : pte & ~64'h1;
    if (kind == 1 || kind == 2) faults++;
    if (rnd(4) == 0) begin
      push(0, dir_uop(0, `LVL_OP_STORE, 4, entry_va, pte[31:0]));
      push(0, dir_uop(0, `LVL_OP_STORE, 4, entry_va + 4, pte[63:32]));
    end else begin
      push(0, dir_uop(0, `LVL_OP_STORE, 8, entry_va, pte));
    end
    for (int k = rnd(3); k > 0; k--) pte_access((page + 1 + rnd(7)) % 8, 1);

    push(0, sfence_uop(0, PTE_VA + 64'(8 * 4096 * page) + 8 * rnd(512), form == 1, form == 2));
    pte_access(page, 3 + rnd(4), kind == 1 && rnd(2));
    if (rnd(4) == 0) push(0, dir_uop(0, `LVL_OP_LOAD, 8, entry_va));
    if (rnd(3) == 0) dir_quiet(0);
  end
  dir_quiet(0);
  dir_require(stat_sfences - fences == 64,
              $sformatf("%0d of 64 fences given", stat_sfences - fences));
  dir_require(stat_sfence_waits > 0,
              $sformatf("fence held for the thread's stores in %0d rounds, %0d with the PTE line recalled",
                        stat_sfence_waits, slow));
  dir_require(stat_exceptions[0] - exceptions > 0, $sformatf(
              "%0d exceptions after %0d fences that removed or narrowed a mapping",
              stat_exceptions[0] - exceptions, faults));
endtask

// FORWARDING CLASSES
// One to three stores of random sizes around one resident word, some of them
// split, then a load in that word. In three rounds of four a held older load
// keeps the stores uncommitted. The forwarding model classes each load at
// issue, and a load that takes all its bytes from one store, takes the
// youngest store's bytes and the rest from the L1D, or overlaps no store must
// return at t+4, while one that must wait for a store to drain must not.
localparam bit [63:0] FWD_BASE = 64'h8a00_0000;  // 18 resident lines

task automatic dir_fwd_partial();
  longint checked = stat_hit_latency_checked;
  warm_lines(FWD_BASE, 18);
  for (int round = 0; round < 400; round++) begin
    bit [63:0] word = FWD_BASE + 64 * (1 + rnd(16)) + 8 * rnd(8);
    int nbytes = 1 << rnd(4);
    lvl_uop blocker = null;
    lvl_uop load;
    if (rnd(4) != 0) begin
      blocker = dir_uop(0, `LVL_OP_LOAD, 8, FWD_BASE + 64 * 17 + 8 * rnd(8));
      blocker.ld_hold = 1;
      push(0, blocker);
    end
    for (int k = 1 + rnd(3); k > 0; k--) begin
      int store_bytes = 1 << rnd(4);
      bit [63:0] va = word + store_bytes * rnd(8 / store_bytes);
      lvl_uop store;
      if (rnd(6) == 0) va = word - 4 + rnd(12);
      store = dir_uop(0, `LVL_OP_STORE, store_bytes, va, rnd64());
      store.sta_delay = 0;
      store.std_delay = rnd(5) == 0 ? 12 : 0;
      push(0, store);
    end
    load = dir_uop(0, `LVL_OP_LOAD, nbytes, word + nbytes * rnd(8 / nbytes));
    load.uns = rnd(2);
    load.check_fwd = 1;
    load.resident = 1;
    load.ld_delay = 8;
    push(0, load);
    while (!load.ld_issued) @(posedge clk);
    wait_cycles(8);
    if (blocker != null) blocker.ld_hold = 0;
    dir_quiet(0);
  end
  tb_info($sformatf("dir_fwd_partial: classes none %0d, full %0d, partial %0d, wait %0d, open %0d",
                    stat_fwd_class[FWD_NONE], stat_fwd_class[FWD_FULL], stat_fwd_class[FWD_PARTIAL],
                    stat_fwd_class[FWD_WAIT], stat_fwd_class[FWD_OPEN]));
  dir_require(stat_fwd_class[FWD_FULL] >= 20,
              $sformatf("%0d loads all from one store", stat_fwd_class[FWD_FULL]));
  dir_require(stat_fwd_class[FWD_PARTIAL] >= 20,
              $sformatf("%0d loads partly from the youngest store", stat_fwd_class[FWD_PARTIAL]));
  dir_require(stat_fwd_class[FWD_WAIT] >= 20,
              $sformatf("%0d loads that wait for an uncommitted store", stat_fwd_class[FWD_WAIT]));
  dir_require(stat_fwd_class[FWD_NONE] >= 20,
              $sformatf("%0d loads over no store", stat_fwd_class[FWD_NONE]));
  tb_info($sformatf("dir_fwd_partial: %0d load-to-use latencies checked",
                    stat_hit_latency_checked - checked));
endtask

// SPLIT STORE WITH A FAILED OWNERSHIP REQUEST
// A misaligned 8-byte store crosses from line A into line B, and the Grant of one of the two
// lines carries an error, with the other line cold or already owned. The reference model drops
// the part whose line failed and every later part, so a part 1 written after a failed part 0 is
// an error, and the thread must show the sticky store error.
localparam bit [63:0] SPLIT_BASE = 64'h8b00_0000;

task automatic dir_err_split_store();
  bit [63:0] value;
  for (int round = 0; round < 16; round++) begin
    bit [63:0] a = SPLIT_BASE + 64'(round) * 64'h1000;
    bit [63:0] va = a + 64 - 1 - (round % 7);
    bit [63:0] failed = (round & 1) ? a + 64 : a;
    bit [63:0] other = (round & 1) ? a : a + 64;
    int waited = 0;
    if (round & 2) dir_init(0, other, rnd64());
    l2_grant_error[failed[`LVL_PA_W-1:6]] = 1;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, va, rnd64()));
    while (!m_st_error[0] && waited++ < 2000) @(posedge clk);
    l2_grant_error.delete(failed[`LVL_PA_W-1:6]);
    if (!m_st_error[0]) tb_error($sformatf("dir_err_split_store round %0d: no sticky store error", round));

    // loads over the lost store read memory once the sticky error has risen
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a + 64'h800, rnd64()));
    push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 56));
    push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 64));
    dir_quiet(0);
    csr_write_reg(8'h40, 64'h1);
    wait_cycles(2);
    st_error_seen[0] = 0;
    model.st_error_expected[0] = 0;
  end
endtask

// PARK WITHIN A CAP UPDATE
// Park or rejoin every thread but thread 0 at once and return the cycle of the change. The
// cycles of the active-set changes are kept in the testbench, because a queue passed by
// reference keeps Verilator from compiling the task.
longint park_changes[$];

task automatic park_others(bit park, output longint changed_at);
  int waited = 0;
  int seen = park_changes.size();
  for (int t = 1; t < T; t++) park_req[t] = park;
  while (park_changes.size() == seen || (park ? !parked[T-1] : (parked[T-1] || !m_disp_ready[T-1]))) begin
    @(posedge clk);
    if (++waited > 20000) begin
      tb_error($sformatf("dir_park_caps: threads did not %s", park ? "park" : "rejoin"));
      break;
    end
  end
  changed_at = park_changes.size() > seen ? park_changes[$] : cycle;
  wait_cycles(10);
endtask

// The active set changes again while the caps of an interval end or of an earlier change are
// being worked out. a_caps_total judges every cycle.
task automatic dir_park_caps();
  bit interval_gap[int];
  bit change_gap[int];
  longint parked_at, rejoined_at, second_at;
  dir_need_threads(T);
  fork
    forever begin
      logic [T-1:0] previous;
      previous = s_active;
      @(posedge clk);
      if (s_active != previous) park_changes.push_back(cycle);
    end
  join_none

  // rejoin around the end of the interval that the park started
  for (int offset = 1018; offset <= 1032; offset++) begin
    park_others(1, parked_at);
    while (cycle < parked_at + offset) @(posedge clk);
    park_others(0, rejoined_at);
    interval_gap[int'(rejoined_at - parked_at)] = 1;
  end

  // rejoin thread 1 first, then the others a few cycles later
  for (int delay = 0; delay <= 5; delay++) begin
    park_others(1, parked_at);
    park_req[1] = 0;
    while (parked[1]) @(posedge clk);
    wait_cycles(delay);
    park_others(0, second_at);
    if (park_changes.size() >= 2) change_gap[int'(park_changes[$] - park_changes[$-1])] = 1;
  end
  disable fork;

  for (int gap = 1024; gap <= 1027; gap++)
    dir_require(interval_gap.exists(gap), $sformatf("rejoin %0d cycles after the park", gap));
  for (int gap = 1; gap <= 3; gap++)
    dir_require(change_gap.exists(gap), $sformatf("second change %0d cycles after the first", gap));
endtask

// SELECTOR
task automatic verif_run(string name);
  case (name)
    "dir_lrsc": dir_lrsc();
    "dir_mdp_reset": dir_mdp_reset();
    "dir_atomic_misalign": dir_atomic_misalign();
    "dir_park", "dir_park_ready": dir_park();
    "dir_park_caps": dir_park_caps();
    "dir_sfence_pte": dir_sfence_pte();
    "dir_fwd_partial": dir_fwd_partial();
    "dir_err_split_store": dir_err_split_store();
    default: $fatal(1, "unknown test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
