// Directed test of a store group stopped in D3 beside the next group's ownership miss, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] STOP_BASE = 64'h8e80_0000;  // 1 MiB used by no other test
localparam int STOP_SPACINGS = 10;
localparam int STOP_VARIANTS = 6;  // clean or failed Grant, each early, at the L2's latency or held
localparam int STOP_HOLD_MAX = 1500;  // cycles a held Grant waits for the older store at most
localparam int STOP_ROUND_LIMIT = 4000;

function automatic bit [63:0] stop_line(int index, int set);
  return STOP_BASE + 64'(index) * 4096 + 64'(set) * 64;
endfunction

// PORT MONITOR
typedef struct {
  longint cycle;
  bit [`LVL_PA_W-1:0] addr;
} stop_vis_t;

typedef struct {
  longint cycle;
  int op;
  bit [`LVL_LINE_W-1:0] line;
} stop_req_t;

int stop_tid = -1;  // thread under watch, -1 for none
longint stop_commit_at[$];  // commit cycle of each SQ entry of the thread, in program order
stop_vis_t stop_vis[$];
stop_req_t stop_reqs[$];  // GETS and GETM of every line
longint stop_rise_at = -1;  // first cycle with the thread's m_st_error set

always @(posedge clk) begin
  if (!rst && stop_tid >= 0) begin
    if (s_commit_valid && s_commit_tid == stop_tid)
      for (int k = 0; k < int'(s_commit_sq_count); k++) stop_commit_at.push_back(cycle);
    for (int slot = 0; slot < 2; slot++)
    if (m_vis_valid[slot] && m_vis_tid[slot*`LVL_TID_W+:`LVL_TID_W] == stop_tid)
      stop_vis.push_back('{cycle: cycle, addr: m_vis_addr[slot*`LVL_PA_W+:`LVL_PA_W]});
    if (m_l2req_valid && !m_l2req_beat &&
        (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM))
      stop_reqs.push_back('{cycle: cycle, op: m_l2req_op, line: m_l2req_addr[`LVL_PA_W-1:6]});
    if (m_st_error[stop_tid] && stop_rise_at < 0) stop_rise_at = cycle;
  end
end

function automatic void stop_watch(int tid);
  stop_tid = tid;
  stop_commit_at.delete();
  stop_vis.delete();
  stop_reqs.delete();
  stop_rise_at = -1;
endfunction

// First request of the line of this kind at or after the cycle, or -1.
function automatic longint stop_req_after(int op, bit [63:0] pa, longint after);
  foreach (stop_reqs[i])
  if (stop_reqs[i].op == op && stop_reqs[i].line == line_of(pa) && stop_reqs[i].cycle >= after)
    return stop_reqs[i].cycle;
  return -1;
endfunction

function automatic int stop_req_count(int op, bit [63:0] pa, longint after);
  int count = 0;
  foreach (stop_reqs[i])
  if (stop_reqs[i].op == op && stop_reqs[i].line == line_of(pa) && stop_reqs[i].cycle >= after)
    count++;
  return count;
endfunction

// Visibility records of the word, and the cycle of the first one.
function automatic int stop_vis_count(bit [63:0] pa, output longint first);
  int count = 0;
  first = -1;
  foreach (stop_vis[i])
  if (64'(stop_vis[i].addr) == (pa & ~64'h7)) begin
    if (count == 0) first = stop_vis[i].cycle;
    count++;
  end
  return count;
endfunction

function automatic bit [63:0] stop_overlay(bit [63:0] word, bit [63:0] pa, bit [63:0] data, int nbytes);
  for (int b = 0; b < nbytes; b++) word[8*int'((pa+64'(b))&7)+:8] = data[8*b+:8];
  return word;
endfunction

// A store address may fetch its line ahead of the commit, so another core takes the line away
// once that fetch is done. The fetch is waited for up to 100 cycles after the address.
task automatic stop_take_away(bit [63:0] line, longint since, string what);
  int waited = 0;
  while (proto_seen(`LVL_L2REQ_GETM, line) < since && waited++ < 100) @(posedge clk);
  waited = 0;
  while (u_l2.l1_miss_open(line_of(line)) && waited++ < 2000) @(posedge clk);
  proto_ext_write(line + 56, rnd64());
  if (u_l2.l1_may_hold(line_of(line)) || u_l2.l1_miss_open(line_of(line)))
    tb_error($sformatf("%s: line %h still held before the store commits", what, line));
endtask

task automatic stop_wait_addresses(lvl_uop stores[$], string what);
  int waited = 0;
  bit issued;
  do begin
    @(posedge clk);
    #1;
    issued = 1;
    foreach (stores[i]) if (!stores[i].sta_issued) issued = 0;
  end while (!issued && waited++ < 2000);
  if (!issued) tb_error($sformatf("%s: store addresses not taken", what));
endtask

// CALIBRATION
// A lone store to an absent line gives the cycles from its commit to its GetM, and a lone
// store to an exclusive line those from its commit to its visibility, each with an idle drain.
task automatic stop_calibrate(int tid, int index, output int to_getm, output int to_vis);
  bit [63:0] absent = stop_line(index, 62);
  bit [63:0] held = stop_line(index, 63);
  lvl_uop miss, hit;
  lvl_uop one[$];
  longint start;
  longint pushed = cycle;
  longint seen;
  string what = $sformatf("thread %0d calibration %0d", tid, index);
  ecc_bring(tid, held, 0, 1);
  miss = dir_uop(tid, `LVL_OP_STORE, 8, absent, rnd64());
  hit = dir_uop(tid, `LVL_OP_STORE, 8, held, rnd64());
  miss.std_hold = 1;
  hit.std_hold = 1;
  push(tid, miss);
  one.push_back(miss);
  stop_wait_addresses(one, what);
  stop_take_away(absent, pushed, what);

  stop_watch(tid);
  @(posedge clk);
  #1;
  start = cycle;
  miss.std_hold = 0;
  dir_quiet(tid, STOP_ROUND_LIMIT);
  to_getm = -1;
  if (stop_commit_at.size() == 1 && stop_req_after(`LVL_L2REQ_GETM, absent, start) >= 0)
    to_getm = int'(stop_req_after(`LVL_L2REQ_GETM, absent, start) - stop_commit_at[0]);
  else tb_error($sformatf("%s: %0d commits and GetM at %0d of the lone store to %h", what,
                          stop_commit_at.size(), stop_req_after(`LVL_L2REQ_GETM, absent, start), absent));

  push(tid, hit);
  one.delete();
  one.push_back(hit);
  stop_wait_addresses(one, what);
  repeat (8) @(posedge clk);
  stop_watch(tid);
  @(posedge clk);
  #1;
  hit.std_hold = 0;
  dir_quiet(tid, STOP_ROUND_LIMIT);
  to_vis = -1;
  if (stop_commit_at.size() == 1 && stop_vis_count(held, seen) == 1)
    to_vis = int'(seen - stop_commit_at[0]);
  else tb_error($sformatf("%s: no commit or visibility of the lone store to %h", what, held));
  stop_tid = -1;
endtask

// A STOPPED GROUP BESIDE AN OWNERSHIP MISS OF THE NEXT GROUP
// S1, a byte store, writes a half of exclusive line X that holds a double flip, so its group
// stops in D3 and asks for a recovery. S2, an 8-byte store of the same thread to absent line Y,
// commits at a swept spacing after S1, followed by S3 and S4 to two exclusive lines. The
// spacing puts S2's group into D2, where it misses and sends its GetM, in the cycle of the
// stop for some spacing. The stop has no cycle at the ports, so a round counts as that case
// when Y's GetM leaves one cycle later after S1's commit than a lone store's GetM leaves after
// its own commit: S2's group then ran one stage behind S1's, and D3 follows D2.
//
// Variants: Y's Grant clean or with error, each sent with no latency (so that it comes while
// the thread waits for the maintenance group), at the L2's latency, or held until S1 is
// visible. S1 must become visible once, after X is fetched again. With a clean Grant S2 follows
// it once. With an error on a GetM that left after the thread started again (X's new fetch
// marks the restart), S2 is dropped, ST_ERROR is set and m_st_error rises, with the drop between
// S1's and S3's visibility. The specification does not say whether a GetM that left before the
// restart is still S2's own request once its group starts again at D0, so there S2 may also ask
// again and be written once after a later GetM, with ST_ERROR clear; the test counts both. S3
// and S4 are visible once, in order, and loads behind a FENCE read the stores over memory's
// bytes.
task automatic dir_sq_stop_beside_miss();
  /*verilator no_inline_task*/
  int to_getm[`LVL_MAX_THREADS];
  int to_vis[`LVL_MAX_THREADS];
  int reached[STOP_VARIANTS] = '{default: 0};
  int error_in_wait = 0;
  string timing_name[3] = '{"early", "at the latency", "held"};
  int finished = 0;
  int offsets[int];  // rounds at each offset of Y's GetM
  int kept_after_error = 0;
  int dropped_before_restart = 0;
  bit [63:0] value;
  ecc_setup(T);
  cfg_l2_latency = 20;
  cfg_commit_hold_pct = 0;
  cfg_disp_hold_pct = 0;
  error_limit = STOP_VARIANTS * STOP_SPACINGS + 20;

  // cycles of a lone group on each thread, twice, which must agree
  for (int t = 0; t < T; t++) begin
    int getm_again, vis_again;
    stop_calibrate(t, 2 * t, to_getm[t], to_vis[t]);
    stop_calibrate(t, 2 * t + 1, getm_again, vis_again);
    if (to_getm[t] < 0 || getm_again != to_getm[t] || vis_again != to_vis[t])
      tb_error($sformatf("thread %0d: commit to GetM %0d and %0d cycles, commit to visibility %0d and %0d cycles",
                         t, to_getm[t], getm_again, to_vis[t], vis_again));
    tb_info($sformatf("thread %0d: a lone group's GetM leaves %0d cycles after its commit, a lone hit is visible %0d cycles after",
                      t, to_getm[t], to_vis[t]));
  end

  for (int spacing = 0; spacing < STOP_SPACINGS; spacing++)
  for (int variant = 0; variant < STOP_VARIANTS; variant++) begin
    int round = STOP_VARIANTS * spacing + variant;
    int tid = spacing % T;
    bit grant_error = variant % 2;
    int timing = variant / 2;
    bit grant_held = timing == 2;
    bit [63:0] x = stop_line(16 + round, 4 + round % 16);
    bit [63:0] y = stop_line(16 + round, 24 + round % 16);
    bit [63:0] z[2];
    int half = rnd(16);
    bit [63:0] s1_pa = x + 4 * half + rnd(4);
    bit [7:0] s1_byte = 8'(rnd64());
    bit [63:0] s2_pa = y + 8 * rnd(8);
    bit [63:0] s2_data = rnd64();
    bit [63:0] z_pa[2];
    bit [63:0] z_data[2];
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    string what = $sformatf("spacing %0d %s Grant %s thread %0d", spacing, grant_error ? "failed" : "clean",
                            timing_name[timing], tid);
    string fault = "";
    string summary;
    bit [63:0] x_before, y_before, z_before[2], expect_x, expect_y;
    bit [63:0] words[$];
    lvl_uop s1, s2, check_x, check_y;
    lvl_uop check_z[2];
    lvl_uop later[2];
    lvl_uop stores[$];
    longint start, getm = -1, error_at = -1, refetch, s1_vis, s2_vis, z_vis[2];
    int s1_count, s2_count, z_count[2];
    int offset = 0;
    bit held;
    bit timed_out = 0;
    bit before_restart, asked_again, s2_written;
    longint pushed;

    if (m_st_error[tid]) tb_error($sformatf("%s: sticky store error set at the start", what));
    for (int k = 0; k < 2; k++) begin
      z[k] = stop_line(16 + round, 44 + 8 * k + round % 8);
      z_pa[k] = z[k] + 8 * rnd(8);
      z_data[k] = rnd64();
      ecc_bring(tid, z[k], 0, 1);
    end
    ras_clear();
    fix_plant(x, half, first, second, way);

    // the four stores, S1 and S2 with their data held
    s1 = dir_uop(tid, `LVL_OP_STORE, 1, s1_pa, 64'(s1_byte));
    s2 = dir_uop(tid, `LVL_OP_STORE, 8, s2_pa, s2_data);
    s1.std_hold = 1;
    s2.std_hold = 1;
    pushed = cycle;
    push(tid, s1);
    push(tid, s2);
    for (int k = 0; k < 2; k++) begin
      later[k] = dir_uop(tid, `LVL_OP_STORE, 8, z_pa[k], z_data[k]);
      push(tid, later[k]);
    end
    stores = '{s1, s2, later[0], later[1]};
    stop_wait_addresses(stores, what);
    stop_take_away(y, pushed, what);
    x_before = fix_word_now(s1_pa & ~64'h7);
    y_before = fix_word_now(s2_pa);
    for (int k = 0; k < 2; k++) z_before[k] = fix_word_now(z_pa[k]);

    // release S1's data, S2's a spacing later, and Y's Grant
    if (grant_error) l2_grant_error[line_of(y)] = 1;
    if (grant_held) l2_line_hold[line_of(y)] = 1;
    if (timing == 0) l2_line_latency[line_of(y)] = 0;
    held = grant_held;
    stop_watch(tid);
    @(posedge clk);
    #1;
    start = cycle;
    s1.std_hold = 0;
    forever begin
      longint seen;
      if (cycle >= start + spacing) s2.std_hold = 0;
      if (getm < 0) getm = stop_req_after(`LVL_L2REQ_GETM, y, start);
      if (held && getm >= 0 && (stop_vis_count(s1_pa, seen) > 0 || cycle >= getm + STOP_HOLD_MAX)) begin
        l2_line_hold.delete(line_of(y));
        held = 0;
      end
      if (grant_error && error_at < 0 && grant_err_at.exists(line_of(y)) && grant_err_at[line_of(y)] >= start) begin
        error_at = grant_err_at[line_of(y)];
        l2_grant_error.delete(line_of(y));
      end
      if (!held && !s2.std_hold && (!grant_error || error_at >= 0) && inflight[tid] == 0 &&
          model.fifo_empty(tid))
        break;
      if (cycle > start + STOP_ROUND_LIMIT) begin
        timed_out = 1;
        break;
      end
      @(posedge clk);
      #1;
    end
    if (timed_out) begin
      fault = {fault, $sformatf("; the thread is not quiet %0d cycles after S1's data (GetM of Y at %0d, Grant error at %0d)",
                                STOP_ROUND_LIMIT, getm, error_at)};
      s2.std_hold = 0;
      l2_line_hold.delete(line_of(y));
      l2_grant_error.delete(line_of(y));
      dir_quiet(tid, STOP_ROUND_LIMIT);
    end else begin
      finished++;
    end
    l2_line_latency.delete(line_of(y));
    repeat (4) @(posedge clk);

    // the case: S2's GetM one cycle later after S1's commit than a lone group's after its own
    if (stop_commit_at.size() >= 4 && getm >= 0) begin
      offset = int'(getm - stop_commit_at[0]) - to_getm[tid];
      offsets[offset] = offsets.exists(offset) ? offsets[offset] + 1 : 1;
      if (offset == 1) reached[variant]++;
    end else begin
      fault = {fault, $sformatf("; %0d SQ entries committed, GetM of Y at %0d", stop_commit_at.size(), getm)};
    end

    // S1 once, after X is fetched again
    s1_count = stop_vis_count(s1_pa, s1_vis);
    refetch = stop_req_after(`LVL_L2REQ_GETM, x, start);
    if (stop_req_after(`LVL_L2REQ_GETS, x, start) >= 0 &&
        (refetch < 0 || stop_req_after(`LVL_L2REQ_GETS, x, start) < refetch))
      refetch = stop_req_after(`LVL_L2REQ_GETS, x, start);
    if (s1_count != 1) fault = {fault, $sformatf("; S1 visible %0d times", s1_count)};
    if (refetch < 0) fault = {fault, "; X never fetched again"};
    else if (s1_count > 0 && s1_vis < refetch)
      fault = {fault, $sformatf("; S1 visible at %0d, before X was fetched again at %0d", s1_vis, refetch)};

    // S2 once after S1, or dropped by its own failed GetM
    s2_count = stop_vis_count(s2_pa, s2_vis);
    for (int k = 0; k < 2; k++) z_count[k] = stop_vis_count(z_pa[k], z_vis[k]);
    before_restart = getm >= 0 && refetch >= 0 && getm < refetch;
    asked_again = grant_error && error_at >= 0 && s2_count == 1 &&
        stop_req_after(`LVL_L2REQ_GETM, y, error_at) >= 0 && s2_vis > stop_req_after(`LVL_L2REQ_GETM, y, error_at);
    s2_written = !grant_error || (before_restart && asked_again);
    words.delete();
    words.push_back(s1_pa);
    if (s2_written) words.push_back(s2_pa);
    for (int k = 0; k < 2; k++) words.push_back(z_pa[k]);
    if (stop_vis.size() != words.size())
      fault = {fault, $sformatf("; %0d stores visible, expected %0d", stop_vis.size(), words.size())};
    else
      foreach (words[i])
      if (64'(stop_vis[i].addr) != (words[i] & ~64'h7))
        fault = {fault, $sformatf("; visible store %0d is to %h, expected %h", i, stop_vis[i].addr,
                                  words[i] & ~64'h7)};
    csr_read_reg(8'h40, value);
    if (grant_error && error_at < 0) fault = {fault, "; no failed Grant for Y"};
    if (s2_written) begin
      if (s2_count != 1) fault = {fault, $sformatf("; S2 visible %0d times", s2_count)};
      if (stop_rise_at >= 0 || value != 0)
        fault = {fault, $sformatf("; m_st_error rose at %0d and ST_ERROR reads %h with S2 written",
                                  stop_rise_at, value)};
    end else begin
      if (s2_count != 0) fault = {fault, $sformatf("; S2 visible %0d times after its own GetM failed", s2_count)};
      if (stop_rise_at < 0) fault = {fault, "; m_st_error never rose"};
      else if (s1_count > 0 && (stop_rise_at - 2 < s1_vis ||
                                (z_count[0] > 0 && stop_rise_at - 2 > z_vis[0])))
        fault = {fault, $sformatf("; S2 dropped at %0d, outside S1's visibility at %0d and S3's at %0d",
                                  stop_rise_at - 2, s1_vis, z_vis[0])};
      if (!value[tid]) fault = {fault, $sformatf("; ST_ERROR reads %h", value)};
    end
    if (grant_error && before_restart) begin
      if (s2_written) kept_after_error++;
      else dropped_before_restart++;
      if (error_at >= 0 && error_at < refetch) error_in_wait++;
    end
    stop_tid = -1;

    // loads behind a FENCE read the stores over memory's bytes
    expect_x = stop_overlay(x_before, s1_pa, 64'(s1_byte), 1);
    expect_y = s2_written ? s2_data : y_before;
    check_x = dir_uop(tid, `LVL_OP_LOAD, 8, s1_pa & ~64'h7);
    check_y = dir_uop(tid, `LVL_OP_LOAD, 8, s2_pa);
    push(tid, dir_uop(tid, `LVL_OP_FENCE, 8, 0));
    push(tid, check_x);
    push(tid, check_y);
    for (int k = 0; k < 2; k++) begin
      check_z[k] = dir_uop(tid, `LVL_OP_LOAD, 8, z_pa[k]);
      push(tid, check_z[k]);
    end
    dir_quiet(tid, STOP_ROUND_LIMIT);
    if (dir_value(tid, check_x, "load of S1's word") != expect_x || fix_word_now(s1_pa & ~64'h7) != expect_x)
      fault = {fault, $sformatf("; S1's word reads %h, memory %h, expected %h", dir_value(tid, check_x, "load of S1's word"),
                                fix_word_now(s1_pa & ~64'h7), expect_x)};
    if (dir_value(tid, check_y, "load of S2's word") != expect_y || fix_word_now(s2_pa) != expect_y)
      fault = {fault, $sformatf("; S2's word reads %h, memory %h, expected %h", dir_value(tid, check_y, "load of S2's word"),
                                fix_word_now(s2_pa), expect_y)};
    for (int k = 0; k < 2; k++)
    if (dir_value(tid, check_z[k], "load of a later store") != z_data[k])
      fault = {fault, $sformatf("; %h reads %h, the store wrote %h over %h", z_pa[k],
                                dir_value(tid, check_z[k], "load of a later store"), z_data[k], z_before[k])};

    summary = $sformatf("%s: S1 committed at %0d, first of %0d GetMs of Y at %0d (offset %0d), X fetched again at %0d, Grant error at %0d, S1 visible at %0d, S2 %s, m_st_error at %0d",
                        what, stop_commit_at.size() > 0 ? stop_commit_at[0] : -1,
                        stop_req_count(`LVL_L2REQ_GETM, y, start), getm, offset, refetch, error_at, s1_vis,
                        s2_count > 0 ? $sformatf("visible at %0d", s2_vis) : "not visible", stop_rise_at);
    if (fault == "") tb_info(summary);
    else tb_error({summary, fault});

    // the drain met the flip and had X fetched again
    ras_expect(RAS_REFETCHED, READER_DRAIN, x[11:6], way, half, pair_syndrome(first, second), 0);
    ras_check_clear(what);

    // clear the sticky error for the next round
    if (grant_error) begin
      csr_write_reg(8'h40, 64'(1) << tid);
      wait_cycles(2);
      if (m_st_error[tid]) tb_error($sformatf("%s: ST_ERROR not cleared", what));
      st_error_seen[tid] = 0;
      model.st_error_expected[tid] = 0;
    end
  end

  begin
    string seen = "";
    foreach (offsets[key]) seen = {seen, $sformatf(" %0d (%0d rounds)", key, offsets[key])};
    tb_info($sformatf("offsets of Y's GetM from a lone group's timing:%s", seen));
    tb_info($sformatf("failed GetMs sent before the restart: S2 asked again and was written in %0d rounds, dropped in %0d",
                      kept_after_error, dropped_before_restart));
  end
  for (int variant = 0; variant < STOP_VARIANTS; variant++)
    dir_require(reached[variant] > 0, $sformatf("Y's GetM leaves from D2 in the cycle of the stop, %s Grant %s",
                                                variant % 2 ? "failed" : "clean", timing_name[variant / 2]));
  dir_require(error_in_wait > 0, "a failed Grant of a GetM sent before the restart arrives before X is fetched again");
  dir_require(finished == STOP_VARIANTS * STOP_SPACINGS,
              $sformatf("the thread is quiet within %0d cycles in every round", STOP_ROUND_LIMIT));
endtask

// SELECTOR
task automatic stop_dir_run(string name);
  /*verilator no_inline_task*/
  if (!ras_ready(name)) return;
  case (name)
    "dir_sq_stop_beside_miss": dir_sq_stop_beside_miss();
    default: $fatal(1, "unknown directed test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
