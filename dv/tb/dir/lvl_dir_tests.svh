// Directed tests of the ordering corner cases, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] DIR_BASE = 64'h8800_0000;  // 4 MiB used by no other test

// HELPERS
function automatic lvl_uop dir_uop(int tid, bit [`LVL_OP_W-1:0] op, int nbytes, bit [63:0] va,
                                   bit [63:0] data = 0);
  lvl_uop u = make_uop(tid, op, nbytes, va);
  u.data = data;
  u.uns  = 0;
  return u;
endfunction

function automatic lvl_uop dir_amo(int tid, bit [`LVL_AMO_W-1:0] func, int nbytes, bit [63:0] va,
                                   bit [63:0] operand);
  lvl_uop u = dir_uop(tid, `LVL_OP_AMO, nbytes, va, operand);
  u.amo = func;
  return u;
endfunction

// The thread has committed everything it was given and its stores are visible.
task automatic dir_quiet(int tid, int timeout = 20000);
  /*verilator no_inline_task*/
  int waited = 0;
  repeat (2) @(posedge clk);
  while (stream[tid].size() != 0 || inflight[tid] != 0 || !model.fifo_empty(
      tid
  )) begin
    @(posedge clk);
    if (++waited > timeout) begin
      tb_error($sformatf("dir: thread %0d not quiet after %0d cycles", tid, timeout));
      return;
    end
  end
endtask

task automatic dir_quiet_all();
  for (int t = 0; t < T; t++) if (thread_on[t]) dir_quiet(t);
endtask

// Wait on the negative edge until the micro-op has a result or completion.
task automatic dir_wait_result(lvl_uop u, string what, int timeout = 20000);
  /*verilator no_inline_task*/
  int waited = 0;
  do begin
    @(negedge clk);
    if (++waited > timeout) begin
      tb_error($sformatf("dir: %s has no result after %0d cycles", what, timeout));
      return;
    end
  end while (!(u.res_valid || u.stdone));
endtask

function automatic bit dir_committed(int tid, int unsigned seq, output bit [63:0] value);
  for (int i = retired[tid].size() - 1; i >= 0; i--)
  if (retired[tid][i].seq == seq) begin
    value = retired[tid][i].res_data;
    return 1;
  end
  value = 0;
  return 0;
endfunction

// Committed value of a load, or an error if it never committed.
function automatic bit [63:0] dir_value(int tid, lvl_uop u, string what);
  bit [63:0] value;
  if (!dir_committed(tid, u.seq, value)) tb_error($sformatf("dir: %s never committed", what));
  return value;
endfunction

// Store of a start value from the given thread, visible before it returns.
task automatic dir_init(int tid, bit [63:0] va, bit [63:0] value, int nbytes = 8);
  /*verilator no_inline_task*/
  push(tid, dir_uop(tid, `LVL_OP_STORE, nbytes, va, value));
  dir_quiet(tid);
endtask

function automatic void dir_ext_write(bit [63:0] pa, int nbytes, bit [63:0] value);
  ext_req_t request;
  request.line = pa[`LVL_PA_W-1:6];
  request.read = 0;
  request.mask = 0;
  request.data = 0;
  for (int b = 0; b < nbytes; b++) begin
    request.mask[pa[5:0]+b] = 1;
    request.data[8*(pa[5:0]+b)+:8] = value[8*b+:8];
  end
  ext_reqs.push_back(request);
endfunction

task automatic dir_ext_wait(int timeout = 5000);
  int waited = 0;
  while (ext_reqs.size() != 0) begin
    @(posedge clk);
    if (++waited > timeout) begin
      tb_error("dir: directed external accesses not served");
      return;
    end
  end
endtask

// The oldest store of the thread not yet visible starts at va.
function automatic bit dir_head_is(int tid, bit [63:0] va);
  lvl_st_rec head = model.head(tid);
  if (head == null) return 0;
  return head.addr[0] == va[`LVL_PA_W-1:0];
endfunction

// Every test checks that its case was reached. Values are left to the TSO
// model, and checked here too where the specification fixes them.
function automatic void dir_require(bit reached, string what);
  if (!reached) tb_error($sformatf("dir: the case was never reached: %s", what));
  else tb_info($sformatf("dir: case reached: %s", what));
endfunction

function automatic void dir_need_threads(int count);
  if (T < count) $fatal(1, "dir %s needs %0d threads, the build has %0d", test_name, count, T);
  for (int t = 0; t < count; t++) thread_on[t] = 1;
endfunction

// CORNER CASE 1
// A sibling store drains between a younger load's execution and the completion
// of an older load. The older load misses for a long time, the younger one hits
// and returns the old value, then the sibling writes the younger load's line and
// later the older one's. The younger load must be squashed.
task automatic dir_sibling_drain();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 6; round++) begin
    bit [63:0] a = DIR_BASE + 64'h1000 + 64'(round) * 64'h2000;  // cold line
    bit [63:0] b = DIR_BASE + 64'h40 + 64'(round) * 64'h80;
    bit [63:0] old_a = {
      mem_byte(a + 7),
      mem_byte(a + 6),
      mem_byte(a + 5),
      mem_byte(a + 4),
      mem_byte(a + 3),
      mem_byte(a + 2),
      mem_byte(a + 1),
      mem_byte(a)
    };
    longint squashes = stat_squashes[0];
    lvl_uop load_a, load_b, store_b, store_a;
    bit [63:0] value_a, value_b;

    dir_init(1, b, 0);
    l2_line_latency[a[`LVL_PA_W-1:6]] = 300 + 20 * round;
    load_a = dir_uop(0, `LVL_OP_LOAD, 8, a);
    load_b = dir_uop(0, `LVL_OP_LOAD, 8, b);
    push(0, load_a);
    push(0, load_b);
    dir_wait_result(load_b, "younger load");
    repeat (round) @(posedge clk);

    store_b = dir_uop(1, `LVL_OP_STORE, 8, b, 64'h1);
    store_a = dir_uop(1, `LVL_OP_STORE, 8, a, 64'h1);
    push(1, store_b);
    push(1, store_a);
    // the case holds if store B is visible while load A still waits
    while (!dir_head_is(1, a) && !load_a.res_valid) @(negedge clk);
    if (!load_a.res_valid) reached++;
    dir_quiet_all();

    value_a = dir_value(0, load_a, "load A");
    value_b = dir_value(0, load_b, "load B");
    if (value_a == 64'h1 && value_b == 64'h0)
      tb_error($sformatf("dir_sibling_drain round %0d: A new and B old, which TSO forbids", round));
    if (value_a != 64'h1 && value_a != old_a)
      tb_error($sformatf("dir_sibling_drain round %0d: A is %h, neither old %h nor new", round, value_a, old_a
               ));
    if (stat_squashes[0] == squashes && value_b == 64'h1 && !load_a.res_valid)
      tb_error($sformatf("dir_sibling_drain round %0d: no squash for the younger load", round));
    tb_info($sformatf(
            "dir_sibling_drain round %0d: A=%h B=%h, %0d squashes",
            round,
            value_a,
            value_b,
            stat_squashes[0] - squashes
            ));
  end
  dir_require(reached > 0, "sibling drain while the older load misses");
endtask

// CORNER CASE 2
// An 8-byte load is half covered by an older 4-byte store of its own thread,
// while a sibling store to the other half drains.
task automatic dir_half_cover();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 8; round++) begin
    bit [63:0] x = DIR_BASE + 64'h2_0000 + 64'(round) * 64'h48;
    bit [31:0] own = 32'h1111_0000 + round;
    bit [31:0] sibling = 32'h2222_0000 + round;
    lvl_uop store_low, load, store_high;
    bit [63:0] value;

    dir_init(1, x, 0);
    store_low = dir_uop(0, `LVL_OP_STORE, 4, x, 64'(own));
    store_low.std_hold = 1;
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, store_low);
    push(0, load);
    while (!load.ld_issued) @(negedge clk);
    repeat (4 + round) @(posedge clk);

    store_high = dir_uop(1, `LVL_OP_STORE, 4, x + 4, 64'(sibling));
    push(1, store_high);
    while (!model.fifo_empty(1) || inflight[1] != 0) @(negedge clk);
    if (!load.res_valid) reached++;
    @(posedge clk);
    store_low.std_hold = 0;
    dir_quiet_all();

    value = dir_value(0, load, "half-covered load");
    if (value[31:0] != own)
      tb_error($sformatf(
               "dir_half_cover round %0d: low half %h, own older store wrote %h", round, value[31:0], own));
    tb_info($sformatf("dir_half_cover round %0d: load returned %h", round, value));
  end

  // Both halves written by the two threads in the same few cycles
  for (int round = 0; round < 16; round++) begin
    bit [63:0] x = DIR_BASE + 64'h2_1000 + 64'(round) * 64'h40;
    lvl_uop low, high, check;
    dir_init(0, x, 0);
    low  = dir_uop(0, `LVL_OP_STORE, 4, x, 64'h3333_0000 + round);
    high = dir_uop(1, `LVL_OP_STORE, 4, x + 4, 64'h4444_0000 + round);
    push(0, low);
    repeat (round % 4) @(posedge clk);
    push(1, high);
    dir_quiet_all();
    check = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, check);
    dir_quiet(0);
    if (dir_value(0, check, "word check") != {32'h4444_0000 + round, 32'h3333_0000 + round})
      tb_error($sformatf(
               "dir_half_cover word round %0d: %h after both halves were written",
               round,
               dir_value(
                   0, check, "word check"
               )
               ));
  end
  dir_require(reached > 0, "sibling half drains while the covered load waits");
endtask

// CORNER CASE 3
// One thread is flushed while another thread holds a line locked for an AMO.
// The AMO's line is cold, so the lock is taken when its Grant arrives. Thread 1
// has a committed store and three loads waiting on that line, and its two
// younger loads are flushed at a chosen cycle after the Grant's last beat.
task automatic dir_flush_amo_lock();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 12; round++) begin
    bit [63:0] line = DIR_BASE + 64'h3_0000 + 64'(round) * 64'h40;
    bit [63:0] old = {
      mem_byte(line + 7),
      mem_byte(line + 6),
      mem_byte(line + 5),
      mem_byte(line + 4),
      mem_byte(line + 3),
      mem_byte(line + 2),
      mem_byte(line + 1),
      mem_byte(line)
    };
    lvl_uop amo, store, load0, load1, load2;
    longint flushes = stat_flushes[1];
    int request_id = -1;
    bit granted = 0;

    amo = dir_amo(0, `LVL_AMO_ADD, 8, line, 1);
    push(0, amo);
    while (request_id < 0) begin
      @(posedge clk);
      if (m_l2req_valid && (m_l2req_op == `LVL_L2REQ_GETM || m_l2req_op == `LVL_L2REQ_GETS) &&
          m_l2req_addr[`LVL_PA_W-1:6] == line[`LVL_PA_W-1:6])
        request_id = m_l2req_id;
    end

    store = dir_uop(1, `LVL_OP_STORE, 8, line + 8, 64'(round));
    load0 = dir_uop(1, `LVL_OP_LOAD, 8, line);
    load1 = dir_uop(1, `LVL_OP_LOAD, 8, line + 16);
    load2 = dir_uop(1, `LVL_OP_LOAD, 8, line + 24);
    push(1, store);
    push(1, load0);
    push(1, load1);
    push(1, load2);
    while (!granted) begin
      @(posedge clk);
      granted = s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_beat && s_l2rsp_id == request_id;
    end
    repeat (round % 6) @(posedge clk);
    // the oldest load has the turn by now, so the flush takes the younger ones
    flush_at_seq[1] = load1.seq;
    for (int waited = 0; waited < 200 && stat_flushes[1] == flushes && flush_at_seq[1] >= 0; waited++)
    @(negedge clk);
    if (stat_flushes[1] != flushes && !amo.res_valid) reached++;
    tb_info($sformatf(
            "dir_flush_amo_lock round %0d: thread 1 %s",
            round,
            stat_flushes[1] == flushes ? "not flushed" :
                      amo.res_valid ? "flushed after the AMO's result" : "flushed while the AMO was pending"
            ));
    flush_at_seq[1] = -1;
    dir_quiet_all();

    if (dir_value(0, amo, "AMO") != old)
      tb_error($sformatf(
               "dir_flush_amo_lock round %0d: AMO returned %h, memory held %h",
               round,
               dir_value(
                   0, amo, "AMO"
               ),
               old
               ));
  end
  dir_require(reached > 0, "flush of thread 1 while the AMO of thread 0 is in flight");
endtask

// CORNER CASE 4
// A store-set mispredict is caught only after the load has already forwarded
// from an even older store. The middle store's address is held back until the
// load has its result, or for 100 cycles when a trained predictor makes the
// load wait for that address.
task automatic dir_mdp_late();
  int reached = 0;
  cfg_keep_retired = 1;
  for (int round = 0; round < 8; round++) begin
    bit [63:0] x = DIR_BASE + 64'h4_0000 + 64'(round) * 64'h40;
    bit [63:0] oldest = 64'hAAAA_0000 + round;
    bit [63:0] middle = 64'hBBBB_0000 + round;
    lvl_uop store_oldest, store_middle, load;
    longint squashes = stat_squashes[0];
    bit forwarded;

    dir_init(0, x, 0);
    store_oldest = dir_uop(0, `LVL_OP_STORE, 8, x, oldest);
    store_middle = dir_uop(0, `LVL_OP_STORE, 8, x, middle);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    // a fresh store set each round except the last two, which reuse one
    store_middle.pch = round < 6 ? 8'(16 * round + 1) : 8'd201;
    load.pch = round < 6 ? 8'(16 * round + 2) : 8'd202;
    store_middle.sta_hold = 1;
    push(0, store_oldest);
    push(0, store_middle);
    push(0, load);
    for (int waited = 0; waited < 100 && !load.res_valid; waited++) @(negedge clk);
    forwarded = load.res_valid && load.res_data == oldest && !load.res_exc;
    if (forwarded) reached++;
    @(posedge clk);
    store_middle.sta_hold = 0;
    dir_quiet(0);

    if (dir_value(0, load, "load") != middle)
      tb_error($sformatf(
               "dir_mdp_late round %0d: load committed %h, the youngest older store wrote %h",
               round,
               dir_value(
                   0, load, "load"
               ),
               middle
               ));
    if (forwarded && stat_squashes[0] == squashes)
      tb_error($sformatf("dir_mdp_late round %0d: forwarded from the oldest store and never squashed", round
               ));
    tb_info($sformatf(
            "dir_mdp_late round %0d: %s, %0d squashes",
            round,
            forwarded ? "forwarded from the oldest store" : "waited for the middle store",
            stat_squashes[0] - squashes
            ));
  end
  dir_require(reached > 0, "load forwarded from the oldest store before the middle address");
endtask

// CORNER CASE 5
// A page-crossing load misses in the TLB on its second half while a probe hits
// its first line. Another core writes the first line and then the second page,
// so a load that sees the new second half must see the new first half.
task automatic dir_split_tlb_probe();
  int reached = 0;
  cfg_keep_retired = 1;
  set_context(`LVL_SATP_SV39, `LVL_PRIV_S);
  for (int round = 0; round < 4; round++) begin
    bit [63:0] va_p = 64'h2000_0000 + 64'(round) * 64'h1_0000;
    bit [63:0] va_q = va_p + 64'h1000;
    bit [63:0] pa_p = DIR_BASE + 64'h5_0000 + 64'(round) * 64'h4000;
    bit [63:0] pa_q = DIR_BASE + 64'h7_0000 + 64'(round) * 64'h4000 + 64'h2000;
    bit [63:0] split_va = va_p + 64'hffc;
    lvl_uop touch, load;
    bit [63:0] value;

    pt_map(ctx_root[0], `LVL_SATP_SV39, va_p, pa_p[`LVL_PA_W-1:0], 0, 8'hC6);  // D A W R
    pt_map(ctx_root[0], `LVL_SATP_SV39, va_q, pa_q[`LVL_PA_W-1:0], 0, 8'hC6);

    // page P translated and its last line resident, page Q untouched
    cfg_walk_latency = 20;
    cfg_walk_jitter  = 0;
    dir_init(0, va_p + 64'hff8, 64'h0101_0101_0101_0101);
    touch = dir_uop(0, `LVL_OP_LOAD, 8, va_p + 64'hff0);
    push(0, touch);
    dir_quiet(0);

    cfg_walk_latency = 400;
    load = dir_uop(0, `LVL_OP_LOAD, 8, split_va);
    push(0, load);
    while (!load.ld_issued) @(negedge clk);
    repeat (40) @(posedge clk);
    dir_ext_write(pa_p + 64'hffc, 4, 64'h5a5a_5a5a);
    dir_ext_write(pa_q, 4, 64'h3c3c_3c3c);
    dir_ext_wait();
    if (!load.res_valid) reached++;
    dir_quiet(0);
    cfg_walk_latency = 20;

    value = dir_value(0, load, "split load");
    if (value[63:32] == 32'h3c3c_3c3c && value[31:0] != 32'h5a5a_5a5a)
      tb_error($sformatf(
               "dir_split_tlb_probe round %0d: %h has the new second part and the old first", round, value));
    tb_info($sformatf("dir_split_tlb_probe round %0d: split load returned %h", round, value));
  end
  set_context(`LVL_SATP_BARE, `LVL_PRIV_M);
  dir_require(reached > 0, "probe of the first line while the second part waits for its walk");
endtask

// REVIEW CASE 1
// A miss on a line still in the writeback buffer must not fetch stale data.
// PutM is held back by few request credits and a late PutAck.
task automatic dir_wb_refetch();
  cfg_keep_retired = 1;
  cfg_put_ack_delay = 300;
  cfg_credit_delay_max = 12;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] victim = DIR_BASE + 64'h8_0000 + 64'(round) * 64'h40;
    lvl_uop refetch;
    bit [63:0] value = 64'h1111_0000 + round;

    dir_init(0, victim, value);
    // nine more lines of the same set push the victim out
    for (int k = 1; k <= 9; k++) push(0, dir_uop(0, `LVL_OP_LOAD, 8, victim + 64'(k) * 64'h1000));
    for (int k = 0; k < 3; k++) begin
      refetch = dir_uop(0, `LVL_OP_LOAD, 8, victim);
      push(0, refetch);
    end
    dir_quiet(0);
    if (dir_value(0, refetch, "refetch") != value)
      tb_error($sformatf(
               "dir_wb_refetch round %0d: refetch returned %h, the line held %h",
               round,
               dir_value(
                   0, refetch, "refetch"
               ),
               value
               ));

    // dirty it again before the PutAck, then another core reads it
    dir_init(0, victim, value + 64'h100);
    dir_ext_write(victim + 8, 1, 64'h77);
    dir_ext_wait();
    refetch = dir_uop(0, `LVL_OP_LOAD, 8, victim);
    push(0, refetch);
    dir_quiet(0);
    if (dir_value(0, refetch, "reload") != value + 64'h100)
      tb_error(
          $sformatf(
          "dir_wb_refetch round %0d: store lost, reload returned %h", round, dir_value(0, refetch, "reload")
          ));
  end
endtask

// REVIEW CASE 2
// A load that must be squashed may not commit before its squash request. The
// older miss A, the hit B and the much younger hit C; a probe squashes C, and
// before the flush a sibling writes x (B) and then y (A).
task automatic dir_squash_replace();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_squash_delay_max = 40;
  for (int round = 0; round < 6; round++) begin
    bit [63:0] y = DIR_BASE + 64'hA_0000 + 64'(round) * 64'h1000;  // cold
    bit [63:0] x = DIR_BASE + 64'h9_0000 + 64'(round) * 64'h80;
    bit [63:0] c = x + 64'h40;
    lvl_uop load_a, load_b, load_c;
    longint squashes = stat_squashes[0];
    bit [63:0] value_a, value_b;

    dir_init(1, x, 0);
    dir_init(1, c, 0);
    l2_line_latency[y[`LVL_PA_W-1:6]] = 200;
    load_a = dir_uop(0, `LVL_OP_LOAD, 8, y);
    load_b = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, load_a);
    push(0, load_b);
    for (int k = 0; k < 18; k++) push(0, dir_uop(0, `LVL_OP_LOAD, 8, c + 8 * (k % 4)));
    load_c = dir_uop(0, `LVL_OP_LOAD, 8, c + 32);
    push(0, load_c);
    dir_wait_result(load_c, "load C");
    dir_ext_write(c + 56, 1, 64'(round));
    dir_ext_wait();
    push(1, dir_uop(1, `LVL_OP_STORE, 8, x, 64'h1));
    push(1, dir_uop(1, `LVL_OP_STORE, 8, y, 64'h1));
    if (!load_a.res_valid) reached++;
    dir_quiet_all();

    value_a = dir_value(0, load_a, "load A");
    value_b = dir_value(0, load_b, "load B");
    if (value_a == 64'h1 && value_b == 64'h0)
      tb_error($sformatf("dir_squash_replace round %0d: committed new y with old x", round));
    tb_info($sformatf(
            "dir_squash_replace round %0d: y=%h x=%h, %0d squashes",
            round,
            value_a,
            value_b,
            stat_squashes[0] - squashes
            ));
  end
  cfg_squash_delay_max = 3;
  dir_require(reached > 0, "sibling writes while the older miss is outstanding");
endtask

// REVIEW CASE 3
// A younger load never forwards the operand of an AMO or the data of an SC.
task automatic dir_sc_amo_forward();
  bit [63:0] x = DIR_BASE + 64'hB_0000;
  lvl_uop sc, amo, lr, load;
  longint flushes;
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    // SC without a reservation fails and writes nothing
    dir_init(0, x, 0);
    sc   = dir_uop(0, `LVL_OP_SC, 8, x, 64'h1);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, sc);
    push(0, load);
    dir_quiet(0);
    if (dir_value(0, sc, "SC") != 1) tb_error("dir_sc_amo_forward: SC without a reservation succeeded");
    if (dir_value(0, load, "load after SC") != 0)
      tb_error($sformatf(
               "dir_sc_amo_forward: load after a failed SC returned %h, memory holds 0",
               dir_value(
                   0, load, "load after SC"
               )
               ));

    // AMO ADD of 1 on 5: the younger load sees 6
    dir_init(0, x, 5);
    amo  = dir_amo(0, `LVL_AMO_ADD, 8, x, 1);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, amo);
    push(0, load);
    dir_quiet(0);
    if (dir_value(0, amo, "AMO") != 5) tb_error("dir_sc_amo_forward: AMO ADD did not return 5");
    if (dir_value(0, load, "load after AMO") != 6)
      tb_error(
          $sformatf(
          "dir_sc_amo_forward: load after AMO ADD 1 on 5 returned %h", dir_value(0, load, "load after AMO")));

    // LR and SC that succeed: the younger load sees the SC data. A flush of the
    // thread between them clears the reservation, so the SC may then fail.
    flushes = stat_flushes[0];
    lr = dir_uop(0, `LVL_OP_LR, 8, x);
    sc = dir_uop(0, `LVL_OP_SC, 8, x, 64'h77 + round);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, lr);
    push(0, sc);
    push(0, load);
    dir_quiet(0);
    if (dir_value(0, sc, "SC") != 0 && stat_flushes[0] == flushes)
      tb_error("dir_sc_amo_forward: SC after its LR failed with no event in between");
    if (dir_value(0, sc, "SC") == 0 && dir_value(0, load, "load after SC") != 64'h77 + round)
      tb_error(
          $sformatf(
          "dir_sc_amo_forward: load after a successful SC returned %h", dir_value(0, load, "load after SC")));

    // The reservation covers the line: an SC to another word of it succeeds
    flushes = stat_flushes[0];
    lr = dir_uop(0, `LVL_OP_LR, 8, x);
    sc = dir_uop(0, `LVL_OP_SC, 4, x + 8 + 4 * (round % 2), 64'h66 + round);
    load = dir_uop(0, `LVL_OP_LOAD, 4, x + 8 + 4 * (round % 2));
    push(0, lr);
    push(0, sc);
    push(0, load);
    dir_quiet(0);
    if (dir_value(0, sc, "SC in the line") != 0 && stat_flushes[0] == flushes)
      tb_error("dir_sc_amo_forward: SC to another word of the reserved line failed with no event in between");
    else if (dir_value(
            0, sc, "SC in the line"
        ) == 0 && dir_value(
            0, load, "load after SC in the line"
        ) != 64'h66 + round)
      tb_error($sformatf(
               "dir_sc_amo_forward: load after an SC in the line returned %h",
               dir_value(
                   0, load, "load after SC in the line"
               )
               ));

    // LR, then another core writes the line, so the SC fails
    lr = dir_uop(0, `LVL_OP_LR, 8, x);
    push(0, lr);
    dir_quiet(0);
    dir_ext_write(x, 8, 64'h99 + round);
    dir_ext_wait();
    sc   = dir_uop(0, `LVL_OP_SC, 8, x, 64'h55);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    push(0, sc);
    push(0, load);
    dir_quiet(0);
    if (dir_value(0, sc, "SC after probe") != 1)
      tb_error("dir_sc_amo_forward: SC succeeded after another core wrote the line");
    if (dir_value(0, load, "load after failed SC") != 64'h99 + round)
      tb_error(
          $sformatf(
          "dir_sc_amo_forward: load after a failed SC returned %h", dir_value(0, load, "load after failed SC")
          ));
  end
endtask

// REVIEW CASE 4
// Committed stores to lines that are not resident, while three other threads
// keep every MSHR busy with independent load misses. Each store is given at a
// moment when every MSHR is busy. The specification lets it take one of the
// next five MSHRs freed, counted from its commit and the two drain stages that
// find the line missing, and its GETM names the MSHR it took.
task automatic dir_mshr_starve();
  int streams = 400;
  int reached = 0;
  int outstanding = 0;
  int freed[$];
  int taken;
  longint commit_cycle;
  bit [63:0] target;
  bit done = 0;
  lvl_uop store = null;
  dir_need_threads(4);
  cfg_keep_retired = 1;
  fork
    begin
      while (!done) begin
        @(posedge clk);
        if (store != null && m_l2req_valid && m_l2req_op == `LVL_L2REQ_GETM && taken < 0 &&
            m_l2req_addr[`LVL_PA_W-1:6] == target[`LVL_PA_W-1:6]) begin
          // the latest free of that MSHR, or none when it was already free at the commit
          taken = 0;
          foreach (freed[i]) if (freed[i] == m_l2req_id) taken = i;
        end
        if (m_l2req_valid && (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM)) outstanding++;
        if (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_beat) begin
          outstanding--;
          if (commit_cycle >= 0 && cycle > commit_cycle + 2 && taken < 0) freed.push_back(s_l2rsp_id);
        end
        if (store != null && commit_cycle < 0 && retired[0].size() > 0 && retired[0][$] == store)
          commit_cycle = cycle;
        if (commit_cycle >= 0 && cycle == commit_cycle + 2 && outstanding >= MSHR_ENTRIES) reached++;
      end
    end
    begin
      for (int t = 1; t < 4; t++)
      for (int k = 0; k < streams; k++)
      push(t, dir_uop(t, `LVL_OP_LOAD, 8, DIR_BASE + 64'h10_0000 + 64'(t) * 64'h10_0000 + 64'(k) * 64'h40));
      repeat (300) @(posedge clk);
      for (int round = 0; round < 8; round++) begin
        while (outstanding < MSHR_ENTRIES) @(negedge clk);
        @(posedge clk);
        target = DIR_BASE + 64'hC_0000 + 64'(round) * 64'h40;
        freed.delete();
        taken = -1;
        commit_cycle = -1;
        store = dir_uop(0, `LVL_OP_STORE, 8, target, 64'h5555 + round);
        push(0, store);
        while (!(store.stdone && model.fifo_empty(
            0
        ) && inflight[0] == 0) && (inflight[1] != 0 || inflight[2] != 0 || inflight[3] != 0))
        @(negedge clk);
        if (inflight[1] == 0 && inflight[2] == 0 && inflight[3] == 0) begin
          tb_error($sformatf(
                   "dir_mshr_starve round %0d: the store stayed invisible until the streams ended", round));
          break;
        end
        if (taken < 0) tb_error($sformatf("dir_mshr_starve round %0d: no GETM for the store's line", round));
        else if (taken >= 5)
          tb_error($sformatf(
                   "dir_mshr_starve round %0d: the store took the MSHR freed %0d-th after its commit",
                   round,
                   taken + 1
                   ));
        tb_info($sformatf(
                "dir_mshr_starve round %0d: %0d MSHRs freed before the one the store took", round, taken));
        store = null;
      end
      done = 1;
    end
  join
  dir_require(reached > 0, $sformatf("every MSHR busy when the store needed one (%0d of 8 rounds)", reached));
  dir_quiet_all();
endtask

// REVIEW CASE 6
// A load in LS0 while an older store of its thread is in SA2. The store address
// is released at a chosen cycle and the load zero to three cycles later.
task automatic dir_sta_ls0();
  int hits = 0;
  bit [63:0] x = DIR_BASE + 64'hD_0000;
  cfg_keep_retired = 1;
  dir_init(0, x, 0);
  for (int round = 0; round < 32; round++) begin
    int gap = round % 4;
    lvl_uop store, load;
    longint sta_cycle = -1;
    bit [63:0] data = 64'hC0DE_0000 + round;

    store = dir_uop(0, `LVL_OP_STORE, 8, x, data);
    load = dir_uop(0, `LVL_OP_LOAD, 8, x);
    store.sta_hold = 1;
    load.ld_hold = 1;
    load.pch = 8'(round);
    store.pch = 8'(128 + round);
    push(0, store);
    push(0, load);
    while (!store.std_issued || load.disp_cycle == 0) @(negedge clk);
    repeat (2) @(posedge clk);
    store.sta_hold = 0;
    for (int k = 0; !load.ld_issued; k++) begin
      if (k == gap) load.ld_hold = 0;
      @(negedge clk);
      if (store.sta_issued && sta_cycle < 0) sta_cycle = cycle - 1;
      @(posedge clk);
    end
    if (load.issue_cycle - sta_cycle == 2) hits++;
    tb_info($sformatf(
            "dir_sta_ls0 round %0d: store address at %0d, load at %0d", round, sta_cycle, load.issue_cycle));
    dir_quiet(0);
    if (dir_value(0, load, "load") != data)
      tb_error($sformatf(
               "dir_sta_ls0 round %0d: load returned %h, the older store wrote %h",
               round,
               dir_value(
                   0, load, "load"
               ),
               data
               ));
  end
  dir_require(hits > 0, $sformatf("load in LS0 beside the store in SA2 (%0d of 32 rounds)", hits));
endtask

// SELECTOR
task automatic dir_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_sibling_drain": dir_sibling_drain();
    "dir_half_cover": dir_half_cover();
    "dir_flush_amo_lock": dir_flush_amo_lock();
    "dir_mdp_late": dir_mdp_late();
    "dir_split_tlb_probe": dir_split_tlb_probe();
    "dir_wb_refetch": dir_wb_refetch();
    "dir_squash_replace": dir_squash_replace();
    "dir_sc_amo_forward": dir_sc_amo_forward();
    "dir_mshr_starve": dir_mshr_starve();
    "dir_sta_ls0": dir_sta_ls0();
    default: $fatal(1, "unknown directed test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
