// Directed tests of the prefetch cases of the protocol note, included inside module tb after lvl_dir_proto.svh.

// ADDRESS MAP
localparam bit [63:0] PFP_BASE = 64'h8B40_0000;  // 12 MiB used by no other test
localparam bit [`LVL_CSR_ADDR_W-1:0] PFP_CTRL = 'h58;
localparam bit [`LVL_CSR_ADDR_W-1:0] PFP_ST_ERROR = 'h40;

// REQUEST CHANNEL MONITOR
bit pfp_channel_busy[longint];  // cycles in which the request channel carried a beat

longint pfp_grant_start[bit [`LVL_LINE_W-1:0]];  // first Grant beat of the line's latest miss

always @(posedge clk) begin
  if (!rst && m_l2req_valid) pfp_channel_busy[cycle] = 1;
  if (!rst && s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && !s_l2rsp_beat && race_miss_line.exists(s_l2rsp_id))
    pfp_grant_start[race_miss_line[s_l2rsp_id]] = cycle;
end

// HELPERS
// Thread bytes with distance 8, the given enables, and the reserve at its reset value.
task automatic pfp_control(bit [3:0] next, bit [3:0] stride);
  bit [63:0] value = 64'(MSHR_ENTRIES / 4) << 32;
  for (int t = 0; t < T; t++) value[8*t+:8] = {4'd8, 2'b00, next[t], stride[t]};
  csr_write_reg(PFP_CTRL, value);
  repeat (2) @(posedge clk);
endtask

function automatic longint pfp_gets_after(bit [63:0] pa, longint after);
  longint seen = proto_seen(`LVL_L2REQ_GETS, pa);
  return seen > after ? seen : -1;
endfunction

// Thread 0's load miss on the page-aligned x, which with next-line prefetch on
// sends GetS for x + 64. Returns 0 if that GetS does not leave.
task automatic pfp_prefetch_next(bit [63:0] x, output lvl_uop load, output bit sent);
  longint start = cycle;
  int waited = 0;
  proto_load(0, x, load);
  while (pfp_gets_after(x + 64, start) < 0 && waited++ < 600) @(posedge clk);
  sent = pfp_gets_after(x + 64, start) >= 0;
  if (!sent) tb_error($sformatf("pf: no prefetch GetS for %h after the load miss on %h", x + 64, x));
endtask

// Wait for the GrantAck of the line after the given cycle.
task automatic pfp_wait_grant_ack(bit [63:0] pa, longint after, string what);
  proto_wait_req(`LVL_L2REQ_GRANT_ACK, pa, after, what, 2000);
endtask

// DEMAND MISS BESIDE A PREFETCH
// Thread 0's load miss on X sends a next-line prefetch of X + 64 through the
// miss pipe. Thread 1's load miss on Y is placed so that its LS1 falls from
// six cycles before to six after the prefetch's turn in the miss pipe, with
// the prefetch entering the pipe or taking its MSHR in the load's LS1 cycle
// in some round. The load found the pipe free, so its GetS must leave as
// soon as with the prefetcher off, except for cycles in which the request
// channel carries another beat. A prefetch that took the cycle's MSHR
// allocation or held LS1 off would replay the load and leave idle cycles.
task automatic lvl_dir_pf_demand_first();
  int miss_latency = -1;
  int prefetch_latency = -1;
  int near = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;

  // miss latency with the prefetcher off, and the prefetch's lag behind its load
  for (int k = 0; k < 2; k++) begin
    bit [63:0] y = PFP_BASE + 64'h10_0000 + 64'(k) * 64'h1000 + 64'h800;
    lvl_uop load = dir_uop(1, `LVL_OP_LOAD, 8, y);
    longint release_at;
    load.ld_hold = 1;
    push(1, load);
    repeat (20) @(posedge clk);
    release_at = cycle + 2;
    race_until(release_at);
    load.ld_hold = 0;
    proto_wait_req(`LVL_L2REQ_GETS, y, release_at - 1, "GetS of the calibration load");
    miss_latency = int'(proto_seen(`LVL_L2REQ_GETS, y) - load.issue_cycle);
    dir_quiet(1);
  end
  pfp_control(4'b0001, 4'b0000);
  for (int k = 0; k < 2; k++) begin
    bit [63:0] x = PFP_BASE + 64'h14_0000 + 64'(k) * 64'h1000;
    lvl_uop load;
    bit sent;
    pfp_prefetch_next(x, load, sent);
    if (!sent) return;
    prefetch_latency = int'(proto_seen(`LVL_L2REQ_GETS, x + 64) - load.issue_cycle);
    dir_quiet(0);
  end
  tb_info($sformatf("pf: load miss to GetS %0d cycles, load miss to its next-line prefetch GetS %0d",
                    miss_latency, prefetch_latency));

  for (int round = 0; round < 13; round++) begin
    int offset = round - 6;
    bit [63:0] x = PFP_BASE + 64'h18_0000 + 64'(round) * 64'h1000;
    bit [63:0] y = PFP_BASE + 64'h28_0000 + 64'(round) * 64'h1000 + 64'h800;
    lvl_uop first = dir_uop(0, `LVL_OP_LOAD, 8, x);
    lvl_uop second = dir_uop(1, `LVL_OP_LOAD, 8, y);
    longint base, x_edge, y_edge, expected, got, prefetch_at;

    first.ld_hold = 1;
    second.ld_hold = 1;
    push(0, first);
    push(1, second);
    repeat (20) @(posedge clk);
    base = cycle + 10;
    x_edge = base;
    y_edge = base + prefetch_latency - miss_latency + offset;
    if (y_edge < x_edge) begin
      race_until(y_edge);
      second.ld_hold = 0;
      race_until(x_edge);
      first.ld_hold = 0;
    end else begin
      race_until(x_edge);
      first.ld_hold = 0;
      if (y_edge > x_edge) race_until(y_edge);
      second.ld_hold = 0;
    end
    proto_wait_req(`LVL_L2REQ_GETS, y, base - 20, "GetS of thread 1's load");
    repeat (20) @(posedge clk);
    dir_quiet(0);
    dir_quiet(1);

    expected = second.issue_cycle + miss_latency;
    got = proto_seen(`LVL_L2REQ_GETS, y);
    prefetch_at = pfp_gets_after(x + 64, base - 20);
    tb_info($sformatf("pf demand_first round %0d: load of Y issued at %0d, GetS Y at %0d (%0d undisturbed), prefetch GetS at %0d",
                      round, second.issue_cycle, got, expected, prefetch_at));
    for (longint c = expected; c < got; c++)
    if (!pfp_channel_busy.exists(c)) begin
      tb_error($sformatf("pf demand_first round %0d: GetS Y left at %0d, %0d cycles late, with the request channel idle at %0d",
                         round, got, got - expected, c));
      break;
    end
    if (prefetch_at < 0 || (prefetch_at >= got - 1 && prefetch_at <= got + 1)) near++;
  end
  dir_require(near > 0, "prefetch GetS dropped or in the cycle next to the demand GetS");
endtask

// FILL OF A PREFETCH
// The prefetch of P waits at the L2 model. Thread 1's load of P is placed in
// LS1 one to three cycles after the last Grant beat, where it finds the fill
// pipeline and waits on it, or thread 1's store to P commits while the
// prefetch's GetS is outstanding and waits for its fill. The fill of a
// prefetch must wake both: the load completes without a second GetS, and the
// store asks for ownership after the fill's tag write and becomes visible.
task automatic lvl_dir_pf_fill_wakes();
  int reached[4];
  int store_reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  race_calibrate(1, PFP_BASE + 64'h3F_0000);
  pfp_control(4'b0001, 4'b0000);
  for (int k = 0; k < 4; k++) reached[k] = 0;
  for (int round = 0; round < 10; round++) begin
    bit is_store = round >= 6;
    int offset = round % 6;
    bit [63:0] x = PFP_BASE + 64'h40_0000 + 64'(round) * 64'h1000;
    bit [63:0] p = x + 64;
    bit [63:0] value = 64'hC100_0000 + round;
    longint start, grant_edge, op_edge, last_beat, stage, getm_at;
    int gets0, getm0;
    lvl_uop miss, second, check;
    bit sent;

    start = cycle;
    l2_line_hold[line_of(p)] = 1;
    pfp_prefetch_next(x, miss, sent);
    if (!sent) begin
      l2_line_hold.delete(line_of(p));
      return;
    end
    gets0 = race_count(`LVL_L2REQ_GETS, p);
    getm0 = race_count(`LVL_L2REQ_GETM, p);
    if (is_store) begin
      second = dir_uop(1, `LVL_OP_STORE, 8, p, value);
      second.std_delay = 0;
      push(1, second);
      while (race_commit_at[1] <= start && cycle < start + 1000) @(posedge clk);
      repeat (race_commit_to_vis + 10) @(posedge clk);
      grant_edge = cycle + 2;
      race_until(grant_edge);
      l2_line_hold.delete(line_of(p));
    end else begin
      second = dir_uop(1, `LVL_OP_LOAD, 8, p);
      second.ld_hold = 1;
      push(1, second);
      repeat (20) @(posedge clk);
      // the Grant's beats take the two edges after the hold is lifted
      grant_edge = cycle + 30;
      op_edge = grant_edge + offset;
      race_until(grant_edge);
      l2_line_hold.delete(line_of(p));
      if (op_edge > grant_edge) race_until(op_edge);
      second.ld_hold = 0;
    end
    while (race_granted(p) < grant_edge && cycle < grant_edge + 100) @(posedge clk);
    last_beat = race_granted(p);
    dir_quiet(1, 2000);
    dir_quiet(0, 2000);
    getm_at = proto_seen(`LVL_L2REQ_GETM, p);

    if (is_store) begin
      stage = race_commit_at[1] + race_commit_to_vis - 3;
      if (stage < last_beat) store_reached++;
      tb_info($sformatf("pf fill_wakes round %0d: store D1 at %0d, last Grant beat at %0d, GetM at %0d",
                        round, stage, last_beat, getm_at));
      if (race_count(`LVL_L2REQ_GETM, p) != getm0 + 1)
        tb_error($sformatf("pf fill_wakes round %0d: %0d GetM for P, expected one after the prefetch's fill",
                           round, race_count(`LVL_L2REQ_GETM, p) - getm0));
      else if (getm_at <= last_beat + 3)
        tb_error($sformatf("pf fill_wakes round %0d: GetM P at %0d, before the tag write of the fill whose last beat was at %0d",
                           round, getm_at, last_beat));
    end else begin
      stage = second.issue_cycle + 1;
      if (stage - last_beat >= 1 && stage - last_beat <= 3) reached[stage-last_beat]++;
      tb_info($sformatf("pf fill_wakes round %0d: load LS1 at %0d, last Grant beat at %0d",
                        round, stage, last_beat));
      if (race_count(`LVL_L2REQ_GETM, p) != getm0)
        tb_error($sformatf("pf fill_wakes round %0d: a GetM for P with no store", round));
    end
    if (race_count(`LVL_L2REQ_GETS, p) != gets0)
      tb_error($sformatf("pf fill_wakes round %0d: a second GetS for P after the prefetch", round));

    proto_load(0, p, check);
    dir_quiet(0);
    if (is_store && dir_value(0, check, "reload of P") != value)
      tb_error($sformatf("pf fill_wakes round %0d: P reads %h after the store of %h", round,
                         dir_value(0, check, "reload of P"), value));
  end
  for (int k = 1; k <= 3; k++)
  dir_require(reached[k] > 0, $sformatf("load LS1 %0d cycles after the last beat of a prefetch's Grant", k));
  dir_require(store_reached > 0, "store waiting on a prefetch's GetS before its Grant");
endtask

// MISS PIPE UNDER A PROBE LOCK
// Needs a build with four MSHRs. A is S, thread 1's held misses fill every
// MSHR, and thread 0's committed store to A waits for one. Releasing one held
// miss frees an MSHR, which the miss pipe gives to the store, and another core
// writes A, placed so that the probe's lookup falls in the cycles after the
// freed MSHR's last Grant beat. The probe lock must hold the
// miss pipe off A as it holds D1: the probe's invalidation and the miss
// pipe's upgrade of the S copy would write A's way in one cycle, and a
// surviving S copy would give the next load the old value. The probe is
// queued from zero to nine cycles after the first beat of the freed MSHR's
// Grant.
task automatic lvl_dir_pf_miss_pipe_lock();
  int reached[6];
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int k = 0; k < 6; k++) reached[k] = 0;
  for (int round = 0; round < 12; round++) begin
    int offset = round % 10;
    bit [63:0] a = PFP_BASE + 64'h50_0000 + 64'(round) * 64'h40;
    bit [63:0] held[4];
    bit [63:0] value = 64'hC200_0000 + round;
    bit [63:0] other_value = 64'hC300_0000 + round;
    longint start, release_edge, freed_at, probed_at, answer;
    int getm0;
    int waited = 0;
    lvl_uop first, misses[4], after_probe, reload, reload8;

    proto_load(0, a, first);
    dir_quiet(0);
    for (int k = 0; k < 4; k++) begin
      held[k] = PFP_BASE + 64'h58_0000 + 64'(round) * 64'h1000 + 64'(k) * 64'h40 + 64'h400;
      l2_line_hold[line_of(held[k])] = 1;
      proto_load(1, held[k], misses[k]);
    end
    while (race_misses_out < MSHR_ENTRIES && waited++ < 2000) @(posedge clk);
    if (race_misses_out < MSHR_ENTRIES) begin
      tb_error($sformatf("pf miss_pipe_lock round %0d: only %0d misses out", round, race_misses_out));
      return;
    end

    // the store's GetM waits at the L2 model once sent
    getm0 = race_count(`LVL_L2REQ_GETM, a);
    l2_line_hold[line_of(a)] = 1;
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, value));
    while (race_commit_at[0] <= start && cycle < start + 1000) @(posedge clk);
    repeat (20) @(posedge clk);

    release_edge = cycle + 2;
    race_until(release_edge);
    l2_line_hold.delete(line_of(held[0]));
    while (!(pfp_grant_start.exists(line_of(held[0])) && pfp_grant_start[line_of(held[0])] >= release_edge) &&
           cycle < release_edge + 500) begin
      @(posedge clk);
      #1;
    end
    if (offset > 0) race_until(cycle + offset);
    race_probe_queue.push_back(race_probe_write(a + 8, other_value));
    while (race_answer(a, start) < 0 && cycle < release_edge + 500) @(posedge clk);
    answer = race_answer(a, start);
    if (answer < 0) begin
      tb_error($sformatf("pf miss_pipe_lock round %0d: the probe of A was not answered", round));
      return;
    end
    freed_at = race_granted(held[0]);
    probed_at = proto_probed(a);
    if (probed_at - freed_at >= 0 && probed_at - freed_at <= 5) reached[probed_at-freed_at]++;

    // the other core's write is visible, so the S copy must be gone
    proto_load(0, a + 8, after_probe);
    repeat (50) @(posedge clk);
    l2_line_hold.delete(line_of(a));
    for (int k = 1; k < 4; k++) l2_line_hold.delete(line_of(held[k]));
    dir_quiet(0, 3000);
    dir_quiet(1, 3000);
    tb_info($sformatf("pf miss_pipe_lock round %0d: MSHR freed at %0d, probe at %0d, answer at %0d, GetM A at %0d",
                      round, freed_at, probed_at, answer, proto_seen(`LVL_L2REQ_GETM, a)));
    if (proto_seen(`LVL_L2REQ_GETM, a) <= freed_at)
      tb_error($sformatf("pf miss_pipe_lock round %0d: GetM A at %0d, before an MSHR was freed at %0d", round,
                         proto_seen(`LVL_L2REQ_GETM, a), freed_at));
    if (race_count(`LVL_L2REQ_GETM, a) != getm0 + 1)
      tb_error($sformatf("pf miss_pipe_lock round %0d: %0d GetM for A, expected one", round,
                         race_count(`LVL_L2REQ_GETM, a) - getm0));
    if (dir_value(0, after_probe, "load of A+8 after the probe") != other_value)
      tb_error($sformatf("pf miss_pipe_lock round %0d: A+8 reads %h after the other core's write of %h", round,
                         dir_value(0, after_probe, "load of A+8 after the probe"), other_value));
    proto_load(0, a, reload);
    proto_load(0, a + 8, reload8);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A") != value || dir_value(0, reload8, "reload of A+8") != other_value)
      tb_error($sformatf("pf miss_pipe_lock round %0d: A holds %h and %h, expected the store's %h and the other core's %h",
                         round, dir_value(0, reload, "reload of A"), dir_value(0, reload8, "reload of A+8"), value,
                         other_value));
  end
  for (int k = 1; k <= 5; k++)
  dir_require(reached[k] > 0, $sformatf("probe of A %0d cycles after the last Grant beat of the freed MSHR", k));
endtask

function automatic bit [63:0] pfp_stride_page(int round, int tid);
  return PFP_BASE + 64'h60_0000 + 64'(round) * 64'h4000 + 64'(tid) * 64'h1000;
endfunction

// Make the four lines of each thread's page resident and clear the tables.
task automatic pfp_stride_warm(int round);
  pfp_control(4'b0000, 4'b0000);
  for (int t = 0; t < 2; t++)
  for (int k = 0; k < 4; k++) push(t, dir_uop(t, `LVL_OP_LOAD, 8, pfp_stride_page(round, t) + 64'(k) * 64'h40));
  dir_quiet(0);
  dir_quiet(1);
  pfp_control(4'b0000, 4'b0011);
endtask

lvl_uop pfp_fired[2][4];  // the loads of the latest pfp_stride_fire

// Four loads of one PC a line apart, issued in order, thread 1's lag cycles
// after thread 0's. Each fourth load gives a stride target eight lines past
// it. Thread 1 reads the second word of each line. Its lines share the set
// of thread 0's, and two loads of one bank in one cycle that read different
// words replay the one on pipe 1.
task automatic pfp_stride_fire(int round, int lag, output bit [63:0] target[2]);
  lvl_uop loads[2][4];
  for (int t = 0; t < 2; t++) begin
    target[t] = pfp_stride_page(round, t) + 64'h2C0;
    for (int k = 0; k < 4; k++) begin
      loads[t][k] = dir_uop(t, `LVL_OP_LOAD, 8, pfp_stride_page(round, t) + 64'(k) * 64'h40 + 64'(t) * 8);
      loads[t][k].pch = t == 0 ? 8'h5A : 8'h6B;
      loads[t][k].ld_hold = 1;
      push(t, loads[t][k]);
    end
  end
  repeat (20) @(posedge clk);
  for (int k = 0; k < 4; k++) begin
    race_until(cycle + 4);
    loads[0][k].ld_hold = 0;
    if (lag > 0) race_until(cycle + lag);
    loads[1][k].ld_hold = 0;
  end
  pfp_fired = loads;
endtask

// TWO PREFETCHES AND THE LAST CREDITS
// Needs a build with three REQ credits, which the L2 model keeps back while a
// round runs. Each thread trains a stride of one line on four resident
// lines, thread 1 a cycle behind thread 0, so the two stride prefetches
// reach the miss pipe in consecutive cycles. With three
// credits both must leave. With one credit taken by a held demand miss only
// one may leave, because the credit check counts the requests that are
// allocated and not yet sent, so a later demand miss still finds a credit.
task automatic lvl_dir_pf_credits();
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit held_miss = round % 2 == 1;
    bit [63:0] w = PFP_BASE + 64'h70_0000 + 64'(round) * 64'h1000 + 64'h880;
    bit [63:0] z = PFP_BASE + 64'h78_0000 + 64'(round) * 64'h1000 + 64'h8C0;
    bit [63:0] target[2];
    longint start, z_start;
    int sent = 0;
    int waited = 0;
    lvl_uop miss, demand;

    pfp_stride_warm(round);
    while (!l2_credits_home && waited++ < 2000) @(posedge clk);
    l2_req_credit_hold = 1;
    start = cycle;
    if (held_miss) begin
      proto_load(0, w, miss);
      proto_wait_req(`LVL_L2REQ_GETS, w, start, "GetS W");
    end
    pfp_stride_fire(round, 1, target);
    repeat (60) @(posedge clk);
    for (int t = 0; t < 2; t++) if (pfp_gets_after(target[t], start) >= 0) sent++;

    // a demand miss still finds a credit
    z_start = cycle;
    proto_load(0, z, demand);
    repeat (60) @(posedge clk);
    tb_info($sformatf("pf credits round %0d: %s, prefetch GetS at %0d and %0d, demand GetS at %0d", round,
                      held_miss ? "one credit held by a miss" : "three credits", pfp_gets_after(target[0], start),
                      pfp_gets_after(target[1], start), pfp_gets_after(z, z_start)));
    if (!held_miss && sent != 2)
      tb_error($sformatf("pf credits round %0d: %0d of the two stride prefetches sent with three credits free",
                         round, sent));
    if (held_miss && sent > 1)
      tb_error($sformatf("pf credits round %0d: both prefetches sent with two credits free, none left for a demand miss",
                         round));
    if (held_miss && sent == 0)
      tb_error($sformatf("pf credits round %0d: no prefetch sent with two credits free", round));
    if (pfp_gets_after(z, z_start) < 0)
      tb_error($sformatf("pf credits round %0d: the demand miss found no REQ credit", round));
    l2_req_credit_hold = 0;
    dir_quiet(0);
    dir_quiet(1);
  end
  pfp_control(4'b0000, 4'b0000);
endtask

// TRAINING OF TWO THREADS IN ONE CYCLE
// Both threads train a stride on four resident lines with their loads
// released in the same cycles, in different banks, so the two load pipes
// give records of different threads together whenever the threads take
// different pipes, which the core model chooses at random. Only records of
// one thread for one entry displace each other, so both threads' fourth
// loads must send a stride prefetch, also in rounds in which their targets
// reach the request queues together. Two loads whose results come back in
// one cycle trained in one cycle.
task automatic lvl_dir_pf_train_pair();
  int together = 0;  // pairs of loads that returned their results in one cycle
  int last_together = 0;  // rounds whose fourth loads did
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 12; round++) begin
    bit [63:0] target[2];
    longint start;
    pfp_stride_warm(8 + round);
    start = cycle;
    pfp_stride_fire(8 + round, 0, target);
    repeat (60) @(posedge clk);
    for (int k = 0; k < 4; k++)
    if (pfp_fired[0][k].res_valid && pfp_fired[1][k].res_valid &&
        pfp_fired[0][k].res_cycle == pfp_fired[1][k].res_cycle) begin
      together++;
      if (k == 3) last_together++;
    end
    tb_info($sformatf("pf train_pair round %0d: prefetch GetS at %0d and %0d", round,
                      pfp_gets_after(target[0], start), pfp_gets_after(target[1], start)));
    for (int t = 0; t < 2; t++)
    if (pfp_gets_after(target[t], start) < 0)
      tb_error($sformatf("pf train_pair round %0d: no stride prefetch of thread %0d after training beside the other thread",
                         round, t));
    dir_quiet(0);
    dir_quiet(1);
  end
  pfp_control(4'b0000, 4'b0000);
  tb_info($sformatf("pf train_pair: %0d of 48 load pairs returned their results in one cycle, %0d of them fourth loads",
                    together, last_together));
  dir_require(last_together > 0, "the fourth loads of both threads train in one cycle");
endtask

// PREFETCH JOINED AND PROBED
// P was S and was dropped silently, so the L2 model still records the L1D as a
// sharer. The prefetch of P waits at the L2 model, and another core writes P
// before (odd rounds) or after (even rounds) thread 1's load of P joins the
// prefetch's MSHR. The probe meets the MSHR with P in I and is answered
// without data, and the Grant brings the new value to the load. Once P is
// installed another core writes it again, and the probe invalidates it.
task automatic lvl_dir_pf_joined_probe();
  int reached[2];
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  reached[0] = 0;
  reached[1] = 0;
  for (int round = 0; round < 4; round++) begin
    bit probe_first = round % 2 == 1;
    bit [63:0] x = PFP_BASE + 64'h80_0000 + 64'(round) * 64'h2_0000;
    bit [63:0] p = x + 64;
    bit [63:0] value = 64'hC400_0000 + round;
    bit [63:0] later_value = 64'hC500_0000 + round;
    longint start, last_beat;
    int gets0, data0;
    lvl_uop miss, joined, reload;
    bit sent;

    pfp_control(4'b0000, 4'b0000);
    proto_drop_shared(p);
    pfp_control(4'b0001, 4'b0000);
    l2_line_hold[line_of(p)] = 1;
    start = cycle;
    pfp_prefetch_next(x, miss, sent);
    if (!sent) begin
      l2_line_hold.delete(line_of(p));
      return;
    end
    gets0 = race_count(`LVL_L2REQ_GETS, p);
    data0 = proto_probe_ack_data;
    if (probe_first) proto_ext_write(p + 8, value);
    proto_load(1, p + 8, joined);
    repeat (40) @(posedge clk);
    if (!probe_first) proto_ext_write(p + 8, value);
    l2_line_hold.delete(line_of(p));
    dir_quiet(1, 2000);
    last_beat = race_granted(p);
    pfp_wait_grant_ack(p, last_beat - 1, "GrantAck of the prefetch");

    if (proto_seen(`LVL_L2REQ_PROBE_ACK, p) > start && proto_seen(`LVL_L2REQ_PROBE_ACK, p) < last_beat &&
        joined.issue_cycle < last_beat)
      reached[probe_first]++;
    tb_info($sformatf("pf joined_probe round %0d: load issued at %0d, probe answered at %0d, last Grant beat at %0d",
                      round, joined.issue_cycle, proto_seen(`LVL_L2REQ_PROBE_ACK, p), last_beat));
    if (proto_probe_ack_data != data0)
      tb_error($sformatf("pf joined_probe round %0d: a probe answer with data for a line the L1D does not own", round));
    if (race_count(`LVL_L2REQ_GETS, p) != gets0)
      tb_error($sformatf("pf joined_probe round %0d: the joined load sent a GetS of its own", round));
    if (dir_value(1, joined, "joined load of P+8") != value)
      tb_error($sformatf("pf joined_probe round %0d: the joined load reads %h, the other core wrote %h", round,
                         dir_value(1, joined, "joined load of P+8"), value));

    // a probe after the Grant invalidates the installed copy
    proto_ext_write(p + 16, later_value);
    proto_load(1, p + 16, reload);
    dir_quiet(1);
    if (dir_value(1, reload, "load of P+16") != later_value)
      tb_error($sformatf("pf joined_probe round %0d: P+16 reads %h after the other core's write of %h", round,
                         dir_value(1, reload, "load of P+16"), later_value));
    dir_quiet(0);
  end
  dir_require(reached[0] > 0, "probe of a prefetch's line answered after a load joined it and before its Grant");
  dir_require(reached[1] > 0, "probe of a prefetch's line answered before a load joined it");
endtask

// GRANT ERROR ON A PREFETCH
// The Grant of the prefetch of P fails. With no load joined (even rounds)
// nothing is installed and nothing is reported: no access fault, no store
// error, and a later load of P sends a GetS and returns P's value. With
// thread 1's load of P joined while the GetS waits (odd rounds), that load
// takes the access fault at its address.
task automatic lvl_dir_pf_grant_error();
  int reached[2];
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  pfp_control(4'b0001, 4'b0000);
  reached[0] = 0;
  reached[1] = 0;
  for (int round = 0; round < 4; round++) begin
    bit joined_load = round % 2 == 1;
    bit [63:0] x = PFP_BASE + 64'hA0_0000 + 64'(round) * 64'h1000;
    bit [63:0] p = x + 64;
    bit [63:0] st_error;
    longint start, last_beat, after;
    int gets0;
    lvl_uop miss, joined, later;
    bit sent;

    l2_line_hold[line_of(p)] = 1;
    l2_grant_error[line_of(p)] = 1;
    start = cycle;
    pfp_prefetch_next(x, miss, sent);
    if (!sent) begin
      l2_line_hold.delete(line_of(p));
      l2_grant_error.delete(line_of(p));
      return;
    end
    if (joined_load) begin
      proto_load(1, p + 24, joined);
      repeat (40) @(posedge clk);
    end
    l2_line_hold.delete(line_of(p));
    while (race_granted(p) <= start && cycle < start + 1000) @(posedge clk);
    last_beat = race_granted(p);
    pfp_wait_grant_ack(p, last_beat - 1, "GrantAck of the failed Grant");
    l2_grant_error.delete(line_of(p));
    dir_quiet(0);
    dir_quiet(1);

    if (joined_load) begin
      if (joined.issue_cycle < last_beat) reached[1]++;
      if (!joined.res_exc || joined.res_cause != `LVL_EXC_LD_ACCESS || joined.res_tval != p + 24)
        tb_error($sformatf("pf grant_error round %0d: joined load exception %0d cause %0d tval %h, expected an access fault at %h",
                           round, joined.res_exc, joined.res_cause, joined.res_tval, p + 24));
    end else begin
      reached[0]++;
    end
    if (miss.res_exc)
      tb_error($sformatf("pf grant_error round %0d: the load that trained the prefetch took an exception", round));
    csr_read_reg(PFP_ST_ERROR, st_error);
    if (st_error != 0)
      tb_error($sformatf("pf grant_error round %0d: ST_ERROR %h after a failed prefetch", round, st_error));

    // nothing was installed
    after = cycle;
    gets0 = race_count(`LVL_L2REQ_GETS, p);
    proto_load(1, p, later);
    dir_quiet(1);
    if (race_count(`LVL_L2REQ_GETS, p) != gets0 + 1)
      tb_error($sformatf("pf grant_error round %0d: the load of P after the failed Grant sent no GetS", round));
    if (later.res_exc)
      tb_error($sformatf("pf grant_error round %0d: the load of P after the failed Grant took an exception", round));
    else if (dir_value(1, later, "load of P") != proto_word(p))
      tb_error($sformatf("pf grant_error round %0d: P reads %h, the L2 holds %h", round,
                         dir_value(1, later, "load of P"), proto_word(p)));
    if (later.issue_cycle <= after)
      tb_error($sformatf("pf grant_error round %0d: the load of P issued before the check began", round));
  end
  dir_require(reached[0] > 0, "failed Grant of a prefetch with no load joined");
  dir_require(reached[1] > 0, "failed Grant of a prefetch with a joined load");
  pfp_control(4'b0000, 4'b0000);
endtask

// SELECTOR
task automatic pfp_dir_run(string name);
  /*verilator no_inline_task*/
  cfg_commit_hold_pct = 0;
  case (name)
    "lvl_dir_pf_demand_first": lvl_dir_pf_demand_first();
    "lvl_dir_pf_fill_wakes": lvl_dir_pf_fill_wakes();
    "lvl_dir_pf_miss_pipe_lock": lvl_dir_pf_miss_pipe_lock();
    "lvl_dir_pf_credits": lvl_dir_pf_credits();
    "lvl_dir_pf_train_pair": lvl_dir_pf_train_pair();
    "lvl_dir_pf_joined_probe": lvl_dir_pf_joined_probe();
    "lvl_dir_pf_grant_error": lvl_dir_pf_grant_error();
    default: $fatal(1, "unknown prefetch protocol test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
