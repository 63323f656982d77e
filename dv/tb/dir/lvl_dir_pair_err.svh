// Directed tests of misaligned loads whose parts miss while a Grant of one part's line fails.

// ADDRESS MAP
localparam bit [63:0] PAIR_BASE = 64'h118000;  // Bare lines of the pairs, two per round
localparam bit [63:0] PAIR_VA = 64'h2100_0000;  // Sv39 pages of the page-crossing pairs
localparam bit [63:0] PAIR_PA = 64'h0014_0000;  // their frames

// HELPERS
// The value the load must return, from the reference model's memory.
function automatic bit [63:0] pair_expected(bit [63:0] pa0, bit [63:0] pa1, int nbytes);
  bit [63:0] value = 0;
  int first = 8 - pa0[2:0];
  for (int b = 0; b < nbytes; b++)
  value[8*b+:8] = model.value_now(b < first ? pa0 + 64'(b) : pa1 + 64'(b - first));
  return sign_extend(value, nbytes, 0);
endfunction

// First GETS of the line after the given cycle, or -1.
function automatic longint pair_gets_at(bit [63:0] pa, longint after);
  foreach (l2_get_log[i])
  if (l2_get_log[i].line == line_of(pa) && l2_get_log[i].cycle > after &&
      l2_get_log[i].op == `LVL_L2REQ_GETS)
    return l2_get_log[i].cycle;
  return -1;
endfunction

function automatic int pair_gets_count(bit [63:0] pa, longint after, longint last);
  int count = 0;
  foreach (l2_get_log[i])
  if (l2_get_log[i].line == line_of(pa) && l2_get_log[i].cycle > after && l2_get_log[i].cycle <= last)
    count++;
  return count;
endfunction

// First beat of the line's last Grant after the given cycle, failed or clean, or -1.
function automatic longint pair_grant_at(bit [63:0] pa, bit failed, longint after);
  if (failed) return grant_err_at.exists(line_of(pa)) && grant_err_at[line_of(pa)] > after ?
      grant_err_at[line_of(pa)] : -1;
  return l2_fill_at.exists(line_of(pa)) && l2_fill_at[line_of(pa)] - 3 > after ? l2_fill_at[line_of(pa)] - 3 : -1;
endfunction

task automatic pair_wait_error(bit [63:0] pa, longint after, int timeout, output longint at);
  at = -1;
  for (int waited = 0; waited < timeout && at < 0; waited++) begin
    @(posedge clk);
    #1;
    at = pair_grant_at(pa, 1, after);
  end
endtask

// Every miss granted, so that an error meant for a line's first Grant is used by it.
task automatic pair_settle(string what);
  int waited = 0;
  while (l2_gets_open != 0 && waited++ < 2000) @(posedge clk);
  if (l2_gets_open != 0) tb_error($sformatf("%s: %0d misses not granted after 2000 cycles", what, l2_gets_open));
endtask

// Result of a pair whose Grants failed as given. With both failed tval is part 0's VA.
task automatic pair_check(lvl_uop u, bit [63:0] pa0, bit [63:0] pa1, bit fail0, bit fail1, string what);
  bit [63:0] va1 = part1_va(u.va);
  int nbytes = u.bytes();
  if (!fail0 && !fail1) begin
    if (u.res_exc)
      tb_error($sformatf("%s: load of %h faulted with cause %0d tval %h after clean Grants", what, u.va,
                         u.res_cause, u.res_tval));
    else if (u.res_data != pair_expected(pa0, pa1, nbytes))
      tb_error($sformatf("%s: load of %h returned %h, the reference model holds %h", what, u.va, u.res_data,
                         pair_expected(pa0, pa1, nbytes)));
  end else begin
    bit [63:0] tval = fail0 ? u.va : va1;
    if (!u.res_exc || u.res_cause != `LVL_EXC_LD_ACCESS || u.res_tval != tval)
      tb_error($sformatf("%s: load of %h exception %0d cause %0d tval %h data %h, expected cause %0d tval %h",
                         what, u.va, u.res_exc, u.res_cause, u.res_tval, u.res_data, `LVL_EXC_LD_ACCESS, tval));
  end
endtask

// The same load again, answered cleanly, returns the model's value.
task automatic pair_reload(int tid, bit [63:0] va, int nbytes, bit [63:0] pa0, bit [63:0] pa1, string what);
  lvl_uop u = dir_uop(tid, `LVL_OP_LOAD, nbytes, va);
  push(tid, u);
  dir_wait_result(u, $sformatf("%s: reload of %h", what, va));
  dir_quiet(tid);
  pair_check(u, pa0, pa1, 0, 0, $sformatf("%s reload", what));
endtask

function automatic void pair_setup();
  dir_need_threads(1);
  cfg_keep_retired = 1;
  cfg_issue_delay_max = 0;
  cfg_flush_per_mille = 0;
  cfg_l2_jitter = 0;
  l2_get_logging = 1;
endfunction

// BOTH PARTS MISS
// Both lines are absent, so both parts miss in one pass and a GETS leaves for each line. Each
// line has its own Grant latency, and the first Grant of a failing line carries the error, while
// later ones are clean. The round counts as the case when both GETS left before the first Grant.
// In a joined round an older load of part 0's line misses first, so part 0 finds its miss
// outstanding, and that load must return its data.
task automatic pair_both_miss(int round, int nbytes, int offset, int latency0, int latency1, bit fail0,
                              bit fail1, output bit reached, input bit joined = 0);
  bit [63:0] line0 = PAIR_BASE + 64'(round) * 64'h1000 + 64'(round % 32) * 64'h80;
  bit [63:0] line1 = line0 + 64'h40;
  bit [63:0] va = line0 + 64'(offset);
  string what = $sformatf("round %0d (%0d bytes at %h, part 0 %s%s after %0d, part 1 %s after %0d)", round,
                          nbytes, va, joined ? "joins an older load, " : "", fail0 ? "fails" : "clean",
                          latency0, fail1 ? "fails" : "clean", latency1);
  longint start = cycle;
  longint gets0, gets1, grant0, grant1, first_grant;
  lvl_uop older, u;

  l2_line_latency[line_of(line0)] = latency0;
  l2_line_latency[line_of(line1)] = latency1;
  if (fail0) l2_grant_error_next[line_of(line0)] = 1;
  if (fail1) l2_grant_error_next[line_of(line1)] = 1;
  if (joined) begin
    older = dir_uop(0, `LVL_OP_LOAD, 8, line0 + 64'h8);
    push(0, older);
  end
  u = dir_uop(0, `LVL_OP_LOAD, nbytes, va);
  push(0, u);
  dir_wait_result(u, what);

  gets0 = pair_gets_at(line0, start);
  gets1 = pair_gets_at(line1, start);
  grant0 = pair_grant_at(line0, fail0, start);
  grant1 = pair_grant_at(line1, fail1, start);
  first_grant = grant0 < 0 ? grant1 : grant1 < 0 ? grant0 : grant0 < grant1 ? grant0 : grant1;
  reached = gets0 >= 0 && gets1 >= 0 && first_grant >= 0 && gets0 < first_grant && gets1 < first_grant;
  tb_info($sformatf("%s: GETS in cycles %0d and %0d, Grants in %0d and %0d, result in %0d%s, GETS of each line %0d and %0d",
                    what, gets0, gets1, grant0, grant1, u.res_cycle,
                    u.res_exc ? $sformatf(" cause %0d tval %h", u.res_cause, u.res_tval) : " with data",
                    pair_gets_count(line0, start, u.res_cycle), pair_gets_count(line1, start, u.res_cycle)));
  pair_check(u, line0 + 64'(offset), line1, fail0, fail1, what);
  dir_quiet(0);
  if (joined) begin
    if (older.res_exc || older.res_data != err_word(line0 + 64'h8))
      tb_error($sformatf("%s: older load of %h exception %0d cause %0d data %h, the reference model holds %h",
                         what, older.va, older.res_exc, older.res_cause, older.res_data, err_word(line0 + 64'h8)));
    if (older.issue_cycle > u.issue_cycle) reached = 0;
  end
  pair_settle(what);
  l2_grant_error_next.delete(line_of(line0));
  l2_grant_error_next.delete(line_of(line1));

  if (fail0 || fail1) pair_reload(0, va, nbytes, line0 + 64'(offset), line1, what);
  l2_line_latency.delete(line_of(line0));
  l2_line_latency.delete(line_of(line1));
endtask

// ONE PART WAITS FOR A STORE
// Part W's line is resident and exclusive, and an older byte store of the thread to part W's
// first byte has its address executed and its data held back, so part W must wait for the
// store-data write. The other part's line is absent and its first Grant fails, unless the round
// is a control. The store data is released 10 cycles after that Grant, or after 300 cycles if
// none has come by then. The round counts as the case when the load was issued before the
// Grant, which came while the data was still held.
task automatic pair_store_wait(int round, int waiting, bit fail, output bit reached);
  bit [63:0] line0 = PAIR_BASE + 64'h8_0000 + 64'(round) * 64'h1000 + 64'(round % 32) * 64'h80;
  bit [63:0] line1 = line0 + 64'h40;
  bit [63:0] va = line0 + 64'h3F;
  bit [63:0] missing = waiting == 0 ? line1 : line0;
  bit [63:0] target = waiting == 0 ? va : line1;
  string what = $sformatf("store round %0d (part %0d waits for a store, part %0d %s)", round, waiting,
                          1 - waiting, fail ? "fails" : "clean");
  longint start, grant, released;
  lvl_uop store, u;
  int saved = cfg_exclusive_pct;

  // the store's line resident and exclusive
  cfg_exclusive_pct = 100;
  u = dir_uop(0, `LVL_OP_LOAD, 8, waiting == 0 ? line0 : line1 + 64'h8);
  push(0, u);
  dir_quiet(0);
  cfg_exclusive_pct = saved;

  start = cycle;
  l2_line_latency[line_of(missing)] = 20;
  if (fail) l2_grant_error_next[line_of(missing)] = 1;
  store = dir_uop(0, `LVL_OP_STORE, 1, target, 64'h0360 + 64'(round));
  store.sta_delay = 0;
  store.std_hold = 1;
  u = dir_uop(0, `LVL_OP_LOAD, 2, va);
  u.ld_delay = 8;
  push(0, store);
  push(0, u);

  if (fail) pair_wait_error(missing, start, 300, grant);
  else begin
    grant = -1;
    for (int waited = 0; waited < 300 && grant < 0; waited++) begin
      @(posedge clk);
      #1;
      grant = pair_grant_at(missing, 0, start);
    end
  end
  wait_cycles(10);
  released = cycle;
  store.std_hold = 0;
  reached = grant >= 0 && u.ld_issued && u.issue_cycle < grant;
  dir_wait_result(u, what);
  tb_info($sformatf("%s: load issued in cycle %0d, GETS in %0d, Grant in %0d, data released in %0d, result in %0d%s",
                    what, u.issue_cycle, pair_gets_at(missing, start), grant, released, u.res_cycle,
                    u.res_exc ? $sformatf(" cause %0d tval %h", u.res_cause, u.res_tval) : " with data"));
  dir_quiet(0);
  pair_check(u, va, line1, fail && waiting == 1, fail && waiting == 0, what);
  pair_settle(what);
  l2_grant_error_next.delete(line_of(missing));

  if (fail) pair_reload(0, va, 2, va, line1, what);
  l2_line_latency.delete(line_of(missing));
endtask

// ONE PART WAITS FOR A WALK
// Under Sv39 a 2-byte load at page offset 0xFFF has part 0 in page P and part 1 in page Q, the
// next page. Part W's page has no translation in the DTLB, and its walk takes 300 cycles, while
// the other page was translated before. Part W's line is brought in through an alias page, so
// part W waits for nothing but the walk. The other part's line is absent and its first Grant
// fails, unless the round is a control. The round counts as the case when the Grant came while
// the walk was outstanding.
task automatic pair_walk_wait(int round, int waiting, bit fail, output bit reached);
  bit [63:0] va_p = PAIR_VA + 64'(round) * 64'h1_0000;
  bit [63:0] va_q = va_p + 64'h1000;
  bit [63:0] va_alias = va_p + 64'h8000;
  bit [63:0] pa_p = PAIR_PA + 64'(round) * 64'h1_0000;
  bit [63:0] pa_q = pa_p + 64'h5000;
  bit [63:0] va = va_p + 64'hFFF;
  bit [63:0] pa0 = pa_p + 64'hFFF;
  bit [63:0] missing = waiting == 0 ? pa_q : pa0;
  string what = $sformatf("walk round %0d (part %0d waits for a walk, part %0d %s)", round, waiting,
                          1 - waiting, fail ? "fails" : "clean");
  longint start, grant;
  bit walking = 0;
  lvl_uop u;

  pt_map(ctx_root[0], `LVL_SATP_SV39, va_p, pa_p[`LVL_PA_W-1:0], 0, 8'hC6);  // D A W R
  pt_map(ctx_root[0], `LVL_SATP_SV39, va_q, pa_q[`LVL_PA_W-1:0], 0, 8'hC6);
  pt_map(ctx_root[0], `LVL_SATP_SV39, va_alias, (waiting == 0 ? pa_p : pa_q) & ~64'hFFF, 0, 8'hC6);

  // the other part's page translated, the waiting part's line in through the alias
  cfg_walk_latency = 20;
  cfg_walk_jitter = 0;
  u = dir_uop(0, `LVL_OP_LOAD, 8, (waiting == 0 ? va_q : va_p) + 64'h800);
  push(0, u);
  u = dir_uop(0, `LVL_OP_LOAD, 8, va_alias + (waiting == 0 ? 64'hFF8 : 64'h0));
  push(0, u);
  dir_quiet(0);

  start = cycle;
  cfg_walk_latency = 300;
  l2_line_latency[line_of(missing)] = 20;
  if (fail) l2_grant_error_next[line_of(missing)] = 1;
  u = dir_uop(0, `LVL_OP_LOAD, 2, va);
  push(0, u);
  for (int waited = 0; waited < 300; waited++) begin
    @(posedge clk);
    #1;
    grant = pair_grant_at(missing, fail, start);
    if (!walker_idle) walking = 1;
    if (grant >= 0) break;
  end
  reached = grant >= 0 && walking && !walker_idle;
  dir_wait_result(u, what);
  tb_info($sformatf("%s: GETS in cycle %0d, Grant in %0d with the walk %s, result in %0d%s", what,
                    pair_gets_at(missing, start), grant, reached ? "outstanding" : "not outstanding",
                    u.res_cycle, u.res_exc ? $sformatf(" cause %0d tval %h", u.res_cause, u.res_tval) :
                    " with data"));
  dir_quiet(0);
  cfg_walk_latency = 20;
  pair_check(u, pa0, pa_q, fail && waiting == 1, fail && waiting == 0, what);
  pair_settle(what);
  l2_grant_error_next.delete(line_of(missing));

  if (fail) pair_reload(0, va, 2, pa0, pa_q, what);
  l2_line_latency.delete(line_of(missing));
endtask

// ROUNDS
task automatic dir_pair_err();
  int sizes[6] = '{2, 4, 4, 8, 8, 8};
  int offsets[6] = '{'h3F, 'h3D, 'h3F, 'h39, 'h3C, 'h3F};
  int round = 0;
  int reached_count = 0;
  int total = 0;
  bit reached;
  pair_setup();

  // part 1 fails, first before part 0's clean Grant and then after it
  for (int order = 0; order < 2; order++)
  for (int k = 0; k < 6; k++) begin
    pair_both_miss(round++, sizes[k], offsets[k], order ? 20 : 60, order ? 60 : 20, 0, 1, reached);
    reached_count += reached;
    total++;
  end

  // part 0 fails
  for (int order = 0; order < 2; order++)
  for (int k = 0; k < 3; k++) begin
    pair_both_miss(round++, sizes[2*k], offsets[2*k], order ? 60 : 20, order ? 20 : 60, 1, 0, reached);
    reached_count += reached;
    total++;
  end

  // both fail
  pair_both_miss(round++, 2, 'h3F, 20, 60, 1, 1, reached);
  reached_count += reached;
  pair_both_miss(round++, 8, 'h3C, 60, 20, 1, 1, reached);
  reached_count += reached;
  pair_both_miss(round++, 4, 'h3E, 40, 40, 1, 1, reached);
  reached_count += reached;
  total += 3;

  // controls
  pair_both_miss(round++, 2, 'h3F, 20, 60, 0, 0, reached);
  reached_count += reached;
  pair_both_miss(round++, 8, 'h3A, 60, 20, 0, 0, reached);
  reached_count += reached;
  pair_both_miss(round++, 4, 'h3D, 40, 40, 0, 0, reached);
  reached_count += reached;
  total += 3;

  // part 0 joins an older load's miss while part 1 fails
  pair_both_miss(round++, 2, 'h3F, 60, 20, 0, 1, reached, 1);
  reached_count += reached;
  pair_both_miss(round++, 8, 'h3B, 60, 20, 0, 1, reached, 1);
  reached_count += reached;
  pair_both_miss(round++, 4, 'h3E, 60, 20, 0, 0, reached, 1);
  reached_count += reached;
  total += 3;
  dir_require(reached_count == total, $sformatf("both GETS out before the first Grant (%0d of %0d rounds)",
                                                reached_count, total));

  // one part waits for a store while the other misses
  reached_count = 0;
  for (int k = 0; k < 4; k++) begin
    pair_store_wait(k, k % 2, k < 2, reached);
    reached_count += reached;
  end
  dir_require(reached_count == 4, $sformatf("Grant while the store data is held (%0d of 4 rounds)", reached_count));

  // one part waits for a walk while the other misses
  set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
  reached_count = 0;
  for (int k = 0; k < 4; k++) begin
    pair_walk_wait(k, k % 2, k < 2, reached);
    reached_count += reached;
  end
  set_context(`LVL_SATP_BARE, `LVL_PRIV_M);
  dir_require(reached_count == 4, $sformatf("Grant while the walk is outstanding (%0d of 4 rounds)", reached_count));
endtask

// SELECTOR
task automatic pair_err_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_pair_err": dir_pair_err();
    default: $fatal(1, "unknown pair error test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
