// Directed tests of the prefetcher, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] PREFETCH_BASE = 64'h9000_0000;  // 16 MiB used by no other test, untranslated
localparam bit [63:0] PREFETCH_VA4K = 64'h0_1000_0000;  // 4 KiB pages of the translated tests
localparam bit [63:0] PREFETCH_PA4K = 64'h9100_0000;
localparam bit [63:0] PREFETCH_VA2M = 64'h0_4000_0000;  // 2 MiB pages
localparam bit [63:0] PREFETCH_PA2M = 64'h9400_0000;
localparam bit [63:0] PREFETCH_VA1G = 64'h10_0000_0000;  // 1 GiB pages
localparam bit [63:0] PREFETCH_PA1G = 64'h2_0000_0000;
localparam bit [63:0] PREFETCH_VA1G_SV48 = 64'h4000_4000_0000;
localparam bit [63:0] PREFETCH_VA2M_SV48 = 64'h3000_0020_0000;

localparam bit [`LVL_CSR_ADDR_W-1:0] PF_CTRL_ADDR = 8'h58;
localparam bit [`LVL_CSR_ADDR_W-1:0] PF_GETS_ADDR = 8'hb0;
localparam bit [`LVL_CSR_ADDR_W-1:0] PF_USEFUL_ADDR = 8'hb8;

lvl_pf_model prefetch_model;
int prefetch_issue_next = 0;  // first load issue not yet given to the model
longint prefetch_demand_at[bit [`LVL_LINE_W-1:0]];  // first core issue of a load to each line
int prefetch_mismatches = 0;

// FEEDING THE MODEL
function automatic int prefetch_page_bits(int tid, bit [63:0] va);
  /*verilator no_inline_task*/
  bit fault;
  bit [63:0] leaf;
  int level;
  if (ctx_priv[tid] == `LVL_PRIV_M || ctx_mode[tid] == `LVL_SATP_BARE) return 12;
  pt_walk(ctx_root[tid], ctx_mode[tid], va[47:12], fault, leaf, level);
  return level == 0 ? 12 : level == 1 ? 21 : 30;
endfunction

// Turn the loads taken from the core since the last call into training
// records, one cycle at a time. In these tests a load trains on its first
// pass, or, with one load in flight, on a later pass in the same order.
function automatic void prefetch_feed();
  /*verilator no_inline_task*/
  pf_record_t recs[$];
  longint at = -1;
  if (prefetch_by_pass) begin
    prefetch_feed_passes();
    return;
  end
  while (prefetch_issue_next < ld_issue_log.size()) begin
    ld_issue_t issue = ld_issue_log[prefetch_issue_next++];
    lvl_uop u = issue.uop;
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    pf_record_t rec;
    if (issue.cycle != at && recs.size() > 0) begin
      prefetch_model.cycle_records(recs);
      recs.delete();
    end
    at = issue.cycle;
    if (u.op != `LVL_OP_LOAD) continue;
    translate(issue.tid, u.va, 0, exc, cause, pa);
    if (exc || is_mmio_reg(pa)) continue;
    rec.cycle = issue.cycle;
    rec.pipe = issue.pipe;
    rec.tid = issue.tid;
    rec.pch = u.pch;
    rec.va = u.va;
    rec.page_bits = prefetch_page_bits(issue.tid, u.va);
    rec.page_pa = pa & ~((`LVL_PA_W'(1) << rec.page_bits) - 1);
    rec.alloc = !prefetch_model.present.exists(pa[`LVL_PA_W-1:6]);
    prefetch_model.present[pa[`LVL_PA_W-1:6]] = 1;
    if (!prefetch_demand_at.exists(pa[`LVL_PA_W-1:6])) prefetch_demand_at[pa[`LVL_PA_W-1:6]] = issue.cycle;
    recs.push_back(rec);
  end
  if (recs.size() > 0) prefetch_model.cycle_records(recs);
endfunction

// TRAINING PASSES SEEN AT THE PORTS
// Where loads run free, a first pass can replay for a reason other than a
// miss (a fill's tag write, for one), and the load then trains on a later
// pass. The passes are taken from the wakeup ports with their outcome four
// cycles later. A pass trains when it returns a result, or when it replays
// and its line had no fill written before the pass entered the pipe, which
// leaves the load waiting for that fill. Such a record allocates nothing as
// far as the model knows, so these tests run with NEXT off.
bit prefetch_by_pass = 0;
int prefetch_pass_next = 0;
int prefetch_pass_issue = 0;  // load issues already matched to passes
lvl_uop prefetch_uop_of[int];  // latest load issued by the core, by thread and ROB ID
bit prefetch_trained[longint];  // loads that have trained, by thread and sequence number

function automatic void prefetch_feed_passes();
  /*verilator no_inline_task*/
  pf_record_t recs[$];
  longint at = -1;
  while (prefetch_pass_next < ld_pass_log.size() && ld_pass_log[prefetch_pass_next].cycle + 4 < cycle) begin
    ld_pass_t pass = ld_pass_log[prefetch_pass_next++];
    lvl_uop u;
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    longint key;
    pf_record_t rec;
    while (prefetch_pass_issue < ld_issue_log.size() && ld_issue_log[prefetch_pass_issue].cycle <= pass.cycle) begin
      ld_issue_t issue = ld_issue_log[prefetch_pass_issue++];
      prefetch_uop_of[issue.tid*256+int'(issue.uop.rob)] = issue.uop;
      translate(issue.tid, issue.uop.va, 0, exc, cause, pa);
      if (!exc) begin
        prefetch_model.present[pa[`LVL_PA_W-1:6]] = 1;
        if (!prefetch_demand_at.exists(pa[`LVL_PA_W-1:6])) prefetch_demand_at[pa[`LVL_PA_W-1:6]] = issue.cycle;
      end
    end
    if (pass.cycle != at && recs.size() > 0) begin
      prefetch_model.cycle_records(recs);
      recs.delete();
    end
    at = pass.cycle;
    if (!prefetch_uop_of.exists(pass.tid*256+int'(pass.rob))) continue;
    u = prefetch_uop_of[pass.tid*256+int'(pass.rob)];
    key = (longint'(pass.tid) << 32) | longint'(u.seq);
    if (u.op != `LVL_OP_LOAD || prefetch_trained.exists(key)) continue;
    translate(pass.tid, u.va, 0, exc, cause, pa);
    if (exc || is_mmio_reg(pa) || pass.outcome == PASS_OPEN) continue;
    if (pass.outcome == PASS_EXCEPTION) begin
      prefetch_trained[key] = 1;
      continue;
    end
    if (pass.outcome == PASS_REPLAY && l2_fill_at.exists(pa[`LVL_PA_W-1:6]) &&
        l2_fill_at[pa[`LVL_PA_W-1:6]] <= pass.cycle)
      continue;
    prefetch_trained[key] = 1;
    rec.cycle = pass.cycle;
    rec.pipe = pass.pipe;
    rec.tid = pass.tid;
    rec.pch = u.pch;
    rec.va = u.va;
    rec.page_bits = prefetch_page_bits(pass.tid, u.va);
    rec.page_pa = pa & ~((`LVL_PA_W'(1) << rec.page_bits) - 1);
    rec.alloc = 0;
    recs.push_back(rec);
  end
  if (recs.size() > 0) prefetch_model.cycle_records(recs);
endfunction

// A GETS is a demand miss when a load of its line was taken before it, and a prefetch otherwise.
function automatic bit prefetch_is_prefetch(l2_get_t get);
  if (get.op != `LVL_L2REQ_GETS) return 0;
  return !(prefetch_demand_at.exists(get.line) && prefetch_demand_at[get.line] < get.cycle);
endfunction

function automatic void prefetch_observed(int from, output l2_get_t seen[$]);
  seen.delete();
  for (int i = from; i < l2_get_log.size(); i++)
  if (prefetch_is_prefetch(l2_get_log[i])) seen.push_back(l2_get_log[i]);
endfunction

// Prefetch GETS from log entry get_from on against the model's targets from expected_from on.
function automatic int prefetch_compare(string what, int expected_from, int get_from);
  l2_get_t seen[$];
  int expected = prefetch_model.expected.size() - expected_from;
  int bad = 0;
  prefetch_observed(get_from, seen);
  for (int i = 0; i < expected || i < seen.size(); i++) begin
    string want = "none";
    string got = "none";
    if (i < expected) begin
      pf_target_t target = prefetch_model.expected[expected_from+i];
      want = $sformatf("line %h (%s, thread %0d, trained at %0d)", {target.line, 6'b0},
                       target.stride ? "stride" : "next line", target.tid, target.cycle);
    end
    if (i < seen.size()) got = $sformatf("line %h at %0d", {seen[i].line, 6'b0}, seen[i].cycle);
    if (i >= expected || i >= seen.size() || seen[i].line != prefetch_model.expected[expected_from+i].line) begin
      if (bad < 4) tb_error($sformatf("%s: prefetch %0d: expected %s, seen %s", what, i, want, got));
      bad++;
    end
  end
  tb_info($sformatf("%s: %0d prefetch GETS expected, %0d seen, %0d differ", what, expected,
                    seen.size(), bad));
  if (bad > 0) begin
    bit wanted[bit [`LVL_LINE_W-1:0]];
    bit got[bit [`LVL_LINE_W-1:0]];
    string missing = "";
    string extra = "";
    for (int i = expected_from; i < prefetch_model.expected.size(); i++)
      wanted[prefetch_model.expected[i].line] = 1;
    foreach (seen[i]) got[seen[i].line] = 1;
    for (int i = expected_from; i < prefetch_model.expected.size(); i++)
      if (!got.exists(prefetch_model.expected[i].line))
        missing = {missing, $sformatf(" %h@%0d", {prefetch_model.expected[i].line, 6'b0},
                                      prefetch_model.expected[i].cycle)};
    foreach (seen[i])
      if (!wanted.exists(seen[i].line)) extra = {extra, $sformatf(" %h@%0d", {seen[i].line, 6'b0}, seen[i].cycle)};
    tb_info($sformatf("%s: expected and not seen (line@training cycle):%s", what, missing));
    tb_info($sformatf("%s: seen and not expected (line@GETS cycle):%s", what, extra));
  end
  prefetch_mismatches += bad;
  return seen.size();
endfunction

// A stream whose prefetches meet their own GRANT_ACKs on the request channel
// loses some of them to the drop for a busy channel, which the ports do not
// show. The GETS seen must then be the expected lines in order with at most
// allow_missing of them left out, and no other line.
function automatic int prefetch_compare_ordered(string what, int expected_from, int get_from,
                                                int allow_missing);
  l2_get_t seen[$];
  int expected = prefetch_model.expected.size() - expected_from;
  int next = 0;
  int missing = 0;
  int bad = 0;
  prefetch_observed(get_from, seen);
  foreach (seen[i]) begin
    int at = next;
    while (at < expected && prefetch_model.expected[expected_from+at].line != seen[i].line) at++;
    if (at == expected) begin
      if (bad < 4) tb_error($sformatf("%s: GETS of line %h at %0d is not the next expected line",
                                      what, {seen[i].line, 6'b0}, seen[i].cycle));
      bad++;
    end else begin
      missing += at - next;
      next = at + 1;
    end
  end
  missing += expected - next;
  tb_info($sformatf("%s: %0d prefetch GETS expected, %0d seen in order, %0d left out, %0d out of order or not expected",
                    what, expected, seen.size() - bad, missing, bad));
  if (missing > allow_missing)
    tb_error($sformatf("%s: %0d expected prefetches left out, more than %0d", what, missing, allow_missing));
  prefetch_mismatches += bad + (missing > allow_missing ? 1 : 0);
  return seen.size();
endfunction

// CONTROL AND PACING
task automatic prefetch_begin();
  prefetch_model = new(T, MSHR_ENTRIES);
  ld_issue_logging = 1;
  l2_get_logging = 1;
  prefetch_issue_next = 0;
  prefetch_pass_next = 0;
  prefetch_pass_issue = 0;
  ld_pass_log.delete();
  l2_fill_at.delete();
  ld_issue_log.delete();
  l2_get_log.delete();
  prefetch_demand_at.delete();
endtask

task automatic prefetch_ctrl_write(bit [63:0] value);
  prefetch_feed();
  csr_write_reg(PF_CTRL_ADDR, value);
  prefetch_model.write_ctrl(value);
  wait_cycles(2);
endtask

function automatic bit [63:0] prefetch_byte(int tid, bit stride, bit next_line, int ahead,
                                      bit [63:0] value = 64'h0000_0004_8080_8080);
  /*verilator no_inline_task*/
  value[8*tid+:8] = {4'(ahead), 2'b00, next_line, stride};
  return value;
endfunction

// Keep the reserve at its reset value unless a test says otherwise.
function automatic bit [63:0] prefetch_ctrl_now();
  return prefetch_model.ctrl_value();
endfunction

task automatic prefetch_set(int tid, bit stride, bit next_line, int ahead);
  prefetch_ctrl_write(prefetch_byte(tid, stride, next_line, ahead, prefetch_ctrl_now()));
endtask

// Wait until no miss has been outstanding for 40 cycles.
task automatic prefetch_settle();
  int idle = 0;
  int waited = 0;
  while (idle < 40) begin
    @(posedge clk);
    idle = l2_gets_open == 0 ? idle + 1 : 0;
    if (++waited > 20000) begin
      tb_error("prefetch test: misses outstanding after 20,000 cycles");
      return;
    end
  end
endtask

// One load alone: its result, then no miss for a while.
task automatic prefetch_load(int tid, bit [63:0] va, bit [7:0] pch);
  /*verilator no_inline_task*/
  lvl_uop u = dir_uop(tid, `LVL_OP_LOAD, 8, va);
  u.pch = pch;
  push(tid, u);
  dir_wait_result(u, $sformatf("load of %h", va));
  dir_quiet(tid);
  prefetch_settle();
endtask

task automatic prefetch_stream(int tid, bit [63:0] va, longint stride, int loads, bit [7:0] pch);
  /*verilator no_inline_task*/
  for (int i = 0; i < loads; i++) prefetch_load(tid, va + 64'(longint'(i) * stride), pch);
endtask

// A stream of loads alone, then the prefetch GETS against the model's targets.
task automatic prefetch_case(string what, int tid, bit [63:0] va, longint stride, int loads, bit [7:0] pch,
                       bit need_targets = 1);
  /*verilator no_inline_task*/
  int expected_from;
  int get_from;
  prefetch_feed();
  expected_from = prefetch_model.expected.size();
  get_from = l2_get_log.size();
  prefetch_stream(tid, va, stride, loads, pch);
  prefetch_feed();
  void'(prefetch_compare(what, expected_from, get_from));
  if (need_targets)
    dir_require(prefetch_model.expected.size() > expected_from, {what, ": stride targets expected"});
endtask

function automatic void prefetch_map(bit [63:0] va, bit [63:0] pa, int level);
  pt_map(ctx_root[0], ctx_mode[0], va, pa, level, 8'hcf);
endfunction

task automatic prefetch_report();
  prefetch_feed();
  tb_info({"prefetch model: ", prefetch_model.summary()});
  if (prefetch_mismatches > 0) tb_error($sformatf("%0d prefetch GETS differ from the model", prefetch_mismatches));
endtask

// STRIDES AND DISTANCES
// Strides of 8, 64, 192 and minus 64 bytes run in 4 KiB pages when every
// target stays in the page, and otherwise, like every 1,024-byte stride, in a
// 2 MiB page. The pages map to physical pages that differ from the virtual
// ones, so the targets' physical lines are checked too.
task automatic dir_pf_stride();
  longint strides[5] = '{8, 64, 192, 1024, -64};
  int dists[3] = '{1, 8, 15};
  int loads[5] = '{40, 16, 12, 12, 16};
  int slot = 0;
  for (int s = 0; s < 5; s++) begin
    foreach (dists[d]) begin
      longint stride = strides[s];
      longint step = stride < 0 ? -stride : stride;
      longint reach = (loads[s] + dists[d]) * (step < 64 ? 64 : step);
      bit small_page = reach < 4096 - 256;
      bit [63:0] va;
      bit [7:0] pch = 8'(16 + slot * 9);
      if (small_page) begin
        va = PREFETCH_VA4K + 64'(slot) * 64'h1_0000;
        prefetch_map(va, PREFETCH_PA4K + 64'(slot) * 64'h1_0000 + 64'h7000, 0);
        if (stride < 0) va = va + 4096 - 64;
      end else begin
        va = PREFETCH_VA2M + 64'(slot) * 64'h20_0000;
        prefetch_map(va, PREFETCH_PA2M + 64'(slot) * 64'h20_0000, 1);
        va = va + 64'h1_0000 + (stride < 0 ? 64'h1_0000 : 0);
      end
      prefetch_set(0, 1, 0, dists[d]);
      prefetch_case($sformatf("stride %0d distance %0d (%s page)", stride, dists[d], small_page ? "4 KiB" : "2 MiB"),
              0, va + 8 * (slot % 4), stride, loads[s], pch);
      slot++;
    end
  end
  prefetch_report();
endtask

// NEXT LINE
// NEXT on and STRIDE off. A load that allocates an MSHR requests the next
// line, and one that hits or joins a miss requests nothing.
task automatic dir_pf_next_line();
  bit [63:0] base = PREFETCH_BASE + 64'h10_0000;
  int expected_from;
  int get_from;
  int seen;
  lvl_uop first, joined;
  prefetch_set(0, 0, 1, 8);
  expected_from = prefetch_model.expected.size();
  get_from = l2_get_log.size();

  // miss, then a hit on the prefetched line, then a hit on the first line
  prefetch_load(0, base, 8'h11);
  prefetch_load(0, base + 64 + 8, 8'h12);
  prefetch_load(0, base + 16, 8'h13);

  // a hit on a line whose next line is absent
  prefetch_set(0, 0, 0, 8);
  prefetch_load(0, base + 64 * 8, 8'h14);
  prefetch_set(0, 0, 1, 8);
  prefetch_load(0, base + 64 * 8 + 24, 8'h15);

  // a miss that joins another load's miss, whose Grant is held back
  prefetch_set(0, 0, 0, 8);
  l2_line_latency[(base + 64 * 16) >> 6] = 300;
  first = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * 16);
  first.pch = 8'h16;
  push(0, first);
  wait_cycles(30);
  prefetch_set(0, 0, 1, 8);
  joined = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * 16 + 32);
  joined.pch = 8'h17;
  push(0, joined);
  dir_wait_result(joined, "load that joins a miss");
  dir_quiet(0);
  prefetch_settle();
  l2_line_latency.delete((base + 64 * 16) >> 6);
  dir_require(joined.res_cycle > joined.issue_cycle + 4, "a load that joined an outstanding miss");

  // a miss whose next line is present, and one on the last line of the page
  prefetch_load(0, base + 64 * 24, 8'h18);
  prefetch_load(0, base + 64 * 23, 8'h19);
  prefetch_load(0, base + 4096 - 64, 8'h1a);

  // random lines of a small region, so that misses and hits mix
  for (int i = 0; i < 48; i++) prefetch_load(0, base + 8192 + 64 * rnd(24) + 8 * rnd(8), 8'(rnd(256)));

  prefetch_feed();
  seen = prefetch_compare("next line", expected_from, get_from);
  dir_require(seen >= 8, $sformatf("%0d next-line prefetches", seen));
  dir_require(prefetch_model.dropped_present > 0, "next-line targets to lines already held");
  prefetch_report();
endtask

// PAGES
// A stream stops at the end of a 4 KiB page and goes on in the next page
// with its stride, and it crosses 4 KiB boundaries inside 2 MiB and 1 GiB
// pages, in Sv39 and then in Sv48.
task automatic dir_pf_page();
  bit [63:0] va;
  for (int mode = 0; mode < 2; mode++) begin
    bit sv48 = mode == 1;
    bit [63:0] va1g = sv48 ? PREFETCH_VA1G_SV48 : PREFETCH_VA1G;
    bit [63:0] va2m = sv48 ? PREFETCH_VA2M_SV48 : PREFETCH_VA2M;
    if (sv48) begin
      dir_quiet(0);
      ctx_mode[0] = `LVL_SATP_SV48;
      ctx_asid[0] = ctx_asid[0] + 16'h40;
      ctx_root[0] = pt_new_table();
      wait_cycles(2);
    end

    // pairs of 4 KiB pages, adjacent in VA and not in PA
    va = PREFETCH_VA4K + (sv48 ? 64'h10_0000 : 0);
    for (int page = 0; page < 4; page++)
      prefetch_map(va + 4096 * page, PREFETCH_PA4K + 64'h40_0000 + (sv48 ? 64'h10_0000 : 0) + 64'(3 - page) * 64'h2000, 0);
    prefetch_set(0, 1, 0, 4);
    prefetch_case("4 KiB page end, stride 64", 0, va + 4096 - 64 * 12, 64, 24, 8'h21);
    prefetch_set(0, 1, 0, 6);
    prefetch_case("4 KiB page end, stride 8", 0, va + 4096 * 3 - 64 * 3 - 16, 8, 48, 8'h22);
    prefetch_set(0, 1, 0, 2);
    prefetch_case("4 KiB page start, stride -128", 0, va + 4096 * 3 + 128 * 5, -128, 12, 8'h28);

    // a 2 MiB page: 4 KiB boundaries inside, and its own end
    prefetch_map(va2m, PREFETCH_PA2M + 64'h100_0000 + (sv48 ? 64'h40_0000 : 0), 1);
    prefetch_set(0, 1, 0, 8);
    prefetch_case("2 MiB page, 4 KiB boundaries, stride 64", 0, va2m + 64'h3000 - 64 * 6, 64, 24, 8'h23);
    prefetch_set(0, 1, 0, 5);
    prefetch_case("2 MiB page, 4 KiB boundaries, stride 1,024", 0, va2m + 64'h6000 + 8, 1024, 16, 8'h24);
    prefetch_case("2 MiB page end, stride 192", 0, va2m + 64'h20_0000 - 192 * 14, 192, 13, 8'h25);

    // a 1 GiB page: 4 KiB and 2 MiB boundaries inside
    prefetch_map(va1g, PREFETCH_PA1G + (sv48 ? 64'h4000_0000 : 0), 2);
    prefetch_set(0, 1, 0, 15);
    prefetch_case("1 GiB page, 4 KiB boundaries, stride 512", 0, va1g + 64'h1_0000 - 512 * 3, 512, 16, 8'h26);
    prefetch_set(0, 1, 0, 3);
    prefetch_case("1 GiB page, 2 MiB boundary, stride -64", 0, va1g + 64'h20_0000 + 64 * 4, -64, 16, 8'h27);
  end
  prefetch_report();
endtask

// LARGE STRIDES
// Deltas of 9,216 and 6,144 bytes are 4 KiB or more, so they clear the
// confidence and request nothing, in a 2 MiB page where the page rule would
// not stop a wrong target. The same entry then learns a 1,024-byte stride,
// which shows that the stream would be seen.
task automatic dir_pf_large_stride();
  bit [63:0] va = PREFETCH_VA2M + 64'h80_0000;
  prefetch_map(va, PREFETCH_PA2M + 64'h80_0000, 1);
  prefetch_set(0, 1, 0, 4);
  prefetch_case("stride 9,216", 0, va + 64'h1000, 9216, 16, 8'h31, 0);
  prefetch_case("stride 6,144", 0, va + 64'h4_0000, 6144, 16, 8'h31, 0);
  prefetch_case("stride -9,216", 0, va + 64'h10_0000, -9216, 12, 8'h31, 0);
  prefetch_case("stride 1,024 after them", 0, va + 64'h18_0000, 1024, 12, 8'h31);
  prefetch_report();
endtask

// REPLAYS AND PAIRS
// Streams of one PC with an 8-byte stride miss, and their loads replay after
// the fill while younger loads of the PC have trained. Loads issue two a
// cycle, so both pipes often carry the PC in one cycle. In two streams some
// lines come late from the L2, so loads that joined a prefetch wait and
// replay as well. The loads run free, so the model takes them in the order
// of their first passes.
task automatic dir_pf_replay_train();
  int dists[4] = '{15, 8, 15, 8};
  int late[4] = '{0, 4, 3, 0};
  int expected_from;
  int get_from;
  int seen;
  int replayed = 0;
  int pairs = 0;
  prefetch_by_pass = 1;
  prefetch_ctrl_write(prefetch_byte(0, 1, 0, 15, 64'h0));
  expected_from = prefetch_model.expected.size();
  get_from = l2_get_log.size();
  for (int s = 0; s < 4; s++) begin
    bit [63:0] base = PREFETCH_BASE + 64'h20_0000 + 64'(s) * 64'h1_0000;
    int first = ld_issue_log.size();
    prefetch_set(0, 1, 0, dists[s]);
    if (late[s] > 0)
      for (int line = 20; line < 32; line += late[s]) l2_line_latency[(base + 64 * line) >> 6] = 120;
    for (int i = 0; i < 256; i++) begin
      lvl_uop u = dir_uop(0, `LVL_OP_LOAD, 8, base + 8 * i);
      u.pch = 8'h5a;
      u.ld_delay = 0;
      push(0, u);
    end
    dir_quiet(0);
    prefetch_settle();
    l2_line_latency.delete();

    // reach: loads that waited for a fill while younger loads issued, and pairs
    for (int i = first; i < ld_issue_log.size(); i++) begin
      lvl_uop u = ld_issue_log[i].uop;
      if (i + 1 < ld_issue_log.size() && ld_issue_log[i+1].cycle == ld_issue_log[i].cycle) pairs++;
      if (u.res_cycle > u.issue_cycle + 4 && i + 1 < ld_issue_log.size() &&
          ld_issue_log[i+1].cycle < u.res_cycle)
        replayed++;
    end
  end
  prefetch_feed();
  seen = prefetch_compare_ordered("replays and pairs", expected_from, get_from,
                                  (prefetch_model.expected.size() - expected_from) / 10);
  dir_require(replayed >= 64, $sformatf("%0d loads replayed after a fill with younger loads trained", replayed));
  dir_require(pairs >= 32, $sformatf("%0d cycles with two loads of the PC", pairs));
  dir_require(seen >= 60, $sformatf("%0d stride prefetches", seen));
  prefetch_report();
endtask

// MMIO EDGES
// Untranslated streams run up to MMIO region 0, which covers the upper half
// of every page of a 64 KiB block, and down to region 1, which covers the
// lower quarter of every page of another. Every target in a region is
// dropped, so the streams stop at the regions' edges. Region 0 then covers
// one word of each line of the upper halves, and a target line is dropped
// for that word.
task automatic dir_pf_mmio();
  bit [63:0] up = PREFETCH_BASE + 64'h30_0000;
  bit [63:0] down = PREFETCH_BASE + 64'h31_0000;
  mmio_base[0] = up + 64'h800;
  mmio_mask[0] = 64'hffff_ffff_ffff_0800;
  mmio_base[1] = down;
  mmio_mask[1] = 64'hffff_ffff_ffff_0c00;
  csr_write_reg(8'h10, mmio_base[0]);
  csr_write_reg(8'h18, mmio_mask[0]);
  csr_write_reg(8'h20, mmio_base[1]);
  csr_write_reg(8'h28, mmio_mask[1]);
  wait_cycles(2);
  prefetch_set(0, 1, 0, 4);
  prefetch_case("up to region 0, stride 64", 0, up + 64'h800 - 64 * 14, 64, 14, 8'h41);
  prefetch_set(0, 1, 0, 2);
  prefetch_case("up to region 0, stride 8", 0, up + 64'h1800 - 8 * 32, 8, 32, 8'h42);
  prefetch_set(0, 1, 0, 3);
  prefetch_case("down to region 1, stride -192", 0, down + 64'h2400 + 192 * 12, -192, 12, 8'h43);
  prefetch_set(0, 1, 0, 1);
  prefetch_case("down to region 1, stride -64", 0, down + 64'h3400 + 64 * 8, -64, 10, 8'h44);

  // one word of every line of the upper halves, so the targets' first bytes are not MMIO
  mmio_base[0] = up + 64'h808;
  mmio_mask[0] = 64'hffff_ffff_ffff_0838;
  csr_write_reg(8'h10, mmio_base[0]);
  csr_write_reg(8'h18, mmio_mask[0]);
  wait_cycles(2);
  prefetch_set(0, 1, 0, 5);
  prefetch_case("up to a word in each line, stride 128", 0, up + 64'h2800 - 128 * 10, 128, 10, 8'h45);
  dir_require(prefetch_model.dropped_mmio >= 6, $sformatf("%0d targets in MMIO space", prefetch_model.dropped_mmio));
  prefetch_report();
endtask

// REGION MOVED UNDER QUEUED PREFETCHES
// Two threads run 64-byte strides in their own pages, and region t is then
// moved over the eight lines ahead of thread t's stream, which only its
// prefetches read. Over the rounds the region write sweeps 24 cycles from the
// training of the first target in the region, so targets for those lines
// are in the queues or the miss pipe at the write. The L2 model flags every
// GETS to a line that is MMIO under the registers when it is sent, and the
// test counts such GETS too.
task automatic dir_pf_mmio_move();
  int near = 0;
  int sent_early = 0;
  int sent_late = 0;
  dir_need_threads(2);
  prefetch_ctrl_write(prefetch_byte(1, 1, 0, 8, prefetch_byte(0, 1, 0, 8, 64'h0)));
  for (int round = 0; round < 24; round++) begin
    bit [63:0] page[2];
    longint moved_at[2];
    longint trained_at = -1;
    int log_from = l2_get_log.size();
    int issue_from = ld_issue_log.size();
    for (int t = 0; t < 2; t++) begin
      page[t] = PREFETCH_BASE + 64'h40_0000 + 64'(round * 2 + t) * 64'h1000;
      mmio_base[t] = page[t] + 64 * 40;
      csr_write_reg(t == 0 ? 8'h10 : 8'h20, mmio_base[t]);
    end
    fork
      for (int i = 0; i < 40; i++) begin
        for (int t = 0; t < 2; t++) begin
          lvl_uop u = dir_uop(t, `LVL_OP_LOAD, 8, page[t] + 64 * i + 8);
          u.pch = 8'h61 + 8'(t);
          u.ld_delay = 0;
          push(t, u);
        end
        wait_cycles(8);
      end
      begin
        int waited = 0;
        while (trained_at < 0 && waited++ < 5000) begin
          @(posedge clk);
          for (int i = issue_from; i < ld_issue_log.size(); i++)
          if (ld_issue_log[i].tid == 0 && ld_issue_log[i].uop.va == page[0] + 64 * 32 + 8)
            trained_at = ld_issue_log[i].cycle;
        end
        wait_cycles(round % 24);
        for (int t = 0; t < 2; t++) begin
          mmio_mask[t] = 64'hffff_ffff_ffff_fe00;
          csr_write_reg(t == 0 ? 8'h18 : 8'h28, mmio_mask[t]);
          moved_at[t] = cycle;
        end
      end
    join
    // a target in the region trained shortly before the write, so it was queued or in the miss pipe
    begin
      bit close = 0;
      for (int i = issue_from; i < ld_issue_log.size(); i++)
      if (ld_issue_log[i].tid == 0 && ld_issue_log[i].uop.va >= page[0] + 64 * 32 &&
          ld_issue_log[i].cycle <= moved_at[0] && ld_issue_log[i].cycle + 12 >= moved_at[0])
        close = 1;
      if (close) near++;
    end
    dir_quiet(0);
    dir_quiet(1);
    prefetch_settle();
    for (int i = log_from; i < l2_get_log.size(); i++)
    for (int t = 0; t < 2; t++)
    if (in_region({l2_get_log[i].line, 6'b0}, mmio_base[t], mmio_mask[t])) begin
      if (l2_get_log[i].cycle >= moved_at[t] + 1) sent_late++;
      else sent_early++;
    end

    // give the lines back to memory for the next round
    for (int t = 0; t < 2; t++) begin
      mmio_mask[t] = 0;
      csr_write_reg(t == 0 ? 8'h18 : 8'h28, 0);
    end
    wait_cycles(2);
  end
  begin
    l2_get_t seen[$];
    prefetch_feed();
    prefetch_observed(0, seen);
    tb_info($sformatf("MMIO move: %0d prefetch GETS in all", seen.size()));
    dir_require(seen.size() > 0, "prefetch GETS of the streams");
  end
  tb_info($sformatf("MMIO move: %0d GETS to the lines before the move, %0d after, %0d rounds moved within 12 cycles of the first target's training",
                    sent_early, sent_late, near));
  if (sent_late > 0) tb_error($sformatf("%0d GETS to lines that were MMIO when they were sent", sent_late));
  dir_require(sent_early > 0, "prefetches into the lines before the region moved over them");
  dir_require(near >= 8, "region writes close behind the training of a target in the region");
  prefetch_report();
endtask

// CONTROL AND COUNTERS
// PF_CTRL_ADDR after reset and after writes, then a stream whose prefetch GETS
// and useful prefetches are counted by the testbench and read from the
// counters. Writes that change a thread's byte and a park of the thread
// clear its table mid-stream; a write that leaves the byte alone does not.
task automatic dir_pf_ctrl();
  bit [63:0] value;
  bit [63:0] gets0, useful0, gets1, useful1;
  bit [63:0] base = PREFETCH_BASE + 64'h50_0000;
  int expected_from;
  int get_from;
  int useful = 0;
  l2_get_t seen[$];
  dir_need_threads(2);

  csr_read_reg(PF_CTRL_ADDR, value);
  if (value[35:0] != prefetch_model.ctrl_value()[35:0])
    tb_error($sformatf("PF_CTRL after reset reads %h, expected %h", value[35:0], prefetch_model.ctrl_value()[35:0]));
  tb_info($sformatf("PF_CTRL after reset: %h, reserve %0d of %0d MSHRs", value[35:0], value[35:32],
                    MSHR_ENTRIES));
  csr_read_reg(PF_GETS_ADDR, gets0);
  csr_read_reg(PF_USEFUL_ADDR, useful0);
  if (gets0 != 0 || useful0 != 0)
    tb_error($sformatf("prefetch counters after reset read %0d and %0d", gets0, useful0));

  // fields: distance 0, reserve above the top, bits that read as zero, absent threads
  for (int i = 0; i < 24; i++) begin
    bit [63:0] write = rnd64();
    if (i % 4 == 0) write[7:4] = 0;
    if (i % 3 == 0) write[35:32] = 4'd15;
    if (i % 5 == 0) write[35:32] = 4'(MSHR_ENTRIES - 1);
    prefetch_ctrl_write(write);
    csr_read_reg(PF_CTRL_ADDR, value);
    if (value[35:0] != prefetch_model.ctrl_value()[35:0])
      tb_error($sformatf("PF_CTRL written %h reads %h, expected %h", write[35:0], value[35:0],
                         prefetch_model.ctrl_value()[35:0]));
  end
  prefetch_ctrl_write(prefetch_byte(0, 1, 0, 2, 64'(MSHR_ENTRIES / 4) << 32));

  // counters over a stream that stays in one page
  expected_from = prefetch_model.expected.size();
  get_from = l2_get_log.size();
  csr_read_reg(PF_GETS_ADDR, gets0);
  csr_read_reg(PF_USEFUL_ADDR, useful0);
  prefetch_stream(0, base, 64, 20, 8'h71);
  // both pipes on one prefetched line in one cycle count once
  begin
    lvl_uop a = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * 20);
    lvl_uop b = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * 20);
    a.pch = 8'h72;
    b.pch = 8'h72;
    a.ld_delay = 0;
    b.ld_delay = 0;
    push(0, a);
    push(0, b);
    dir_quiet(0);
    prefetch_settle();
    if (a.issue_cycle == b.issue_cycle) tb_info("two loads of one prefetched line in one cycle");
  end
  prefetch_feed();
  void'(prefetch_compare("counted stream", expected_from, get_from));
  prefetch_observed(get_from, seen);
  foreach (seen[i])
  for (int k = 0; k < ld_issue_log.size(); k++) begin
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    translate(0, ld_issue_log[k].uop.va, 0, exc, cause, pa);
    if (ld_issue_log[k].cycle > seen[i].cycle && pa[`LVL_PA_W-1:6] == seen[i].line) begin
      useful++;
      break;
    end
  end
  csr_read_reg(PF_GETS_ADDR, gets1);
  csr_read_reg(PF_USEFUL_ADDR, useful1);
  tb_info($sformatf("PERF_PF_GETS %0d, PERF_PF_USEFUL %0d; testbench counts %0d and %0d",
                    gets1 - gets0, useful1 - useful0, seen.size(), useful));
  if (gets1 - gets0 != seen.size())
    tb_error($sformatf("PERF_PF_GETS counted %0d, the testbench saw %0d prefetch GETS", gets1 - gets0,
                       seen.size()));
  if (useful1 - useful0 != useful)
    tb_error($sformatf("PERF_PF_USEFUL counted %0d, the testbench counts %0d useful prefetches",
                       useful1 - useful0, useful));
  dir_require(useful > 0, "useful prefetches");

  // a write that leaves thread 0's byte alone keeps its table
  expected_from = prefetch_model.expected.size();
  get_from = l2_get_log.size();
  prefetch_stream(0, base + 64'h1000, 64, 6, 8'h73);
  prefetch_set(1, 1, 1, 3);
  prefetch_ctrl_write(prefetch_ctrl_now());
  prefetch_stream(0, base + 64'h1000 + 64 * 6, 64, 6, 8'h73);
  // a changed byte clears it
  prefetch_set(0, 1, 0, 3);
  prefetch_stream(0, base + 64'h1000 + 64 * 12, 64, 6, 8'h73);
  // a park clears it
  park_req[0] = 1;
  while (!parked[0]) @(posedge clk);
  prefetch_feed();
  prefetch_model.clear_thread(0);
  wait_cycles(20);
  park_req[0] = 0;
  while (parked[0] || !m_disp_ready[0]) @(posedge clk);
  prefetch_stream(0, base + 64'h1000 + 64 * 18, 64, 8, 8'h73);
  prefetch_feed();
  void'(prefetch_compare("stream over writes and a park", expected_from, get_from));
  prefetch_report();
endtask

// QUEUE CLEARS
// Threads 0 and 1 run stride streams of 16 lines through cold pages at
// distance 15, so every request is for a line that no load reads and shows
// as a prefetch GETS, while threads 2 and 3 drain stores into resident lines and
// keep the miss pipe busy, so the queues fill. Threads 0 and 1 stop, and
// then thread 0's byte changes, thread 0 parks or an MMIO register is
// written, swept over the cycles after the last load. Thread 0's lines are
// brought in before a park round, because the park waits for its last load.
//
// The queue model finds each target's training pass at the ports, the
// load's first pass that returns its result or leaves it waiting for a fill,
// and takes the target three cycles after that pass ends, so an MMIO
// register write in cycle w removes the targets of passes that ended by
// w-3. A register write returns in the cycle after its handshake, so w is
// one less than the cycle the test reads then. The model lets one head
// leave in round-robin order in each cycle in which the miss pipe is seen
// as free. It is taken as busy while thread 2 or 3 has a committed store
// that is not yet visible, in a cycle in which a store becomes visible, and
// in the LS1 cycle of a load pass that replays. A prefetch that the miss
// pipe took before a PF_CTRL write or a park is not cancelled, so its GETS
// may follow within PF_CLEAR_GRACE cycles.
localparam int PF_CLEAR_GRACE = 4;
localparam bit [63:0] PF_CLEAR_COLD = PREFETCH_BASE + 64'h60_0000;
localparam bit [63:0] PF_CLEAR_HOT = PREFETCH_BASE + 64'h5e_0000;

bit [`LVL_LINE_W-1:0] pfq_lines[`LVL_MAX_THREADS][$];
int pfq_turn = 0;
longint pfq_at = -1;  // last cycle the queue model has stepped
longint pfq_made[`LVL_MAX_THREADS][bit [`LVL_LINE_W-1:0]];  // targets by line, with their cycle
longint pfq_made_end[`LVL_MAX_THREADS][bit [`LVL_LINE_W-1:0]];  // the same, with the end of the training pass
bit pfq_busy[longint];  // cycles in which the miss pipe is seen as busy
bit pfq_on = 0;

// targets whose training pass is not yet known, and their loads
typedef struct {
  pf_target_t target;
  int pipe;
  bit [`LVL_ROB_W-1:0] rob;
  bit [`LVL_LINE_W-1:0] load_line;
} pfq_wait_t;
pfq_wait_t pfq_waiting[$];
bit [`LVL_ROB_W-1:0] pfq_rob_of[longint];  // by issue cycle and pipe
bit [`LVL_LINE_W-1:0] pfq_line_of[longint];
int pfq_passes[int][$];  // pass log indices by thread and ROB ID
int pfq_pass_next = 0;

always @(posedge clk) if (!rst && pfq_on) begin
  if (m_vis_valid != 0 || T > 3 && (!model.fifo_empty(2) || !model.fifo_empty(3))) pfq_busy[cycle] = 1;
  // a load that misses uses the miss pipe in LS1, the cycle after it entered
  for (int p = 0; p < 2; p++) if (m_replay_valid[p]) pfq_busy[cycle - 3] = 1;
end

function automatic void pfq_take(pf_target_t target);
  bit held = 0;
  for (int i = 0; i < pfq_lines[target.tid].size(); i++) if (pfq_lines[target.tid][i] == target.line) held = 1;
  if (!held && pfq_lines[target.tid].size() < 4) pfq_lines[target.tid].push_back(target.line);
endfunction

// End of the training pass of a waiting target: 1 with the cycle, 0 while
// unknown, -1 when the load raised an exception and trains nowhere.
function automatic int pfq_pass_end(pfq_wait_t waiting, output longint end_at);
  /*verilator no_inline_task*/
  int key = waiting.target.tid * 256 + int'(waiting.rob);
  while (pfq_pass_next < ld_pass_log.size()) begin
    ld_pass_t pass = ld_pass_log[pfq_pass_next];
    pfq_passes[pass.tid*256+int'(pass.rob)].push_back(pfq_pass_next++);
  end
  if (!pfq_passes.exists(key)) return 0;
  foreach (pfq_passes[key][i]) begin
    ld_pass_t pass = ld_pass_log[pfq_passes[key][i]];
    if (pass.cycle < waiting.target.cycle) continue;
    if (pass.cycle == waiting.target.cycle && pass.pipe != waiting.pipe) continue;
    case (pass.outcome)
      PASS_OPEN: return 0;
      PASS_EXCEPTION: return -1;
      PASS_RESULT: begin
        end_at = pass.cycle + 4;
        return 1;
      end
      default:
        if (!l2_fill_at.exists(waiting.load_line) || l2_fill_at[waiting.load_line] > pass.cycle) begin
          end_at = pass.cycle + 4;
          return 1;
        end
    endcase
  end
  return 0;
endfunction

// Targets whose training pass ended by at-3 enter their queues.
function automatic void pfq_enter(longint at);
  /*verilator no_inline_task*/
  pfq_wait_t still[$];
  foreach (pfq_waiting[i]) begin
    longint end_at;
    int known = pfq_pass_end(pfq_waiting[i], end_at);
    pf_target_t target = pfq_waiting[i].target;
    if (known < 0) continue;
    if (known == 0 || end_at + 3 > at) begin
      still.push_back(pfq_waiting[i]);
      continue;
    end
    if (!pfq_made_end[target.tid].exists(target.line)) pfq_made_end[target.tid][target.line] = end_at;
    pfq_take(target);
  end
  pfq_waiting = still;
endfunction

function automatic void pfq_step(longint upto);
  while (pfq_at < upto) begin
    pfq_at++;
    if (!pfq_busy.exists(pfq_at))
      for (int k = 0; k < T; k++) begin
        int t = (pfq_turn + k) % T;
        if (pfq_lines[t].size() > 0) begin
          void'(pfq_lines[t].pop_front());
          pfq_turn = (t + 1) % T;
          break;
        end
      end
    pfq_enter(pfq_at);
  end
endfunction

function automatic void pfq_wait(pf_record_t rec, pf_target_t target);
  longint key = rec.cycle * 2 + rec.pipe;
  if (!pfq_made[target.tid].exists(target.line)) pfq_made[target.tid][target.line] = target.cycle;
  pfq_waiting.push_back('{target: target, pipe: rec.pipe, rob: pfq_rob_of[key], load_line: pfq_line_of[key]});
endfunction

// The records of one cycle, with the pair and one-target rules of the prefetch model.
function automatic void pfq_cycle(pf_record_t recs[$]);
  /*verilator no_inline_task*/
  pf_record_t by_pipe[`LVL_MAX_THREADS][2];
  bit has[`LVL_MAX_THREADS][2];
  for (int t = 0; t < `LVL_MAX_THREADS; t++) has[t] = '{0, 0};
  foreach (recs[i]) begin
    by_pipe[recs[i].tid][recs[i].pipe] = recs[i];
    has[recs[i].tid][recs[i].pipe] = 1;
  end
  for (int t = 0; t < T; t++) begin
    bit taken = 0;
    if (has[t][0] && has[t][1] && by_pipe[t][0].pch[2:0] == by_pipe[t][1].pch[2:0]) has[t][1] = 0;
    for (int p = 0; p < 2; p++) begin
      pf_target_t target;
      if (!has[t][p] || taken) continue;
      if (!prefetch_model.target_of(by_pipe[t][p], target)) continue;
      taken = 1;
      pfq_wait(by_pipe[t][p], target);
    end
  end
endfunction

// Every load taken since the last call, each hitting or missing on its first pass.
function automatic void pfq_feed();
  /*verilator no_inline_task*/
  pf_record_t recs[$];
  longint at = -1;
  while (prefetch_issue_next < ld_issue_log.size()) begin
    ld_issue_t issue = ld_issue_log[prefetch_issue_next++];
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    pf_record_t rec;
    if (issue.cycle != at && recs.size() > 0) begin
      pfq_cycle(recs);
      recs.delete();
    end
    if (issue.cycle != at) pfq_step(issue.cycle - 1);
    at = issue.cycle;
    if (issue.uop.op != `LVL_OP_LOAD) continue;
    translate(issue.tid, issue.uop.va, 0, exc, cause, pa);
    if (exc) continue;
    if (!prefetch_demand_at.exists(pa[`LVL_PA_W-1:6])) prefetch_demand_at[pa[`LVL_PA_W-1:6]] = issue.cycle;
    pfq_rob_of[issue.cycle*2+issue.pipe] = issue.uop.rob;
    pfq_line_of[issue.cycle*2+issue.pipe] = pa[`LVL_PA_W-1:6];
    rec.cycle = issue.cycle;
    rec.pipe = issue.pipe;
    rec.tid = issue.tid;
    rec.pch = issue.uop.pch;
    rec.va = issue.uop.va;
    rec.page_bits = 12;
    rec.page_pa = pa & ~`LVL_PA_W'(12'hfff);
    rec.alloc = 0;
    recs.push_back(rec);
  end
  if (recs.size() > 0) begin
    pfq_cycle(recs);
    pfq_step(at);
  end
endfunction

// A PF_CTRL write or a park also clears the stride table, so the thread's
// waiting targets go with its queue.
function automatic void pfq_clear(int tid, bit waiting_too);
  pfq_wait_t still[$];
  pfq_lines[tid].delete();
  if (waiting_too) begin
    foreach (pfq_waiting[i]) if (pfq_waiting[i].target.tid != tid) still.push_back(pfq_waiting[i]);
    pfq_waiting = still;
  end
endfunction

function automatic int pfq_waiting_count(int tid);
  int count = 0;
  foreach (pfq_waiting[i]) if (pfq_waiting[i].target.tid == tid) count++;
  return count;
endfunction

task automatic dir_pf_clear_queue();
  string kinds[3] = '{"PF_CTRL write of thread 0's byte", "park of thread 0", "MMIO register write"};
  int rounds = 18;
  int kept_queued = 0, kept_sent = 0;
  int late = 0;
  dir_need_threads(4);
  pfq_on = 1;

  // owned lines of threads 2 and 3
  for (int t = 2; t < 4; t++)
    for (int i = 0; i < 32; i++)
      push(t, dir_uop(t, `LVL_OP_STORE, 8, PF_CLEAR_HOT + 64'(t - 2) * 64'h1000 + 64 * i, 64'(i)));
  dir_quiet_all();
  prefetch_settle();
  prefetch_set(0, 1, 0, 15);
  prefetch_set(1, 1, 0, 15);

  for (int round = 0; round < rounds; round++) begin
    int kind = round % 3;
    int lag = round / 3;
    int get_from;
    longint last_at = -1, cleared_at;  // the cycle after the write's handshake
    int queued[`LVL_MAX_THREADS];
    bit [`LVL_LINE_W-1:0] kept_lines[$];
    bit [`LVL_LINE_W-1:0] sent_before[bit [`LVL_LINE_W-1:0]];
    int stale = 0, sent_kept = 0;

    // a park waits for the thread's last load, so thread 0's loads hit in these rounds
    if (kind == 1) begin
      bit [63:0] value = prefetch_byte(0, 0, 0, 15, prefetch_ctrl_now());
      pfq_feed();
      csr_write_reg(PF_CTRL_ADDR, value);
      prefetch_model.write_ctrl(value);
      for (int i = 0; i < 16; i++) begin
        lvl_uop u = dir_uop(0, `LVL_OP_LOAD, 8, PF_CLEAR_COLD + 64'(round * 2) * 64'h1000 + 64 * i);
        u.pch = 8'h50;
        push(0, u);
      end
      dir_quiet(0);
      prefetch_settle();
      pfq_feed();
      value = prefetch_byte(0, 1, 0, 15, prefetch_ctrl_now());
      csr_write_reg(PF_CTRL_ADDR, value);
      prefetch_model.write_ctrl(value);
    end
    pfq_feed();
    pfq_step(cycle);
    for (int t = 0; t < T; t++) begin
      pfq_lines[t].delete();
      pfq_made[t].delete();
      pfq_made_end[t].delete();
    end
    pfq_waiting.delete();
    get_from = l2_get_log.size();

    // the streams and the stores
    // Even and odd loads of a stream train separate entries with a stride of
    // two lines. With one PC, a pair on both pipes would drop its pipe 1
    // record and break the stride.
    for (int i = 0; i < 96; i++)
      for (int t = 0; t < 4; t++) begin
        lvl_uop u;
        if (t < 2 && i >= 16) continue;
        if (t < 2) begin
          u = dir_uop(t, `LVL_OP_LOAD, 8, PF_CLEAR_COLD + 64'(round * 2 + t) * 64'h1000 + 64 * i + 8);
          u.pch = 8'h50 + 8'(t) + 8'(2 * (i % 2));
          u.ld_delay = 0;
        end else begin
          u = dir_uop(t, `LVL_OP_STORE, 8, PF_CLEAR_HOT + 64'(t - 2) * 64'h1000 + 64 * (i % 32) + 8 * (i / 32),
                      64'(round * 1000 + i));
        end
        push(t, u);
      end

    // wait for the last load of threads 0 and 1, then clear
    while (last_at < 0) begin
      int seen = 0;
      @(posedge clk);
      foreach (ld_issue_log[i])
      if (ld_issue_log[i].tid < 2 && ld_issue_log[i].uop.va[11:0] == 12'(64 * 15 + 8) &&
          ld_issue_log[i].uop.va[63:12] == (PF_CLEAR_COLD[63:12] + 52'(round * 2 + ld_issue_log[i].tid)))
        seen++;
      if (seen == 2) last_at = cycle;
    end
    wait_cycles(lag);
    case (kind)
      0: begin
        bit [63:0] value = prefetch_ctrl_now();
        value = prefetch_byte(0, 1, 0, value[7:4] == 15 ? 14 : 15, value);
        csr_write_reg(PF_CTRL_ADDR, value);
        cleared_at = cycle;
        pfq_feed();
        pfq_step(cleared_at);
        prefetch_model.write_ctrl(value);
      end
      1: begin
        park_req[0] = 1;
        while (!parked[0]) @(posedge clk);
        cleared_at = cycle;
        pfq_feed();
        pfq_step(cleared_at);
        prefetch_model.clear_thread(0);
      end
      default: begin
        // region 1 stays disabled, and its base is rewritten or changed
        if (lag % 2) mmio_base[1] = PREFETCH_BASE + 64'h70_0000 + 64'(lag) * 64'h1000;
        csr_write_reg(8'h20, mmio_base[1]);
        cleared_at = cycle;
        pfq_feed();
        pfq_step(cleared_at - 1);
      end
    endcase
    // an MMIO write leaves the targets of later passes, which are queued after it
    for (int t = 0; t < T; t++) queued[t] = pfq_lines[t].size() + (kind == 2 ? 0 : pfq_waiting_count(t));
    if (kind == 0) begin
      for (int i = 0; i < pfq_lines[1].size(); i++) kept_lines.push_back(pfq_lines[1][i]);
      foreach (pfq_waiting[i]) if (pfq_waiting[i].target.tid == 1) kept_lines.push_back(pfq_waiting[i].target.line);
    end
    pfq_clear(0, kind != 2);
    if (kind == 2) for (int t = 1; t < T; t++) pfq_clear(t, 0);
    if (kind == 1) begin
      wait_cycles(20);
      park_req[0] = 0;
      while (parked[0] || !m_disp_ready[0]) @(posedge clk);
    end

    for (int t = 0; t < 4; t++) dir_quiet(t);
    prefetch_settle();
    pfq_feed();

    // no request of a cleared queue reaches the L2 afterwards
    for (int i = get_from; i < l2_get_log.size(); i++) begin
      l2_get_t get = l2_get_log[i];
      bit cleared_line = kind != 2 && pfq_made[0].exists(get.line) && pfq_made[0][get.line] <= cleared_at;
      int grace = kind == 2 ? 1 : PF_CLEAR_GRACE;
      int owner = pfq_made[0].exists(get.line) ? 0 : 1;
      longint made_at = pfq_made[owner].exists(get.line) ? pfq_made[owner][get.line] : -1;
      for (int t = 0; t < 2; t++)
        if (kind == 2 && pfq_made_end[t].exists(get.line) && pfq_made_end[t][get.line] <= cleared_at - 4) begin
          cleared_line = 1;
          owner = t;
          made_at = pfq_made_end[t][get.line];
        end
      if (!prefetch_is_prefetch(get)) continue;
      if (get.cycle <= cleared_at) sent_before[get.line] = 1;
      else if (cleared_line && get.cycle > cleared_at + grace) begin
        if (stale == 0)
          tb_error($sformatf("clear_queue round %0d (%s at %0d): prefetch GETS of %h at %0d, thread %0d's target %s %0d, removed by the clear (the first stale GETS of the round)",
                             round, kinds[kind], cleared_at, {get.line, 6'b0}, get.cycle, owner,
                             kind == 2 ? "of a training pass that ended at" : "of a load issued at", made_at));
        stale++;
      end
      if (kind == 0 && get.cycle > cleared_at + PF_CLEAR_GRACE)
        foreach (kept_lines[k]) if (kept_lines[k] == get.line) sent_kept++;
    end
    late += stale;
    kept_queued += kept_lines.size();
    kept_sent += sent_kept;
    tb_info($sformatf("clear_queue round %0d: %s%s %0d cycles after the last load, at %0d; queued by the model: thread 0 %0d, thread 1 %0d, thread 2 %0d, thread 3 %0d; %0d stale GETS%s",
                      round, kinds[kind], kind == 2 ? (lag % 2 ? " (MMIO1_BASE changed)" : " (MMIO1_BASE rewritten)") : "",
                      lag, cleared_at, queued[0], queued[1], queued[2], queued[3], stale,
                      kind == 0 ? $sformatf(", %0d of thread 1's queued lines sent after it", sent_kept) : ""));
    if (kind != 2 && queued[0] == 0 || kind == 2 && queued[0] + queued[1] == 0)
      tb_error($sformatf("dir: the case was never reached: clear_queue round %0d, nothing queued for %s at the %s",
                         round, kind == 2 ? "threads 0 and 1" : "thread 0", kinds[kind]));

  end
  tb_info($sformatf("clear_queue: %0d rounds, %0d stale prefetch GETS, %0d of thread 1's %0d lines queued at thread 0's PF_CTRL writes sent after them",
                    rounds, late, kept_sent, kept_queued));
  if (kept_queued > 0 && kept_sent == 0)
    tb_error("clear_queue: no line that thread 1 had queued at a write of thread 0's byte was sent after the write");
  dir_require(kept_queued > 0, "lines of thread 1 queued at a write of thread 0's byte");
endtask

// SELECTOR
task automatic prefetch_run(string name);
  /*verilator no_inline_task*/
  prefetch_begin();
  case (name)
    "dir_pf_stride", "dir_pf_large_stride": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      wait_reset_done();
      if (name == "dir_pf_stride") dir_pf_stride();
      else dir_pf_large_stride();
    end
    "dir_pf_page": begin
      set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
      wait_reset_done();
      dir_pf_page();
    end
    "dir_pf_next_line": begin
      wait_reset_done();
      dir_pf_next_line();
    end
    "dir_pf_replay_train": begin
      cfg_issue_delay_max = 0;
      cfg_disp_hold_pct = 0;
      cfg_commit_hold_pct = 0;
      cfg_group_random = 0;
      cfg_window = 24;
      cfg_req_credits = 32;
      cfg_ack_credits = 32;
      cfg_credit_delay_max = 0;
      wait_reset_done();
      dir_pf_replay_train();
    end
    "dir_pf_mmio": begin
      wait_reset_done();
      dir_pf_mmio();
    end
    "dir_pf_mmio_move": begin
      cfg_issue_delay_max = 0;
      cfg_disp_hold_pct = 0;
      cfg_req_credits = 32;
      cfg_ack_credits = 32;
      wait_reset_done();
      dir_pf_mmio_move();
    end
    "dir_pf_ctrl": begin
      wait_reset_done();
      dir_pf_ctrl();
    end
    "dir_pf_clear_queue": begin
      cfg_issue_delay_max = 0;
      cfg_disp_hold_pct = 0;
      cfg_commit_hold_pct = 0;
      cfg_group_random = 0;
      cfg_l2_latency = 12;
      cfg_req_credits = 32;
      cfg_ack_credits = 32;
      cfg_credit_delay_max = 0;
      wait_reset_done();
      dir_pf_clear_queue();
    end
    default: $fatal(1, "unknown test %s", name);
  endcase
  ld_issue_logging = 0;
  l2_get_logging = 0;
endtask
