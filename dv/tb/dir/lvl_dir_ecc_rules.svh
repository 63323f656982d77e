// Tests of the error path's ordering rules, included inside module tb after lvl_dir_ecc_meet.svh.

// HELPERS
function automatic int ecc_poison_beats(bit [63:0] pa, longint after);
  int count = 0;
  foreach (u_l2.poison_log[i]) if (u_l2.poison_log[i].line == line_of(pa) && u_l2.poison_log[i].cycle > after) count++;
  return count;
endfunction

function automatic longint ecc_visible_at(int tid, bit [63:0] pa);
  if (!proto_vis_at.exists(tid) || !proto_vis_at[tid].exists(line_of(pa))) return -1;
  return proto_vis_at[tid][line_of(pa)];
endfunction

// Both threads read the value, and neither load faults.
task automatic ecc_expect_read_back(bit [63:0] pa, int nbytes, bit [63:0] value, int threads, string what);
  lvl_uop after[2];
  for (int t = 0; t < threads; t++) begin
    after[t] = dir_uop(t, `LVL_OP_LOAD, nbytes, pa);
    push(t, after[t]);
  end
  for (int t = 0; t < threads; t++) dir_quiet(t);
  for (int t = 0; t < threads; t++) begin
    ecc_expect_value(after[t], what);
    if (!after[t].res_exc && dir_value(t, after[t], what) != value)
      tb_error($sformatf("%s: thread %0d reads %h, expected %h", what, t, dir_value(t, after[t], what), value));
  end
endtask

// STORE BEFORE RECOVERY
// Thread 0 loads a half of an exclusive line with a double error while thread 1 drains a stream
// of stores to other lines of the set, with a whole-half store to the same half placed 2 to 60
// stores into it. When the store lands before the recovery's group, the group reads the half
// clean and does nothing: no event, no refetch, no poison, and the store is read back.
task automatic dir_ecc_store_first();
  int lead[8] = '{2, 6, 12, 20, 28, 36, 48, 60};
  int met = 0;
  ecc_setup(2);
  for (int round = 0; round < 8; round++) begin
    int set = 20 + round;
    bit [63:0] pa = ecc_line(round, set) + 4 * rnd(16);
    bit [63:0] word_pa = pa & ~64'h3;
    bit [63:0] value = 64'h3000_0000 + 64'(round);
    bit [63:0] stream_lines[4];
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    int refetched;
    longint start, visible;
    lvl_uop load;
    foreach (stream_lines[k]) begin
      stream_lines[k] = ecc_line(8 + k, set);
      ecc_bring(1, stream_lines[k], 1);
    end
    ecc_bring(0, pa, 0, 1);
    ecc_way(pa, way);
    ras_clear();
    start = cycle;

    // the load reports the half, then the store overwrites it behind the stream
    ram_flip_data(pa[5:2], way, set, first);
    ram_flip_data(pa[5:2], way, set, second);
    load = dir_uop(0, `LVL_OP_LOAD, 4, word_pa);
    load.ld_pipe_only = round % 2;
    fork
      push(0, load);
      begin
        for (int k = 0; k < lead[round]; k++)
          push(1, dir_uop(1, `LVL_OP_STORE, 8, stream_lines[k % 4] + 8 * rnd(8), rnd64()));
        push(1, dir_uop(1, `LVL_OP_STORE, 4, word_pa, value));
        for (int k = 0; k < 60; k++)
          push(1, dir_uop(1, `LVL_OP_STORE, 8, stream_lines[k % 4] + 8 * rnd(8), rnd64()));
      end
    join
    dir_quiet(1);
    dir_quiet(0);
    ras_settle();
    ecc_expect_value(load, $sformatf("round %0d load of the half", round));

    // a refetch means the recovery came first, which is also legal
    visible = ecc_visible_at(1, pa);
    refetched = fetches_after(pa, start, 1);
    tb_info($sformatf("round %0d: load issued in cycle %0d, store visible in %0d, %0d refetches", round,
                      load.issue_cycle, visible, refetched));
    if (visible <= start) tb_error($sformatf("round %0d: the whole-half store never reached the trace", round));
    else if (refetched == 0 && visible > load.issue_cycle + 4) met++;
    if (refetched > 0) ras_expect(RAS_REFETCHED, load.ld_pipe, set, way, pa[5:2], pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("round %0d recovery", round));
    if (refetched == 0) ecc_expect_word(pa, way, 0, $sformatf("round %0d half after the recovery", round));
    if (ecc_poison_beats(pa, start) != 0)
      tb_error($sformatf("round %0d: %0d poisoned beats of line %h", round, ecc_poison_beats(pa, start),
                         pa & ~64'h3f));

    // the store's value reaches the L2 without poison and comes back from it
    ecc_expect_read_back(word_pa, 4, value, 2, $sformatf("round %0d load of the store", round));
    dir_ext_write(pa ^ 64'h20, 4, rnd64());
    dir_ext_wait();
    if (ecc_poison_beats(pa, start) != 0)
      tb_error($sformatf("round %0d: the probe's answer for line %h is poisoned", round, pa & ~64'h3f));
    ecc_expect_read_back(word_pa, 4, value, 2, $sformatf("round %0d load after the probe", round));
    ras_check_clear($sformatf("round %0d reloads", round));
  end
  dir_require(met > 0, "a whole-half store lands between a load's report and its recovery");
endtask

// SCRUB THEN FLIP
// A dirty line has a single error in one half, and a load queues its scrub. The first round
// times the scrub's write from the load's issue with no second flip. Later rounds flip a second
// bit of the half from 7 cycles before that write to 2 cycles after it. A scrub that read the half
// before the flip must still write the corrected value, so the half ends clean with the last
// written value. A flip before the scrub's read makes a dirty recovery, which poisons the half.
task automatic dir_ecc_scrub_flip();
  longint latency = -1;
  int clean_before_write = 0;
  bit clean_seen = 0;
  ecc_setup(1);
  for (int round = 0; round < 11; round++) begin
    int set = 40 + round;
    bit [63:0] pa = ecc_line(round, set) + 4 * rnd(16);
    int first = rnd(39);
    int second = other_bit(first);
    int offset = 8 - round;  // cycles before the write, round 0 aside
    int way;
    int key;
    longint issued, flipped = -1, written = -1;
    bit [63:0] status;
    bit poisoned;
    lvl_uop load, after;
    ecc_bring(0, pa, 1);
    ecc_way(pa, way);
    ras_clear();
    key = ram_data_key(pa[5:2], way, set);
    ram_watch[key] = 1;
    ram_write_at.delete(key);

    ram_flip_data(pa[5:2], way, set, first);
    model.set_loss(pa, LOSS_MAYBE);
    load = dir_uop(0, `LVL_OP_LOAD, 4, pa & ~64'h3);
    load.ld_pipe_only = 0;
    push(0, load);
    while (!load.ld_issued) @(negedge clk);
    issued = load.issue_cycle;

    // second flip at a fixed distance from the write of round 0
    if (round > 0 && latency > 0) begin
      while (cycle < issued + latency - offset) @(posedge clk);
      flipped = cycle;
      ram_flip_data(pa[5:2], way, set, second);
    end
    for (int waited = 0; waited < 400 && !ram_write_at.exists(key); waited++) @(posedge clk);
    if (ram_write_at.exists(key)) written = ram_write_at[key][0];
    dir_quiet(0);
    ras_settle();
    ram_watch.delete(key);
    if (written < 0) begin
      tb_error($sformatf("round %0d: no write of half %0d after the load in cycle %0d", round, pa[5:2], issued));
      model.set_loss(pa, LOSS_NONE);
      ras_clear();
      continue;
    end
    if (round == 0) latency = written - issued;
    tb_info($sformatf("round %0d: load issued in cycle %0d, second flip in %0d, write in %0d", round, issued,
                      flipped, written));

    // the load's event, then the dirty recovery when the scrub read both flips
    ras_read(REG_RAS_STATUS, status);
    poisoned = status[8+RAS_POISONED];
    ras_expect(RAS_CORRECTED, load.ld_pipe, set, way, pa[5:2], ecc_column(first), 0, 0);
    if (poisoned) begin
      ras_expect(RAS_POISONED, load.ld_pipe, set, way, pa[5:2], pair_syndrome(first, second), 0, 1);
      model.set_loss(pa, LOSS_LOST);
      if (flipped >= written)
        tb_error($sformatf("round %0d: half poisoned by a flip in cycle %0d after the write in cycle %0d", round,
                           flipped, written));
      if (clean_seen)
        tb_error($sformatf("round %0d: flip %0d cycles before the write poisons, a later flip did not", round,
                           written - flipped));
    end else begin
      model.set_loss(pa, LOSS_NONE);
      if (flipped >= 0 && flipped < written) begin
        clean_seen = 1;
        clean_before_write++;
      end
    end
    ras_check_clear($sformatf("round %0d scrub", round));

    // the half holds the last write, clean or with the late flip only
    if (poisoned) begin
      bit [38:0] word, as_read;
      as_read = ecc_encode(ecc_half_value(pa)) ^ (39'd1 << first) ^ (39'd1 << second);
      ram_peek_data(pa[5:2], way, set, word);
      if (word !== ecc_poison(as_read[31:0]))
        tb_error($sformatf("round %0d: half %0d holds %h, expected %h poisoned with its data as read", round,
                           pa[5:2], word, ecc_poison(as_read[31:0])));
    end else if (flipped < 0 || flipped < written) begin
      ecc_expect_word(pa, way, 0, $sformatf("round %0d scrubbed half", round));
      ecc_load(0, pa & ~64'h3, 4, -1, after);
      ecc_expect_value(after, $sformatf("round %0d load after the scrub", round));
    end else begin
      ecc_load(0, pa & ~64'h3, 4, 0, after);
      ecc_expect_value(after, $sformatf("round %0d load of the late flip", round));
      ras_expect(RAS_CORRECTED, 0, set, way, pa[5:2], ecc_column(second), 0);
    end
    ras_check_clear($sformatf("round %0d load after the scrub", round));
  end
  dir_require(clean_before_write > 0, "a second flip lands after the scrub's read and before its write");
endtask

// RETIREMENT OF A RESERVED WAY
// Thread 0 shares line A, and a repair of its way puts the pair in the history. Thread 1's store
// to A sends its upgrade, which the L2 holds for 80 cycles, and a second flip of the way's load
// copy retires the way in that time. Odd rounds flip after the GETM, even rounds before the
// store with the store 1 to 4 cycles behind. The eviction waits for the Grant, so A leaves by
// PutM with the store's data, and no later fill of the set writes the way.
task automatic dir_ecc_reserved_way();
  int met = 0;
  ecc_setup(2);
  for (int round = 0; round < 8; round++) begin
    int set = 12 + 8 * (round % 6) + round / 6;
    bit [63:0] line = ecc_line(round, set);
    bit [63:0] target = line + 8 * (1 + rnd(7));
    bit [63:0] value = 64'h0320_0000_0000 + 64'(round);
    bit flip_late = round % 2;
    int way;
    longint start, getm, granted, visible, putm;
    lvl_uop load, store;
    ecc_bring(0, line, 0);
    ecc_way(line, way);
    ras_clear();

    // the first repair puts the pair in the history
    ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
    ecc_load(0, line, 8, 0, load);
    ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, set, way, 0, 0, 3'b001);
    ras_check_clear($sformatf("round %0d first repair", round));

    // the second retires the way while the upgrade is out
    ecc_watch_set(set);
    start = cycle;
    l2_line_latency[line_of(line)] = 80;
    store = dir_uop(1, `LVL_OP_STORE, 8, target, value);
    load = fixed(dir_uop(0, `LVL_OP_LOAD, 8, line), 0, -1, -1);
    load.ld_pipe_only = 0;
    if (flip_late) begin
      push(1, store);
      proto_wait_req(`LVL_L2REQ_GETM, line, start, $sformatf("round %0d GETM", round));
      ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
      push(0, load);
    end else begin
      ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
      fork
        push(0, load);
        begin
          wait_cycles(1 + round / 2);
          push(1, store);
        end
      join
    end
    dir_quiet(1);
    dir_quiet(0);
    ras_settle();
    l2_line_latency.delete(line_of(line));
    ras_expect(RAS_WAY_RETIRED, READER_LOAD0, set, way, 0, 0, 3'b001, 0, 0);
    ras_check_clear($sformatf("round %0d retirement", round));

    // Grant, store and PutM in that order, which a flip after the GETM must give
    getm = proto_seen(`LVL_L2REQ_GETM, line);
    granted = l2_fill_at.exists(line_of(line)) ? l2_fill_at[line_of(line)] : -1;
    visible = ecc_visible_at(1, line);
    putm = proto_seen(`LVL_L2REQ_PUTM, line);
    tb_info($sformatf("round %0d: GETM in cycle %0d, Grant installed in %0d, store visible in %0d, PutM in %0d",
                      round, getm, granted, visible, putm));
    if (flip_late || putm > start) begin
      if (getm <= start || granted <= getm || putm <= granted || visible < granted || visible > putm)
        tb_error($sformatf("round %0d: GETM in cycle %0d, Grant installed in %0d, store visible in %0d, PutM in %0d",
                           round, getm, granted, visible, putm));
      else met++;
    end

    // the store comes back, and eight misses of the set leave the way alone
    ecc_expect_read_back(target, 8, value, 2, $sformatf("round %0d load of the store", round));
    start = cycle;
    for (int k = 0; k < 8; k++) push(k % 2, dir_uop(k % 2, `LVL_OP_LOAD, 8, ecc_line(64 + 8 * round + k, set)));
    for (int t = 0; t < 2; t++) dir_quiet(t);
    if (tag_writes_after(way, set, start) != 0)
      tb_error($sformatf("round %0d: retired way %0d of set %0d written %0d times by later misses", round, way, set,
                         tag_writes_after(way, set, start)));
    ecc_expect_read_back(target, 8, value, 2, $sformatf("round %0d load after the misses", round));
    ras_check_clear($sformatf("round %0d misses", round));
  end
  dir_require(met > 0, "a retirement meets the upgrade's Grant in its way");
endtask

// PROBE BEHIND A STUCK TAG BIT
// Line A is dirty in a way whose third-copy tag has a stuck bit. Thread 0's store to word 2 of A
// finds the bad parity in D1 and waits, and another core reads A 0 to 3 cycles after the store
// commits. The way retires after its second repair, A leaves by PutM, and the probe and the
// store finish. The store cannot land in the way, because its lookup meets the stuck bit until
// the way is disabled, so it fetches A again with its own GETM after the PutM.
task automatic dir_ecc_stuck_probe();
  ecc_setup(1);
  for (int round = 0; round < 4; round++) begin
    int set = 17 + 8 * round;
    bit [63:0] pa = ecc_line(round, set) + 8;
    bit [63:0] value = 64'h0330_0000_0000 + 64'(round);
    int way;
    int index = rnd(45);
    int committed;
    int answered;
    ext_req_t read_req;
    longint start, visible, putm, getm;
    bit [63:0] status, ce, ue;
    ras_record_t record;
    ecc_bring(0, pa, 1);
    ecc_way(pa, way);
    ras_clear();
    ecc_watch_set(set);
    start = cycle;
    ram_stick_tag(COPY_THIRD, way, set, index);

    // the store waits in the drain when the probe comes
    committed = stat_stores_committed[0];
    push(0, dir_uop(0, `LVL_OP_STORE, 8, pa + 8, value));
    for (int waited = 0; waited < 500 && stat_stores_committed[0] == committed; waited++) @(posedge clk);
    wait_cycles(round);
    read_req.line = line_of(pa);
    read_req.read = 1;
    read_req.mask = 0;
    read_req.data = 0;
    answered = ext_done;
    ext_reqs.push_back(read_req);
    dir_ext_wait();
    for (int waited = 0; waited < 5000 && ext_done == answered; waited++) @(posedge clk);
    if (ext_done == answered) tb_error($sformatf("round %0d: the read by another core never finished", round));
    dir_quiet(0);
    ras_settle();

    // one repair, then the retirement, and nothing after it
    ras_read(REG_RAS_STATUS, status);
    ras_read(REG_RAS_CE_COUNT, ce);
    ras_read(REG_RAS_UE_COUNT, ue);
    record = ras_status_record(status);
    if (!status[0] || status[13:8] != 6'b011000 || record.kind != RAS_TAG_REPAIRED || record.set != set ||
        record.way != way || record.copies != 3'b100 ||
        !(record.reader == READER_DRAIN || record.reader == READER_PROBE) || ce != 2 || ue != 0)
      tb_error($sformatf("round %0d: RAS_STATUS %h, RAS_CE_COUNT %0d, RAS_UE_COUNT %0d, expected a repair by the drain or probe, then the retirement",
                         round, status, ce, ue));
    ras_last_record = record;
    ras_clear();

    // A leaves by PutM, then the store fetches it again
    putm = proto_seen(`LVL_L2REQ_PUTM, pa);
    visible = ecc_visible_at(0, pa);
    getm = proto_seen(`LVL_L2REQ_GETM, pa);
    tb_info($sformatf("round %0d: stuck bit from cycle %0d, probe in %0d, repairs in %0d and %0d, PutM in %0d, GETM in %0d, store visible in %0d",
                      round, start, proto_probed(pa), tag_written_after(way, set, start),
                      tag_written_after(way, set, tag_written_after(way, set, start)), putm, getm, visible));
    if (putm <= start) tb_error($sformatf("round %0d: no PutM of line %h", round, pa & ~64'h3f));
    else if (getm <= putm || visible <= getm)
      tb_error($sformatf("round %0d: PutM in cycle %0d, GETM in %0d, store visible in %0d", round, putm, getm, visible));
    if (tag_writes_after(way, set, start) != 2)
      tb_error($sformatf("round %0d: way %0d of set %0d written %0d times, expected two repairs", round, way, set,
                         tag_writes_after(way, set, start)));
    ram_tag_op(RAM_FREE, COPY_THIRD, way, set);

    // the store comes back, and misses of the set leave the way alone
    ecc_expect_read_back(pa + 8, 8, value, 1, $sformatf("round %0d store's word", round));
    start = cycle;
    for (int k = 0; k < 8; k++) push(0, dir_uop(0, `LVL_OP_LOAD, 8, ecc_line(32 + 8 * round + k, set)));
    dir_quiet(0);
    if (tag_writes_after(way, set, start) != 0)
      tb_error($sformatf("round %0d: retired way %0d of set %0d written by later misses", round, way, set));
    ras_check_clear($sformatf("round %0d misses", round));
  end
endtask

// SELECTOR
task automatic ecc_rules_run(string name);
  if (!ras_ready(name)) return;
  case (name)
    "dir_ecc_store_first": dir_ecc_store_first();
    "dir_ecc_scrub_flip": dir_ecc_scrub_flip();
    "dir_ecc_reserved_way": dir_ecc_reserved_way();
    "dir_ecc_stuck_probe": dir_ecc_stuck_probe();
    default: $fatal(1, "unknown error rule test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
