// ADDRESS MAP
localparam bit [63:0] HOT_BASE = 64'h8000_0000;  // 32 lines
localparam bit [63:0] WARM_BASE = 64'h8001_0000;  // 512 lines
localparam bit [63:0] COLD_BASE = 64'h8010_0000;  // 8192 lines
localparam bit [63:0] SET_BASE = 64'h8100_0000;  // 16 lines of one set
localparam bit [63:0] MMIO_BASE = 64'h1000_0000;  // one 4 KiB region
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
int mix_lrsc_misalign = 0;  // of the LR and SC: misaligned
int sizes_only_d = 0;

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
  bit [63:0] va = MMIO_BASE + rnd(512 / nbytes) * nbytes;
  int kind = rnd(100) < mix_mmio_odd ? 1 + rnd(3) : 0;
  case (kind)
    1: begin
      nbytes = 2 << rnd(3);
      va = MMIO_BASE + 1 + rnd(500);
      push(tid, make_uop(tid, rnd(2) ? `LVL_OP_STORE : `LVL_OP_LOAD, nbytes, va));
    end
    2: begin
      nbytes = rnd(2) ? 8 : 4;
      push(tid, make_uop(tid, `LVL_OP_AMO, nbytes, MMIO_BASE + rnd(512 / nbytes) * nbytes));
    end
    3: begin
      nbytes = rnd(2) ? 8 : 4;
      va = MMIO_BASE + rnd(512 / nbytes) * nbytes;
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
  if (mix_mmio > 0 && rnd(100) < mix_mmio) begin
    gen_mmio(tid);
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
  do @(posedge clk); while (rst);
endtask

function automatic int total_inflight();
  int total = 0;
  for (int t = 0; t < T; t++) total += inflight[t] + stream[t].size();
  return total;
endfunction

task automatic wait_idle(int timeout, string what);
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
  bit [63:0] value;
  wait_idle(cfg_watchdog * 4, "end of test");
  wait_stores(20000);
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
  report();
  if (errors == 0) $display("TEST PASSED %s", test_name);
  else $display("TEST FAILED %s with %0d errors", test_name, errors);
  $finish;
endtask

task automatic report();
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
          "model: %0d loads, %0d stores, %0d atomics checked, %0d SC failures",
          model.loads_checked,
          model.stores_checked,
          model.atomics_checked,
          stat_sc_fail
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
endtask

function automatic void target(string name, real value, real limit);
  $display("TARGET %s %0.3f %0.3f %s", name, value, limit, value >= limit ? "PASS" : "FAIL");
  if (value < limit) tb_error($sformatf("target %s: %0.3f below %0.3f", name, value, limit));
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
  end else begin
    feed_random(count);
  end
  finish_test();
endtask

task automatic setup_random();
  default_regions();
  case (test_name)
    "rnd_basic", "rnd_rinit": ;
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
  longint grants0, gets0, start;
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
  wait_cycles(3000);
  grants0 = stat_grants;
  gets0   = stat_gets_outstanding;
  start   = cycle;
  wait_cycles(cycles);
  tb_info($sformatf(
          "window of %0d cycles: %0.1f misses outstanding at the L2 on average, %0d replays",
          cycle - start,
          real'(stat_gets_outstanding - gets0) / real'(cycle - start),
          stat_replays
          ));
  if (limit > 0) target(name, real'(stat_grants - grants0) / real'(cycle - start), limit);
  else
    tb_info($sformatf(
            "MEASURE %s %0.3f fills per cycle",
            name,
            real'(stat_grants - grants0) / real'(cycle - start)
            ));
  disable fork;
  stream[0].delete();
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
  @(negedge clk);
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
    sfence(0, page, kind == 1, kind == 2);
    for (int k = 0; k < 4; k++)
    push(0, make_uop(0, rnd(2) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8, page + 8 * rnd(512)));
    wait_idle(5000, "accesses after the fence");
    if (kind == 3) begin
      pt_map(ctx_root[0], ctx_mode[0], page, new_pa, 0, 8'hcf);
      sfence(0, page, 0, 0);
      for (int k = 0; k < 4; k++) push(0, make_uop(0, `LVL_OP_LOAD, 8, page + 8 * rnd(512)));
      wait_idle(5000, "accesses after the page became valid");
    end
  end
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
    "dir_sibling_drain", "dir_half_cover", "dir_flush_amo_lock", "dir_mdp_late", "dir_split_tlb_probe",
        "dir_wb_refetch", "dir_squash_replace", "dir_sc_amo_forward", "dir_mshr_starve", "dir_sta_ls0": begin
      wait_reset_done();
      dir_run(test_name);
      finish_test();
    end
    "tgt_ld_st_bw": begin
      perf_setup();
      wait_reset_done();
      measure_ld_st("tgt_ld_st_bw_8b", 1, 8, 20000);
      measure_ld_st("tgt_ld_st_bw_4b", 1, 4, 20000);
      measure_ld_st("tgt_ld_st_bw_mix", 1, 0, 20000);
      finish_test();
    end
    "tgt_fill_bw": begin
      perf_setup();
      wait_reset_done();
      measure_fills("tgt_fill_bw", 0, 0, 0.35, 20000);
    end
    default: begin
      setup_random();
      wait_reset_done();
      if (test_name == "rnd_mmio" || test_name == "rnd_flush_mmio" || test_name == "rnd_err_mmio")
        enable_mmio();
      run_random(count);
    end
  endcase
end
