// Directed test of stores that commit behind a failed ownership request of their line, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] COAL_BASE = 64'h8f00_0000;  // 1 MiB used by no other test

// PORT MONITOR
typedef struct {
  longint cycle;
  bit [`LVL_PA_W-1:0] addr;
  bit [7:0] mask;
  bit [63:0] data;
} coal_vis_t;

int coal_tid = -1;  // thread and line under watch, -1 for none
bit [`LVL_LINE_W-1:0] coal_line = 0;
coal_vis_t coal_vis[$];  // visibility records of that thread in that line
longint coal_commit_at[$];  // commit cycle of each SQ entry of the thread, in program order
longint coal_rise_at = -1;  // first cycle with the thread's m_st_error set

always @(posedge clk) begin
  if (!rst && coal_tid >= 0) begin
    for (int slot = 0; slot < 2; slot++)
    if (m_vis_valid[slot] && m_vis_tid[slot*`LVL_TID_W+:`LVL_TID_W] == coal_tid &&
        m_vis_addr[slot*`LVL_PA_W+6+:`LVL_LINE_W] == coal_line)
      coal_vis.push_back('{cycle: cycle, addr: m_vis_addr[slot*`LVL_PA_W+:`LVL_PA_W],
                           mask: m_vis_mask[slot*`LVL_MASK_W+:`LVL_MASK_W],
                           data: m_vis_data[slot*`LVL_XLEN+:`LVL_XLEN]});
    if (s_commit_valid && s_commit_tid == coal_tid)
      for (int k = 0; k < int'(s_commit_sq_count); k++) coal_commit_at.push_back(cycle);
    if (m_st_error[coal_tid] && coal_rise_at < 0) coal_rise_at = cycle;
  end
end

function automatic bit coal_same(coal_vis_t record, lvl_uop u);
  bit [7:0] mask = 8'(((1 << u.bytes()) - 1) << u.va[2:0]);
  bit [63:0] lanes = 0;
  for (int b = 0; b < 8; b++) if (mask[b]) lanes[8*b+:8] = 8'hff;
  return record.addr == {u.va[`LVL_PA_W-1:3], 3'b0} && record.mask == mask &&
      (record.data & lanes) == ((u.data << (8 * u.va[2:0])) & lanes);
endfunction

// Records of the round that carry the store, and the index of the last one.
function automatic int coal_records(lvl_uop u, output int last);
  int count = 0;
  last = -1;
  foreach (coal_vis[i])
  if (coal_same(coal_vis[i], u)) begin
    count++;
    last = i;
  end
  return count;
endfunction

function automatic bit [63:0] coal_overlay(bit [63:0] word, bit [63:0] word_pa, lvl_uop u);
  for (int b = 0; b < u.bytes(); b++)
  if (((u.va + 64'(b)) & ~64'h7) == word_pa) word[8*int'((u.va+64'(b))&7)+:8] = u.data[8*b+:8];
  return word;
endfunction

// STORES BEHIND A FAILED GETM
// Store A (8 bytes) and two later stores to line X are dispatched with their data held:
// "over" (2 bytes inside A's word) and "other" (4 bytes of another word of X). Once their
// addresses are in, another core writes X, so X is absent when A commits and A's own
// ownership request sends the GetM. That GetM's Grant carries an error and is held by the
// L2 for COAL_HOLD cycles. The data of the two later stores is released at a swept delay
// after A's, so that they commit before the GetM, while it is outstanding, in the cycles
// of the Grant's beats and after the drop. Odd rounds give "other" first and a two-cycle
// gap between the two.
// A is dropped and sets the sticky store error. A later store that commits after the GetM
// left did not send it, so it asks for X again and is written exactly once, in program
// order, and loads behind a FENCE read it over memory's bytes. A later store that commits
// before the GetM may have joined A's request, so it may be dropped with A, but it is
// never written twice.
localparam int COAL_HOLD = 10;
localparam int COAL_DELAYS = 30;
localparam int COAL_SETTLE = 400;  // cycles the loads wait for the two stores
localparam int COAL_GRANT_LOW = -4;  // offsets from the first Grant beat that must be met
localparam int COAL_GRANT_HIGH = 8;

task automatic dir_err_store_coalesce();
  /*verilator no_inline_task*/
  bit reached_grant[int];
  bit reached_getm[int];
  int before_getm = 0;
  int dropped_early = 0;
  int strict_a = 0;
  int rounds_done = 0;
  bit [63:0] value;
  dir_need_threads(T);
  // one error a round at most, so that a failing run still reports the whole sweep
  error_limit = 2 * COAL_DELAYS + 20;
  cfg_keep_retired = 1;
  cfg_commit_hold_pct = 0;
  cfg_disp_hold_pct = 0;
  for (int round = 0; round < 2 * COAL_DELAYS; round++) begin
    int tid = (round / 2) % T;
    int delay = round / 2;
    bit variant = round % 2;
    int gap = variant ? 2 : 0;
    bit [63:0] x = COAL_BASE + 64'(round) * 64;
    bit [`LVL_LINE_W-1:0] line = line_of(x);
    bit [63:0] low_pa = x + 8;
    bit [63:0] high_pa = x + 48;
    bit [63:0] old_low, old_high, expect_low, expect_high, got_low, got_high;
    lvl_uop a, over, other, first, second, load_low, load_high;
    lvl_uop stores[2];
    longint start, getm = -1, grant = -1;
    longint commit[3];
    bit held = 1;
    bit timed_out = 0;
    int waited = 0;
    int a_last;
    int written[2];
    int last[2];
    string fault = "";
    string summary;

    if (m_st_error[tid]) tb_error($sformatf("round %0d: sticky store error set at the start", round));
    coal_tid = tid;
    coal_line = line;
    coal_vis.delete();
    coal_commit_at.delete();
    coal_rise_at = -1;

    // the three stores, with their data held
    a = dir_uop(tid, `LVL_OP_STORE, 8, low_pa, rnd64());
    over = dir_uop(tid, `LVL_OP_STORE, 2, x + 12, rnd64());
    other = dir_uop(tid, `LVL_OP_STORE, 4, x + 52, rnd64());
    a.std_hold = 1;
    over.std_hold = 1;
    other.std_hold = 1;
    first = variant ? other : over;
    second = variant ? over : other;
    push(tid, a);
    push(tid, first);
    push(tid, second);
    do begin
      @(posedge clk);
      #1;
    end while (!(a.sta_issued && first.sta_issued && second.sta_issued) && waited++ < 2000);
    if (waited > 2000) tb_error($sformatf("round %0d: store addresses not taken", round));

    // an address may fetch X ahead of the commit, so another core takes it away
    waited = 0;
    repeat (4) @(posedge clk);
    while (u_l2.l1_miss_open(line) && waited++ < 2000) @(posedge clk);
    proto_ext_write(x + 24, rnd64());
    if (u_l2.l1_may_hold(line) || u_l2.l1_miss_open(line))
      tb_error($sformatf("round %0d: line %h still held before A commits", round, x));
    old_low = err_word(low_pa);
    old_high = err_word(high_pa);

    // release the data and, COAL_HOLD cycles after the GetM, its failed Grant
    l2_grant_error[line] = 1;
    l2_line_hold[line] = 1;
    l2_line_latency[line] = 0;
    @(posedge clk);
    #1;
    start = cycle;
    a.std_hold = 0;
    forever begin
      if (cycle >= start + delay) first.std_hold = 0;
      if (cycle >= start + delay + gap) second.std_hold = 0;
      if (getm < 0 && proto_seen(`LVL_L2REQ_GETM, x) >= start) getm = proto_seen(`LVL_L2REQ_GETM, x);
      if (held && getm >= 0 && cycle >= getm + COAL_HOLD) begin
        l2_line_hold.delete(line);
        held = 0;
      end
      if (grant < 0 && grant_err_at.exists(line) && grant_err_at[line] >= start) begin
        grant = grant_err_at[line];
        l2_grant_error.delete(line);
      end
      if (grant >= 0 && !second.std_hold) break;
      if (cycle > start + 3000) begin
        timed_out = 1;
        break;
      end
      @(posedge clk);
      #1;
    end
    if (timed_out) begin
      tb_error($sformatf("round %0d: no failed Grant for line %h (GetM at %0d)", round, x, getm));
      first.std_hold = 0;
      second.std_hold = 0;
      l2_line_hold.delete(line);
      l2_grant_error.delete(line);
    end
    l2_line_latency.delete(line);

    // the loads come once the two stores have had time to be written, so that no miss of
    // theirs meets the drain
    waited = 0;
    while ((inflight[tid] != 0 || coal_records(first, last[0]) + coal_records(second, last[1]) < 2) &&
           waited++ < COAL_SETTLE)
      @(posedge clk);
    load_low = dir_uop(tid, `LVL_OP_LOAD, 8, low_pa);
    load_high = dir_uop(tid, `LVL_OP_LOAD, 8, high_pa);
    push(tid, dir_uop(tid, `LVL_OP_FENCE, 8, 0));
    push(tid, load_low);
    push(tid, load_high);
    dir_quiet(tid);
    coal_tid = -1;

    // commits of A and the two stores
    if (coal_commit_at.size() < 3) begin
      tb_error($sformatf("round %0d: %0d SQ entries committed, A and the two stores need 3", round,
                         coal_commit_at.size()));
      continue;
    end
    for (int k = 0; k < 3; k++) commit[k] = coal_commit_at[k];

    // A committed before its GetM left: dropped, sticky error
    if (getm > commit[0]) begin
      strict_a++;
      if (coal_rise_at < 0) fault = {fault, "; A not dropped, m_st_error never rose"};
      csr_read_reg(8'h40, value);
      if (!value[tid]) fault = {fault, $sformatf("; ST_ERROR reads %h", value)};
      if (coal_records(a, a_last) != 0) fault = {fault, "; A written after its Grant error"};
    end else begin
      fault = {fault, "; the GetM left before A committed"};
    end

    // each later store is written at most once, and exactly once when it committed after the GetM
    stores[0] = first;
    stores[1] = second;
    for (int k = 0; k < 2; k++) begin
      written[k] = coal_records(stores[k], last[k]);
      if (written[k] > 1) fault = {fault, $sformatf("; %s written %0d times", stores[k].name(), written[k])};
      if (commit[k+1] > getm) begin
        reached_grant[int'(commit[k+1]-grant)] = 1;
        reached_getm[int'(commit[k+1]-getm)] = 1;
        if (written[k] != 1)
          fault = {fault, $sformatf("; %s committed after the GetM and was not written", stores[k].name())};
      end else begin
        before_getm++;
        if (written[k] == 0) dropped_early++;
      end
    end
    if (written[0] == 1 && written[1] == 1 && last[0] > last[1])
      fault = {fault, "; the two stores were written out of program order"};
    foreach (coal_vis[i])
    if (!coal_same(coal_vis[i], first) && !coal_same(coal_vis[i], second) && !coal_same(coal_vis[i], a))
      fault = {fault, $sformatf("; record %h mask %b data %h matches no store", coal_vis[i].addr,
                                coal_vis[i].mask, coal_vis[i].data)};

    // memory, and the loads behind the FENCE, hold the written stores over memory's bytes
    expect_low = old_low;
    expect_high = old_high;
    if (commit[variant ? 2 : 1] > getm || written[variant ? 1 : 0] != 0) begin
      expect_low = coal_overlay(expect_low, low_pa, over);
      expect_high = coal_overlay(expect_high, high_pa, over);
    end
    if (commit[variant ? 1 : 2] > getm || written[variant ? 0 : 1] != 0) begin
      expect_low = coal_overlay(expect_low, low_pa, other);
      expect_high = coal_overlay(expect_high, high_pa, other);
    end
    if (err_word(low_pa) != expect_low || err_word(high_pa) != expect_high)
      fault = {fault, $sformatf("; memory holds %h %h, expected %h %h", err_word(low_pa),
                                err_word(high_pa), expect_low, expect_high)};
    got_low = dir_value(tid, load_low, "load of A's word");
    got_high = dir_value(tid, load_high, "load of the other word");
    if (got_low != expect_low || got_high != expect_high)
      fault = {fault, $sformatf("; loads of %h and %h returned %h %h, expected %h %h (memory %h %h)",
                                low_pa, high_pa, got_low, got_high, expect_low, expect_high, old_low,
                                old_high)};

    summary = $sformatf("round %0d thread %0d: commits %0d %0d %0d (%s first), GetM %0d, Grant error %0d, m_st_error %0d, written %0d %0d",
                        round, tid, commit[0], commit[1], commit[2], variant ? "other" : "over", getm,
                        grant, coal_rise_at, written[0], written[1]);
    if (fault == "") tb_info(summary);
    else tb_error({summary, fault});

    // clear the sticky error for the next round
    csr_write_reg(8'h40, 64'(1) << tid);
    wait_cycles(2);
    if (m_st_error[tid]) tb_error($sformatf("round %0d: ST_ERROR not cleared", round));
    st_error_seen[tid] = 0;
    model.st_error_expected[tid] = 0;
    rounds_done++;
  end

  for (int offset = COAL_GRANT_LOW; offset <= COAL_GRANT_HIGH; offset++)
    dir_require(reached_grant.exists(offset),
                $sformatf("a store that must be written commits %0d cycles from the first Grant beat", offset));
  for (int offset = 1; offset <= 3; offset++)
    dir_require(reached_getm.exists(offset),
                $sformatf("a store commits %0d cycles after the failed GetM", offset));
  dir_require(before_getm > 0, $sformatf("stores that commit before the GetM (%0d, %0d of them dropped)",
                                         before_getm, dropped_early));
  dir_require(strict_a == 2 * COAL_DELAYS, "A commits before its own GetM leaves in every round");
  dir_require(rounds_done == 2 * COAL_DELAYS, "every round finishes");
endtask

// SELECTOR
task automatic coal_dir_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_err_store_coalesce": dir_err_store_coalesce();
    default: $fatal(1, "unknown error test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
