// ADDRESS MAP
localparam bit [63:0] HOT_BASE = 64'h8000_0000;  // 32 lines
localparam bit [63:0] WARM_BASE = 64'h8001_0000;  // 512 lines
localparam bit [63:0] COLD_BASE = 64'h8010_0000;  // 8192 lines
localparam bit [63:0] SET_BASE = 64'h8100_0000;  // 16 lines of one set
localparam bit [63:0] MMIO_BASE = 64'h1000_0000;  // one 4 KiB region
localparam bit [63:0] MMIO1_BASE = 64'h2000_0000;  // 8 KiB, in tests that use region 1
localparam bit [63:0] VA_XOR = 64'h30_0000_1000;  // translated view: swap page pairs
localparam bit [63:0] BIG2M_VA = 64'h50_0020_0000;
localparam bit [63:0] BIG2M_PA = 64'h8040_0000;
localparam bit [63:0] BIG1G_VA = 64'h60_4000_0000;
localparam bit [63:0] BIG1G_PA = 64'h1_4000_0000;
localparam bit [63:0] BIG512G_VA = 64'h1000_0000_0000;
localparam bit [63:0] BIG512G_PA = 64'h80_0000_0000;

typedef struct {
  bit [63:0] va;
  int lines;
  int stride;  // bytes between lines
  int weight;
} region_t;

string test_name = "rnd_basic";
longint unsigned seed = 1;
int threads_used = T;
region_t regions[$];
bit translated = 0;

// op mix in percent; the rest are loads
int mix_store = 35;
int mix_fence = 2;
int mix_amo = 3;
int mix_lrsc = 3;
int mix_misalign = 4;
int mix_cross_page = 1;
int mix_mmio = 0;
int mix_mmio_odd = 0;  // of the MMIO accesses: misaligned, AMO, LR or SC
int mix_sfence = 0;  // per mille, SFENCE.VMA of the core
int mix_lrsc_misalign = 0;  // of the LR and SC: misaligned
int sizes_only_d = 0;
int mmio_regions_used = 1;  // region 1 is 8 KiB at MMIO1_BASE

// ADDRESSES
function automatic bit [63:0] va_of(bit [63:0] pa);
  return translated ? pa ^ VA_XOR : pa;
endfunction

function automatic void add_region(bit [63:0] pa, int lines, int stride, int weight);
  regions.push_back('{va: va_of(pa), lines: lines, stride: stride, weight: weight});
endfunction

function automatic void add_va_region(bit [63:0] va, int lines, int stride, int weight);
  regions.push_back('{va: va, lines: lines, stride: stride, weight: weight});
endfunction

function automatic bit [63:0] pick_line();
  int total = 0;
  int pick;
  foreach (regions[i]) total += regions[i].weight;
  pick = rnd(total);
  foreach (regions[i]) begin
    if (pick < regions[i].weight)
      return regions[i].va + 64'(rnd(regions[i].lines)) * regions[i].stride;
    pick -= regions[i].weight;
  end
  return regions[0].va;
endfunction

function automatic int pick_size();
  int sizes[4] = '{1, 2, 4, 8};
  if (sizes_only_d) return 8;
  return sizes[rnd(4)];
endfunction

function automatic bit [`LVL_SIZE_W-1:0] size_code(int nbytes);
  case (nbytes)
    1: return `LVL_SIZE_B;
    2: return `LVL_SIZE_H;
    4: return `LVL_SIZE_W32;
    default: return `LVL_SIZE_D;
  endcase
endfunction

function automatic lvl_uop make_uop(int tid, bit [`LVL_OP_W-1:0] op, int nbytes, bit [63:0] va);
  lvl_uop u = new();
  int offset = int'(rnd(4096)) - 2048;
  u.seq = next_seq[tid]++;
  u.op = op;
  u.size = size_code(nbytes);
  u.uns = rnd(2);
  u.amo = rnd(9);
  u.va = va;
  u.offset = offset[11:0];
  u.base = va - 64'(offset);
  u.data = rnd64();
  u.pch = rnd(256);
  return u;
endfunction

// An address for an access of nbytes, aligned unless a misaligned one is drawn.
function automatic bit [63:0] pick_va(int nbytes, bit aligned_only);
  bit [63:0] line = pick_line();
  if (!aligned_only && rnd(100) < mix_cross_page) return {line[63:12], 12'hffc} + rnd(3);
  if (!aligned_only && nbytes > 1 && rnd(100) < mix_misalign) return line + rnd(64);
  return line + (rnd(64 / nbytes) * nbytes);
endfunction

function automatic void push(int tid, lvl_uop u);
  stream[tid].push_back(u);
endfunction

// MMIO access, sometimes one the specification refuses or splits.
function automatic void gen_mmio(int tid);
  int nbytes = 1 << rnd(4);
  bit [63:0] region = mmio_regions_used > 1 && rnd(2) ? MMIO1_BASE + 4096 * rnd(2) : MMIO_BASE;
  bit [63:0] va = region + rnd(512 / nbytes) * nbytes;
  int kind = rnd(100) < mix_mmio_odd ? 1 + rnd(3) : 0;
  case (kind)
    1: begin
      nbytes = 2 << rnd(3);
      va = region + 1 + rnd(500);
      push(tid, make_uop(tid, rnd(2) ? `LVL_OP_STORE : `LVL_OP_LOAD, nbytes, va));
    end
    2: begin
      nbytes = rnd(2) ? 8 : 4;
      push(tid, make_uop(tid, `LVL_OP_AMO, nbytes, region + rnd(512 / nbytes) * nbytes));
    end
    3: begin
      nbytes = rnd(2) ? 8 : 4;
      va = region + rnd(512 / nbytes) * nbytes;
      push(tid, make_uop(tid, rnd(2) ? `LVL_OP_SC : `LVL_OP_LR, nbytes, va));
    end
    default: push(tid, make_uop(tid, rnd(2) ? `LVL_OP_STORE : `LVL_OP_LOAD, nbytes, va));
  endcase
endfunction

function automatic bit [63:0] lrsc_va(int nbytes, bit [63:0] va);
  if (rnd(100) < mix_lrsc_misalign) return va + 1 + rnd(nbytes - 1);
  return va;
endfunction

// One random micro-op, or an LR and SC pair with some micro-ops between.
function automatic void gen_random(int tid);
  int pick = rnd(100);
  int nbytes = pick_size();
  bit [63:0] va;
  if (test_name == "rnd_err_split") begin
    gen_err_split(tid);
    return;
  end
  if (mix_mmio > 0 && rnd(100) < mix_mmio) begin
    gen_mmio(tid);
    return;
  end
  if (mix_sfence > 0 && rnd(1000) < mix_sfence) begin
    push(tid, sfence_uop(tid, pick_va(8, 1), rnd(3) == 0, rnd(3) == 0));
    return;
  end
  if (pick < mix_store) begin
    push(tid, make_uop(tid, `LVL_OP_STORE, nbytes, pick_va(nbytes, 0)));
  end else if (pick < mix_store + mix_fence) begin
    push(tid, make_uop(tid, `LVL_OP_FENCE, 8, 0));
  end else if (pick < mix_store + mix_fence + mix_amo) begin
    nbytes = rnd(2) ? 8 : 4;
    push(tid, make_uop(tid, `LVL_OP_AMO, nbytes, pick_va(nbytes, rnd(20) != 0)));
  end else if (pick < mix_store + mix_fence + mix_amo + mix_lrsc) begin
    nbytes = rnd(2) ? 8 : 4;
    va = pick_va(nbytes, 1);
    push(tid, make_uop(tid, `LVL_OP_LR, nbytes, lrsc_va(nbytes, va)));
    for (int k = rnd(3); k > 0; k--) push(tid, make_uop(tid, `LVL_OP_LOAD, 8, pick_va(8, 1)));
    push(tid, make_uop(
         tid, `LVL_OP_SC, nbytes, lrsc_va(nbytes, rnd(5) == 0 ? pick_va(nbytes, 1) : va)));
  end else begin
    push(tid, make_uop(tid, `LVL_OP_LOAD, nbytes, pick_va(nbytes, 0)));
  end
endfunction

// PAGE TABLES
// Every 4 KiB page of the regions is mapped; faults picks pages that refuse some accesses.
function automatic void map_regions(int tid, bit faults);
  bit [63:0] va;
  bit [`LVL_PA_W-1:0] pa;
  bit [7:0] flags;
  bit exc;
  bit [`LVL_EXC_W-1:0] cause;
  bit mapped[bit [63:0]];
  foreach (regions[i]) begin
    for (int k = 0; k < regions[i].lines; k++) begin
      va = {regions[i].va[63:12], 12'b0} + 64'(k) * regions[i].stride;
      va[11:0] = 0;
      for (int next = 0; next < 2; next++) begin
        bit [63:0] page = va + next * 4096;
        if (mapped.exists(page)) continue;
        mapped[page] = 1;
        flags = 8'hcf;  // D A X W R V
        if (ctx_priv[tid] == `LVL_PRIV_U) flags[PTE_U] = 1;
        if (faults) begin
          case (page[15:12])
            4'd3: flags[PTE_W] = 0;
            4'd7: flags[PTE_A] = 0;
            4'd11: flags[PTE_D] = 0;
            4'd5: flags[PTE_U] = ~flags[PTE_U];
            4'd9: begin
              flags[PTE_R] = 0;
              flags[PTE_W] = 0;
            end
            default: ;
          endcase
        end
        if (faults && page[15:12] == 4'd13) continue;
        pt_map(ctx_root[tid], ctx_mode[tid], page, page ^ VA_XOR, 0, flags);
      end
    end
  end
endfunction

function automatic void map_big_pages(int tid);
  pt_map(ctx_root[tid], ctx_mode[tid], BIG2M_VA, BIG2M_PA, 1, 8'hcf);
  pt_map(ctx_root[tid], ctx_mode[tid], BIG1G_VA, BIG1G_PA, 2, 8'hcf);
  if (ctx_mode[tid] == `LVL_SATP_SV48)
    pt_map(ctx_root[tid], ctx_mode[tid], BIG512G_VA, BIG512G_PA, 3, 8'hcf);
endfunction

// Lines that other cores touch, as physical line numbers.
function automatic void ext_from_regions(int max_lines);
  ext_lines.delete();
  foreach (regions[i])
  for (int k = 0; k < regions[i].lines && ext_lines.size() < max_lines; k++) begin
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    translate(0, regions[i].va + 64'(k) * regions[i].stride, 0, exc, cause, pa);
    if (!exc) ext_lines.push_back(pa[`LVL_PA_W-1:6]);
  end
endfunction

function automatic void set_context(bit [`LVL_SATP_MODE_W-1:0] mode, bit [`LVL_PRIV_W-1:0] priv);
  for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
    ctx_mode[t] = mode;
    ctx_priv[t] = priv;
    ctx_asid[t] = 16'h10 + t;
    ctx_root[t] = pt_new_table();
    ctx_sum[t]  = 0;
    ctx_mxr[t]  = 0;
  end
  translated = mode != `LVL_SATP_BARE && priv != `LVL_PRIV_M;
endfunction

function automatic void default_regions();
  regions.delete();
  add_region(HOT_BASE, 32, 64, 30);
  add_region(WARM_BASE, 512, 64, 35);
  add_region(COLD_BASE, 8192, 64, 20);
  add_region(SET_BASE, 16, 4096, 15);
endfunction

// FLOW
task automatic wait_cycles(int count);
  repeat (count) @(posedge clk);
endtask

task automatic wait_reset_done();
  /*verilator no_inline_task*/
  do @(posedge clk); while (rst);
  if (pf_startup) begin
    pf_set(pf_byte, pf_rsv);
    pf_resets++;
  end
endtask

function automatic int total_inflight();
  int total = 0;
  for (int t = 0; t < T; t++) total += inflight[t] + stream[t].size();
  return total;
endfunction

task automatic wait_idle(int timeout, string what);
  /*verilator no_inline_task*/
  int waited = 0;
  while (total_inflight() > 0) begin
    @(posedge clk);
    if (++waited > timeout)
      $fatal(1, "[%0d] %s: micro-ops still in flight after %0d cycles", cycle, what, timeout);
  end
endtask

function automatic bit stores_drained();
  for (int t = 0; t < `LVL_MAX_THREADS; t++) if (!model.fifo_empty(t)) return 0;
  return 1;
endfunction

task automatic wait_stores(int timeout);
  int waited = 0;
  while (!stores_drained()) begin
    @(posedge clk);
    if (++waited > timeout) begin
      tb_error($sformatf("committed stores not visible %0d cycles after the last commit", timeout));
      return;
    end
  end
endtask

// Keep the streams fed until count micro-ops have been generated per thread.
task automatic feed_random(int count);
  int made[`LVL_MAX_THREADS] = '{default: 0};
  bit more = 1;
  while (more) begin
    more = 0;
    for (int t = 0; t < threads_used; t++) begin
      while (made[t] < count && stream[t].size() < 64) begin
        gen_random(t);
        made[t]++;
      end
      if (made[t] < count) more = 1;
    end
    @(posedge clk);
  end
endtask

task automatic finish_test();
  /*verilator no_inline_task*/
  bit [63:0] value;
  wait_idle(cfg_watchdog * 4, "end of test");
  wait_stores(20000);
  if (ecc_flip_period > 0 || ecc_flip_loads > 0) begin
    ecc_flip_period = 0;
    ecc_flip_loads = 0;
    ecc_flip_stop = 1;
    ecc_random_end();
  end
  l2_drain = 1;
  begin
    int waited = 0;
    while (!l2_drained) begin
      @(posedge clk);
      if (++waited > 20000) begin
        tb_error("lines not given back to the L2 at the end of the test");
        break;
      end
    end
  end
  // every credit the L2 owes is returned and counted before the credit check
  for (int waited = 0; !l2_credits_home && waited < 2000; waited++) @(posedge clk);
  wait_cycles(4);
  model.end_check();
  model.final_memory_check();
  // each started MMIO load is exactly one uncached read
  if (stat_uc_reads != stat_mmio_started)
    tb_error($sformatf(
             "%0d uncached reads for %0d started MMIO loads", stat_uc_reads, stat_mmio_started));
  u_l2.end_check();
  if (!walker_idle) tb_error("walks outstanding at the end of the test");
  for (int t = 0; t < threads_used; t++) begin
    if (m_squash_valid[t]) tb_error($sformatf("thread %0d: squash request pending at the end", t));
    if (!m_disp_ready[t] && !parked[t])
      tb_error($sformatf("thread %0d: dispatch not ready when idle", t));
  end
  if (m_st_error != 0) begin
    bit [T-1:0] sticky = m_st_error;
    csr_read_reg(8'h40, value);
    if (value[T-1:0] != sticky)
      tb_error($sformatf("ST_ERROR reads %h, m_st_error is %b", value, sticky));
    csr_write_reg(8'h40, 64'(sticky));
    wait_cycles(2);
    csr_read_reg(8'h40, value);
    if (m_st_error != 0 || value != 0)
      tb_error($sformatf(
               "ST_ERROR not cleared by writing ones: reads %h, m_st_error %b", value, m_st_error));
  end
  csr_read_reg(8'h50, value);
  for (int t = 0; t < threads_used; t++)
    if (value[8*t+:8] != 0)
      tb_error($sformatf("thread %0d: %0d LQ entries held with no load in flight", t, value[8*t+:8]
               ));
  if (pf_startup) pf_report();
  report();
  if (errors == 0) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s with %0d errors", test_name, errors);
  $finish;
  // In Verilator the process runs on after $finish until it waits, so the
  // test waits here instead of falling through to the code after its call.
  @(posedge clk);
endtask

task automatic report();
  /*verilator no_inline_task*/
  for (int t = 0; t < threads_used; t++)
    tb_info($sformatf(
            "thread %0d: %0d committed (%0d loads, %0d stores), %0d flushes, %0d squashes, %0d exceptions",
            t,
            stat_commits[t],
            stat_loads_committed[t],
            stat_stores_committed[t],
            stat_flushes[t],
            stat_squashes[t],
            stat_exceptions[t]
            ));
  tb_info($sformatf(
          "model: %0d loads, %0d stores, %0d atomics checked, %0d SC failures (by first cause:%s)",
          model.loads_checked,
          model.stores_checked,
          model.atomics_checked,
          stat_sc_fail,
          model.sc_summary()
          ));
  tb_info($sformatf(
          "L2: %0d grants, %0d visible stores, %0d probes, %0d external writes, %0d PutM, %0d uncached reads, %0d walks, %0d replays",
          stat_grants,
          stat_vis,
          stat_probes,
          stat_ext_writes,
          stat_putm,
          stat_uc_reads,
          stat_walks,
          stat_replays
          ));
  if (stat_sfences > 0)
    tb_info($sformatf("core: %0d SFENCE.VMA given, %0d of them after waiting for stores",
                      stat_sfences, stat_sfence_waits));
  if (grant_err_at.size() > 0)
    tb_info($sformatf(
            "model: %0d loads waited on a GETS whose Grant failed (%0d of them misaligned), %0d returned data",
            stat_grant_fault_due, stat_grant_fault_due_pair, stat_grant_fault_missed));
endtask

string target_suffix = "";  // names the figures of a run with injected errors

function automatic void target(string base_name, real value, real limit);
  string name = {base_name, target_suffix};
  $display("TARGET %s %0.3f %0.3f %s", name, value, limit, value >= limit ? "PASS" : "FAIL");
  if (value < limit) tb_error($sformatf("target %s: %0.3f below %0.3f", name, value, limit));
endfunction

function automatic void target_max(string base_name, real value, real limit);
  string name = {base_name, target_suffix};
  $display("TARGET %s %0.3f %0.3f %s", name, value, limit, value <= limit ? "PASS" : "FAIL");
  if (value > limit) tb_error($sformatf("target %s: %0.3f above %0.3f", name, value, limit));
endfunction

task automatic enable_mmio();
  mmio_base[0] = MMIO_BASE;
  mmio_mask[0] = 64'hffff_ffff_ffff_f000;
  csr_write_reg(8'h10, mmio_base[0]);
  csr_write_reg(8'h18, mmio_mask[0]);
  wait_cycles(2);
endtask

// RANDOM TESTS
// Park a thread now and then: the core flushes it and drops it from s_active, then it rejoins.
task automatic park_driver();
  forever begin
    int t;
    int waited = 0;
    wait_cycles(600 + rnd(900));
    t = rnd(threads_used);
    park_req[t] = 1;
    while (!parked[t]) begin
      @(posedge clk);
      if (++waited > 5000) begin
        tb_error($sformatf("thread %0d did not park", t));
        break;
      end
    end
    wait_cycles(10 + rnd(200));
    park_req[t] = 0;
  end
endtask

task automatic run_random(int count);
  if (test_name == "rnd_park") begin
    fork
      park_driver();
    join_none
    feed_random(count);
    disable fork;
    for (int t = 0; t < `LVL_MAX_THREADS; t++) park_req[t] = 0;
  end else if (test_name == "rnd_mix" || test_name == "rnd_mix_sv39") begin
    fork
      mix_driver();
    join_none
    feed_random(count);
    while (core_hold || rst) @(posedge clk);
    disable fork;
  end else if (test_name == "rnd_err_split") begin
    feed_random(count);
    wait_idle(cfg_watchdog * 4, "end of traffic");
    l2_grant_error_next.delete();
    dir_require(stat_grant_fault_due_pair >= 15,
                $sformatf("%0d misaligned loads waited on a failed GETS", stat_grant_fault_due_pair));
  end else if (test_name == "rnd_ecc" || test_name == "rnd_ecc_drain") begin
    if (!ras_ready(test_name)) finish_test();
    if (ecc_flip_period == 0) ecc_flip_period = 200;
    l2_get_logging = 1;
    ld_result_logging = 1;
    fork
      ecc_flipper();
    join_none
    feed_random(count);
  end else begin
    feed_random(count);
  end
  finish_test();
endtask

task automatic setup_random();
  default_regions();
  case (test_name)
    "rnd_basic", "rnd_rinit", "rnd_ecc": ;
    "rnd_bp": begin
      cfg_req_credits = 2;
      cfg_ack_credits = 1;
      cfg_credit_hold_pct = 40;
      cfg_credit_delay_max = 20;
      cfg_l2_jitter = 60;
      cfg_issue_delay_max = 12;
      cfg_disp_hold_pct = 40;
      cfg_commit_hold_pct = 30;
      cfg_put_ack_delay = 80;
    end
    "rnd_err": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      default_regions();
      cfg_grant_err_per_mille = 20;
      cfg_walk_err_per_mille = 30;
      cfg_allow_st_error = 1;
    end
    "rnd_sv39": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_U);
      default_regions();
      cfg_walk_latency = 40;
      cfg_walk_jitter = 60;
      cfg_walk_ready_pct = 40;
    end
    "rnd_sv48": begin
      set_context(`LVL_SATP_SV48, `LVL_PRIV_S);
      default_regions();
      add_va_region(BIG2M_VA, 64, 64 * 511, 10);
      add_va_region(BIG1G_VA, 64, 64 * 65521, 10);
      add_va_region(BIG512G_VA, 64, 64'h4000_0000 + 64 * 7, 10);
    end
    "rnd_probe": begin
      cfg_ext_per_mille = 40;
      cfg_ext_read_pct  = 40;
    end
    "rnd_flush": begin
      cfg_flush_per_mille  = 20;
      cfg_squash_delay_max = 8;
      cfg_turn_delay_max   = 6;
    end
    "rnd_misalign": begin
      mix_misalign   = 30;
      mix_cross_page = 8;
    end
    "rnd_mmio": mix_mmio = 10;
    "rnd_flush_mmio": begin
      cfg_flush_per_mille = 20;
      cfg_squash_delay_max = 8;
      cfg_turn_delay_max = 6;
      mix_mmio = 12;
      mix_amo = 8;
      mix_lrsc = 8;
    end
    "rnd_err_mmio": begin
      mix_mmio = 15;
      mix_mmio_odd = 40;
      mix_lrsc = 8;
      mix_lrsc_misalign = 25;
      cfg_uc_err_per_mille = 60;
      cfg_allow_st_error = 1;
    end
    "rnd_park": cfg_ext_per_mille = 5;
    "rnd_shared": setup_shared();
    "rnd_ecc_drain": setup_ecc_drain();
    "rnd_err_split": setup_err_split();
    "rnd_mix": setup_mix();
    "rnd_overlap": begin
      // stores and loads of every size and offset over four lines, so most loads overlap stores
      regions.delete();
      add_region(HOT_BASE, 4, 64, 1);
      mix_store = 45;
      mix_misalign = 15;
      cfg_flush_per_mille = 5;
      cfg_ext_per_mille = 10;
    end
    "rnd_mix_sv39": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      setup_mix();
      mix_mmio = 0;
      mix_sfence = 5;
      cfg_walk_ready_pct = 50;
      cfg_walk_jitter = 40;
      cfg_walk_err_per_mille = 5;
    end
    "rnd_mmio2": setup_mmio2();
    "rnd_atomic": begin
      mix_amo   = 15;
      mix_lrsc  = 15;
      mix_fence = 8;
      regions.delete();
      add_region(HOT_BASE, 8, 64, 1);
    end
    default: $fatal(1, "unknown test %s", test_name);
  endcase
  if (translated) begin
    for (int t = 0; t < threads_used; t++) map_regions(t, test_name == "rnd_err");
    if (test_name == "rnd_sv48") for (int t = 0; t < threads_used; t++) map_big_pages(t);
    if (test_name == "rnd_err") begin
      ctx_sum[0] = rnd(2);
      ctx_mxr[0] = rnd(2);
    end
  end
  ext_from_regions(64);
endtask

// DIRECTED TESTS
function automatic lvl_uop fixed(lvl_uop u, int ld_delay, int sta_delay, int std_delay);
  u.ld_delay  = ld_delay;
  u.sta_delay = sta_delay;
  u.std_delay = std_delay;
  return u;
endfunction

// Bring lines into the L1D unique and dirty with a store to each, then wait until all is quiet.
task automatic warm_lines(bit [63:0] va, int lines);
  /*verilator no_inline_task*/
  for (int k = 0; k < lines; k++) push(0, make_uop(0, `LVL_OP_STORE, 8, va + 64 * k));
  for (int k = 0; k < lines; k++) push(0, make_uop(0, `LVL_OP_LOAD, 8, va + 64 * k));
  wait_idle(20000, "warm-up");
  wait_stores(5000);
  wait_cycles(20);
endtask

task automatic push_group(lvl_uop group[$]);
  @(posedge clk);
  foreach (group[i]) push(0, group[i]);
endtask

// DR-1: a store and a younger load to the same bytes issued in the same cycle or close to it.
task automatic test_dr1();
  /*verilator no_inline_task*/
  lvl_uop group[$];
  warm_lines(WARM_BASE, 16);
  for (int i = 0; i < 200; i++) begin
    bit [63:0] va = WARM_BASE + 64 * rnd(16) + 8 * rnd(8);
    int skew = int'(rnd(5)) - 2;
    int base_delay = 3;
    lvl_uop st = make_uop(0, `LVL_OP_STORE, rnd(2) ? 8 : 4, va);
    lvl_uop ld = make_uop(0, `LVL_OP_LOAD, rnd(2) ? 8 : 4, va);
    group.delete();
    group.push_back(fixed(st, -1, base_delay, rnd(4)));
    group.push_back(fixed(ld, base_delay + skew, -1, -1));
    push_group(group);
    wait_idle(2000, "DR-1 pair");
  end
  finish_test();
endtask

// PAIR AGAINST A LATE STORE ADDRESS
// A load that crosses an 8-byte boundary reads both words from the L1D as a
// pair, and an older store to its second word executes its address after
// it. The store-address check must find part 1 and squash the load. The
// store moves through every SQ position, index 0 included, where part 1's
// empty forwarding result carries the position of that store.
task automatic test_pair_sta();
  /*verilator no_inline_task*/
  lvl_uop group[$];
  warm_lines(WARM_BASE, 16);
  for (int i = 0; i < 160; i++) begin
    bit [63:0] va = WARM_BASE + 64 * rnd(16) + 8 * rnd(7);
    lvl_uop st = make_uop(0, `LVL_OP_STORE, 8, va + 8);
    lvl_uop ld = make_uop(0, `LVL_OP_LOAD, 8, va + 4);
    group.delete();
    group.push_back(fixed(st, -1, 8 + rnd(10), 0));
    group.push_back(fixed(ld, 0, -1, -1));
    push_group(group);
    wait_idle(2000, "pair and late store address");
  end
  finish_test();
endtask

// DR-4: the store data arrives while the load reads the data-ready flag.
task automatic test_dr4();
  lvl_uop group[$];
  warm_lines(WARM_BASE, 16);
  for (int i = 0; i < 200; i++) begin
    bit [63:0] va = WARM_BASE + 64 * rnd(16) + 8 * rnd(8);
    lvl_uop st = make_uop(0, `LVL_OP_STORE, 8, va);
    lvl_uop ld = make_uop(0, `LVL_OP_LOAD, 8, va);
    group.delete();
    group.push_back(fixed(st, -1, 0, 2 + rnd(8)));
    group.push_back(fixed(ld, 3, -1, -1));
    push_group(group);
    wait_idle(2000, "DR-4 pair");
  end
  finish_test();
endtask

// DR-7: a load that crosses into page Q, checked against an older store to Q and against
// writes by another core to Q while an older load is still missing.
task automatic test_dr7();
  /*verilator no_inline_task*/
  lvl_uop group[$];
  bit [63:0] page_p = va_of(WARM_BASE + 4096);
  bit [63:0] page_q = page_p + 4096;
  bit exc;
  bit [`LVL_EXC_W-1:0] cause;
  bit [`LVL_PA_W-1:0] pa_q, pa_cold;
  translate(0, page_q, 0, exc, cause, pa_q);
  for (int i = 0; i < 60; i++) begin
    warm_lines(page_p + 4032, 1);
    warm_lines(page_q, 1);
    group.delete();
    group.push_back(fixed(make_uop(0, `LVL_OP_STORE, 4, page_q), -1, 4 + rnd(6), 0));
    group.push_back(fixed(make_uop(0, `LVL_OP_LOAD, 8, page_p + 4092), 0, -1, -1));
    push_group(group);
    wait_idle(2000, "DR-7 store pair");
  end
  for (int i = 0; i < 60; i++) begin
    bit [63:0] cold = va_of(COLD_BASE + 64 * (i * 37 % 8192));
    ext_req_t write_q, write_cold;
    warm_lines(page_p + 4032, 1);
    warm_lines(page_q, 1);
    translate(0, cold, 0, exc, cause, pa_cold);
    group.delete();
    group.push_back(fixed(make_uop(0, `LVL_OP_LOAD, 8, cold), 0, -1, -1));
    group.push_back(fixed(make_uop(0, `LVL_OP_LOAD, 8, page_p + 4092), 0, -1, -1));
    push_group(group);
    wait_cycles(10);
    write_q = '{line: pa_q[`LVL_PA_W-1:6], mask: 64'hff, data: {8{rnd64()}}, read: 0};
    write_cold = '{line: pa_cold[`LVL_PA_W-1:6], mask: 64'hff, data: {8{rnd64()}}, read: 0};
    ext_reqs.push_back(write_q);
    ext_reqs.push_back(write_cold);
    wait_idle(4000, "DR-7 probe pair");
  end
  finish_test();
endtask

// DR-8: load-to-use of a hit and of a load that takes all its bytes from an older store.
task automatic test_dr8();
  /*verilator no_inline_task*/
  lvl_uop group[$];
  warm_lines(WARM_BASE, 8);
  for (int i = 0; i < 100; i++) begin
    lvl_uop ld = make_uop(0, `LVL_OP_LOAD, 8, WARM_BASE + 64 * rnd(8) + 8 * rnd(8));
    ld.expect_hit = 1;
    group.delete();
    group.push_back(fixed(ld, 0, -1, -1));
    push_group(group);
    wait_idle(200, "DR-8 hit");
    wait_cycles(2);
  end
  for (int i = 0; i < 100; i++) begin
    bit [63:0] va = WARM_BASE + 64 * rnd(8) + 8 * rnd(8);
    lvl_uop st = make_uop(0, `LVL_OP_STORE, 8, va);
    lvl_uop ld = make_uop(0, `LVL_OP_LOAD, 1 << rnd(4), va);
    ld.expect_hit = 1;
    group.delete();
    group.push_back(fixed(st, -1, 0, 0));
    group.push_back(fixed(ld, 2 + rnd(3), -1, -1));
    push_group(group);
    wait_idle(400, "DR-8 forward");
    wait_stores(200);
    wait_cycles(2);
  end
  if (stat_hit_latency_checked != 200)
    tb_error($sformatf("DR-8: %0d of 200 load-to-use latencies checked", stat_hit_latency_checked));
  finish_test();
endtask

// Knobs of the rate measurements; the credits take effect at reset.
function automatic void perf_setup();
  cfg_issue_delay_max = 0;
  cfg_disp_hold_pct = 0;
  cfg_commit_hold_pct = 0;
  cfg_group_random = 0;
  cfg_window = 64;
  cfg_l2_latency = 40;
  cfg_l2_jitter = 0;
  cfg_req_credits = 32;
  cfg_ack_credits = 32;
  cfg_put_ack_delay = 40;
  cfg_credit_delay_max = 0;
endfunction

// Load and store rates over a window of L1-resident traffic. Loads and stores use
// separate lines when disjoint is set; otherwise stores are random words among the loads.
// A store size of 0 mixes 1-, 2-, 4- and 8-byte stores.
task automatic measure_ld_st(string name, bit disjoint, int store_bytes, int cycles);
  longint loads0, stores0, start;
  longint blocked0[7];
  int made = 0;
  bit [63:0] load_base = WARM_BASE;
  bit [63:0] store_base = disjoint ? WARM_BASE + 64 * 64 : WARM_BASE;
  warm_lines(WARM_BASE, 128);
  fork
    begin
      forever begin
        while (stream[0].size() < 96) begin
          int kind = made % 3;
          int bytes = store_bytes != 0 ? store_bytes : 1 << rnd(4);
          if (kind == 2)
            push(0, make_uop(
                 0,
                 `LVL_OP_STORE,
                 bytes,
                 store_base + 64 * rnd(
                     64
                 ) + bytes * rnd(
                     64 / bytes)
                 ));
          else push(0, make_uop(0, `LVL_OP_LOAD, 8, load_base + 64 * rnd(64) + 8 * rnd(8)));
          made++;
        end
        @(posedge clk);
      end
    end
  join_none
  wait_cycles(2000);
  loads0 = stat_loads_committed[0];
  stores0 = stat_stores_committed[0];
  blocked0 = '{
      stat_disp_blocked,
      stat_window_full,
      stat_ld_blocked[0],
      stat_ld_blocked[1],
      stat_sta_blocked,
      stat_replays,
      stat_committed_stores
  };
  start = cycle;
  wait_cycles(cycles);
  tb_info($sformatf(
          "window of %0d cycles: dispatch not ready %0d, window full %0d, load pipes not ready %0d %0d, sta not ready %0d, replays %0d, committed stores waiting %0.1f on average",
          cycle - start,
          stat_disp_blocked - blocked0[0],
          stat_window_full - blocked0[1],
          stat_ld_blocked[0] - blocked0[2],
          stat_ld_blocked[1] - blocked0[3],
          stat_sta_blocked - blocked0[4],
          stat_replays - blocked0[5],
          real'(stat_committed_stores - blocked0[6]) / real'(cycle - start)
          ));
  target({name, "_loads"}, real'(stat_loads_committed[0] - loads0) / real'(cycle - start), 1.7);
  target({name, "_stores"}, real'(stat_stores_committed[0] - stores0) / real'(cycle - start), 0.8);
  disable fork;
  stream[0].delete();
endtask

// Fill rate with independent load misses to lines never seen before; hits mixes in
// L1-resident loads between them.
task automatic measure_fills(string name, bit hits, bit dirty_victims, real limit, int cycles);
  longint grants0, gets0, start, fills;
  int next_line = 0;
  int made = 0;
  if (hits) warm_lines(HOT_BASE, 16);
  fork
    begin
      forever begin
        while (stream[0].size() < 96) begin
          if (hits && made % 2 == 1) begin
            push(0, make_uop(0, `LVL_OP_LOAD, 8, HOT_BASE + 64 * rnd(16) + 8 * rnd(8)));
          end else if (dirty_victims && made % 4 == 3) begin
            push(0, make_uop(0, `LVL_OP_STORE, 8, COLD_BASE + 64 * ((next_line + 8191) % 32768)));
          end else begin
            push(0, make_uop(0, `LVL_OP_LOAD, 8, COLD_BASE + 64 * (next_line % 32768)));
            next_line++;
          end
          made++;
        end
        @(posedge clk);
      end
    end
  join_none
  if (pf_startup) begin
    pf_log_clear();
    pf_log_on = 1;
  end
  wait_cycles(3000);
  grants0 = stat_grants;
  gets0   = stat_gets_outstanding;
  start   = cycle;
  wait_cycles(cycles);
  fills = stat_grants - grants0;
  tb_info($sformatf(
          "window of %0d cycles: %0.1f misses outstanding at the L2 on average, %0d replays",
          cycle - start,
          real'(stat_gets_outstanding - gets0) / real'(cycle - start),
          stat_replays
          ));
  // With prefetch on, only fills of lines that loads read count. The lines
  // filled in the window get 500 more cycles to be read.
  if (pf_startup) begin
    longint window_fills = fills;
    wait_cycles(500);
    fills = pf_read_fills(start, start + cycles);
    tb_info($sformatf("%s: %0d fills in the window, %0d of them of lines that loads read", name,
                      window_fills, fills));
  end
  if (limit > 0) target(name, real'(fills) / real'(cycles), limit);
  else tb_info($sformatf("MEASURE %s %0.3f fills per cycle", name, real'(fills) / real'(cycles)));
  disable fork;
  stream[0].delete();
  finish_test();
endtask

// FAIRNESS
// Threads 0 to 2 stream loads over their own L1-resident lines. Thread 3 follows a chain of
// pointers through cold lines, one miss per load, or streams independent misses, or stays
// idle while active.
localparam int CHASE_LINES = 4096;
localparam int CHASE_STEP = 65;  // odd, so the chain visits every line once
localparam int HIT_LINES = 16;  // per hit thread

typedef enum {
  FAIR_IDLE,
  FAIR_HIT,
  FAIR_CHASE,
  FAIR_MISS
} fair_kind_t;

fair_kind_t fair_kind[`LVL_MAX_THREADS];
int fair_next_line[`LVL_MAX_THREADS] = '{default: 0};

function automatic void build_chase();
  for (int k = 0; k < CHASE_LINES; k++) begin
    bit [63:0] next = COLD_BASE + 64 * ((k + CHASE_STEP) % CHASE_LINES);
    for (int b = 0; b < 8; b++) model.preload(COLD_BASE + 64 * k + b, next[8*b+:8]);
  end
endfunction

function automatic lvl_uop fair_uop(int tid);
  lvl_uop u;
  case (fair_kind[tid])
    FAIR_HIT:
    u = make_uop(tid, `LVL_OP_LOAD, 8,
                 WARM_BASE + 64 * (HIT_LINES * tid + rnd(HIT_LINES)) + 8 * rnd(8));
    FAIR_CHASE: begin
      u = make_uop(tid, `LVL_OP_LOAD, 8, COLD_BASE);
      u.chase = 1;
    end
    default: begin
      // a quarter of the cold lines per thread, each seen again only after 2,048 others
      u = make_uop(tid, `LVL_OP_LOAD, 8,
                   COLD_BASE + 64 * (2048 * tid + fair_next_line[tid] % 2048));
      fair_next_line[tid]++;
    end
  endcase
  return u;
endfunction

task automatic fair_feed();
  forever begin
    for (int t = 0; t < threads_used; t++)
    if (fair_kind[t] != FAIR_IDLE) while (stream[t].size() < 96) push(t, fair_uop(t));
    @(posedge clk);
  end
endtask

// Loads per cycle of each thread and the longest dispatch wait over one window.
task automatic fair_window(string name, int cycles, output real rate[`LVL_MAX_THREADS],
                           output longint wait_max, output longint fills);
  longint loads0[`LVL_MAX_THREADS];
  longint start;
  longint grants0;
  longint blocked0;
  longint replays0;
  bit [63:0] caps;
  fork
    fair_feed();
  join_none
  wait_cycles(3000);
  for (int t = 0; t < threads_used; t++) begin
    loads0[t] = stat_loads_committed[t];
    stat_disp_wait_max[t] = 0;
  end
  start = cycle;
  grants0 = stat_grants;
  blocked0 = stat_ld_blocked[0] + stat_ld_blocked[1];
  replays0 = stat_replays;
  wait_cycles(cycles);
  fills = stat_grants - grants0;
  tb_info($sformatf(
          "%s: %0d fills, %0d offered loads held by a load pipe's ready, %0d replays",
          name,
          fills,
          stat_ld_blocked[0] + stat_ld_blocked[1] - blocked0,
          stat_replays - replays0
          ));
  csr_read_reg(8'h48, caps);
  wait_max = 0;
  for (int t = 0; t < threads_used; t++) begin
    rate[t] = real'(stat_loads_committed[t] - loads0[t]) / real'(cycle - start);
    if (stat_disp_wait_max[t] > wait_max) wait_max = stat_disp_wait_max[t];
    tb_info($sformatf(
            "%s thread %0d: %0.3f loads per cycle, LQ cap %0d, longest dispatch wait %0d cycles",
            name,
            t,
            rate[t],
            caps[8*t+:8],
            stat_disp_wait_max[t]
            ));
  end
  disable fork;
  for (int t = 0; t < threads_used; t++) begin
    stream[t].delete();
    fair_kind[t] = FAIR_IDLE;
  end
  wait_idle(20000, {name, " drain"});
endtask

task automatic test_fair(int cycles);
  /*verilator no_inline_task*/
  real idle_rate [`LVL_MAX_THREADS];
  real chase_rate[`LVL_MAX_THREADS];
  longint idle_wait, chase_wait;
  longint fills;
  longint chase_loads;
  if (threads_used != 4) $fatal(1, "tgt_fair needs four threads");
  build_chase();
  warm_lines(WARM_BASE, 3 * HIT_LINES);
  for (int t = 0; t < 3; t++) fair_kind[t] = FAIR_HIT;
  fair_kind[3] = FAIR_IDLE;
  fair_window("idle", cycles, idle_rate, idle_wait, fills);
  for (int t = 0; t < 3; t++) fair_kind[t] = FAIR_HIT;
  fair_kind[3] = FAIR_CHASE;
  fair_window("chase", cycles, chase_rate, chase_wait, fills);
  chase_loads = longint'(chase_rate[3] * cycles + 0.5);
  if (chase_loads < 100 || fills < chase_loads)
    tb_error($sformatf(
             "chase: %0d loads and %0d fills, expected a miss for every load", chase_loads, fills));
  for (int t = 0; t < 3; t++)
    target($sformatf("tgt_fair_t%0d", t), chase_rate[t] / idle_rate[t], 0.85);
  target_max("tgt_fair_lq_wait", real'(chase_wait > idle_wait ? chase_wait : idle_wait), 2048);
  finish_test();
endtask

task automatic test_fair_miss(int cycles);
  /*verilator no_inline_task*/
  real rate[`LVL_MAX_THREADS];
  longint wait_max;
  longint fills;
  for (int t = 0; t < threads_used; t++) fair_kind[t] = FAIR_MISS;
  fair_window("miss", cycles, rate, wait_max, fills);
  tb_info($sformatf("miss: %0.3f fills per cycle", real'(fills) / cycles));
  target_max("tgt_fair_miss_lq_wait", real'(wait_max), 2048);
  finish_test();
endtask

// INTERVAL CONTROLLER
// Caps by the rule of the specification for threads of known classes.
typedef enum {
  CLASS_OFF,
  CLASS_PLAIN,
  CLASS_PRESSED,
  CLASS_BOUND
} share_class_t;

function automatic void spec_caps(share_class_t classes[`LVL_MAX_THREADS],
                                  output int caps[`LVL_MAX_THREADS]);
  int guarantee = LQ_ENTRIES / T < 8 ? LQ_ENTRIES / T : 8;
  int active = 0;
  int bound = 0;
  int pressed = 0;
  int spare, extra, unit;
  for (int t = 0; t < T; t++) begin
    active += classes[t] != CLASS_OFF;
    bound += classes[t] == CLASS_BOUND;
    pressed += classes[t] == CLASS_PRESSED;
  end
  spare = LQ_ENTRIES - active * guarantee;
  extra = spare / active < 4 ? spare / active : 4;
  unit  = bound == active ? 0 : (spare - bound * extra) / (active - bound + pressed);
  for (int t = 0; t < T; t++) begin
    case (classes[t])
      CLASS_OFF: caps[t] = 0;
      CLASS_BOUND: caps[t] = guarantee + (bound == active ? spare / active : extra);
      CLASS_PRESSED: caps[t] = guarantee + 2 * unit;
      default: caps[t] = guarantee + unit;
    endcase
  end
endfunction

task automatic check_caps(string step, share_class_t classes[`LVL_MAX_THREADS]);
  int caps[`LVL_MAX_THREADS];
  bit [63:0] value;
  spec_caps(classes, caps);
  csr_read_reg(8'h48, value);
  for (int t = 0; t < T; t++) begin
    if (value[8*t+:8] != caps[t])
      tb_error($sformatf("%s: thread %0d LQ cap %0d, expected %0d", step, t, value[8*t+:8], caps[t]
               ));
  end
  tb_info($sformatf("%s: LQ_CAP %h", step, value));
endtask

// The hit threads keep their LQ share full, so they are pressed. The chase thread waits
// on a miss in nearly every cycle, so it is miss-bound until SHARE_THRESH is raised past
// the interval, and then it is pressed too, because it also sits at its cap.
task automatic test_share();
  bit [63:0] value;
  if (T != 4) $fatal(1, "dir_share needs four threads");
  check_caps("after reset", '{CLASS_PLAIN, CLASS_PLAIN, CLASS_PLAIN, CLASS_PLAIN});
  csr_read_reg(8'h30, value);
  if (value != 256) tb_error($sformatf("SHARE_THRESH reads %0d after reset, expected 256", value));
  build_chase();
  warm_lines(WARM_BASE, 3 * HIT_LINES);
  for (int t = 0; t < 3; t++) fair_kind[t] = FAIR_HIT;
  fair_kind[3] = FAIR_CHASE;
  fork
    fair_feed();
  join_none
  wait_cycles(3 * `LVL_SHARE_INTERVAL);
  check_caps("chase", '{CLASS_PRESSED, CLASS_PRESSED, CLASS_PRESSED, CLASS_BOUND});

  csr_write_reg(8'h30, 64'd2047);
  csr_read_reg(8'h30, value);
  if (value != 2047) tb_error($sformatf("SHARE_THRESH reads %0d after writing 2047", value));
  wait_cycles(2 * `LVL_SHARE_INTERVAL + 100);
  check_caps("chase, high threshold",
             '{CLASS_PRESSED, CLASS_PRESSED, CLASS_PRESSED, CLASS_PRESSED});

  csr_write_reg(8'h30, 64'd256);
  fair_kind[3] = FAIR_IDLE;
  stream[3].delete();
  wait_cycles(3 * `LVL_SHARE_INTERVAL);
  check_caps("thread 3 idle", '{CLASS_PRESSED, CLASS_PRESSED, CLASS_PRESSED, CLASS_PLAIN});

  disable fork;
  for (int t = 0; t < T; t++) begin
    stream[t].delete();
    fair_kind[t] = FAIR_IDLE;
  end
  finish_test();
endtask

// DR-11: every victim dirty. Stores make all 512 lines of the L1D dirty, then loads miss
// on new lines of the same sets. The review's failing case gave 4/44 fills per cycle; the
// fixed writeback buffer must do better, and every PutM must carry the line's data.
task automatic test_dr11();
  longint grants0, putm0, start;
  real rate;
  for (int k = 0; k < 512; k++) push(0, make_uop(0, `LVL_OP_STORE, 8, COLD_BASE + 64 * k));
  wait_idle(50000, "dirty lines");
  wait_stores(20000);
  wait_cycles(50);
  grants0 = stat_grants;
  putm0   = stat_putm;
  start   = cycle;
  for (int k = 0; k < 512; k++) push(0, make_uop(0, `LVL_OP_LOAD, 8, COLD_BASE + 64 * (4096 + k)));
  wait_idle(50000, "misses with dirty victims");
  rate = real'(stat_grants - grants0) / real'(cycle - start);
  tb_info($sformatf("MEASURE dir_dr11 %0.3f fills per cycle, %0d PutM", rate, stat_putm - putm0));
  if (stat_putm - putm0 < 256)
    tb_error($sformatf("only %0d of 512 victims were written back", stat_putm - putm0));
  if (rate <= 4.0 / 44.0)
    tb_error($sformatf(
             "dirty-victim fill rate %0.3f no better than the 4/44 of the review's case", rate));
  finish_test();
endtask

// Reset in the middle of random traffic, then more traffic.
task automatic test_reset_mid();
  default_regions();
  ext_from_regions(64);
  cfg_ext_per_mille = 10;
  fork
    feed_random(3000);
  join_none
  wait_cycles(1500 + rnd(500));
  reset_until = cycle + 4 + rnd(4);
  wait_reset_done();
  wait fork;
  finish_test();
endtask

// Every ready is up in the first cycle after reset, and transfers in that cycle are taken.
task automatic test_reset_first();
  bit [63:0] value;
  default_regions();
  for (int round = 0; round < 3; round++) begin
    if (round > 0) begin
      feed_random(200);
      wait_cycles(rnd(40));
      reset_until = cycle + 3 + rnd(3);
      do @(negedge clk); while (!rst);
    end
    for (int t = 0; t < threads_used; t++) for (int k = 0; k < 4; k++) gen_random(t);
    // the register read is presented during reset and must be taken in the first cycle after it
    csr_write = 0;
    csr_addr = 8'h00;
    csr_go = 1;
    do @(negedge clk); while (rst);
    if (m_disp_ready != {T{1'b1}} || m_ld_ready != 2'b11 || !m_sta_ready || !m_std_ready || !m_csr_ready)
      tb_error($sformatf(
               "first cycle after reset: readies disp %b ld %b sta %b std %b csr %b",
               m_disp_ready,
               m_ld_ready,
               m_sta_ready,
               m_std_ready,
               m_csr_ready
               ));
    @(posedge clk);
    if (!m_csr_ready) tb_error("first cycle after reset: register read not taken");
    @(negedge clk);
    csr_go = 0;
    @(posedge clk);
    value = m_csr_rdata;
    if (!m_csr_rvalid || value[31:0] != 32'h4c56_4c53 || value[35:32] != T)
      tb_error(
          $sformatf(
          "ID register read in the first cycle after reset: valid %b data %h", m_csr_rvalid, value
          ));
    wait_idle(5000, "first-cycle traffic");
  end
  finish_test();
endtask

// SFENCE.VMA: a page is remapped (or made valid after a fault) while the DTLB may hold its old
// translation; after the fence every access uses the new page table.
task automatic sfence(int tid, bit [63:0] vaddr, bit all_addr, bit all_asid);
  do @(negedge clk); while (sfence_claimed == cycle);
  sfence_claimed = cycle;
  sfence_tid = tid;
  sfence_asid = ctx_asid[tid];
  sfence_vaddr = vaddr;
  sfence_all_addr = all_addr;
  sfence_all_asid = all_asid;
  sfence_go = 1;
  @(negedge clk);
  sfence_go = 0;
  wait_cycles(2);
endtask

task automatic test_sfence();
  /*verilator no_inline_task*/
  bit [63:0] page;
  bit [63:0] new_pa;
  for (int round = 0; round < 40; round++) begin
    int kind = rnd(4);
    page = va_of(WARM_BASE) + 4096 * rnd(8);
    for (int k = 0; k < 4; k++) push(0, make_uop(0, `LVL_OP_LOAD, 8, page + 8 * rnd(512)));
    wait_idle(5000, "loads before the remap");
    new_pa = COLD_BASE + 4096 * rnd(128);
    if (kind == 3) pt_unmap(ctx_root[0], ctx_mode[0], page);
    else pt_map(ctx_root[0], ctx_mode[0], page, new_pa, 0, 8'hcf);
    wait_stores(5000);
    sfence(0, page, kind == 1, kind == 2);
    for (int k = 0; k < 4; k++)
    push(0, make_uop(0, rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, page + 8 * rnd(512)));
    wait_idle(5000, "accesses after the fence");
    if (kind == 3) begin
      pt_map(ctx_root[0], ctx_mode[0], page, new_pa, 0, 8'hcf);
      wait_stores(5000);
      sfence(0, page, 0, 0);
      for (int k = 0; k < 4; k++) push(0, make_uop(0, `LVL_OP_LOAD, 8, page + 8 * rnd(512)));
      wait_idle(5000, "accesses after the page became valid");
    end
  end
  finish_test();
endtask

// DTLB OVERLAP
// Superpages are filled over cached smaller pages of the same range and the
// reverse, with the page tables changed but no SFENCE.VMA in between. Every
// mapping of the range gives the same PA, so any translation the DTLB may
// still hold yields the reference model's value.
localparam bit [63:0] OVL_VA = 64'h20_4000_0000;  // 1 GiB aligned
localparam bit [63:0] OVL_PA = 64'h2_8000_0000;
localparam bit [63:0] OVL_2M = 64'h20_4060_0000;  // 2 MiB region inside
localparam bit [63:0] OVL_2M_OTHER = 64'h20_40e0_0000;

function automatic void ovl_map(bit [63:0] va, int level, bit global_page = 0);
  bit [63:0] mask = (64'd1 << (12 + 9 * level)) - 1;
  bit [7:0] flags = 8'hcf;
  flags[PTE_G] = global_page;
  pt_map(ctx_root[0], ctx_mode[0], va & ~mask, OVL_PA + ((va & ~mask) - OVL_VA), level, flags);
endfunction

// Accesses within 2 KiB of a page edge, so that base plus offset often
// carries or borrows across it.
function automatic void ovl_edge(bit [63:0] edge_va, int count);
  for (int k = 0; k < count; k++) begin
    bit [63:0] va = rnd(2) ? edge_va - 8 * (1 + rnd(256)) : edge_va + 8 * rnd(256);
    push(0, make_uop(0, rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, va));
  end
endfunction

function automatic void ovl_access(bit [63:0] page, int count, int tid = 0);
  for (int k = 0; k < count; k++) begin
    bit [63:0] va = page + 8 * rnd(512);
    push(tid, make_uop(tid, rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, va));
  end
endfunction

task automatic test_tlb_overlap();
  /*verilator no_inline_task*/
  bit [63:0] page_a = OVL_2M + 5 * 4096;
  bit [63:0] page_b = OVL_2M + 9 * 4096;
  bit [63:0] page_d = OVL_2M + 17 * 4096;
  bit [63:0] page_e = OVL_2M_OTHER + 2 * 4096;
  bit [63:0] page_f = OVL_VA + 64'h0160_3000;
  bit [`LVL_PPN_W-1:0] first_root = ctx_root[0];
  longint walks;
  cfg_walk_jitter = 0;

  // Thread 1 shares the address space and keeps its own 4 KiB entries,
  // which the fills of thread 0 must leave alone.
  ctx_asid[1] = ctx_asid[0];
  ctx_root[1] = ctx_root[0];
  wait_cycles(2);

  // 2 MiB over cached 4 KiB pages
  ovl_map(page_a, 0);
  ovl_map(page_b, 0);
  ovl_access(page_a, 6);
  ovl_access(page_a, 4, 1);
  wait_idle(5000, "4 KiB page A");
  ovl_access(page_b, 6);
  wait_idle(5000, "4 KiB page B");
  ovl_map(OVL_2M, 1);
  ovl_access(page_d, 4);
  wait_idle(5000, "2 MiB fill through page D");
  for (int k = 0; k < 4; k++) begin
    ovl_access(page_a, 3);
    ovl_access(page_b, 3);
    ovl_access(page_d, 3);
    ovl_access(page_a, 2, 1);
  end
  wait_idle(5000, "after the 2 MiB fill");

  // neighbours of the cached 2 MiB page, reached with carries across its edges
  // The 2 MiB page above it is checked with borrows into bit 21 as well.
  ovl_map(OVL_2M - 4096, 0);
  ovl_map(OVL_2M + (1 << 21), 1);
  for (int k = 0; k < 4; k++) begin
    ovl_edge(OVL_2M, 6);
    ovl_edge(OVL_2M + (1 << 21), 6);
    ovl_edge(OVL_2M + (1 << 21) + 8 * 4096, 6);
    ovl_access(page_a, 2);
  end
  wait_idle(5000, "edges of the 2 MiB page");

  // 4 KiB over a cached 2 MiB page
  // The 2 MiB walk is taken before the tables change, and the 4 KiB walk of
  // page B starts while it is in flight, so the 4 KiB fill lands second.
  sfence(0, 0, 1, 0);
  cfg_walk_latency = 80;
  ovl_map(OVL_2M, 1);
  walks = stat_walks;
  push(0, make_uop(0, `LVL_OP_LOAD, 8, page_a));
  while (stat_walks == walks) @(posedge clk);
  ovl_map(page_a, 0);
  ovl_map(page_b, 0);
  ovl_map(page_d, 0);
  ovl_access(page_b, 2);
  wait_idle(5000, "2 MiB and 4 KiB walks in flight");
  cfg_walk_latency = 20;
  for (int k = 0; k < 4; k++) begin
    ovl_access(page_a, 3);
    ovl_access(page_b, 3);
    ovl_access(page_d, 3);
  end
  wait_idle(5000, "after the 4 KiB fill");

  // 1 GiB over a cached 2 MiB page and a cached 4 KiB page
  sfence(0, 0, 1, 0);
  ovl_map(OVL_2M, 1);
  ovl_map(page_e, 0);
  ovl_access(page_a, 4);
  ovl_access(page_e, 4);
  wait_idle(5000, "2 MiB and 4 KiB pages before the 1 GiB fill");
  ovl_map(OVL_VA, 2);
  ovl_access(page_f, 4);
  wait_idle(5000, "1 GiB fill through page F");
  for (int k = 0; k < 4; k++) begin
    ovl_access(page_a, 3);
    ovl_access(page_e, 3);
    ovl_access(page_f, 3);
  end
  wait_idle(5000, "after the 1 GiB fill");

  // neighbours of the cached 1 GiB page
  ovl_map(OVL_VA - 4096, 0);
  ovl_map(OVL_VA + (1 << 30), 2);
  for (int k = 0; k < 4; k++) begin
    ovl_edge(OVL_VA, 6);
    ovl_edge(OVL_VA + (1 << 30), 6);
    ovl_edge(OVL_VA + (1 << 30) + (1 << 21), 6);
    ovl_access(page_f, 2);
  end
  wait_idle(5000, "edges of the 1 GiB page");

  // A global 2 MiB page over a 4 KiB page of another ASID
  // Software mapped the range differently in two address spaces. The global
  // fill must remove the other ASID's entry, or both match once the thread
  // returns to that ASID.
  sfence(0, 0, 1, 1);
  ovl_map(page_a, 0);
  ovl_access(page_a, 4);
  wait_idle(5000, "4 KiB page in the first ASID");
  ctx_asid[0] = ctx_asid[0] + 16'h100;
  ctx_root[0] = pt_new_table();
  ovl_map(OVL_2M, 1, 1);
  wait_cycles(2);
  ovl_access(page_b, 4);
  wait_idle(5000, "global 2 MiB page in the second ASID");
  ctx_asid[0] = ctx_asid[0] - 16'h100;
  ctx_root[0] = first_root;
  wait_cycles(2);
  for (int k = 0; k < 4; k++) ovl_access(page_a, 3);
  wait_idle(5000, "first ASID again");
  finish_test();
endtask

// SFENCE.VMA WITH A WALK IN FLIGHT
// A page is remapped while the walk of its old PTE is in flight, and the
// fence is given in each of the cycles up to the walk response. The walk
// must fill nothing, so every later access uses the new page. The load is
// left in flight, where the core would flush it, so it must translate again.
localparam bit [63:0] SFW_VA = 64'h18_0000_0000;
localparam bit [63:0] SFW_PA = 64'h3_0000_0000;

task automatic test_sfence_walk();
  int same_cycle = 0;
  cfg_walk_jitter = 0;
  cfg_walk_latency = 30;
  fork
    forever begin
      @(posedge clk);
      if (s_sfence_valid && s_walkres_valid) same_cycle++;
    end
  join_none
  for (int round = 0; round < 24; round++) begin
    bit [63:0] page = SFW_VA + 4096 * round;
    bit [63:0] old_pa = SFW_PA + 8192 * round;
    longint walks = stat_walks;
    pt_map(ctx_root[0], ctx_mode[0], page, old_pa, 0, 8'hcf);
    push(0, make_uop(0, `LVL_OP_LOAD, 8, page + 8 * rnd(512)));
    while (stat_walks == walks) @(posedge clk);
    pt_map(ctx_root[0], ctx_mode[0], page, old_pa + 4096, 0, 8'hcf);
    wait_cycles(cfg_walk_latency - 8 + round % 8);
    sfence(0, page, 0, 0);
    for (int k = 0; k < 4; k++)
    push(0, make_uop(0, rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, page + 8 * rnd(512)));
    wait_idle(5000, "accesses after the fence");
  end
  tb_info($sformatf("fence in the cycle of a walk response in %0d rounds", same_cycle));
  if (same_cycle == 0) tb_error("no fence met a walk response in its cycle");
  finish_test();
endtask

// TRACE REPLAY
function automatic int amo_code(string name);
  string names[9] = '{"swap", "add", "xor", "and", "or", "min", "max", "minu", "maxu"};
  foreach (names[i]) if (name == names[i]) return i;
  $fatal(1, "trace: unknown AMO function %s", name);
  return 0;
endfunction

task automatic run_trace(string path);
  /*verilator no_inline_task*/
  int fd = $fopen(path, "r");
  string line, kind, func;
  int nbytes, uns, count = 0;
  bit [63:0] va, value, operand, result;
  bit known[bit [63:0]];
  lvl_uop u;
  if (fd == 0) $fatal(1, "trace: cannot open %s", path);
  cfg_trace_mode = 1;
  while ($fgets(
      line, fd
  )) begin
    int read_bytes = 0;
    bit [63:0] read_value;
    if (line.len() < 2 || line[0] == "#") continue;
    void'($sscanf(line, "%s", kind));
    u = null;
    if (kind == "L") begin
      if ($sscanf(line, "%s %d %d %h %h", kind, nbytes, uns, va, value) != 5)
        $fatal(1, "trace: bad line %s", line);
      u = make_uop(0, `LVL_OP_LOAD, nbytes, va);
      u.uns = uns;
      read_bytes = nbytes;
      read_value = value;
    end else if (kind == "S") begin
      if ($sscanf(line, "%s %d %h %h", kind, nbytes, va, value) != 4)
        $fatal(1, "trace: bad line %s", line);
      u = make_uop(0, `LVL_OP_STORE, nbytes, va);
      u.data = value;
      for (int b = 0; b < nbytes; b++) known[va+b] = 1;
    end else if (kind == "A") begin
      if ($sscanf(line, "%s %s %d %h %h %h", kind, func, nbytes, va, operand, value) != 6)
        $fatal(1, "trace: bad line %s", line);
      u = make_uop(0, `LVL_OP_AMO, nbytes, va);
      u.amo = amo_code(func);
      u.data = operand;
      read_bytes = nbytes;
      read_value = value;
    end else if (kind == "LR") begin
      if ($sscanf(line, "%s %d %h %h", kind, nbytes, va, value) != 4)
        $fatal(1, "trace: bad line %s", line);
      u = make_uop(0, `LVL_OP_LR, nbytes, va);
      read_bytes = nbytes;
      read_value = value;
    end else if (kind == "SC") begin
      if ($sscanf(line, "%s %d %h %h %h", kind, nbytes, va, operand, result) != 5)
        $fatal(1, "trace: bad line %s", line);
      u = make_uop(0, `LVL_OP_SC, nbytes, va);
      u.data = operand;
      value = result;
      if (result == 0) for (int b = 0; b < nbytes; b++) known[va+b] = 1;
    end else if (kind == "F") begin
      u = make_uop(0, `LVL_OP_FENCE, 8, 0);
    end else if (kind == "M") begin
      // initial memory image: one aligned 8-byte word
      if ($sscanf(line, "%s %h %h", kind, va, value) != 3) $fatal(1, "trace: bad line %s", line);
      for (int b = 0; b < 8; b++) begin
        model.preload(va + b, value[8*b+:8]);
        known[va+b] = 1;
      end
      continue;
    end else begin
      $fatal(1, "trace: unknown record %s", line);
    end
    // bytes read before any write in the trace hold the program image
    for (int b = 0; b < read_bytes; b++)
    if (!known.exists(va + b)) begin
      model.preload((va + b), read_value[8*b+:8]);
      known[va+b] = 1;
    end
    if (kind == "A") for (int b = 0; b < nbytes; b++) known[va+b] = 1;
    if (kind != "S" && kind != "F") begin
      u.has_expect   = 1;
      u.expect_value = value;
    end
    push(0, u);
    count++;
  end
  $fclose(fd);
  tb_info($sformatf("trace %s: %0d memory operations", path, count));
  finish_test();
endtask

// MAIN
initial begin
  string trace_path;
  automatic int count = 2000;
  csr_go = 0;
  csr_write = 0;
  csr_addr = 0;
  csr_wdata = 0;
  sfence_go = 0;
  sfence_tid = 0;
  sfence_asid = 0;
  sfence_vaddr = 0;
  sfence_all_asid = 0;
  sfence_all_addr = 0;
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("seed=%d", seed));
  void'($value$plusargs("ops=%d", count));
  void'($value$plusargs("threads=%d", threads_used));
  if ($test$plusargs("debug")) debug = 1;
  if ($value$plusargs("pf=%h", pf_byte)) pf_startup = 1;
  void'($value$plusargs("pf_rsv=%d", pf_rsv));
  rng_seed(seed);
  model = new();
  for (int t = 0; t < threads_used; t++) thread_on[t] = 1;
  $display("test %s seed %0d threads %0d of %0d, LQ %0d, SQ %0d, MSHR %0d", test_name, seed,
           threads_used, T, LQ_ENTRIES, SQ_ENTRIES, MSHR_ENTRIES);
  if ($value$plusargs("trace=%s", trace_path)) begin
    test_name = "trace";
    cfg_flush_per_mille = 0;
    wait_reset_done();
    run_trace(trace_path);
  end
  case (test_name)
    "dir_dr1": begin
      wait_reset_done();
      test_dr1();
    end
    "dir_dr4": begin
      wait_reset_done();
      test_dr4();
    end
    "dir_dr7", "dir_dr7_sv39": begin
      if (test_name == "dir_dr7_sv39") begin
        set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
        default_regions();
        map_regions(0, 0);
      end
      wait_reset_done();
      test_dr7();
    end
    "dir_sfence": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      default_regions();
      map_regions(0, 0);
      wait_reset_done();
      test_sfence();
    end
    "dir_tlb_overlap": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      wait_reset_done();
      test_tlb_overlap();
    end
    "dir_sfence_walk": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      wait_reset_done();
      test_sfence_walk();
    end
    "dir_pair_sta": begin
      wait_reset_done();
      test_pair_sta();
    end
    "dir_dr8": begin
      wait_reset_done();
      test_dr8();
    end
    "dir_dr9": begin
      perf_setup();
      wait_reset_done();
      measure_ld_st("dir_dr9", 0, 4, 20000);
      finish_test();
    end
    "dir_dr10": begin
      perf_setup();
      wait_reset_done();
      measure_fills("dir_dr10", 1, 0, 0.35, 10000);
    end
    "dir_dr11": begin
      perf_setup();
      wait_reset_done();
      test_dr11();
    end
    "dir_reset_mid": begin
      wait_reset_done();
      test_reset_mid();
    end
    "dir_reset_first": test_reset_first();
    "litmus": begin
      wait_reset_done();
      litmus_run();
      finish_test();
    end
    "dir_mdp_clear": begin
      wait_reset_done();
      dir_mdp_clear();
      finish_test();
    end
    "dir_lrsc", "dir_mdp_reset", "dir_atomic_misalign", "dir_park", "dir_park_ready",
        "dir_sfence_pte", "dir_fwd_partial", "dir_err_split_store", "dir_park_caps": begin
      wait_reset_done();
      verif_run(test_name);
      finish_test();
    end
    "dir_pf_stride", "dir_pf_next_line", "dir_pf_page", "dir_pf_large_stride", "dir_pf_replay_train",
        "dir_pf_mmio", "dir_pf_mmio_move", "dir_pf_ctrl", "dir_pf_clear_queue": begin
      prefetch_run(test_name);
      finish_test();
    end
    "rv_amo_grant_err", "rv_fwd_split_parts", "rv_sc_grant_err",
        "rv_fwd_drain_window", "rv_fwd_flush", "rv_fwd_probe": begin
      wait_reset_done();
      rv_run(test_name);
      finish_test();
    end
    "dir_sibling_drain", "dir_half_cover", "dir_flush_amo_lock", "dir_mdp_late", "dir_split_tlb_probe",
        "dir_wb_refetch", "dir_squash_replace", "dir_sc_amo_forward", "dir_mshr_starve", "dir_sta_ls0": begin
      wait_reset_done();
      dir_run(test_name);
      finish_test();
    end
    "lvl_dir_probe_meets_getm", "lvl_dir_probe_unsent_putm", "lvl_dir_probe_passes_putm",
        "lvl_dir_probe_on_lock", "lvl_dir_evict_clears_reservation", "lvl_dir_evict_executed_load",
        "lvl_dir_probe_meets_gets", "lvl_dir_getm_without_data", "lvl_dir_miss_on_writeback",
        "lvl_dir_probe_frees_writeback", "lvl_dir_probe_passes_grant",
        "dir_dr2", "dir_dr5", "dir_plru", "dir_err_grant_load", "dir_err_store_own", "dir_err_uc_read",
        "lvl_dir_probe_unsent_get": begin
      // one request credit, so that a GetM can hold back the PutM of its victim
      if (test_name == "lvl_dir_probe_unsent_putm" || test_name == "lvl_dir_probe_frees_writeback" ||
          test_name == "lvl_dir_probe_passes_putm" || test_name == "lvl_dir_probe_unsent_get")
        cfg_req_credits = 1;
      wait_reset_done();
      miss_dir_run(test_name);
      finish_test();
    end
    "lvl_dir_putm_behind_busy_line", "lvl_dir_fill_in_cam", "lvl_dir_probe_lock", "lvl_dir_lock_same_cycle",
        "lvl_dir_snoop_in_pipe", "lvl_dir_wake_same_cycle", "lvl_dir_fill_guard", "lvl_dir_writer_gets_mshr": begin
      if (test_name == "lvl_dir_putm_behind_busy_line") cfg_req_credits = 1;
      wait_reset_done();
      race_dir_run(test_name);
      finish_test();
    end
    "lvl_dir_pf_demand_first", "lvl_dir_pf_fill_wakes", "lvl_dir_pf_miss_pipe_lock", "lvl_dir_pf_credits",
        "lvl_dir_pf_joined_probe", "lvl_dir_pf_grant_error", "lvl_dir_pf_train_pair": begin
      if (test_name == "lvl_dir_pf_credits") cfg_req_credits = 3;
      wait_reset_done();
      pfp_dir_run(test_name);
      finish_test();
    end
    "tgt_ld_st_bw": begin
      perf_setup();
      wait_reset_done();
      ecc_target_flips(WARM_BASE, 128);
      measure_ld_st("tgt_ld_st_bw_8b", 1, 8, 20000);
      measure_ld_st("tgt_ld_st_bw_4b", 1, 4, 20000);
      measure_ld_st("tgt_ld_st_bw_mix", 1, 0, 20000);
      finish_test();
    end
    "tgt_fill_bw": begin
      perf_setup();
      wait_reset_done();
      ecc_target_flips(0, 0);
      measure_fills("tgt_fill_bw", 0, 0, 0.35, 20000);
    end
    "dir_ecc_load_ce", "dir_ecc_clean_refetch", "dir_ecc_clean_snoop",
        "dir_ecc_poison", "dir_ecc_ec2", "dir_ecc_ec3",
        "dir_ecc_drain_merge", "dir_ecc_amo", "dir_ecc_probe", "dir_tag_ec1", "dir_tag_repair",
        "dir_tag_ec5", "dir_ecc_ec4", "dir_ecc_inject", "dir_ecc_queues", "dir_ecc_reset",
        "dir_tag_own", "dir_ecc_retire_lock", "dir_ecc_victim", "dir_ecc_maint_stream": begin
      wait_reset_done();
      ecc_dir_run(test_name);
      finish_test();
    end
    "dir_ecc_store_first", "dir_ecc_scrub_flip", "dir_ecc_reserved_way", "dir_ecc_stuck_probe": begin
      wait_reset_done();
      ecc_rules_run(test_name);
      finish_test();
    end
    "dir_ecc_install_tag": begin
      wait_reset_done();
      ecc_mut_run(test_name);
      finish_test();
    end
    "dir_sq_cross_cancel", "dir_sq_cancel_state", "dir_err_join_freed": begin
      wait_reset_done();
      fix_dir_run(test_name);
      finish_test();
    end
    "dir_sq_stop_beside_miss": begin
      wait_reset_done();
      stop_dir_run(test_name);
      finish_test();
    end
    "dir_probe_retire_wait", "dir_mis_tval_part1", "dir_ecc_scrub_fill_way": begin
      wait_reset_done();
      fix_miss_run(test_name);
      finish_test();
    end
    "dir_pair_err": begin
      wait_reset_done();
      pair_err_run(test_name);
      finish_test();
    end
    "dir_recover_upgrade", "dir_recover_probe_wait", "dir_probe_wb_full": begin
      wait_reset_done();
      recover_probe_run(test_name);
      finish_test();
    end
    "dir_repair_probe", "dir_repair_victim": begin
      wait_reset_done();
      repair_meet_run(test_name);
      finish_test();
    end
    "cov_csr": begin
      wait_reset_done();
      cov_run(test_name);
      finish_test();
    end
    "dir_err_atomic_grant", "dir_err_atomic_grant_sv39": begin
      if (test_name == "dir_err_atomic_grant_sv39") begin
        set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
        err_map_lines(T);
      end
      wait_reset_done();
      err_dir_run(test_name);
      finish_test();
    end
    "dir_err_store_coalesce": begin
      wait_reset_done();
      coal_dir_run(test_name);
      finish_test();
    end
    "dir_pf_dirty_victim", "dir_pf_reserve", "dir_pf_join", "dir_pf_upgrade", "dir_fill_hit_result", "dir_pf_probe",
        "dir_pf_grant_err", "dir_pf_victim", "dir_pf_reset", "tgt_pf_stream", "tgt_pf_stream_4k", "tgt_pf_stream_s192",
        "tgt_pf_stream_m64": begin
      if (test_name.substr(0, 2) == "tgt") begin
        perf_setup();
        cfg_window = 8;
        set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      end
      wait_reset_done();
      pf_run(test_name);
      finish_test();
    end
    "tgt_fair": begin
      perf_setup();
      wait_reset_done();
      ecc_target_flips(WARM_BASE, 48);
      test_fair(20000);
    end
    "dir_share": begin
      perf_setup();
      wait_reset_done();
      test_share();
    end
    "tgt_fair_miss": begin
      perf_setup();
      wait_reset_done();
      test_fair_miss(20000);
    end
    default: begin
      setup_random();
      wait_reset_done();
      if (test_name == "rnd_mmio" || test_name == "rnd_flush_mmio" || test_name == "rnd_err_mmio" ||
          test_name == "rnd_mix")
        enable_mmio();
      if (test_name == "rnd_mmio2") program_mmio_regions();
      run_random(count);
    end
  endcase
end
