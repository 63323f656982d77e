// Directed tests of probes beside a way retirement, misaligned GRANT errors and scrubs beside fills.

// ADDRESS MAP
localparam bit [63:0] FIX_MISS_BASE = 64'h110500;  // Bare addresses of the misaligned loads

// PROBE BESIDE A RETIREMENT
// Set S is full of shared lines. A repair of way W's load copy 0 puts {S, W} in the history, the
// line is probed out and a new shared line A2 fills W. A store to A2 sends its upgrade GETM,
// which the L2 holds, and in the main round a second flip of copy 0 retires W, whose eviction
// then waits for the upgrade's MSHR. The control round leaves the second flip out. In both, the
// L2 then probes an unrelated shared line of set P to I.
//
// The probe's line is not locked, has no writeback entry and no tag error, so none of the
// listed waits of a probe applies (drain lock, AMO lock, bank wait, started PUTM, maintenance
// lock, tag repair), and the wait "while an MSHR or a fill holds the way" belongs to the
// retirement's eviction alone. The documents give no figure for the probe pipe itself, so the
// bound adds the longest lock wait (eight cycles), P0 and P1, a lost tag port and a fill's bank
// writes, and an answer slot behind a GRANT_ACK and a second beat, and rounds it up to 24 cycles.
localparam int PROBE_ANSWER_BOUND = 24;

task automatic fix_probe_retire_wait();
  int saved_latency = cfg_l2_latency;
  ecc_setup(1);
  cfg_l2_latency = 30;
  for (int round = 0; round < 2; round++) begin
    bit retire = round == 1;
    int set = retire ? 11 : 19;
    int probe_set = retire ? 40 : 48;
    bit [63:0] lines[8];
    bit [63:0] a2 = ecc_line(8, set);
    bit [63:0] probed_line = ecc_line(0, probe_set);
    bit [63:0] target = a2 + 8;
    bit [63:0] value = 64'h0340_0000_0000 + 64'(round);
    string what = retire ? "retirement round" : "control round";
    int way, way_a2;
    int answered = -1;
    longint start, getm, probe_sent = -1, ack;
    lvl_uop load;

    // set full of shared lines, and the unrelated shared line
    foreach (lines[k]) begin
      lines[k] = ecc_line(k, set);
      ecc_bring(0, lines[k], 0);
    end
    ecc_bring(0, probed_line, 0);
    ecc_way(lines[0], way);
    ras_clear();

    // first repair, then the line leaves and A2 takes its way
    ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
    ecc_load(0, lines[0], 8, 0, load);
    ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, set, way, 0, 0, 3'b001);
    ras_check_clear($sformatf("%s first repair", what));
    dir_ext_write(lines[0], 8, rnd64());
    dir_ext_wait();
    wait_cycles(40);
    ecc_bring(0, a2, 0);
    ecc_way(a2, way_a2);
    if (way_a2 != way) begin
      tb_error($sformatf("%s: line %h filled way %0d, not the freed way %0d", what, a2, way_a2, way));
      continue;
    end

    // upgrade held at the L2, then the second flip
    start = cycle;
    l2_line_hold[line_of(a2)] = 1;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, target, value));
    proto_wait_req(`LVL_L2REQ_GETM, a2, start, $sformatf("%s upgrade GETM", what));
    getm = proto_seen(`LVL_L2REQ_GETM, a2);
    if (retire) ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
    load = dir_uop(0, `LVL_OP_LOAD, 8, a2 + 16);
    load.ld_pipe_only = 0;
    push(0, load);
    wait_cycles(60);

    // probe of the unrelated line while the GRANT is held
    start = cycle;
    dir_ext_write(probed_line, 8, rnd64());
    for (int waited = 0; waited < 3000; waited++) begin
      @(posedge clk);
      #1;
      if (probe_sent < 0 && proto_probed(probed_line) > start) probe_sent = proto_probed(probed_line);
      ack = proto_seen(`LVL_L2REQ_PROBE_ACK, probed_line);
      if (probe_sent >= 0 && ack > probe_sent) begin
        answered = int'(ack - probe_sent);
        break;
      end
    end
    tb_info($sformatf("%s: GETM in cycle %0d, probe of %h in %0d, answered after %0d cycles", what, getm,
                      probed_line, probe_sent, answered));
    if (probe_sent < 0)
      tb_error($sformatf("%s: the L2 never probed line %h", what, probed_line));
    else if (answered < 0)
      tb_error($sformatf("%s: probe of line %h in cycle %0d not answered in 3000 cycles while the GRANT of %h is held",
                         what, probed_line, probe_sent, a2));
    else if (answered > PROBE_ANSWER_BOUND)
      tb_error($sformatf("%s: probe of line %h answered after %0d cycles, bound %0d", what, probed_line, answered,
                         PROBE_ANSWER_BOUND));

    // the GRANT goes out and the retirement and the store finish
    l2_line_hold.delete(line_of(a2));
    dir_ext_wait();
    dir_wait_result(load, $sformatf("%s load of A2", what));
    dir_quiet(0);
    ras_settle();
    if (retire) ras_expect(RAS_WAY_RETIRED, READER_LOAD0, set, way, 0, 0, 3'b001, 0, 0);
    ras_check_clear($sformatf("%s after the GRANT", what));
    if (ecc_visible_at(0, a2) <= getm)
      tb_error($sformatf("%s: the store to %h never became visible after its GETM in cycle %0d", what, target,
                         getm));
    ecc_expect_read_back(target, 8, value, 1, $sformatf("%s load of the store", what));
    if (err_word(target) != value)
      tb_error($sformatf("%s: the reference model holds %h at %h, the store wrote %h", what,
                         err_word(target), target, value));
  end
  cfg_l2_latency = saved_latency;
endtask

// MISALIGNED LOAD WITH A GRANT ERROR
// A 2-byte load at offset 0x3F of a line is split into part 0 (the last byte of the line) and part
// 1 (the first byte of the next line). The faulting part's VA is the load access fault's tval.
task automatic fix_mis_tval_part1();
  dir_need_threads(1);
  cfg_keep_retired = 1;
  cfg_issue_delay_max = 0;
  cfg_flush_per_mille = 0;
  for (int round = 0; round < 3; round++) begin
    bit [63:0] low_line = FIX_MISS_BASE + 64'(round) * 64'h1_0000;
    bit [63:0] high_line = low_line + 64'h40;
    bit [63:0] va = low_line + 64'h3F;
    bit [63:0] tval = round == 1 ? va : high_line;
    string what = round == 0 ? "part 1 misses with error" :
        round == 1 ? "part 0 misses with error" : "both miss, part 1 with error";
    lvl_uop u;

    // the hit part's line comes in first
    if (round == 0) ecc_load(0, low_line, 8, -1, u);
    if (round == 1) ecc_load(0, high_line, 8, -1, u);
    dir_quiet(0);

    l2_grant_error[line_of(round == 1 ? low_line : high_line)] = 1;
    u = dir_uop(0, `LVL_OP_LOAD, 2, va);
    push(0, u);
    dir_wait_result(u, $sformatf("%s: load of %h", what, va));
    ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, tval, what);
    dir_quiet(0);
    l2_grant_error.delete(line_of(round == 1 ? low_line : high_line));
  end
endtask

// SCRUB BESIDE A FILL
// A load of line X misses, and RAS_INJECT plants a single flip in half 0 of its fill. A store to
// line Y of the same set follows. Both misses are held at the L2 and released from 0 to 47
// cycles apart, Y after X. The load's replay corrects the half and queues its scrub, and Y's fill
// writes another way of the set. Each round uses a fresh set, so X lands in way 0 and Y in way 1.
// A GRANT takes two beats, so Y's first beat comes at least two cycles after X's.
task automatic fix_ecc_scrub_fill_way();
  int delays[$];
  bit met = 0;
  ecc_setup(1);
  for (int delay = 0; delay < 48; delay++) begin
    int set = 12 + delay;
    bit [63:0] x = ecc_line(0, set);
    bit [63:0] y = ecc_line(1, set);
    bit [63:0] value = 64'h0350_0000_0000 + 64'(delay);
    int index = rnd(39);
    int way_x;
    longint start, x_beat = -1, y_beat = -1;
    lvl_uop load, after;
    ras_clear();
    ras_write(REG_RAS_INJECT, ras_inject_word(0, 0, 0, index, 0, 0));

    // both misses reach the L2 and wait there
    start = cycle;
    l2_line_hold[line_of(x)] = 1;
    l2_line_hold[line_of(y)] = 1;
    l2_line_latency[line_of(x)] = 1;
    l2_line_latency[line_of(y)] = 1;
    load = dir_uop(0, `LVL_OP_LOAD, 4, x);
    load.ld_pipe_only = 0;
    push(0, load);
    push(0, dir_uop(0, `LVL_OP_STORE, 8, y + 8, value));
    proto_wait_req(`LVL_L2REQ_GETS, x, start, $sformatf("delay %0d GETS of X", delay));
    proto_wait_req(`LVL_L2REQ_GETM, y, start, $sformatf("delay %0d GETM of Y", delay));

    // X's GRANT, then Y's after the delay
    l2_line_hold.delete(line_of(x));
    wait_cycles(delay);
    l2_line_hold.delete(line_of(y));
    dir_wait_result(load, $sformatf("delay %0d load of X", delay));
    dir_quiet(0);
    l2_line_latency.delete(line_of(x));
    l2_line_latency.delete(line_of(y));
    ras_settle();
    if (l2_fill_at.exists(line_of(x)) && l2_fill_at[line_of(x)] > start) x_beat = l2_fill_at[line_of(x)] - 3;
    if (l2_fill_at.exists(line_of(y)) && l2_fill_at[line_of(y)] > start) y_beat = l2_fill_at[line_of(y)] - 3;
    if (x_beat < 0 || y_beat < 0) tb_error($sformatf("delay %0d: GRANT of X in cycle %0d, of Y in %0d", delay, x_beat,
                                                     y_beat));
    else delays.push_back(int'(y_beat - x_beat));
    if (y_beat - x_beat >= 11 && y_beat - x_beat <= 13) met = 1;
    tb_info($sformatf("delay %0d: first GRANT beat of X in cycle %0d, of Y in %0d", delay, x_beat, y_beat));

    // the load's corrected event, the scrubbed half and the store
    ecc_expect_value(load, $sformatf("delay %0d load of X", delay));
    ecc_way(x, way_x);
    ras_expect(RAS_CORRECTED, load.ld_pipe, set, way_x, 0, ecc_column(index), 0);
    ras_check_clear($sformatf("delay %0d scrub", delay));
    ecc_expect_word(x, way_x, 0, $sformatf("delay %0d half 0 of X after the scrub", delay));
    if (ecc_visible_at(0, y) <= start)
      tb_error($sformatf("delay %0d: the store to %h never became visible", delay, y + 8));
    ecc_expect_read_back(y + 8, 8, value, 1, $sformatf("delay %0d load of Y's store", delay));
    ecc_load(0, x, 4, -1, after);
    ecc_expect_value(after, $sformatf("delay %0d load of X after the scrub", delay));
    ras_check_clear($sformatf("delay %0d reloads", delay));
  end
  tb_info($sformatf("Y's GRANT after X's by %p cycles", delays));
  dir_require(delays.size() == 48, "every round's fills reach the L1D");
  dir_require(met, "Y's GRANT 11 to 13 cycles after X's");
endtask

// SELECTOR
task automatic fix_miss_run(string name);
  /*verilator no_inline_task*/
  if (name != "dir_mis_tval_part1" && !ras_ready(name)) return;
  case (name)
    "dir_probe_retire_wait": fix_probe_retire_wait();
    "dir_mis_tval_part1": fix_mis_tval_part1();
    "dir_ecc_scrub_fill_way": fix_ecc_scrub_fill_way();
    default: $fatal(1, "unknown miss repair test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
