// ADDRESS MAP
localparam bit [63:0] FIX_BASE = 64'h8e00_0000;  // 4 MiB used by no other test
localparam bit [63:0] FIX_ERR_LINE = 64'h0020_2000;  // every Grant of this line carries an error

function automatic bit [63:0] fix_line(int index, int set);
  return FIX_BASE + 64'(index) * 4096 + 64'(set) * 64;
endfunction

// VISIBILITY TRACE
typedef struct {
  int tid;
  bit [63:0] addr;
} fix_vis_t;

fix_vis_t fix_vis_log[$];
bit fix_vis_logging = 0;
longint fix_err_beats[$];  // last beats of Grants with error

always @(posedge clk) begin
  if (!rst && fix_vis_logging)
    for (int s = 0; s < 2; s++)
    if (m_vis_valid[s])
      fix_vis_log.push_back('{tid: m_vis_tid[s*`LVL_TID_W+:`LVL_TID_W],
                              addr: 64'(m_vis_addr[s*`LVL_PA_W+:`LVL_PA_W])});
  if (!rst && s_l2rsp_valid && s_l2rsp_beat && s_l2rsp_error) fix_err_beats.push_back(cycle);
end

// The thread's records since the log was cleared are exactly these words, in this order.
function automatic void fix_expect_vis(int tid, bit [63:0] words[$], string what);
  bit [63:0] seen[$];
  foreach (fix_vis_log[i]) if (fix_vis_log[i].tid == tid) seen.push_back(fix_vis_log[i].addr);
  if (seen.size() != words.size()) begin
    tb_error($sformatf("%s: thread %0d made %0d stores visible, expected %0d", what, tid, seen.size(),
                       words.size()));
    return;
  end
  foreach (words[i])
  if (seen[i] != (words[i] & ~64'h7))
    tb_error($sformatf("%s: visible store %0d of thread %0d is to %h, expected %h", what, i, tid,
                       seen[i], words[i] & ~64'h7));
endfunction

function automatic bit [63:0] fix_word_now(bit [63:0] pa);
  return err_word(pa & ~64'h7);
endfunction

// Plant a double flip in half of line through the fill of a load of another half, with the
// line exclusive, and check that the half holds it.
task automatic fix_plant(bit [63:0] line, int half, int first, int second, output int way);
  /*verilator no_inline_task*/
  lvl_uop u;
  bit [38:0] word;
  bit [38:0] mask = 0;
  int saved = cfg_exclusive_pct;
  bit [63:0] pa = line + 4 * half;
  ras_write(REG_RAS_INJECT, ras_inject_word(0, half, 0, first, second, 1));
  cfg_exclusive_pct = 100;
  ecc_load(0, line + 8 * ((half / 2 + 4) % 8), 8, -1, u);
  dir_quiet(0);
  cfg_exclusive_pct = saved;
  ecc_expect_value(u, "load that brings the line");
  ecc_way(pa, way);
  mask[first] = 1;
  mask[second] = 1;
  ram_peek_data(half, way, line[11:6], word);
  if (word !== (ecc_encode(ecc_half_value(pa)) ^ mask))
    tb_error($sformatf("line %h: half %0d holds %h after the fill, expected %h", line, half, word,
                       ecc_encode(ecc_half_value(pa)) ^ mask));
endtask

// A STOPPED AMO AND ANOTHER THREAD'S STORE GROUP
// Thread 0's amoadd.d meets a double flip in an exclusive line, while thread 1's byte store
// into the same half and its younger stores to other lines drain close behind. The sweep of
// thread 1's start puts its group into D1 in the cycle before the AMO's stop for some offset.
// The AMO performs once the line is fetched again, and thread 1's stores are each visible
// once, in program order.
task automatic dir_sq_cross_cancel();
  int finished = 0;
  ecc_setup(2);
  for (int offset = 0; offset <= 16; offset++) begin
    bit [63:0] line = fix_line(offset, 8 + offset);
    int half = rnd(16);
    bit [63:0] amo_va = line + 8 * (half / 2);
    bit [63:0] store_va = line + 4 * half + rnd(4);
    bit [63:0] operand = rnd64();
    bit [7:0] store_byte = 8'(rnd64());
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    bit [63:0] word_before, word_after, amo_old, store_first, amo_first;
    bit [63:0] younger_va[3];
    bit [63:0] younger_data[3];
    bit [63:0] words[$];
    lvl_uop amo, store, check;
    longint start;
    ras_clear();
    fix_plant(line, half, first, second, way);
    for (int k = 0; k < 3; k++) begin
      younger_va[k] = fix_line(100 + 4 * offset + k, (40 + 3 * offset + k) % 64) + 8 * rnd(8);
      younger_data[k] = rnd64();
    end
    word_before = fix_word_now(amo_va);

    fix_vis_log.delete();
    fix_vis_logging = 1;
    amo = dir_amo(0, `LVL_AMO_ADD, 8, amo_va, operand);
    store = dir_uop(1, `LVL_OP_STORE, 1, store_va, 64'(store_byte));
    start = cycle;
    fork
      push(0, amo);
      begin
        wait_cycles(offset);
        push(1, store);
        for (int k = 0; k < 3; k++) push(1, dir_uop(1, `LVL_OP_STORE, 8, younger_va[k], younger_data[k]));
      end
    join
    dir_quiet(0, 4000);
    dir_quiet(1, 4000);
    fix_vis_logging = 0;
    if (cycle - start > 4000) continue;
    finished++;

    // each of thread 1's stores once, in order
    words.delete();
    words.push_back(store_va);
    for (int k = 0; k < 3; k++) words.push_back(younger_va[k]);
    fix_expect_vis(1, words, $sformatf("offset %0d", offset));

    // the AMO ran on the recovered line, before or after the byte store
    ecc_expect_value(amo, "amoadd.d on the recovered line");
    amo_old = dir_value(0, amo, "amoadd.d");
    check = dir_uop(0, `LVL_OP_LOAD, 8, amo_va);
    push(0, check);
    dir_quiet(0);
    word_after = dir_value(0, check, "load of the AMO's word");
    store_first = word_before;
    store_first[8*store_va[2:0]+:8] = store_byte;
    amo_first = word_before + operand;
    amo_first[8*store_va[2:0]+:8] = store_byte;
    if (!(amo_old == word_before && word_after == amo_first) && !(amo_old == store_first && word_after == store_first + operand))
      tb_error($sformatf("offset %0d: amoadd.d of %h at %h returned %h and left %h; the word held %h and thread 1 wrote byte %h at %h",
                         offset, operand, amo_va, amo_old, word_after, word_before, store_byte, store_va));
    for (int k = 0; k < 3; k++) begin
      check = dir_uop(0, `LVL_OP_LOAD, 8, younger_va[k]);
      push(0, check);
      dir_quiet(0);
      if (dir_value(0, check, "load of a younger store") != younger_data[k])
        tb_error($sformatf("offset %0d: thread 0 reads %h at %h, thread 1 stored %h", offset,
                           dir_value(0, check, "load of a younger store"), younger_va[k], younger_data[k]));
    end

    // one recovery, by whichever reader met the half first
    ras_expect_seen(RAS_REFETCHED, '{READER_AMO, READER_DRAIN}, line[11:6], way, half,
                    pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("offset %0d", offset));
  end
  dir_require(finished == 17, "both threads finish within 4,000 cycles at every offset");
endtask

// A STOPPED STORE GROUP AND THE NEXT GROUP OF ITS THREAD
// A byte store misses, and the Grant of its GetM brings the half it writes with a double flip.
// Younger stores of the thread to an exclusive line follow at a swept spacing, so that their
// group is in D2 when the first group stops in D3 for some spacing. Every store is visible
// once, in order, and no checker fires.
task automatic dir_sq_cancel_state();
  int finished = 0;
  ecc_setup(1);
  cfg_l2_latency = 20;
  for (int spacing = 0; spacing <= 40; spacing += 2) begin
    int round = spacing / 2;
    bit [63:0] line = fix_line(200 + round, 4 + round);
    bit [63:0] other = fix_line(260 + round, 32 + round);
    int half = rnd(16);
    bit [63:0] store_va = line + 4 * half + rnd(4);
    bit [7:0] store_byte = 8'(rnd64());
    int first = rnd(39);
    int second = other_bit(first);
    bit [63:0] younger_va[3];
    bit [63:0] younger_data[3];
    bit [63:0] words[$];
    bit [63:0] status, value;
    lvl_uop check;
    longint start;
    ecc_bring(0, other, 0, 1);
    for (int k = 0; k < 3; k++) begin
      younger_va[k] = other + 8 * ((2 * k + round) % 8);
      younger_data[k] = rnd64();
    end
    ras_clear();
    ras_write(REG_RAS_INJECT, ras_inject_word(0, half, 0, first, second, 1));

    fix_vis_log.delete();
    fix_vis_logging = 1;
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 1, store_va, 64'(store_byte)));
    wait_cycles(spacing);
    for (int k = 0; k < 3; k++) push(0, dir_uop(0, `LVL_OP_STORE, 8, younger_va[k], younger_data[k]));
    dir_quiet(0, 4000);
    fix_vis_logging = 0;
    if (cycle - start <= 4000) finished++;
    ras_read(REG_RAS_INJECT, value);
    if (value[0]) tb_error($sformatf("spacing %0d: the flip was not planted in the store's fill", spacing));

    words.delete();
    words.push_back(store_va);
    for (int k = 0; k < 3; k++) words.push_back(younger_va[k]);
    fix_expect_vis(0, words, $sformatf("spacing %0d", spacing));

    check = dir_uop(0, `LVL_OP_LOAD, 1, store_va);
    check.uns = 1;
    push(0, check);
    dir_quiet(0);
    if (dir_value(0, check, "load of the byte store") != 64'(store_byte))
      tb_error($sformatf("spacing %0d: byte %h reads %h, the store wrote %h", spacing, store_va,
                         dir_value(0, check, "load of the byte store"), store_byte));
    for (int k = 0; k < 3; k++) begin
      check = dir_uop(0, `LVL_OP_LOAD, 8, younger_va[k]);
      push(0, check);
      dir_quiet(0);
      if (dir_value(0, check, "load of a younger store") != younger_data[k])
        tb_error($sformatf("spacing %0d: %h reads %h, the store wrote %h", spacing, younger_va[k],
                           dir_value(0, check, "load of a younger store"), younger_data[k]));
    end

    // the drain met the flip in the clean line and had it fetched again
    ras_settle();
    ras_read(REG_RAS_STATUS, status);
    ras_expect(RAS_REFETCHED, READER_DRAIN, line[11:6], ras_status_record(status).way, half,
               pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("spacing %0d", spacing));
  end
  dir_require(finished == 21, "the thread finishes within 4,000 cycles at every spacing");
endtask

// A LOAD THAT JOINS AN MSHR FREED BY A GRANT ERROR
// A younger load of FIX_ERR_LINE misses, and its Grant carries an error. Two older loads of
// an absent line issue on both pipes at a swept delay, so that for some delay they issue in
// the cycle of the Grant's second beat: one allocates the freed MSHR and the other joins it.
// The younger load takes the access fault, and both older loads return their data.
task automatic dir_err_join_freed();
  int reached = 0;
  bit group_random = cfg_group_random;
  ecc_setup(1);
  cfg_l2_latency = 20;
  l2_grant_error[line_of(FIX_ERR_LINE)] = 1;
  for (int delay = 10; delay <= 40; delay++) begin
    bit [63:0] line = fix_line(300 + delay, 16 + delay % 32);
    lvl_uop older[2];
    lvl_uop younger;
    for (int p = 0; p < 2; p++) begin
      older[p] = fixed(dir_uop(0, `LVL_OP_LOAD, 8, line + 8 + 8 * p), delay, -1, -1);
      older[p].ld_pipe_only = p;
    end
    younger = fixed(dir_uop(0, `LVL_OP_LOAD, 8, FIX_ERR_LINE), 0, -1, -1);
    younger.ld_pipe_only = 0;
    fix_err_beats.delete();
    cfg_group_random = 0;
    @(posedge clk);
    push(0, older[0]);
    push(0, older[1]);
    push(0, younger);
    dir_quiet(0, 4000);
    cfg_group_random = group_random;

    ecc_expect_fault(younger, `LVL_EXC_LD_ACCESS, FIX_ERR_LINE, "load answered by a Grant with error");
    for (int p = 0; p < 2; p++) begin
      bit [63:0] expected = fix_word_now(line + 8 + 8 * p);
      ecc_expect_value(older[p], $sformatf("delay %0d: load of an absent line on pipe %0d", delay, p));
      if (!older[p].res_exc && older[p].res_data != expected)
        tb_error($sformatf("delay %0d: load of %h on pipe %0d returned %h, expected %h", delay,
                           line + 8 + 8 * p, p, older[p].res_data, expected));
    end
    // A false fault flushes the younger load, and its new miss brings a later failed Grant, so
    // the case is taken from the round's first one.
    if (older[0].issue_cycle == older[1].issue_cycle && older[0].ld_pipe == 0 && older[1].ld_pipe == 1 &&
        fix_err_beats.size() > 0 && older[0].issue_cycle == fix_err_beats[0])
      reached++;
  end
  l2_grant_error.delete(line_of(FIX_ERR_LINE));
  dir_require(reached > 0, "two loads of an absent line issue in the cycle of a failed Grant's last beat");
endtask

// SELECTOR
task automatic fix_dir_run(string name);
  /*verilator no_inline_task*/
  if (name != "dir_err_join_freed" && !ras_ready(name)) return;
  case (name)
    "dir_sq_cross_cancel": dir_sq_cross_cancel();
    "dir_sq_cancel_state": dir_sq_cancel_state();
    "dir_err_join_freed": dir_err_join_freed();
    default: $fatal(1, "unknown directed test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
