// Directed tests of clean recoveries and probes beside evictions that wait.

// BOUNDS
// A recovery needs no lock and nothing that a held GRANT or PutAck keeps. With no miss in flight
// its group ends within 16 cycles and its events follow within 4. The misses held here change
// only the traffic beside it, and its 64-cycle priority over the drains bounds that, so 200
// cycles leave a wide margin.
localparam int RECOVER_EVENT_BOUND = 200;

// HELPERS
// Poll RAS_STATUS until the kind is pending. Seen is the cycle of the read, or -1.
task automatic recover_wait_event(int kind, int limit, output longint seen);
  bit [63:0] status;
  longint start = cycle;
  seen = -1;
  while (cycle < start + limit) begin
    ras_read(REG_RAS_STATUS, status);
    if (status[8+kind]) begin
      seen = cycle;
      return;
    end
  end
endtask

// Another core writes the bytes, and the probe of their line must be answered without data.
// Answered is the number of cycles from the probe to its answer, or -1.
task automatic recover_probe(bit [63:0] pa, int nbytes, bit [63:0] value, string what, output int answered);
  longint start = cycle;
  longint probe_sent = -1;
  longint ack, ack_data;
  answered = -1;
  dir_ext_write(pa, nbytes, value);
  for (int waited = 0; waited < 3000; waited++) begin
    @(posedge clk);
    #1;
    if (probe_sent < 0 && proto_probed(pa) >= start) probe_sent = proto_probed(pa);
    if (probe_sent < 0) continue;
    ack = proto_seen(`LVL_L2REQ_PROBE_ACK, pa);
    ack_data = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, pa);
    if (ack_data > probe_sent) begin
      tb_error($sformatf("%s: probe of clean line %h in cycle %0d answered with data", what, pa & ~64'h3f,
                         probe_sent));
      answered = int'(ack_data - probe_sent);
      break;
    end
    if (ack > probe_sent) begin
      answered = int'(ack - probe_sent);
      break;
    end
  end
  tb_info($sformatf("%s: probe of %h in cycle %0d, answered after %0d cycles", what, pa & ~64'h3f, probe_sent,
                    answered));
  if (probe_sent < 0) tb_error($sformatf("%s: the L2 never probed line %h", what, pa & ~64'h3f));
  else if (answered < 0)
    tb_error($sformatf("%s: probe of line %h in cycle %0d not answered in 3000 cycles", what, pa & ~64'h3f,
                       probe_sent));
  else if (answered > PROBE_ANSWER_BOUND)
    tb_error($sformatf("%s: probe of line %h answered after %0d cycles, bound %0d", what, pa & ~64'h3f, answered,
                       PROBE_ANSWER_BOUND));
endtask

// Every word of the line reads the reference model's value without a fault.
task automatic recover_read_line(bit [63:0] line, string what);
  lvl_uop loads[8];
  for (int k = 0; k < 8; k++) begin
    loads[k] = dir_uop(0, `LVL_OP_LOAD, 8, line + 8 * k);
    push(0, loads[k]);
  end
  dir_quiet(0);
  for (int k = 0; k < 8; k++) begin
    ecc_expect_value(loads[k], what);
    if (!loads[k].res_exc && dir_value(0, loads[k], what) != err_word(line + 8 * k))
      tb_error($sformatf("%s: word %h reads %h, the reference model holds %h", what, line + 8 * k,
                         dir_value(0, loads[k], what), err_word(line + 8 * k)));
  end
endtask

// A word index of the line other than those given.
function automatic int recover_other_word(int a, int b = -1);
  int word;
  do word = rnd(8); while (word == a || word == b);
  return word;
endfunction

function automatic longint recover_last_put_ack();
  longint last = -1;
  foreach (proto_put_ack_at[id]) if (proto_put_ack_at[id] > last) last = proto_put_ack_at[id];
  return last;
endfunction

// First tag repair of a way, which puts its pair in the error history.
task automatic recover_first_repair(bit [63:0] line, int way, string what);
  lvl_uop load;
  ram_flip_tag(COPY_LOAD0, way, line[11:6], rnd(45));
  ecc_load(0, line, 8, 0, load);
  ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, line[11:6], way, 0, 0, 3'b001);
  ras_check_clear($sformatf("%s first repair", what));
endtask

// RECOVERY DURING AN UPGRADE
// Line A comes in shared, and RAS_INJECT plants a two-bit flip in one half of its fill. A store
// to another word of A sends its upgrade GETM, which the L2 holds, and a load of the bad half
// asks for a clean recovery. The upgrade reserves nothing, so the recovery decides and
// invalidates A while the GRANT is held. A load of a third word issued after the event must
// then miss and wait for the GRANT. After the GRANT both loads and the store complete, A is
// fetched once and every word of it reads back.
task automatic dir_recover_upgrade();
  ecc_setup(1);
  for (int round = 0; round < 4; round++) begin
    int set = 20 + round;
    bit [63:0] line = ecc_line(100 + round, set);
    int half = round < 2 ? rnd(8) : 8 + rnd(8);
    int fill_word = recover_other_word(half / 2);
    int store_word = recover_other_word(half / 2, fill_word);
    int check_word;
    int first = rnd(39);
    int second = other_bit(first);
    bit [63:0] value = 64'h0360_0000_0000 + 64'(round);
    bit [63:0] inject, bad_value;
    bit [38:0] word, flips;
    string what = $sformatf("round %0d", round);
    int way, gets = 0;
    longint start, getm, decided, released;
    lvl_uop bad_load, check_load;
    do check_word = rnd(8); while (check_word == half / 2 || check_word == store_word);

    // the shared fill takes the flip
    ras_clear();
    ras_write(REG_RAS_INJECT, ras_inject_word(0, half, 0, first, second, 1));
    start = cycle;
    ecc_bring(0, line + 8 * fill_word, 0);
    ras_read(REG_RAS_INJECT, inject);
    if (inject[0]) tb_error($sformatf("%s: RAS_INJECT still armed after the fill", what));
    foreach (l2_get_log[i]) if (l2_get_log[i].line == line_of(line) && l2_get_log[i].cycle > start) begin
      gets++;
      if (l2_get_log[i].granted != 0) tb_error($sformatf("%s: line %h not granted shared", what, line));
    end
    if (gets != 1) tb_error($sformatf("%s: %0d fetches of line %h for its fill", what, gets, line));
    ecc_way(line, way);
    flips = (39'd1 << first) | (39'd1 << second);
    ram_peek_data(half, way, set, word);
    if (word !== (ecc_encode(ecc_half_value(line + 4 * half)) ^ flips))
      tb_error($sformatf("%s: half %0d holds %h after the fill, expected %h", what, half, word,
                         ecc_encode(ecc_half_value(line + 4 * half)) ^ flips));
    ras_check_clear($sformatf("%s fill", what));

    // upgrade held at the L2, then the load of the bad half
    start = cycle;
    l2_line_hold[line_of(line)] = 1;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, line + 8 * store_word, value));
    proto_wait_req(`LVL_L2REQ_GETM, line, start, $sformatf("%s upgrade GETM", what));
    getm = proto_seen(`LVL_L2REQ_GETM, line);
    bad_load = dir_uop(0, `LVL_OP_LOAD, 4, line + 4 * half);
    bad_load.ld_pipe_only = round % 2;
    push(0, bad_load);

    // the recovery decides without the GRANT, and A is gone
    recover_wait_event(RAS_REFETCHED, RECOVER_EVENT_BOUND, decided);
    if (decided < 0)
      tb_error($sformatf("%s: no REFETCHED event within %0d cycles while the GRANT of %h is held", what,
                         RECOVER_EVENT_BOUND, line));
    wait_cycles(16);
    check_load = dir_uop(0, `LVL_OP_LOAD, 8, line + 8 * check_word);
    push(0, check_load);
    wait_cycles(100);
    if (check_load.res_valid)
      tb_error($sformatf("%s: load of %h returned in cycle %0d, after the recovery and before the GRANT", what,
                         line + 8 * check_word, check_load.res_cycle));
    if (bad_load.res_valid)
      tb_error($sformatf("%s: load of the bad half returned in cycle %0d, before the GRANT", what,
                         bad_load.res_cycle));
    if (proto_seen(`LVL_L2REQ_GETM, line) != getm || proto_seen(`LVL_L2REQ_GETS, line) > start)
      tb_error($sformatf("%s: a second request for %h while its GETM is held", what, line));

    // the GRANT
    released = cycle;
    l2_line_hold.delete(line_of(line));
    dir_wait_result(bad_load, $sformatf("%s load of the bad half", what));
    dir_wait_result(check_load, $sformatf("%s load after the recovery", what));
    dir_quiet(0);
    tb_info($sformatf("%s: GETM in cycle %0d, REFETCHED seen by %0d, GRANT released in %0d, loads back in %0d and %0d",
                      what, getm, decided, released, bad_load.res_cycle, check_load.res_cycle));
    ecc_expect_value(bad_load, $sformatf("%s load of the bad half", what));
    ecc_expect_value(check_load, $sformatf("%s load after the recovery", what));
    if (bad_load.res_cycle <= released || check_load.res_cycle <= released)
      tb_error($sformatf("%s: loads returned in cycles %0d and %0d, the GRANT was released in %0d", what,
                         bad_load.res_cycle, check_load.res_cycle, released));
    bad_value = dir_value(0, bad_load, "bad half");
    if (!bad_load.res_exc && bad_value[31:0] != ecc_half_value(line + 4 * half))
      tb_error($sformatf("%s: bad half reads %h, the reference model holds %h", what, bad_value[31:0],
                         ecc_half_value(line + 4 * half)));
    if (!check_load.res_exc && dir_value(0, check_load, "third word") != err_word(line + 8 * check_word))
      tb_error($sformatf("%s: word %0d reads %h, the reference model holds %h", what, check_word,
                         dir_value(0, check_load, "third word"), err_word(line + 8 * check_word)));
    if (ecc_visible_at(0, line) <= getm)
      tb_error($sformatf("%s: the store to %h never became visible after its GETM", what, line + 8 * store_word));
    if (err_word(line + 8 * store_word) != value)
      tb_error($sformatf("%s: the reference model holds %h at %h, the store wrote %h", what,
                         err_word(line + 8 * store_word), line + 8 * store_word, value));
    if (fetches_after(line, start, 0) != 1)
      tb_error($sformatf("%s: %0d requests for %h after the store, expected its GETM only", what,
                         fetches_after(line, start, 0), line));

    // one refetch event, and the line reads back clean
    ras_expect(RAS_REFETCHED, bad_load.ld_pipe, set, way, half, pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("%s recovery", what));
    recover_read_line(line, $sformatf("%s read-back", what));
    ras_check_clear($sformatf("%s read-back", what));
  end
endtask

// PROBES WHILE A RECOVERY'S EVICTION WAITS
// Line B is shared and a load of a half with a double error asks for its clean recovery while
// an eviction of the error path waits. In even rounds way W of line X retires while the store
// to X waits for its upgrade's GRANT, so the retirement's eviction waits for the MSHR, and B
// lies in X's set in rounds 0 and 4 and in another set otherwise. In odd rounds B's own upgrade
// is held. Rounds 0 to 3 wait for the REFETCHED event before the probes, rounds 4 to 7 send them
// a fixed delay after the load's first issue, when the group may not have decided yet.
//
// The L2 then writes the bad half of B through a probe to I, and afterwards a word of an
// unrelated shared line U. B's line is clean and has no writeback entry and no tag error. The
// only listed wait that can meet the probe of B is a maintenance group's lock until the group
// has decided, a drain-pipe lock of at most four cycles and the bank wait, and none meets the
// probe of U. PROBE_ANSWER_BOUND, derived for dir_probe_retire_wait with an eight-cycle lock,
// therefore covers both, and both answers are PROBE_ACK. Every miss of B stays held until both
// probes are answered, so the bad half's load returns the probe's value.
task automatic dir_recover_probe_wait();
  int saved_latency = cfg_l2_latency;
  int decided_rounds = 0;
  ecc_setup(1);
  cfg_l2_latency = 30;
  for (int round = 0; round < 8; round++) begin
    bit behind_retire = round % 2 == 0;
    bit on_event = round < 4;
    int delay = 2 + 4 * (round - 4);
    int set_x = 24 + round;
    int set_b = behind_retire && round % 4 == 0 ? set_x : 40 + round;
    bit [63:0] x = ecc_line(120 + round, set_x);
    bit [63:0] b = ecc_line(140 + round, set_b);
    bit [63:0] u = ecc_line(160 + round, 60);
    int half = rnd(16);
    int store_word = recover_other_word(half / 2);
    int first = rnd(39);
    int second = other_bit(first);
    bit [63:0] store_value = 64'h0370_0000_0000 + 64'(round);
    bit [63:0] probe_value = 64'h0371_0000 + 64'(round);
    string what = $sformatf("round %0d (%s, %s)", round, behind_retire ? "behind a retirement" : "own upgrade",
                            on_event ? "after the event" : $sformatf("%0d cycles after the load", delay));
    bit [63:0] status, bad_value;
    bit refetched;
    int way_x, way_b, answered_b, answered_u;
    longint start, getm, seen, released;
    lvl_uop held_load, bad_load;

    if (behind_retire) ecc_bring(0, x, 0);
    ecc_bring(0, b + 8 * store_word, 0);
    ecc_bring(0, u, 0);
    ecc_way(b, way_b);
    ras_clear();

    // the eviction that waits
    start = cycle;
    if (behind_retire) begin
      ecc_way(x, way_x);
      recover_first_repair(x, way_x, what);
      start = cycle;
      l2_line_hold[line_of(x)] = 1;
      push(0, dir_uop(0, `LVL_OP_STORE, 8, x + 8, store_value));
      proto_wait_req(`LVL_L2REQ_GETM, x, start, $sformatf("%s upgrade GETM of X", what));
      getm = proto_seen(`LVL_L2REQ_GETM, x);
      ram_flip_tag(COPY_LOAD0, way_x, set_x, rnd(45));
      held_load = dir_uop(0, `LVL_OP_LOAD, 8, x + 16);
      held_load.ld_pipe_only = 0;
      push(0, held_load);
      recover_wait_event(RAS_WAY_RETIRED, RECOVER_EVENT_BOUND, seen);
      if (seen < 0) tb_error($sformatf("%s: way %0d of set %0d not retired", what, way_x, set_x));
      wait_cycles(20);
      l2_line_hold[line_of(b)] = 1;
    end else begin
      l2_line_hold[line_of(b)] = 1;
      push(0, dir_uop(0, `LVL_OP_STORE, 8, b + 8 * store_word, store_value));
      proto_wait_req(`LVL_L2REQ_GETM, b, start, $sformatf("%s upgrade GETM of B", what));
      getm = proto_seen(`LVL_L2REQ_GETM, b);
    end

    // the recovery of B
    ram_flip_data(half, way_b, set_b, first);
    ram_flip_data(half, way_b, set_b, second);
    bad_load = dir_uop(0, `LVL_OP_LOAD, 4, b + 4 * half);
    bad_load.ld_pipe_only = round / 2 % 2;
    push(0, bad_load);
    if (on_event) begin
      recover_wait_event(RAS_REFETCHED, RECOVER_EVENT_BOUND, seen);
      if (seen < 0) tb_error($sformatf("%s: no REFETCHED event for B within %0d cycles", what, RECOVER_EVENT_BOUND));
    end else begin
      while (!bad_load.ld_issued) @(negedge clk);
      while (cycle < bad_load.issue_cycle + delay) @(posedge clk);
    end

    // both probes while every GRANT is held
    recover_probe(b + 4 * half, 4, probe_value, $sformatf("%s probe of B", what), answered_b);
    recover_probe(u + 8 * rnd(8), 8, rnd64(), $sformatf("%s probe of U", what), answered_u);
    if (l2_fill_at.exists(line_of(b)) && l2_fill_at[line_of(b)] > start ||
        behind_retire && l2_fill_at.exists(line_of(x)) && l2_fill_at[line_of(x)] > start)
      tb_error($sformatf("%s: a held GRANT reached the L1D before the probes were answered", what));
    if (bad_load.res_valid)
      tb_error($sformatf("%s: load of B's bad half returned in cycle %0d while B's miss is held", what,
                         bad_load.res_cycle));

    // the GRANTs
    released = cycle;
    l2_line_hold.delete(line_of(b));
    l2_line_hold.delete(line_of(x));
    dir_wait_result(bad_load, $sformatf("%s load of B's bad half", what));
    if (behind_retire) dir_wait_result(held_load, $sformatf("%s load of X", what));
    dir_quiet(0);
    ras_settle();

    // events, with the refetch optional only when the probe may have come first
    ras_read(REG_RAS_STATUS, status);
    refetched = status[8+RAS_REFETCHED];
    if (refetched) decided_rounds++;
    if (on_event && !refetched) tb_error($sformatf("%s: REFETCHED no longer pending", what));
    if (behind_retire) ras_expect(RAS_WAY_RETIRED, READER_LOAD0, set_x, way_x, 0, 0, 3'b001, 0, 0);
    if (refetched)
      ras_expect(RAS_REFETCHED, bad_load.ld_pipe, set_b, way_b, half, pair_syndrome(first, second), 0,
                 behind_retire ? 1 : 0);
    ras_check_clear($sformatf("%s events", what));
    tb_info($sformatf("%s: GETM in cycle %0d, probes answered after %0d and %0d cycles, GRANTs released in %0d, B refetched %0d",
                      what, getm, answered_b, answered_u, released, refetched));

    // values after the GRANTs
    ecc_expect_value(bad_load, $sformatf("%s load of B's bad half", what));
    bad_value = dir_value(0, bad_load, "B's bad half");
    if (!bad_load.res_exc && bad_value[31:0] != probe_value[31:0])
      tb_error($sformatf("%s: B's bad half reads %h, the probe wrote %h", what, bad_value[31:0], probe_value[31:0]));
    if (ecc_half_value(b + 4 * half) != probe_value[31:0])
      tb_error($sformatf("%s: the reference model holds %h in B's bad half, the probe wrote %h", what,
                         ecc_half_value(b + 4 * half), probe_value[31:0]));
    if (behind_retire) ecc_expect_value(held_load, $sformatf("%s load of X", what));
    if (ecc_visible_at(0, behind_retire ? x : b) <= getm)
      tb_error($sformatf("%s: the store never became visible after its GETM in cycle %0d", what, getm));
    recover_read_line(b, $sformatf("%s read-back of B", what));
    if (behind_retire) recover_read_line(x, $sformatf("%s read-back of X", what));
    recover_read_line(u, $sformatf("%s read-back of U", what));
    if (err_word(behind_retire ? x + 8 : b + 8 * store_word) != store_value)
      tb_error($sformatf("%s: the reference model lost the store of %h", what, store_value));
    ras_check_clear($sformatf("%s read-back", what));
  end
  cfg_l2_latency = saved_latency;
  dir_require(decided_rounds >= 4, "probes of B after its recovery has decided");
endtask

// PROBE WITH THE WRITEBACK BUFFER FULL
// Eight dirty lines fill set S, and misses of S evict dirty lines until four PutMs are out. The
// L2 keeps every PutAck, so the four writeback entries stay taken. A dirty line R of another
// set, whose way has one repair in the history, is then retired by a second repair, and its
// eviction needs a writeback entry. A probe of an unrelated shared line U must be answered
// while no PutAck has been sent. U is clean, unlocked and has no writeback entry or tag error,
// and the started PutMs are of other lines, so none of the listed waits applies and the bound
// of dir_probe_retire_wait holds. After the PutAcks R leaves by PutM and every line reads back.
task automatic dir_probe_wb_full();
  ecc_setup(1);
  for (int round = 0; round < 2; round++) begin
    int set = 30 + round;
    int set_r = 46 + round;
    bit [63:0] r = ecc_line(180 + round, set_r);
    bit [63:0] u = ecc_line(182 + round, 58);
    bit [63:0] dirty[8];
    string what = $sformatf("round %0d", round);
    int way_r, answered, putms = 0;
    longint start, seen, released, putm_r;
    lvl_uop load, held_load;

    // the dirty set, the dirty line R and the shared line U
    foreach (dirty[k]) begin
      dirty[k] = ecc_line(200 + k, set);
      ecc_bring(0, dirty[k], 1);
    end
    ecc_bring(0, r, 1);
    ecc_bring(0, u, 0);
    ecc_way(r, way_r);
    ras_clear();
    recover_first_repair(r, way_r, what);

    // misses of S until four PutMs wait for their PutAcks
    start = cycle;
    l2_put_ack_hold = 1;
    for (int k = 0; k < 8 && putms < 4; k++) begin
      ecc_load(0, ecc_line(210 + k, set), 8, -1, load);
      dir_quiet(0);
      putms = 0;
      foreach (dirty[j]) if (proto_seen(`LVL_L2REQ_PUTM, dirty[j]) > start) putms++;
    end
    if (putms != 4) begin
      tb_error($sformatf("%s: %0d PutMs from set %0d, expected four", what, putms, set));
      l2_put_ack_hold = 0;
      dir_quiet(0);
      continue;
    end
    wait_cycles(20);

    // the second repair retires R's way
    ram_flip_tag(COPY_LOAD0, way_r, set_r, rnd(45));
    held_load = dir_uop(0, `LVL_OP_LOAD, 8, r + 16);
    held_load.ld_pipe_only = 0;
    push(0, held_load);
    recover_wait_event(RAS_WAY_RETIRED, RECOVER_EVENT_BOUND, seen);
    if (seen < 0) tb_error($sformatf("%s: way %0d of set %0d not retired", what, way_r, set_r));
    wait_cycles(20);
    dir_require(proto_seen(`LVL_L2REQ_PUTM, r) <= start, $sformatf("%s: R's eviction waits for a writeback entry",
                                                                    what));

    // the probe before any PutAck
    recover_probe(u + 8 * rnd(8), 8, rnd64(), $sformatf("%s probe of U", what), answered);
    if (recover_last_put_ack() > start)
      tb_error($sformatf("%s: a PutAck in cycle %0d while the L2 keeps them", what, recover_last_put_ack()));

    // the PutAcks, then R leaves
    released = cycle;
    l2_put_ack_hold = 0;
    dir_wait_result(held_load, $sformatf("%s load of R", what));
    dir_quiet(0);
    for (int waited = 0; waited < 2000 && proto_seen(`LVL_L2REQ_PUTM, r) <= start; waited++) @(posedge clk);
    putm_r = proto_seen(`LVL_L2REQ_PUTM, r);
    tb_info($sformatf("%s: retirement seen by %0d, probe answered after %0d cycles, PutAcks released in %0d, PutM of R in %0d",
                      what, seen, answered, released, putm_r));
    if (putm_r <= start) tb_error($sformatf("%s: no PutM of the retired line %h", what, r));
    else if (putm_r <= released)
      tb_error($sformatf("%s: PutM of R in cycle %0d, before any writeback entry was freed in %0d", what, putm_r,
                         released));
    ecc_expect_value(held_load, $sformatf("%s load of R", what));
    ras_settle();
    ras_expect(RAS_WAY_RETIRED, READER_LOAD0, set_r, way_r, 0, 0, 3'b001, 0, 0);
    ras_check_clear($sformatf("%s retirement", what));

    // every line reads back
    recover_read_line(r, $sformatf("%s read-back of R", what));
    recover_read_line(u, $sformatf("%s read-back of U", what));
    foreach (dirty[k]) recover_read_line(dirty[k], $sformatf("%s read-back of dirty line %0d", what, k));
    ras_check_clear($sformatf("%s read-back", what));
  end
endtask

// SELECTOR
task automatic recover_probe_run(string name);
  /*verilator no_inline_task*/
  if (!ras_ready(name)) return;
  case (name)
    "dir_recover_upgrade": dir_recover_upgrade();
    "dir_recover_probe_wait": dir_recover_probe_wait();
    "dir_probe_wb_full": dir_probe_wb_full();
    default: $fatal(1, "unknown recovery probe test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
