// Tests of errors that meet other requests of their set or line, included inside module tb
// after lvl_dir_ecc.svh.

// PLRU VICTIM
// Loads of the ways beside the target on each level of the tree turn every node on its path
// towards it, so the next miss of the set takes it when no way of the set is invalid.
task automatic ecc_make_victim(bit [63:0] lines[8], int ways[8], int target);
  for (int level = 0; level < 3; level++) begin
    lvl_uop u;
    int sibling = target ^ (1 << level);
    foreach (ways[k]) if (ways[k] == sibling) ecc_load(0, lines[k] & ~64'h7, 8, -1, u, 1);
  end
endtask

// OWNERSHIP REQUEST IN A SET WITH A FLIPPED THIRD COPY
// Thread 1 holds every MSHR with misses at the L2, so a committed store of thread 0 waits
// for one with its ownership request. While it waits, the third copy of a valid way of its
// set is flipped. When an MSHR frees, the group starts again at D0, its D1 lookup finds the
// flip and waits for the repair, and only then does its GETM leave. Odd rounds upgrade the shared line of the flipped way
// itself, even rounds fetch another line of the set.
task automatic dir_tag_own();
  ecc_setup(2);
  // thread 1 waits on its misses for long, and must not become miss-bound and lose LQ entries
  csr_write_reg(8'h30, 64'hFFFF);  // SHARE_THRESH
  for (int round = 0; round < 4; round++) begin
    int set = 5 + 8 * round;
    bit [63:0] line = ecc_line(round, set);
    bit upgrade = round % 2;
    bit [63:0] target = (upgrade ? line : ecc_line(16 + round, set)) + 8 * rnd(8);
    bit [63:0] value = 64'h0a11_0000_0000 + round;
    bit [63:0] held[$];
    int way;
    longint start, repaired, visible, committed;
    lvl_uop store, after[2];
    ecc_bring(0, line, 0);
    ecc_way(line, way);
    ras_clear();
    ecc_watch_set(set);
    start = cycle;
    ecc_fill_mshrs(1, set, 32 + 16 * round, held);
    store = dir_uop(0, `LVL_OP_STORE, 8, target, value);
    committed = stat_stores_committed[0];
    push(0, store);

    // the store commits and its drain looks the line up before the flip
    for (int waited = 0; waited < 500 && stat_stores_committed[0] == committed; waited++) @(posedge clk);
    wait_cycles(30);
    if (!model.fifo_empty(0))
      ram_flip_tag(COPY_THIRD, way, set, rnd(45));
    else
      tb_error($sformatf("round %0d: the store became visible with every MSHR busy", round));
    wait_cycles(10);
    l2_line_hold.delete(line_of(held[0]));
    dir_quiet(0);
    ecc_release(held);
    dir_quiet(1);
    ras_settle();
    ras_expect(RAS_TAG_REPAIRED, READER_DRAIN, set, way, 0, 0, 3'b100);
    ras_check_clear($sformatf("round %0d", round));
    ecc_expect_set_held(set, way, start, $sformatf("round %0d", round));

    // the store is visible after the repair and both threads read it
    repaired = tag_written_after(way, set, start);
    visible = proto_vis_at.exists(0) && proto_vis_at[0].exists(line_of(target)) ?
        proto_vis_at[0][line_of(target)] : -1;
    if (visible <= repaired)
      tb_error($sformatf("round %0d: store visible in cycle %0d, repair in cycle %0d", round, visible,
                         repaired));
    for (int t = 0; t < 2; t++) begin
      after[t] = dir_uop(t, `LVL_OP_LOAD, 8, target);
      push(t, after[t]);
    end
    for (int t = 0; t < 2; t++) dir_quiet(t);
    for (int t = 0; t < 2; t++)
    if (dir_value(t, after[t], "load of the store") != value)
      tb_error($sformatf("round %0d: thread %0d reads %h after the store", round, t,
                         dir_value(t, after[t], "load of the store")));
  end
endtask

// RETIREMENT UNDER A DRAIN'S LOCK
// The second tag repair of the way of an exclusive line retires it while a store of thread 1
// drains into the line, over a range of offsets. The eviction waits for the drain's lock, so
// the store leaves in the PutM or lands in a new way. The retired way is never written
// again, and a probe and eight misses of the set still finish.
task automatic dir_ecc_retire_lock();
  int met = 0;
  ecc_setup(2);
  for (int round = 0; round < 8; round++) begin
    int set = 3 + 8 * round;
    bit [63:0] line = ecc_line(round, set);
    bit [63:0] value = 64'h0b10_0000_0000 + round;
    int way;
    longint start, putm;
    lvl_uop load, store, after[2];
    ecc_bring(0, line, 0, 1);
    ecc_way(line, way);
    ras_clear();

    // the first repair puts the pair in the history
    ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
    ecc_load(0, line, 8, 0, load);
    ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, set, way, 0, 0, 3'b001);
    ras_check_clear($sformatf("round %0d first repair", round));

    // the second retires the way
    ecc_watch_set(set);
    start = cycle;
    tb_info($sformatf("round %0d: second flip of way %0d of set %0d", round, way, set));
    ram_flip_tag(COPY_LOAD0, way, set, rnd(45));
    load = fixed(dir_uop(0, `LVL_OP_LOAD, 8, line + 8), 0, -1, -1);
    load.ld_pipe_only = 0;
    store = fixed(dir_uop(1, `LVL_OP_STORE, 8, line, value), -1, 0, 0);
    fork
      push(1, store);
      begin
        wait_cycles(round);
        push(0, load);
      end
    join
    ras_settle();
    ras_expect(RAS_WAY_RETIRED, READER_LOAD0, set, way, 0, 0, 3'b001, 0, 0);
    ras_check_clear($sformatf("round %0d retirement", round));
    putm = proto_seen(`LVL_L2REQ_PUTM, line);
    if (putm > start) begin
      if (!proto_vis_at.exists(1) || !proto_vis_at[1].exists(line_of(line)) ||
          proto_vis_at[1][line_of(line)] > putm)
        tb_error($sformatf("round %0d: the PutM in cycle %0d leaves before the store's write", round,
                           putm));
      met++;
    end

    // both threads read the store, and the set fills every way but the retired one
    for (int t = 0; t < 2; t++) begin
      after[t] = dir_uop(t, `LVL_OP_LOAD, 8, line);
      push(t, after[t]);
    end
    for (int t = 0; t < 2; t++) dir_quiet(t);
    for (int t = 0; t < 2; t++)
    if (dir_value(t, after[t], "load of the store") != value)
      tb_error($sformatf("round %0d: thread %0d reads %h after the retirement", round, t,
                         dir_value(t, after[t], "load of the store")));
    for (int k = 0; k < 8; k++) push(k % 2, dir_uop(k % 2, `LVL_OP_LOAD, 8, ecc_line(64 + 8 * round + k, set)));
    for (int t = 0; t < 2; t++) dir_quiet(t);
    dir_ext_write(line, 8, rnd64());
    dir_ext_wait();
    if (tag_writes_after(way, set, start) != 1)
      tb_error($sformatf("round %0d: way %0d of set %0d written %0d times, expected once by the repair",
                         round, way, set, tag_writes_after(way, set, start)));
    ras_check_clear($sformatf("round %0d misses and probe", round));
  end
  dir_require(met > 0, "a retirement eviction finds the line written by a drain");
endtask

// MAINTENANCE ENTRY AND A VICTIM IN ITS WAY
// Line C of a full set is made the PLRU victim and gets a single flip. A load of the
// flipped half and a miss of line D of the set are issued in one cycle on the two pipes, so
// the miss takes C's way while the scrub is queued, and D's fill comes 1 to 22 cycles after
// its request, before or after the scrub's group. D's data stays right, and C is fetched
// again with its own data. C is dirty in odd rounds, and its victim read may then report the
// flip too.
task automatic dir_ecc_victim();
  int taken = 0;
  bit group_random = cfg_group_random;
  ecc_setup(1);
  for (int round = 0; round < 8; round++) begin
    int set = 2 + 8 * round;
    bit [63:0] lines[8];
    int ways[8];
    int pick = rnd(8);
    bit [63:0] c_pa, d_pa;
    int index = rnd(39);
    int c_pipe = round % 2 == (round / 2) % 2;
    int d_way;
    longint start;
    bit [63:0] status, ce, ue;
    ras_record_t record;
    lvl_uop pair[2];
    foreach (lines[k]) begin
      lines[k] = ecc_line(k, set);
      ecc_bring(0, lines[k], k == pick && round % 2);
    end
    foreach (lines[k]) ecc_way(lines[k], ways[k]);
    c_pa = lines[pick] + 4 * rnd(16);
    d_pa = ecc_line(8 + round, set) + (c_pa & 64'h3c);
    ecc_make_victim(lines, ways, ways[pick]);
    l2_line_latency[line_of(d_pa)] = 1 + 3 * round;
    ras_clear();
    ram_flip_data(c_pa[5:2], ways[pick], set, index);
    start = cycle;

    // both in one dispatch group, so that both issue in the cycle after it
    pair[0] = fixed(dir_uop(0, `LVL_OP_LOAD, 4, c_pa & ~64'h3), 0, -1, -1);
    pair[0].ld_pipe_only = c_pipe;
    pair[1] = fixed(dir_uop(0, `LVL_OP_LOAD, 4, d_pa & ~64'h3), 0, -1, -1);
    pair[1].ld_pipe_only = 1 - c_pipe;
    cfg_group_random = 0;
    @(posedge clk);
    push(0, pair[0]);
    push(0, pair[1]);
    dir_quiet(0);
    cfg_group_random = group_random;
    l2_line_latency.delete(line_of(d_pa));
    ras_settle();
    if (pair[0].issue_cycle != pair[1].issue_cycle)
      tb_error($sformatf("round %0d: the loads of C and D were not issued in one cycle", round));

    // the load's event is recorded, or the victim read's when it came first
    ras_read(REG_RAS_STATUS, status);
    ras_read(REG_RAS_CE_COUNT, ce);
    ras_read(REG_RAS_UE_COUNT, ue);
    record = ras_status_record(status);
    if (!status[0] || record.kind != RAS_CORRECTED || record.set != set || record.way != ways[pick] ||
        record.half != c_pa[5:2] || record.syndrome != ecc_column(index) ||
        !(record.reader == c_pipe || (round % 2 && record.reader == READER_VICTIM)) ||
        ce < 1 || ce > 1 + round % 2 || ue != 0)
      tb_error($sformatf("round %0d: RAS_STATUS %h, RAS_CE_COUNT %0d, RAS_UE_COUNT %0d", round, status,
                         ce, ue));
    ras_last_record = record;
    ras_clear();

    // D keeps its data in the way, and C comes back clean
    ecc_way(d_pa, d_way);
    if (d_way == ways[pick]) taken++;
    ecc_expect_word(d_pa, d_way, 0, $sformatf("round %0d line D", round));
    for (int half = 0; half < 16; half++) begin
      lvl_uop u;
      ecc_load(0, (d_pa & ~64'h3f) + 4 * half, 4, half % 2, u);
      ecc_expect_value(u, "load of line D");
    end
    begin
      lvl_uop u;
      int c_way;
      ecc_load(0, c_pa & ~64'h3, 4, -1, u);
      ecc_expect_value(u, "load of line C after its eviction");
      ecc_way(c_pa, c_way);
      if (c_way >= 0) ecc_expect_word(c_pa, c_way, 0, $sformatf("round %0d line C", round));
    end
    if (fetches_after(c_pa, start, 0) != (d_way == ways[pick]))
      tb_error($sformatf("round %0d: line C fetched %0d times, expected %0d", round,
                         fetches_after(c_pa, start, 0), d_way == ways[pick]));
    ras_check_clear($sformatf("round %0d reloads", round));
  end
  tb_info($sformatf("line D took the way of line C in %0d of 8 rounds", taken));
  dir_require(taken > 0, "a miss takes the way of a queued maintenance entry");
endtask

// MAINTENANCE UNDER A STORE STREAM
// Thread 1 drains stores to six other lines of the set without a pause while a load of
// thread 0 finds an error in line T of the set. The load requests its entry by t+6, the
// entry goes ahead of the drains after 64 cycles at the head of the queue, its group then
// ends within the 16 cycles of a quiet block and its event follows within 4, so the scrub's
// write or the recovery's event comes by t+90. Even rounds recover a clean line and odd
// rounds scrub one.
localparam int ECC_STREAM_BOUND = 90;

task automatic dir_ecc_maint_stream();
  int streamed = 0;
  ecc_setup(2);
  for (int round = 0; round < 6; round++) begin
    int set = 6 + 8 * round;
    bit [63:0] pa = ecc_line(round, set) + 4 * rnd(16);
    bit [63:0] stream_lines[6];
    bit recover = round % 2 == 0;
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    int key;
    longint issued, ended = -1, last_empty = -1;
    lvl_uop u;
    foreach (stream_lines[k]) begin
      stream_lines[k] = ecc_line(8 + k, set);
      ecc_bring(1, stream_lines[k], 1);
    end
    ecc_bring(0, pa, 0, round % 4 < 2);
    ecc_way(pa, way);
    ras_clear();
    key = ram_data_key(pa[5:2], way, set);
    ram_watch[key] = 1;
    ram_write_at.delete(key);

    for (int k = 0; k < 400; k++)
      push(1, dir_uop(1, `LVL_OP_STORE, 8, stream_lines[k % 6] + 8 * rnd(8), rnd64()));
    wait_cycles(60);
    ram_flip_data(pa[5:2], way, set, first);
    if (recover) begin
      ram_flip_data(pa[5:2], way, set, second);
      model.set_loss(pa, LOSS_MAYBE);
    end
    u = dir_uop(0, `LVL_OP_LOAD, 4, pa & ~64'h3);
    u.ld_pipe_only = round % 2;
    push(0, u);
    while (!u.ld_issued) @(negedge clk);
    issued = u.issue_cycle;

    // the recovery's event, read until it shows, or the scrub's write of the half
    if (recover) begin
      while (ended < 0 && cycle < issued + 4 * ECC_STREAM_BOUND) begin
        bit [63:0] status;
        longint taken_at = cycle;
        ras_read(REG_RAS_STATUS, status);
        if (status[0]) ended = taken_at;
        else last_empty = taken_at;
      end
      if (last_empty >= issued + ECC_STREAM_BOUND)
        tb_error($sformatf("round %0d: no recovery event by cycle %0d, load issued in %0d", round,
                           last_empty, issued));
    end else begin
      while (cycle < issued + 4 * ECC_STREAM_BOUND && !ram_write_at.exists(key)) @(posedge clk);
      if (ram_write_at.exists(key)) ended = ram_write_at[key][0];
      if (ended < 0 || ended > issued + ECC_STREAM_BOUND)
        tb_error($sformatf("round %0d: scrub write in cycle %0d, load issued in %0d", round, ended,
                           issued));
    end
    if (ended >= 0 && !model.fifo_empty(1)) streamed++;
    ram_watch.delete(key);

    dir_quiet(1);
    dir_quiet(0);
    ras_settle();
    model.set_loss(pa, LOSS_NONE);
    if (recover)
      ras_expect(RAS_REFETCHED, u.ld_pipe, set, way, pa[5:2], pair_syndrome(first, second), 0);
    else
      ras_expect(RAS_CORRECTED, u.ld_pipe, set, way, pa[5:2], ecc_column(first), 0);
    ras_check_clear($sformatf("round %0d", round));
    ecc_expect_value(u, "load of the line with the error");
    foreach (stream_lines[k]) begin
      lvl_uop check;
      ecc_load(0, stream_lines[k], 8, -1, check);
    end
    dir_quiet(0);
  end
  dir_require(streamed == 6, "every maintenance group ends while the store stream still drains");
endtask
