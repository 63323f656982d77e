// Directed tests of the protocol note's counterexamples, included inside module tb after lvl_dir_miss.svh.

// ADDRESS MAP
localparam bit [63:0] RACE_BASE = 64'h8900_0000;  // 16 MiB used by no other test

// PORT MONITOR
int race_req_count[int][bit [`LVL_LINE_W-1:0]];  // request messages per kind and line
bit [`LVL_LINE_W-1:0] race_miss_line[int];  // line of the latest GetS or GetM per MSHR ID
bit [`LVL_LINE_W-1:0] race_putm_line[int];  // line of the latest PutM per writeback ID
int race_getm_id[bit [`LVL_LINE_W-1:0]];  // MSHR ID of the line's latest GetM
longint race_grant_end[bit [`LVL_LINE_W-1:0]];  // last Grant beat of the line's latest miss
longint race_put_ack[bit [`LVL_LINE_W-1:0]];
longint race_commit_at[`LVL_MAX_THREADS];  // last commit that held a store, per thread
int race_misses_out = 0;  // GetS and GetM sent and not yet granted
int race_out_at_commit[`LVL_MAX_THREADS];
int race_freed_id[$];  // MSHRs in the order of their last Grant beat
longint race_freed_at[$];

always @(posedge clk) begin
  if (!rst && m_l2req_valid && !m_l2req_beat) begin
    race_req_count[m_l2req_op][m_l2req_addr[`LVL_PA_W-1:6]]++;
    if (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM) begin
      race_miss_line[m_l2req_id] = m_l2req_addr[`LVL_PA_W-1:6];
      race_misses_out++;
    end
    if (m_l2req_op == `LVL_L2REQ_GETM) race_getm_id[m_l2req_addr[`LVL_PA_W-1:6]] = m_l2req_id;
    if (m_l2req_op == `LVL_L2REQ_PUTM) race_putm_line[m_l2req_id] = m_l2req_addr[`LVL_PA_W-1:6];
  end
  if (!rst && s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_beat) begin
    if (race_miss_line.exists(s_l2rsp_id)) race_grant_end[race_miss_line[s_l2rsp_id]] = cycle;
    race_misses_out--;
    race_freed_id.push_back(s_l2rsp_id);
    race_freed_at.push_back(cycle);
  end
  if (!rst && s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_PUT_ACK && race_putm_line.exists(s_l2rsp_id))
    race_put_ack[race_putm_line[s_l2rsp_id]] = cycle;
  if (!rst && s_commit_valid && s_commit_sq_count != 0) begin
    race_commit_at[s_commit_tid] = cycle;
    race_out_at_commit[s_commit_tid] = race_misses_out;
  end
end

function automatic int race_count(int op, bit [63:0] pa);
  if (!race_req_count.exists(op) || !race_req_count[op].exists(line_of(pa))) return 0;
  return race_req_count[op][line_of(pa)];
endfunction

function automatic longint race_granted(bit [63:0] pa);
  return race_grant_end.exists(line_of(pa)) ? race_grant_end[line_of(pa)] : -1;
endfunction

function automatic longint race_put_acked(bit [63:0] pa);
  return race_put_ack.exists(line_of(pa)) ? race_put_ack[line_of(pa)] : -1;
endfunction

// Cycle of the probe answer for the line after the given cycle, or -1.
function automatic longint race_answer(bit [63:0] pa, longint after);
  longint plain = proto_seen(`LVL_L2REQ_PROBE_ACK, pa);
  longint data = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, pa);
  if (plain > after && (data <= after || plain < data)) return plain;
  if (data > after) return data;
  return -1;
endfunction

// TIMED STIMULUS
// Return just after a clock edge, when the next edge is the target. A hold
// cleared here is seen by the core at the negative edge, so the micro-op
// issues on that next edge.
task automatic race_until(longint target);
  @(posedge clk);
  #1;
  while (cycle < target) begin
    @(posedge clk);
    #1;
  end
endtask

// Probes sent by the test itself through the L2 model, in order, one a cycle.
typedef struct {
  bit [`LVL_LINE_W-1:0] line;
  bit to_shared;
  bit [63:0] mask;
  bit [511:0] data;
} race_probe_t;
race_probe_t race_probe_queue[$];
race_probe_t race_probe_on_putm[bit [`LVL_LINE_W-1:0]][$];  // sent once the line's PutM starts

always @(posedge clk) begin
  if (!rst && m_l2req_valid && !m_l2req_beat && m_l2req_op == `LVL_L2REQ_PUTM &&
      race_probe_on_putm.exists(m_l2req_addr[`LVL_PA_W-1:6])) begin
    race_probe_queue = {race_probe_queue, race_probe_on_putm[m_l2req_addr[`LVL_PA_W-1:6]]};
    race_probe_on_putm.delete(m_l2req_addr[`LVL_PA_W-1:6]);
  end
end

// Sent after the L2 model's own negative-edge work, and only in a cycle that it
// left free, with a probe credit and an acknowledgement credit for the answer.
always @(negedge clk) begin
  #1;
  if (!rst && race_probe_queue.size() > 0 && !s_l2prb_valid && u_l2.probe_credits > 0 &&
      u_l2.ack_free() > 0 && u_l2.lines.exists(race_probe_queue[0].line) &&
      u_l2.lines[race_probe_queue[0].line].busy == 0) begin
    u_l2.send_probe(race_probe_queue[0].line, race_probe_queue[0].to_shared, race_probe_queue[0].mask,
                    race_probe_queue[0].data);
    void'(race_probe_queue.pop_front());
  end
end

function automatic race_probe_t race_probe_write(bit [63:0] pa, bit [63:0] value);
  race_probe_t probe;
  probe.line = line_of(pa);
  probe.to_shared = 0;
  probe.mask = 0;
  probe.data = 0;
  for (int b = 0; b < 8; b++) begin
    probe.mask[pa[5:0]+b] = 1;
    probe.data[8*(pa[5:0]+b)+:8] = value[8*b+:8];
  end
  return probe;
endfunction

// DRAIN TIMING
// Cycles from a store's address issue to its commit, and from the commit to its
// visibility record, measured on a line the thread holds unique. The drain's D1
// lies three cycles before the write stage, which writes free banks in the
// cycle of the visibility record.
int race_sta_to_commit = -1;
int race_commit_to_vis = -1;

task automatic race_calibrate(int tid, bit [63:0] pa);
  dir_init(tid, pa, 64'h1);
  for (int k = 0; k < 2; k++) begin
    lvl_uop store = dir_uop(tid, `LVL_OP_STORE, 8, pa, 64'h2 + k);
    longint issue;
    int waited = 0;
    store.sta_hold = 1;
    store.std_delay = 0;
    push(tid, store);
    repeat (20) @(posedge clk);
    issue = cycle + 2;
    race_until(issue);
    store.sta_hold = 0;
    while (!(proto_vis_at.exists(tid) && proto_vis_at[tid].exists(line_of(pa)) &&
             proto_vis_at[tid][line_of(pa)] >= issue) && waited++ < 500)
      @(posedge clk);
    if (waited >= 500) begin
      tb_error("race: the calibration store never became visible");
      return;
    end
    race_sta_to_commit = int'(race_commit_at[tid] - issue);
    race_commit_to_vis = int'(proto_vis_at[tid][line_of(pa)] - race_commit_at[tid]);
    dir_quiet(tid);
  end
  tb_info($sformatf("race: store address to commit %0d cycles, commit to visibility %0d",
                    race_sta_to_commit, race_commit_to_vis));
endtask

// PUTM BEHIND A BUSY LINE
// A is S and B is M. A store to A sends GetM A, which the L2 model holds.
// Loads of B's set evict B, and its PutM follows GetM A. In the cycles after
// the PutM's first beat the L2 model probes B to I and then A to I. The probe
// of B waits for PutAck B, and the probe of A waits behind it, so the L2 must
// serve the PutM while GetM A waits. A strictly in-order L2 hangs here.
task automatic lvl_dir_putm_behind_busy_line();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  cfg_put_ack_delay = 40;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = RACE_BASE + 64'h01_0000 + 64'(round) * 64'h40;
    bit [63:0] b = RACE_BASE + 64'h02_0000 + 64'(round + 16) * 64'h40;
    bit [63:0] value_b = 64'hA100_0000 + round;
    bit [63:0] store_a = 64'hA200_0000 + round;
    bit [63:0] other_a = 64'hA300_0000 + round;
    bit [63:0] other_b = 64'hA400_0000 + round;
    longint start, getm_at, putm_at, probe_a, probe_b, put_ack, answer_a, answer_b;
    int filler = 1;
    int waited = 0;
    lvl_uop first, reload[4];

    proto_load(0, a, first);
    dir_init(0, b, value_b);
    dir_quiet(0);

    start = cycle;
    l2_line_hold[line_of(a)] = 1;
    race_probe_on_putm[line_of(b)].push_back(race_probe_write(b + 16, other_b));
    race_probe_on_putm[line_of(b)].push_back(race_probe_write(a + 16, other_a));
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, store_a));
    proto_wait_req(`LVL_L2REQ_GETM, a, start, "GetM A");
    while (proto_seen(`LVL_L2REQ_PUTM, b) <= start && filler < 40) begin
      push(0, dir_uop(0, `LVL_OP_LOAD, 8, b + 64'(filler) * SET_STRIDE));
      filler++;
      for (int k = 0; k < 120 && proto_seen(`LVL_L2REQ_PUTM, b) <= start; k++) begin
        @(posedge clk);
        #1;
      end
    end
    if (proto_seen(`LVL_L2REQ_PUTM, b) <= start) begin
      tb_error($sformatf("putm_behind_busy_line round %0d: B was never written back", round));
      race_probe_on_putm.delete(line_of(b));
      l2_line_hold.delete(line_of(a));
      dir_quiet(0);
      continue;
    end

    // both probes answered while GetM A is still held
    while ((race_answer(a, start) < 0 || race_answer(b, start) < 0) && waited++ < 3000) @(posedge clk);
    if (waited >= 3000)
      tb_error($sformatf("putm_behind_busy_line round %0d: probes unanswered (A %0d, B %0d)", round,
                         race_answer(a, start), race_answer(b, start)));
    repeat (20) @(posedge clk);
    l2_line_hold.delete(line_of(a));
    dir_quiet(0);

    getm_at = proto_seen(`LVL_L2REQ_GETM, a);
    putm_at = proto_seen(`LVL_L2REQ_PUTM, b);
    probe_a = proto_probed(a);
    probe_b = proto_probed(b);
    put_ack = race_put_acked(b);
    answer_a = race_answer(a, start);
    answer_b = race_answer(b, start);
    tb_info($sformatf("putm_behind_busy_line round %0d: GetM A %0d, PutM B %0d, probes B %0d A %0d, PutAck B %0d, answers B %0d A %0d, Grant A %0d",
                      round, getm_at, putm_at, probe_b, probe_a, put_ack, answer_b, answer_a,
                      race_granted(a)));
    if (getm_at < putm_at && probe_b > putm_at && probe_a > probe_b && put_ack > probe_a &&
        answer_b > probe_a && race_granted(a) > answer_a)
      reached++;
    if (probe_b > putm_at && put_ack > probe_b) begin
      if (answer_b <= put_ack)
        tb_error($sformatf("putm_behind_busy_line round %0d: probe of B answered at %0d, before PutAck B at %0d",
                           round, answer_b, put_ack));
      if (proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, b) > putm_at)
        tb_error($sformatf("putm_behind_busy_line round %0d: probe of B answered with data after its PutM",
                           round));
    end
    if (answer_a > 0 && answer_b > 0 && probe_a > probe_b && answer_a < answer_b)
      tb_error($sformatf("putm_behind_busy_line round %0d: probe of A answered at %0d, before the older probe of B at %0d",
                         round, answer_a, answer_b));
    if (put_ack < 0 || (race_granted(a) > 0 && race_granted(a) < put_ack))
      tb_error($sformatf("putm_behind_busy_line round %0d: PutAck B at %0d, Grant A at %0d", round,
                         put_ack, race_granted(a)));

    proto_load(0, a, reload[0]);
    proto_load(0, a + 16, reload[1]);
    proto_load(0, b, reload[2]);
    proto_load(0, b + 16, reload[3]);
    dir_quiet(0);
    if (dir_value(0, reload[0], "reload of A") != store_a)
      tb_error($sformatf("putm_behind_busy_line round %0d: store to A lost", round));
    if (dir_value(0, reload[1], "reload of A+16") != other_a)
      tb_error($sformatf("putm_behind_busy_line round %0d: other core's write of A lost", round));
    if (dir_value(0, reload[2], "reload of B") != value_b)
      tb_error($sformatf("putm_behind_busy_line round %0d: B reads %h", round,
                         dir_value(0, reload[2], "reload of B")));
    if (dir_value(0, reload[3], "reload of B+16") != other_b)
      tb_error($sformatf("putm_behind_busy_line round %0d: other core's write of B lost", round));
  end
  dir_require(reached > 0, $sformatf("probes of B and A queued behind PutM B while GetM A waits (%0d of 4 rounds)",
                                     reached));
  cfg_put_ack_delay = 40;
  race_putm_sweeps("putm_behind_busy_line");
endtask

// FILL IN THE LINE CAM
// Thread 0's load misses on A, and the L2 model holds the Grant, which brings A
// in S. Thread 1's store to A is placed so that its D1 falls one, two or
// three cycles after the last Grant beat, before the fill's tag write is
// readable, and in other rounds thread 1's load of A is placed so in LS1. The
// fill pipeline must answer both lookups: no request for A may leave before
// the tag write, the load asks for nothing, and A is in one way, so a later
// probe leaves no stale copy. Then thread 1's AMO to A starts from five cycles
// before to six after the last Grant beat, so that its ownership request meets
// the fill pipeline too.
task automatic lvl_dir_fill_in_cam();
  int reached[2][4];
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  race_calibrate(1, RACE_BASE + 64'h0F_0000);
  for (int v = 0; v < 2; v++) for (int k = 0; k < 4; k++) reached[v][k] = 0;
  for (int round = 0; round < 18; round++) begin
    bit is_load = round >= 9;
    int offset = 1 + round % 3;
    bit [63:0] a = RACE_BASE + 64'h03_0000 + 64'(round) * 64'h40;
    bit [63:0] store_value = 64'hB100_0000 + round;
    bit [63:0] other_value = 64'hB200_0000 + round;
    int gets0, getm0;
    longint start, grant_edge, op_edge, last_beat, grant_ack, stage, getm_at;
    lvl_uop first, second, check[2];

    start = cycle;
    l2_line_hold[line_of(a)] = 1;
    proto_load(0, a, first);
    proto_wait_req(`LVL_L2REQ_GETS, a, start, "GetS A");
    gets0 = race_count(`LVL_L2REQ_GETS, a);
    getm0 = race_count(`LVL_L2REQ_GETM, a);
    if (is_load) begin
      second = dir_uop(1, `LVL_OP_LOAD, 8, a);
      second.ld_hold = 1;
    end else begin
      second = dir_uop(1, `LVL_OP_STORE, 8, a, store_value);
      second.sta_hold = 1;
      second.std_delay = 0;
    end
    push(1, second);
    repeat (20) @(posedge clk);

    // The Grant's beats take the two edges after the hold is lifted.
    grant_edge = cycle + 30;
    if (is_load) op_edge = grant_edge + offset;
    else op_edge = grant_edge + 1 + offset - (race_sta_to_commit + race_commit_to_vis - 3);
    if (op_edge < grant_edge) begin
      race_until(op_edge);
      if (is_load) second.ld_hold = 0;
      else second.sta_hold = 0;
      race_until(grant_edge);
      l2_line_hold.delete(line_of(a));
    end else begin
      race_until(grant_edge);
      l2_line_hold.delete(line_of(a));
      if (op_edge > grant_edge) race_until(op_edge);
      if (is_load) second.ld_hold = 0;
      else second.sta_hold = 0;
    end
    // the GetM of the store, if any, comes later than this
    while (race_granted(a) < grant_edge && cycle < grant_edge + 20) @(posedge clk);
    last_beat = race_granted(a);
    while (proto_seen(`LVL_L2REQ_GRANT_ACK, a) <= last_beat && cycle < last_beat + 20) @(posedge clk);
    grant_ack = proto_seen(`LVL_L2REQ_GRANT_ACK, a);
    dir_quiet(1);
    dir_quiet(0);

    if (is_load) stage = second.issue_cycle + 1;
    else stage = race_commit_at[1] + race_commit_to_vis - 3;
    if (stage - last_beat >= 1 && stage - last_beat <= 3) reached[is_load][stage-last_beat]++;
    getm_at = proto_seen(`LVL_L2REQ_GETM, a);
    tb_info($sformatf("fill_in_cam round %0d: %s at %0d, last Grant beat at %0d, GrantAck at %0d, GetM at %0d",
                      round, is_load ? "load LS1" : "store D1", stage, last_beat, grant_ack, getm_at));

    // the fill's tag write is in the third cycle after its last beat
    if (race_count(`LVL_L2REQ_GETS, a) != gets0)
      tb_error($sformatf("fill_in_cam round %0d: a second GetS for A", round));
    if (is_load && race_count(`LVL_L2REQ_GETM, a) != getm0)
      tb_error($sformatf("fill_in_cam round %0d: a GetM for A with no store", round));
    if (!is_load && race_count(`LVL_L2REQ_GETM, a) != getm0 + 1)
      tb_error($sformatf("fill_in_cam round %0d: %0d GetM for A, expected one after the fill", round,
                         race_count(`LVL_L2REQ_GETM, a) - getm0));
    if (!is_load && getm_at > start && getm_at <= last_beat + 3)
      tb_error($sformatf("fill_in_cam round %0d: GetM A at %0d, before the tag write of the fill whose last beat was at %0d",
                         round, getm_at, last_beat));

    // another core writes A; a second copy of A would still hit afterwards
    proto_ext_write(a + 8, other_value);
    proto_load(0, a + 8, check[0]);
    proto_load(1, a + 8, check[1]);
    dir_quiet(0);
    dir_quiet(1);
    for (int t = 0; t < 2; t++)
    if (dir_value(t, check[t], "reload of A+8") != other_value)
      tb_error($sformatf("fill_in_cam round %0d: thread %0d reads %h at A+8 after the other core's write",
                         round, t, dir_value(t, check[t], "reload of A+8")));
  end
  for (int k = 1; k <= 3; k++) begin
    dir_require(reached[0][k] > 0, $sformatf("store D1 %0d cycles after the last Grant beat", k));
    dir_require(reached[1][k] > 0, $sformatf("load LS1 %0d cycles after the last Grant beat", k));
  end
  begin
    bit amo_at[longint];
    for (int round = 0; round < 12; round++) begin
      longint after;
      race_amo_on_fill(round, round - 8, after);
      amo_at[after] = 1;
    end
    for (int k = 0; k <= 2; k++)
    dir_require(amo_at.exists(k), $sformatf("AMO started %0d cycles after the last beat of the Grant of GetS A", k));
  end
endtask

// AMO ON A LINE IN THE FILL PIPELINE
// Thread 0's load misses on A, and the L2 model holds the Grant, which brings A
// in S. Thread 1's AMO to A has its address issued at the given offset from the
// edge that releases the Grant, so that it starts around the fill and asks for
// ownership while A is still in the fill pipeline. GetM A must not leave
// before the fill's tag write, and only once. Returns the AMO's start less the
// last Grant beat.
task automatic race_amo_on_fill(int round, int offset, output longint start_after);
  bit [63:0] a = RACE_BASE + 64'h0C_0000 + 64'(round) * 64'h40;
  longint start, grant_edge, op_edge, last_beat, getm_at;
  int getm0;
  lvl_uop first, amo;

  start = cycle;
  l2_line_hold[line_of(a)] = 1;
  proto_load(0, a, first);
  proto_wait_req(`LVL_L2REQ_GETS, a, start, "GetS A");
  getm0 = race_count(`LVL_L2REQ_GETM, a);
  amo = dir_amo(1, `LVL_AMO_ADD, 8, a, 64'h1);
  amo.sta_hold = 1;
  amo.std_delay = 0;
  push(1, amo);
  repeat (20) @(posedge clk);
  grant_edge = cycle + 30;
  op_edge = grant_edge + offset;
  if (op_edge < grant_edge) begin
    race_until(op_edge);
    amo.sta_hold = 0;
    race_until(grant_edge);
    l2_line_hold.delete(line_of(a));
  end else begin
    race_until(grant_edge);
    l2_line_hold.delete(line_of(a));
    if (op_edge > grant_edge) race_until(op_edge);
    amo.sta_hold = 0;
  end
  while (race_granted(a) < grant_edge && cycle < grant_edge + 20) @(posedge clk);
  last_beat = race_granted(a);
  dir_quiet(1);
  dir_quiet(0);
  getm_at = proto_seen(`LVL_L2REQ_GETM, a);
  start_after = amo.started ? amo.start_cycle - last_beat : -100;
  tb_info($sformatf("fill_in_cam AMO round %0d: address at %0d, started at %0d, last beat of the Grant of GetS A at %0d, GetM A %0d at %0d",
                    round, op_edge, amo.start_cycle, last_beat, race_count(`LVL_L2REQ_GETM, a) - getm0, getm_at));
  if (getm_at > start && getm_at <= last_beat + 3)
    tb_error($sformatf("fill_in_cam AMO round %0d: GetM A at %0d, before the tag write of the fill whose last beat was at %0d",
                       round, getm_at, last_beat));
  if (race_count(`LVL_L2REQ_GETM, a) - getm0 > 1)
    tb_error($sformatf("fill_in_cam AMO round %0d: %0d GetM for A", round, race_count(`LVL_L2REQ_GETM, a) - getm0));
endtask

// ONE VICTIM LEFT
// A is M in a set whose other seven ways are reserved by thread 1's misses,
// which the L2 model holds, so thread 0's load miss on B can take only A's
// way. Thread 0 loads A before each of the seven misses to keep A the most
// recently used way. Then another core reads A (mode 0) or writes A (mode 1),
// or thread 0's store to A drains (mode 2), and B's LS1 is placed offset
// cycles after the probe arrives or after the store's D1. The lock of the
// probe or the drain must keep B off A's way until it is released. Returns
// B's LS1 less the probe's arrival or the drain's D1, the probe's answer less
// its arrival, and whether the set was as intended when B was issued.
//
// The held misses are thread 1's so that no load of thread 0 waits behind
// them. Otherwise each eviction of A or B squashes the younger loads of the
// other line, and the two lines evict each other until the misses return.
task automatic race_victim(int round, int mode, int offset, output longint from_event,
                           output longint answer_after, output bit armed);
  bit [63:0] a = RACE_BASE + 64'h04_0000 + 64'(round) * 64'h40;
  bit [63:0] b = a + 8 * SET_STRIDE;
  bit [63:0] value = 64'hC100_0000 + round;
  bit [63:0] new_value = 64'hC200_0000 + round;
  longint start, event_edge, issue_edge, probe_at, answer;
  int putm0, data0, getm0, sent = 0;
  int waited = 0;
  lvl_uop touch, miss, load_b, store, reload;

  from_event = -100;
  answer_after = -1;
  armed = 0;
  dir_init(0, a, value);
  start = cycle;
  for (int k = 1; k < 8; k++) begin
    proto_load(0, a, touch);
    dir_wait_result(touch, "load of A");
    l2_line_hold[line_of(a + 64'(k) * SET_STRIDE)] = 1;
    proto_load(1, a + 64'(k) * SET_STRIDE, miss);
    proto_wait_req(`LVL_L2REQ_GETS, a + 64'(k) * SET_STRIDE, start, "GetS of a line of the set");
  end
  for (int k = 1; k < 8; k++) if (race_granted(a + 64'(k) * SET_STRIDE) < start) sent++;
  armed = sent == 7 && proto_seen(`LVL_L2REQ_PUTM, a) < start;
  putm0 = race_count(`LVL_L2REQ_PUTM, a);
  data0 = race_count(`LVL_L2REQ_PROBE_ACK_DATA, a);
  getm0 = race_count(`LVL_L2REQ_GETM, a);

  // the store goes first, so that B's load cannot hold back its commit
  if (mode == 2) begin
    store = dir_uop(0, `LVL_OP_STORE, 8, a, new_value);
    store.sta_hold = 1;
    store.std_delay = 0;
    push(0, store);
  end
  load_b = dir_uop(0, `LVL_OP_LOAD, 8, b);
  load_b.ld_hold = 1;
  push(0, load_b);
  repeat (20) @(posedge clk);

  // the L2 model sends a probe on the edge after the request is queued
  event_edge = cycle + 4;
  if (mode == 2) issue_edge = event_edge + race_sta_to_commit + race_commit_to_vis - 3 + offset - 1;
  else issue_edge = event_edge + 1 + offset - 1;
  if (issue_edge < event_edge) begin
    race_until(issue_edge);
    load_b.ld_hold = 0;
  end
  race_until(event_edge);
  if (mode == 2) store.sta_hold = 0;
  else if (mode == 1) dir_ext_write(a + 8, 8, new_value);
  else begin
    ext_req_t request;
    request.line = line_of(a);
    request.read = 1;
    request.mask = 0;
    request.data = 0;
    ext_reqs.push_back(request);
  end
  if (load_b.ld_hold) begin
    if (issue_edge > event_edge) race_until(issue_edge);
    load_b.ld_hold = 0;
  end
  dir_wait_result(load_b, "load of B", 3000);

  if (mode == 2) begin
    from_event = load_b.issue_cycle + 1 - (race_commit_at[0] + race_commit_to_vis - 3);
  end else begin
    while (race_answer(a, start) < 0 && cycle < event_edge + 2000) @(posedge clk);
    probe_at = proto_probed(a);
    answer = race_answer(a, start);
    from_event = load_b.issue_cycle + 1 - probe_at;
    answer_after = answer - probe_at;
    if (answer < 0) tb_error($sformatf("victim round %0d: probe of A unanswered", round));
  end
  tb_info($sformatf("victim round %0d mode %0d: B LS1 at %0d from the %s, probe answered after %0d, GetS B at %0d, PutM A %0d, data answers %0d",
                    round, mode, from_event, mode == 2 ? "store's D1" : "probe's arrival", answer_after,
                    proto_seen(`LVL_L2REQ_GETS, b), race_count(`LVL_L2REQ_PUTM, a) - putm0,
                    race_count(`LVL_L2REQ_PROBE_ACK_DATA, a) - data0));

  for (int k = 1; k < 8; k++) l2_line_hold.delete(line_of(a + 64'(k) * SET_STRIDE));
  dir_quiet(0);
  dir_quiet(1);

  // A was M, so exactly one message carries its data to the L2
  if (mode != 2 && race_count(`LVL_L2REQ_PUTM, a) - putm0 + race_count(`LVL_L2REQ_PROBE_ACK_DATA, a) - data0 != 1)
    tb_error($sformatf("victim round %0d: A's dirty data left in %0d PutM and %0d probe answers", round,
                       race_count(`LVL_L2REQ_PUTM, a) - putm0,
                       race_count(`LVL_L2REQ_PROBE_ACK_DATA, a) - data0));
  // With B's LS1 in or after the drain's D1, A keeps its way until the store
  // has written it, so B's eviction writes back the stored value once. A
  // lock that counts late lets B evict the old value, and the store then
  // fetches A again, which the final value alone does not show.
  if (mode == 2 && from_event >= 0) begin
    longint vis_a = proto_vis_at[0].exists(line_of(a)) ? proto_vis_at[0][line_of(a)] : -1;
    longint gets_b = proto_seen(`LVL_L2REQ_GETS, b);
    while (race_put_acked(a) <= start && waited++ < 2000) @(posedge clk);
    if (vis_a <= start || gets_b <= vis_a)
      tb_error($sformatf("victim round %0d: GetS B at %0d, store to A visible at %0d", round, gets_b, vis_a));
    if (race_count(`LVL_L2REQ_PUTM, a) - putm0 != 1 || race_count(`LVL_L2REQ_GETM, a) != getm0)
      tb_error($sformatf("victim round %0d: %0d PutM and %0d GetM of A after the drain, expected one PutM", round,
                         race_count(`LVL_L2REQ_PUTM, a) - putm0, race_count(`LVL_L2REQ_GETM, a) - getm0));
    else if (waited >= 2000) tb_error($sformatf("victim round %0d: no PutAck for the PutM of A", round));
    else if (proto_word(a) != new_value)
      tb_error($sformatf("victim round %0d: the PutM of A wrote back %h, not the stored %h", round, proto_word(a),
                         new_value));
  end

  proto_load(0, a, reload);
  dir_quiet(0);
  if (dir_value(0, reload, "reload of A") != (mode == 2 ? new_value : value))
    tb_error($sformatf("victim round %0d: A reads %h, expected %h", round, dir_value(0, reload, "reload of A"),
                       mode == 2 ? new_value : value));
  if (mode == 1) begin
    proto_load(0, a + 8, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A+8") != new_value)
      tb_error($sformatf("victim round %0d: the other core's write of A is lost", round));
  end
endtask

// PROBE LOCK
// Another core reads A while B's load miss, which can evict only A, is in LS1
// in the cycles of the probe. The probe lock must keep B off A's way, so the
// other core reads the stored value and A's data reaches the L2 once.
task automatic lvl_dir_probe_lock();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 10; round++) begin
    longint from_probe, answer_after;
    bit armed;
    race_victim(round, 0, round - 1, from_probe, answer_after, armed);
    if (armed && from_probe > 0 && from_probe < answer_after) reached++;
  end
  dir_require(reached > 0, $sformatf("B's LS1 while the probe of A is in the L1D (%0d of 10 rounds)", reached));
endtask

// LOCK IN ITS FIRST CYCLE
// As in the probe lock test, with B's LS1 in the first cycles of a probe to I
// of A, and then in the cycle in which thread 0's drain of a store to A
// reaches D1. Each lock must count for the victim choice in the cycle it is
// taken, or A's way is given to B while the probe or the store still writes it.
task automatic lvl_dir_lock_same_cycle();
  int probe_reached[2] = '{0, 0};
  int drain_reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  race_calibrate(0, RACE_BASE + 64'h0F_1000);
  for (int round = 0; round < 12; round++) begin
    longint from_event, answer_after;
    bit armed;
    if (round < 4) begin
      race_victim(16 + round, 1, round - 1, from_event, answer_after, armed);
      if (armed && from_event >= 0 && from_event <= 1) probe_reached[from_event]++;
    end else begin
      race_victim(16 + round, 2, (round - 4) % 4 - 1, from_event, answer_after, armed);
      if (armed && from_event == 0) drain_reached++;
    end
  end
  dir_require(probe_reached[0] > 0, "B's LS1 in the cycle the probe of A arrives");
  dir_require(probe_reached[1] > 0, "B's LS1 in the cycle after the probe of A arrives");
  dir_require(drain_reached > 0, $sformatf("B's LS1 in the cycle of the drain's D1 on A (%0d of 8 rounds)",
                                           drain_reached));
endtask

// SNOOP OF A LOAD IN THE PIPE
// Thread 0's load of Y waits at the L2 model, and its younger load of A is
// placed so that it reads its bank in LS2 around the cycle in which thread 1's
// store to A is written. Once the store is visible another core writes Y, so
// Y returns the new value and the younger load must return thread 1's value
// too. A load that read A before the write is still in LS1 to LS3, where only
// the compare of the snoop event with the pipe can catch it.
task automatic lvl_dir_snoop_in_pipe();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  race_calibrate(1, RACE_BASE + 64'h0F_2000);
  for (int round = 0; round < 12; round++) begin
    int offset = round % 6 - 2;
    bit [63:0] a = RACE_BASE + 64'h05_0000 + 64'(round) * 64'h40;
    bit [63:0] y = RACE_BASE + 64'h06_0000 + 64'(round) * 64'h40;
    bit [63:0] old_a = 64'hD100_0000 + round;
    bit [63:0] new_a = 64'hD200_0000 + round;
    bit [63:0] new_y = 64'hD300_0000 + round;
    longint store_edge, issue_edge, vis;
    longint squashes;
    lvl_uop warm, older, younger, store;

    dir_init(1, a, old_a);
    proto_load(0, a, warm);
    dir_quiet(0);
    l2_line_hold[line_of(y)] = 1;
    squashes = stat_squashes[0];
    store = dir_uop(1, `LVL_OP_STORE, 8, a, new_a);
    store.sta_hold = 1;
    store.std_delay = 0;
    push(1, store);
    proto_load(0, y, older);
    younger = dir_uop(0, `LVL_OP_LOAD, 8, a);
    younger.ld_hold = 1;
    push(0, younger);
    repeat (20) @(posedge clk);

    store_edge = cycle + 4;
    issue_edge = store_edge + race_sta_to_commit + race_commit_to_vis - 2 + offset;
    race_until(store_edge);
    store.sta_hold = 0;
    race_until(issue_edge);
    younger.ld_hold = 0;
    dir_wait_result(younger, "younger load of A");
    dir_quiet(1);
    vis = proto_vis_at[1][line_of(a)];
    if (younger.issue_cycle + 2 == vis) reached++;

    proto_ext_write(y, new_y);
    l2_line_hold.delete(line_of(y));
    dir_quiet(0);
    tb_info($sformatf("snoop_in_pipe round %0d: LS2 of the load of A at %0d, store visible at %0d, first result %s at %0d, %0d squashes",
                      round, younger.issue_cycle + 2, vis, younger.res_data == new_a ? "new" : "old",
                      younger.res_cycle, stat_squashes[0] - squashes));
    if (dir_value(0, older, "load of Y") != new_y)
      tb_error($sformatf("snoop_in_pipe round %0d: Y reads %h, the L2 model held it for the value %h", round,
                         dir_value(0, older, "load of Y"), new_y));
    else if (dir_value(0, younger, "load of A") != new_a)
      tb_error($sformatf("snoop_in_pipe round %0d: the younger load kept A %h from before the store, behind the new Y",
                         round, dir_value(0, younger, "load of A")));
  end
  dir_require(reached > 0, $sformatf("LS2 of the younger load in the cycle of the sibling's write (%0d of 12 rounds)",
                                     reached));
endtask

// Move the due cycle of the PutAck of a line that the L2 model has queued.
function automatic bit race_put_ack_due(bit [63:0] pa, longint due);
  foreach (u_l2.rsp_q[i])
  if (u_l2.rsp_q[i].op == `LVL_L2RSP_PUT_ACK && u_l2.rsp_q[i].line == line_of(pa)) begin
    u_l2.rsp_q[i].due = due;
    return 1;
  end
  return 0;
endfunction

// WAKE IN THE CYCLE OF THE WAIT
// A is M, and loads of other lines of its set evict it. The L2 model keeps
// PutAck A back, and then sends it in a cycle placed around the D1 of a
// store to A, which finds A in the writeback buffer and records a wait on it.
// A PutAck in the very cycle of that D1 must still wake the store, or it
// waits for ever.
task automatic lvl_dir_wake_same_cycle();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_put_ack_delay = 2000;
  race_calibrate(0, RACE_BASE + 64'h0F_3000);
  for (int round = 0; round < 10; round++) begin
    int offset = round % 5 - 2;
    bit [63:0] a = RACE_BASE + 64'h07_0000 + 64'(round) * 64'h40;
    bit [63:0] value = 64'hE100_0000 + round;
    bit [63:0] new_value = 64'hE200_0000 + round;
    longint start, store_edge, put_ack_edge, put_ack, d1, vis;
    int filler = 1;
    int waited = 0;
    lvl_uop store, reload;

    dir_init(0, a, value);
    start = cycle;
    while (proto_seen(`LVL_L2REQ_PUTM, a) <= start && filler < 40) begin
      push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 64'(filler) * SET_STRIDE));
      filler++;
      for (int k = 0; k < 120 && proto_seen(`LVL_L2REQ_PUTM, a) <= start; k++) begin
        @(posedge clk);
        #1;
      end
    end
    repeat (2) @(posedge clk);
    #1;
    if (proto_seen(`LVL_L2REQ_PUTM, a) <= start || race_put_acked(a) > start ||
        !race_put_ack_due(a, cycle + 100000)) begin
      tb_error($sformatf("wake_same_cycle round %0d: no PutM of A whose PutAck could be held", round));
      void'(race_put_ack_due(a, cycle + 1));
      dir_quiet(0);
      continue;
    end
    dir_quiet(0);

    store = dir_uop(0, `LVL_OP_STORE, 8, a, new_value);
    store.sta_hold = 1;
    store.std_delay = 0;
    push(0, store);
    repeat (20) @(posedge clk);
    store_edge = cycle + 4;
    put_ack_edge = store_edge + race_sta_to_commit + race_commit_to_vis - 3 + offset;
    void'(race_put_ack_due(a, put_ack_edge));
    race_until(store_edge);
    store.sta_hold = 0;
    while (!(proto_vis_at[0].exists(line_of(a)) && proto_vis_at[0][line_of(a)] > store_edge) && waited++ < 1000)
      @(posedge clk);
    put_ack = race_put_acked(a);
    d1 = race_commit_at[0] + race_commit_to_vis - 3;
    vis = waited < 1000 ? proto_vis_at[0][line_of(a)] : -1;
    tb_info($sformatf("wake_same_cycle round %0d: store D1 at %0d, PutAck A at %0d, store visible at %0d", round,
                      d1, put_ack, vis));
    if (vis < 0)
      tb_error($sformatf("wake_same_cycle round %0d: the store to A is not visible 1000 cycles after its release, PutAck at %0d",
                         round, put_ack));
    else begin
      // after the wake the store needs only its GetM round trip
      if (vis - (put_ack > d1 ? put_ack : d1) > 2 * cfg_l2_latency + 20)
        tb_error($sformatf("wake_same_cycle round %0d: the store became visible %0d cycles after PutAck A",
                           round, vis - put_ack));
      if (put_ack == d1) reached++;
    end
    dir_quiet(0);

    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A") != new_value)
      tb_error($sformatf("wake_same_cycle round %0d: A reads %h", round, dir_value(0, reload, "reload of A")));
  end
  dir_require(reached > 0, $sformatf("PutAck A in the cycle of the store's D1 (%0d of 10 rounds)", reached));
  race_wake_on_fill();
endtask

// WAKE BY A FILL
// Thread 0's load misses on A, and the L2 model holds the Grant, which brings
// A in S. Thread 1's store to A is placed so that its D1 falls from two
// cycles before to one after the last Grant beat. D1 finds the GetS and waits
// for its fill, and a fill wake in that same cycle must still reach it.
task automatic race_wake_on_fill();
  int reached[4] = '{0, 0, 0, 0};
  cfg_exclusive_pct = 0;
  race_calibrate(1, RACE_BASE + 64'h0F_6000);
  for (int round = 0; round < 12; round++) begin
    int offset = round % 4 - 2;
    bit [63:0] a = RACE_BASE + 64'h0A_0000 + 64'(round) * 64'h40;
    bit [63:0] value = 64'hE300_0000 + round;
    longint start, grant_edge, store_edge, last_beat, d1, vis;
    int waited = 0;
    lvl_uop first, store, reload;

    start = cycle;
    l2_line_hold[line_of(a)] = 1;
    proto_load(0, a, first);
    proto_wait_req(`LVL_L2REQ_GETS, a, start, "GetS A");
    store = dir_uop(1, `LVL_OP_STORE, 8, a, value);
    store.sta_hold = 1;
    store.std_delay = 0;
    push(1, store);
    repeat (20) @(posedge clk);

    // the Grant's beats take the two edges after the hold is lifted
    grant_edge = cycle + 30;
    store_edge = grant_edge + 1 + offset - (race_sta_to_commit + race_commit_to_vis - 3);
    if (store_edge < grant_edge) begin
      race_until(store_edge);
      store.sta_hold = 0;
      race_until(grant_edge);
      l2_line_hold.delete(line_of(a));
    end else begin
      race_until(grant_edge);
      l2_line_hold.delete(line_of(a));
      if (store_edge > grant_edge) race_until(store_edge);
      store.sta_hold = 0;
    end
    while (race_granted(a) < grant_edge && cycle < grant_edge + 20) @(posedge clk);
    last_beat = race_granted(a);
    while (!(proto_vis_at.exists(1) && proto_vis_at[1].exists(line_of(a)) && proto_vis_at[1][line_of(a)] > start) &&
           waited++ < 1000)
      @(posedge clk);
    d1 = race_commit_at[1] + race_commit_to_vis - 3;
    vis = waited < 1000 ? proto_vis_at[1][line_of(a)] : -1;
    tb_info($sformatf("wake_same_cycle fill round %0d: store D1 at %0d, last Grant beat of A at %0d, GetM A at %0d, store visible at %0d",
                      round, d1, last_beat, proto_seen(`LVL_L2REQ_GETM, a), vis));
    if (vis < 0)
      tb_error($sformatf("wake_same_cycle fill round %0d: the store to A is not visible 1000 cycles after its release, last Grant beat at %0d",
                         round, last_beat));
    // after the fill the store needs only its GetM round trip
    else if (vis - (last_beat > d1 ? last_beat : d1) > 2 * cfg_l2_latency + 20)
      tb_error($sformatf("wake_same_cycle fill round %0d: the store became visible %0d cycles after the last Grant beat",
                         round, vis - last_beat));
    else if (d1 - last_beat >= -2 && d1 - last_beat <= 1) reached[d1-last_beat+2]++;
    dir_quiet(1);
    dir_quiet(0);

    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A") != value)
      tb_error($sformatf("wake_same_cycle fill round %0d: A reads %h", round, dir_value(0, reload, "reload of A")));
  end
  for (int k = 0; k < 4; k++)
  dir_require(reached[k] > 0, $sformatf("store D1 %0d cycles from the last Grant beat of a GetS of its line", k - 2));
endtask

// FILL GUARD
// Thread 0's misses on seven lines of a set are held by the L2 model, and its
// older load of A then takes the last way, whose Grant is also held. Thread
// 1's store to B of that set commits and finds no victim. When A's fill
// arrives, the store retries at once and could take A's way before the load
// of A reads it. A way is no victim in the four cycles after its fill's tag
// write, so both must complete. The victim choice is not seen at the ports,
// and its GetM leaves a cycle or more after it, so the test checks the GetM.
task automatic lvl_dir_fill_guard();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  race_calibrate(1, RACE_BASE + 64'h0F_4000);
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = RACE_BASE + 64'h08_0000 + 64'(round) * 64'h40;
    bit [63:0] b = a + 8 * SET_STRIDE;
    bit [63:0] value_b = 64'hF100_0000 + round;
    longint start, commit_b, last_beat, grant_ack, getm_b, vis_b;
    int outstanding;
    int waited = 0;
    lvl_uop load_a, miss, store_b, reload;

    start = cycle;
    load_a = dir_uop(0, `LVL_OP_LOAD, 8, a);
    load_a.ld_hold = 1;
    push(0, load_a);
    for (int k = 1; k < 8; k++) begin
      l2_line_hold[line_of(a + 64'(k) * SET_STRIDE)] = 1;
      proto_load(0, a + 64'(k) * SET_STRIDE, miss);
    end
    for (int k = 1; k < 8; k++)
      proto_wait_req(`LVL_L2REQ_GETS, a + 64'(k) * SET_STRIDE, start, "GetS of a line of the set");
    l2_line_hold[line_of(a)] = 1;
    load_a.ld_hold = 0;
    proto_wait_req(`LVL_L2REQ_GETS, a, start, "GetS A");
    outstanding = 0;
    for (int k = 0; k < 8; k++) if (race_granted(a + 64'(k) * SET_STRIDE) < start) outstanding++;

    store_b = dir_uop(1, `LVL_OP_STORE, 8, b, value_b);
    push(1, store_b);
    while (!(store_b.stdone && race_commit_at[1] > start) && waited++ < 500) @(posedge clk);
    commit_b = race_commit_at[1];
    repeat (40) @(posedge clk);
    if (proto_seen(`LVL_L2REQ_GETM, b) > start)
      tb_error($sformatf("fill_guard round %0d: GetM B at %0d while every way of the set was reserved", round,
                         proto_seen(`LVL_L2REQ_GETM, b)));

    l2_line_hold.delete(line_of(a));
    waited = 0;
    while (!(load_a.res_valid && proto_vis_at.exists(1) && proto_vis_at[1].exists(line_of(b)) &&
             proto_vis_at[1][line_of(b)] > start) && waited++ < 2000)
      @(posedge clk);
    last_beat = race_granted(a);
    grant_ack = proto_seen(`LVL_L2REQ_GRANT_ACK, a);
    getm_b = proto_seen(`LVL_L2REQ_GETM, b);
    vis_b = waited < 2000 ? proto_vis_at[1][line_of(b)] : -1;
    tb_info($sformatf("fill_guard round %0d: store B committed at %0d, A's last beat at %0d, GrantAck A at %0d, GetM B at %0d, load of A done at %0d, B visible at %0d, GetS A sent %0d times",
                      round, commit_b, last_beat, grant_ack, getm_b, load_a.res_valid ? load_a.res_cycle : -1,
                      vis_b, race_count(`LVL_L2REQ_GETS, a)));
    if (waited >= 2000)
      tb_error($sformatf("fill_guard round %0d: %s after 2,000 cycles with one way left", round,
                         load_a.res_valid ? "store B not visible" : "load of A has no result"));
    // the tag write is in the cycle before GrantAck
    if (getm_b > start && grant_ack > start && getm_b <= grant_ack - 1 + 4)
      tb_error($sformatf("fill_guard round %0d: GetM B at %0d, within four cycles of A's tag write at %0d", round,
                         getm_b, grant_ack - 1));
    // An eviction of A before the woken load leaves LS3 replays the load,
    // which then misses again. The guard covers exactly that window when the
    // load enters LS0 in the cycle the tag write is readable.
    if (race_count(`LVL_L2REQ_GETS, a) != 1 || race_count(`LVL_L2REQ_GETM, b) != 1)
      tb_error($sformatf("fill_guard round %0d: GetS A sent %0d times and GetM B %0d times, so a fill lost its way before its op reached it",
                         round, race_count(`LVL_L2REQ_GETS, a), race_count(`LVL_L2REQ_GETM, b)));
    if (outstanding == 8 && commit_b + race_commit_to_vis - 3 < last_beat && getm_b > last_beat) reached++;

    for (int k = 1; k < 8; k++) l2_line_hold.delete(line_of(a + 64'(k) * SET_STRIDE));
    dir_quiet(0);
    dir_quiet(1);
    proto_load(0, b, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of B") != value_b)
      tb_error($sformatf("fill_guard round %0d: B reads %h", round, dir_value(0, reload, "reload of B")));
  end
  dir_require(reached > 0, $sformatf("store to B waiting for a victim in a full set when A's fill arrives (%0d of 4 rounds)",
                                     reached));
endtask

// WRITER GETS AN MSHR
// Threads 0 to 2 stream load misses to cold lines, so that every MSHR of a
// four-MSHR build is busy and loads wait for one. Thread 3's committed store
// to a cold line then waits for an MSHR too. Once two loads have been given a
// freed MSHR, the next one is the store's. The wait is counted from three
// cycles after the store's D1, which can only shorten it.
task automatic lvl_dir_writer_gets_mshr();
  int reached = 0;
  int loads = 200;
  dir_need_threads(4);
  cfg_keep_retired = 1;
  race_calibrate(3, RACE_BASE + 64'h0F_5000);
  for (int t = 0; t < 3; t++)
  for (int k = 0; k < loads; k++)
  push(t, dir_uop(t, `LVL_OP_LOAD, 8, RACE_BASE + 64'h40_0000 + 64'(t) * 64'h10_0000 + 64'(k) * 64'h40));
  for (int round = 0; round < 8; round++) begin
    bit [63:0] target = RACE_BASE + 64'h09_0000 + 64'(round) * 64'h40;
    longint start, wait_from, getm_at, freed_at;
    int getm_id, rank;
    int waited = 0;
    lvl_uop store;

    while (race_misses_out < MSHR_ENTRIES && waited++ < 2000) @(negedge clk);
    start = cycle;
    store = dir_uop(3, `LVL_OP_STORE, 8, target, 64'h7700_0000 + round);
    push(3, store);
    while (!(proto_vis_at.exists(3) && proto_vis_at[3].exists(line_of(target)) &&
             proto_vis_at[3][line_of(target)] > start) &&
           (inflight[0] != 0 || inflight[1] != 0 || inflight[2] != 0))
      @(posedge clk);
    getm_at = proto_seen(`LVL_L2REQ_GETM, target);
    if (getm_at <= start || !race_getm_id.exists(line_of(target))) begin
      tb_error($sformatf("writer_gets_mshr round %0d: no GetM for the store before the load streams ended", round));
      break;
    end
    getm_id = race_getm_id[line_of(target)];
    wait_from = race_commit_at[3] + race_commit_to_vis;

    // the latest free of the store's MSHR before its GetM, and the frees since the wait began
    freed_at = -1;
    foreach (race_freed_id[i]) if (race_freed_id[i] == getm_id && race_freed_at[i] < getm_at) freed_at = race_freed_at[i];
    rank = 0;
    foreach (race_freed_at[i]) if (race_freed_at[i] > wait_from && race_freed_at[i] <= freed_at) rank++;
    tb_info($sformatf("writer_gets_mshr round %0d: commit at %0d with %0d misses out, GetM at %0d on the MSHR freed at %0d, %0d-th free since %0d",
                      round, race_commit_at[3], race_out_at_commit[3], getm_at, freed_at, rank, wait_from));
    if (rank > 3)
      tb_error($sformatf("writer_gets_mshr round %0d: the store's GetM took the MSHR freed %0d-th since it waited",
                         round, rank));
    // a load was given a freed MSHR while the store waited
    if (rank >= 2 && race_out_at_commit[3] >= MSHR_ENTRIES) reached++;
    dir_quiet(3);
  end
  dir_quiet_all();
  dir_require(reached > 0, $sformatf("committed store waiting for an MSHR while a load takes a freed one (%0d of 8 rounds)",
                                     reached));
endtask

// PUTM AROUND A PROBE
// Needs a build with one REQ credit. A is M and the least recently used way
// of its set, whose other seven lines it has read since. With the credit kept back, a
// load of B takes it for its GetS and evicts A, whose PutM then waits in the
// writeback buffer. The L2 model probes A to I (with a write of A+16), in mode
// 1 behind probes of three dirty lines of the set, whose answers with data
// keep A's answer waiting for the request channel, and returns the credit
// offset cycles from the probe's arrival. Either the PutM started before the
// probe reached the entry, and the answer follows PutAck A without data, or
// the probe took the entry and no PutM A is ever sent. A's data leaves in
// exactly one message. Returns the credit's arrival less the probe's, and the
// number of PutM A sent.
longint race_req_credit_at = -1;  // first REQ credit since the test cleared it

always @(posedge clk) if (!rst && s_l2req_credit[`LVL_L2_CLASS_REQ] && race_req_credit_at < 0) race_req_credit_at = cycle;

task automatic race_putm_sweep(string name, int round, int mode, int offset, output longint credit_after,
                               output int putms, output longint answer_after);
  bit [63:0] a = RACE_BASE + 64'h0B_0000 + 64'(round) * 64'h40;
  bit [63:0] b = a + 8 * SET_STRIDE;
  bit [63:0] value = 64'hA500_0000 + round;
  bit [63:0] other_value = 64'hA600_0000 + round;
  longint start, push_edge, release_edge, probe_at, answer, put_ack, putm_at;
  int putm0, data0, plain0, datas, plains;
  int waited = 0;
  lvl_uop touch, load_b, reload[2];

  credit_after = -100;
  answer_after = -100;
  putms = 0;
  dir_init(0, a, value);
  for (int k = 1; k < 8; k++)
  if (mode == 1 && k <= 3) push(0, dir_uop(0, `LVL_OP_STORE, 8, a + 64'(k) * SET_STRIDE, 64'hA700_0000 + k));
  else begin
    proto_load(0, a + 64'(k) * SET_STRIDE, touch);
    dir_wait_result(touch, "load of a line of the set");
  end
  dir_quiet(0);
  while (!l2_credits_home && waited++ < 2000) @(posedge clk);
  repeat (4) @(posedge clk);

  // the GetS of B spends the only credit, so A's PutM waits
  start = cycle;
  putm0 = race_count(`LVL_L2REQ_PUTM, a);
  data0 = race_count(`LVL_L2REQ_PROBE_ACK_DATA, a);
  plain0 = race_count(`LVL_L2REQ_PROBE_ACK, a);
  l2_req_credit_hold = 1;
  proto_load(0, b, load_b);
  proto_wait_req(`LVL_L2REQ_GETS, b, start, "GetS B");
  repeat (20) @(posedge clk);
  race_req_credit_at = -1;

  // A lone probe goes out on the edge after the push. Behind other probes its
  // arrival depends on their answers, so the credit waits for it.
  push_edge = cycle + 4;
  release_edge = push_edge - 1 + offset;
  if (mode == 0 && release_edge < push_edge) begin
    race_until(release_edge);
    l2_req_credit_hold = 0;
  end
  race_until(push_edge);
  if (mode == 1)
    for (int k = 1; k <= 3; k++) race_probe_queue.push_back(race_probe_write(a + 64'(k) * SET_STRIDE + 32, 0));
  race_probe_queue.push_back(race_probe_write(a + 16, other_value));
  if (mode == 1) begin
    while (proto_probed(a) <= start && waited++ < 1000) begin
      @(posedge clk);
      #1;
    end
    repeat (offset) begin
      @(posedge clk);
      #1;
    end
    l2_req_credit_hold = 0;
  end else if (l2_req_credit_hold) begin
    if (release_edge > push_edge) race_until(release_edge);
    l2_req_credit_hold = 0;
  end
  while (race_answer(a, start) < 0 && waited++ < 3000) @(posedge clk);
  dir_quiet(0);
  repeat (40) @(posedge clk);

  probe_at = proto_probed(a);
  answer = race_answer(a, start);
  put_ack = race_put_acked(a);
  putm_at = proto_seen(`LVL_L2REQ_PUTM, a);
  putms = race_count(`LVL_L2REQ_PUTM, a) - putm0;
  datas = race_count(`LVL_L2REQ_PROBE_ACK_DATA, a) - data0;
  plains = race_count(`LVL_L2REQ_PROBE_ACK, a) - plain0;
  credit_after = race_req_credit_at - probe_at;
  answer_after = answer - probe_at;
  tb_info($sformatf("%s sweep round %0d mode %0d: credit at %0d from the probe of A at %0d, PutM A %0d times (last at %0d), PutAck A at %0d, answer at %0d (%0d with data, %0d without)",
                    name, round, mode, credit_after, probe_at, putms, putm_at, put_ack, answer, datas, plains));
  if (probe_at <= start || answer < 0) tb_error($sformatf("%s sweep round %0d: the probe of A was not answered", name, round));
  else if (putms + datas != 1 || datas + plains != 1)
    tb_error($sformatf("%s sweep round %0d: A's data left in %0d PutM and %0d probe answers, with %0d answers without data",
                       name, round, putms, datas, plains));
  else if (putms == 1 && (putm_at > answer || put_ack < 0 || answer <= put_ack))
    tb_error($sformatf("%s sweep round %0d: PutM A at %0d and PutAck A at %0d, but the probe was answered at %0d",
                       name, round, putm_at, put_ack, answer));

  proto_load(0, a, reload[0]);
  proto_load(0, a + 16, reload[1]);
  dir_quiet(0);
  if (dir_value(0, reload[0], "reload of A") != value)
    tb_error($sformatf("%s sweep round %0d: A reads %h", name, round, dir_value(0, reload[0], "reload of A")));
  if (dir_value(0, reload[1], "reload of A+16") != other_value)
    tb_error($sformatf("%s sweep round %0d: the other core's write of A is lost", name, round));
endtask

// Credit returned from 2 cycles before to 3 after the probe's arrival, then
// from 1 to 24 after it with three probes ahead. Both outcomes must be seen,
// and some round must return the credit between the probe's arrival and its
// answer while the probe takes the entry, when no PutM of the entry may start.
// A credit any earlier starts the PutM before the probe leaves, and the L2
// model then holds the probe until PutAck.
task automatic race_putm_sweeps(string name);
  int reached[2][32];
  int sent = 0;
  int taken = 0;
  int taken_early = 0;
  for (int m = 0; m < 2; m++) for (int k = 0; k < 32; k++) reached[m][k] = 0;
  for (int round = 0; round < 32; round++) begin
    int mode = round >= 8;
    int offset = mode ? round - 8 : round - 3;
    longint credit_after, answer_after;
    int putms;
    race_putm_sweep(name, round, mode, offset, credit_after, putms, answer_after);
    if (credit_after >= -3 && credit_after <= 28) reached[mode][credit_after+3]++;
    if (putms > 0) sent++;
    else taken++;
    if (putms == 0 && credit_after >= 0 && credit_after < answer_after) taken_early++;
  end
  for (int k = -2; k <= 3; k++)
  dir_require(reached[0][k+3] > 0, $sformatf("REQ credit %0d cycles from the probe of the buffered line", k));
  for (int k = 1; k <= 7; k++)
  dir_require(reached[1][k+3] > 0, $sformatf("REQ credit %0d cycles after the probe of the buffered line, behind three probes",
                                             k));
  dir_require(sent > 0 && taken > 0, $sformatf("PutM sent in %0d rounds and taken by the probe in %0d", sent, taken));
  dir_require(taken_early > 0, $sformatf("REQ credit between the probe's arrival and its answer, entry taken by the probe (%0d rounds)",
                                         taken_early));
endtask

// SELECTOR
task automatic race_dir_run(string name);
  /*verilator no_inline_task*/
  cfg_commit_hold_pct = 0;
  case (name)
    "lvl_dir_putm_behind_busy_line": lvl_dir_putm_behind_busy_line();
    "lvl_dir_fill_in_cam": lvl_dir_fill_in_cam();
    "lvl_dir_probe_lock": lvl_dir_probe_lock();
    "lvl_dir_lock_same_cycle": lvl_dir_lock_same_cycle();
    "lvl_dir_snoop_in_pipe": lvl_dir_snoop_in_pipe();
    "lvl_dir_wake_same_cycle": lvl_dir_wake_same_cycle();
    "lvl_dir_fill_guard": lvl_dir_fill_guard();
    "lvl_dir_writer_gets_mshr": lvl_dir_writer_gets_mshr();
    default: $fatal(1, "unknown protocol race test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
