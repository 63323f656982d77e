// Directed tests of the forwarding and store-queue design review, included inside module tb.

localparam bit [63:0] RV_BASE = 64'h8c00_0000;  // 1 MiB used by no other test

// AMO WITH A FAILED OWNERSHIP REQUEST
// An AMO to a cold line whose Grant carries an error takes a store/AMO access fault, writes
// nothing and leaves ST_ERROR and m_st_error unchanged. The thread loses no store, so the
// reference model also fails the test at its end if the sticky error rises.
task automatic rv_amo_grant_err();
  bit [63:0] value;
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = RV_BASE + 64'(round) * 64'h40 + 8 * round;
    lvl_uop amo, load;
    bit sticky = 0;

    l2_grant_error[a[`LVL_PA_W-1:6]] = 1;
    amo = dir_amo(0, `LVL_AMO_ADD, 8, a, 64'h1);
    push(0, amo);
    dir_wait_result(amo, "AMO with a failed Grant");
    l2_grant_error.delete(a[`LVL_PA_W-1:6]);
    dir_require(amo.res_exc && amo.res_cause == `LVL_EXC_ST_ACCESS,
                $sformatf("round %0d: AMO with a failed Grant takes a store/AMO access fault", round));
    repeat (4) begin
      @(posedge clk);
      if (m_st_error[0]) sticky = 1;
    end
    if (sticky) tb_error($sformatf("rv_amo_grant_err round %0d: m_st_error rose for an AMO", round));
    csr_read_reg(8'h40, value);
    if (value[0]) tb_error($sformatf("rv_amo_grant_err round %0d: ST_ERROR reads %h", round, value));

    // memory is unchanged
    load = dir_uop(0, `LVL_OP_LOAD, 8, a);
    push(0, load);
    dir_quiet(0);
    if (value[0]) begin
      csr_write_reg(8'h40, 64'h1);
      repeat (2) @(posedge clk);
    end
  end
endtask

// MISALIGNED LOAD OVER TWO STORES
// An 8-byte load at W+4 has part 0 in word W and part 1 in word W+8. A younger store writes
// some or all of part 0, and an older 8-byte store writes all of part 1. The forwarding store of
// the load is the younger store, which does not write the bytes of the older one, so the load
// must wait until the younger store is visible. A held load older than both keeps them
// uncommitted for HOLD cycles, and the load must not return before then. Part 1 lies in the next
// line in one round and in the next page in two. Values are left to the reference model.
task automatic rv_fwd_split_parts();
  localparam int HOLD = 80;
  bit [63:0] base = RV_BASE + 64'h1_0000;
  int early = 0;
  warm_lines(base, 9);
  warm_lines(base + 64'h1000 - 64, 2);
  for (int round = 0; round < 10; round++) begin
    bit [63:0] w = round < 8 ? base + 64 * (round % 8) + 8 * ((round * 3) % 8) : base + 64'h1000 - 8;
    int young_bytes = (round & 1) ? 4 : 2;
    lvl_uop blocker, older, younger, load;
    longint released;

    blocker = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * 8);
    blocker.ld_hold = 1;
    push(0, blocker);
    older = dir_uop(0, `LVL_OP_STORE, 8, w + 8, rnd64());
    older.sta_delay = 0;
    older.std_delay = 0;
    push(0, older);
    younger = dir_uop(0, `LVL_OP_STORE, young_bytes, w + 4, rnd64());
    younger.sta_delay = 0;
    younger.std_delay = 0;
    push(0, younger);
    load = dir_uop(0, `LVL_OP_LOAD, 8, w + 4);
    load.ld_delay = 8;
    push(0, load);

    wait_cycles(HOLD);
    released = cycle;
    blocker.ld_hold = 0;
    dir_quiet(0);
    if (load.res_valid && load.res_cycle < released) begin
      early++;
      tb_error($sformatf(
               "rv_fwd_split_parts round %0d: load at %h returned at %0d while its younger store to %h was held uncommitted until %0d",
               round, w + 4, load.res_cycle, w + 4, released));
    end
  end
  dir_require(1, $sformatf("%0d of 10 misaligned loads returned before their forwarding store was visible", early));
endtask

// SC WITH A FAILED OWNERSHIP REQUEST
// An LR takes its line shared, so the SC that follows must ask for ownership, and that Grant
// carries an error. The SC takes a store/AMO access fault with its address as tval, writes
// nothing and leaves ST_ERROR unchanged.
task automatic rv_sc_grant_err();
  bit [63:0] value;
  int faults = 0;
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = RV_BASE + 64'h2_0000 + 64'(round) * 64'h40 + 8 * round;
    lvl_uop lr, sc;
    bit sticky = 0;

    lr = dir_uop(0, `LVL_OP_LR, 8, a);
    push(0, lr);
    dir_wait_result(lr, "LR");
    l2_grant_error[a[`LVL_PA_W-1:6]] = 1;
    sc = dir_uop(0, `LVL_OP_SC, 8, a, 64'h5C00 + round);
    push(0, sc);
    dir_wait_result(sc, "SC with a failed Grant");
    repeat (4) begin
      @(posedge clk);
      if (m_st_error[0]) sticky = 1;
    end
    l2_grant_error.delete(a[`LVL_PA_W-1:6]);
    if (sc.res_exc && sc.res_cause == `LVL_EXC_ST_ACCESS) faults++;
    else
      tb_error($sformatf(
               "rv_sc_grant_err round %0d: SC with a failed Grant gave exception %0d cause %0d result %h, expected a store/AMO access fault",
               round, sc.res_exc, sc.res_cause, sc.res_data));
    if (sticky) tb_error($sformatf("rv_sc_grant_err round %0d: m_st_error rose for an SC", round));
    dir_quiet(0);
    csr_read_reg(8'h40, value);
    if (value[0]) begin
      tb_error($sformatf("rv_sc_grant_err round %0d: ST_ERROR reads %h", round, value));
      csr_write_reg(8'h40, 64'h1);
      repeat (2) @(posedge clk);
    end
  end
  dir_require(grant_err_at.size() > 0, "Grant errors on the lines of the SCs");
endtask

// PARTIAL COVER BESIDE A DRAINING OLDER STORE
// An older store O writes one half of word W and a younger store Y the other half, both with
// address and data at once, and an 8-byte load of W follows at a delay swept over the cycles in
// which O drains. Whether O counts in the partial-cover union at LS2 decides whether its bytes
// come from the L1D, so a load that misses O's write returns a stale half. A third form has O
// cover the whole word and Y one half, and a fourth has a split O that ends in W. Values are
// checked by the reference model, and the forwarding model checks each load's latency class.
// The drain is timed by construction: a held load ahead of O keeps it uncommitted until the
// sweep starts, and in the held rounds a second one between O and Y keeps Y undrained until the
// load has read the L1D, so every load issued after O's record takes part of Y. In the free rounds
// both stores drain from the start of the sweep, and the late ones find both visible.
task automatic rv_fwd_drain_window();
  bit [63:0] base = RV_BASE + 64'h3_0000;
  longint partial = stat_fwd_class[FWD_PARTIAL];
  longint wait_class = stat_fwd_class[FWD_WAIT];
  longint none = stat_fwd_class[FWD_NONE];
  warm_lines(base, 17);
  for (int form = 0; form < 4; form++) begin
    for (int round = 0; round < 36; round++) begin
      bit hold_younger = round < 24;
      int delay = round < 24 ? round : round < 32 ? round - 24 : 40 + round;
      bit [63:0] w = base + 64 * (1 + (round % 16)) + 8 * ((form * 3 + round) % 8);
      bit low_first = round[0];
      lvl_uop first_hold, second_hold, older, younger, load;
      case (form)
        0: older = dir_uop(0, `LVL_OP_STORE, 4, low_first ? w : w + 4, rnd64());
        1: older = dir_uop(0, `LVL_OP_STORE, 2, low_first ? w + 1 : w + 5, rnd64());
        2: older = dir_uop(0, `LVL_OP_STORE, 8, w, rnd64());
        default: older = dir_uop(0, `LVL_OP_STORE, 8, w - 4, rnd64());
      endcase
      younger = dir_uop(0, `LVL_OP_STORE, 4, low_first ? w + 4 : w, rnd64());
      older.sta_delay = 0;
      older.std_delay = 0;
      younger.sta_delay = round % 3;
      younger.std_delay = 0;
      first_hold = dir_uop(0, `LVL_OP_LOAD, 8, base);
      first_hold.ld_hold = 1;
      second_hold = dir_uop(0, `LVL_OP_LOAD, 8, base + 8);
      second_hold.ld_hold = 1;
      load = dir_uop(0, `LVL_OP_LOAD, 8, w);
      load.ld_delay = 0;
      load.ld_hold = 1;
      load.check_fwd = 1;
      load.resident = 1;
      push(0, first_hold);
      push(0, older);
      push(0, second_hold);
      push(0, younger);
      push(0, load);

      // both stores have address and data well before the sweep starts
      while (!(older.sta_issued && older.std_issued && younger.sta_issued && younger.std_issued))
        @(posedge clk);
      wait_cycles(8);
      first_hold.ld_hold = 0;
      if (!hold_younger) second_hold.ld_hold = 0;
      wait_cycles(delay);
      load.ld_hold = 0;
      while (!load.ld_issued) @(posedge clk);
      // a load that waits, waits for Y, so Y is let go soon after the load's read
      wait_cycles(6);
      second_hold.ld_hold = 0;
      dir_quiet(0);
    end
  end
  tb_info($sformatf("rv_fwd_drain_window: classes partial %0d, wait %0d, none %0d",
                    stat_fwd_class[FWD_PARTIAL] - partial, stat_fwd_class[FWD_WAIT] - wait_class,
                    stat_fwd_class[FWD_NONE] - none));
  dir_require(stat_fwd_class[FWD_PARTIAL] - partial >= 10, "loads that take part of the younger store");
  dir_require(stat_fwd_class[FWD_WAIT] - wait_class >= 1, "loads that wait for the older store");
  dir_require(stat_fwd_class[FWD_NONE] - none >= 10, "loads issued after both stores drained");
endtask

// PARTIAL COVER UNDER A FLUSH AND A SIBLING'S STORES
// Thread 0 stores one half of word W and loads the whole word, so the load takes that half from
// its store and the other half from the L1D. A held older load keeps it from committing, and the
// load is flushed 0 to 5 cycles after its issue, while it is still in the pipe or has just
// returned. It executes again after the flush.
// Thread 1 stores to the other half of the same word and loads it in the same rounds, so its
// drains meet thread 0's merge. The reference model checks every value.
task automatic rv_fwd_flush();
  bit [63:0] base = RV_BASE + 64'h4_0000;
  int flushed = 0;
  dir_need_threads(2);
  warm_lines(base, 16);
  for (int round = 0; round < 96; round++) begin
    bit [63:0] w = base + 64 * (round % 16) + 8 * ((round / 16) % 8);
    bit low = round[0];
    int wait_after = round % 6;
    longint flushes = stat_flushes[0];
    lvl_uop blocker, own, load, sibling;

    sibling = dir_uop(1, `LVL_OP_STORE, 4, low ? w + 4 : w, rnd64());
    sibling.sta_delay = rnd(3);
    sibling.std_delay = rnd(3);
    push(1, sibling);
    push(1, dir_uop(1, `LVL_OP_LOAD, 8, w));
    blocker = dir_uop(0, `LVL_OP_LOAD, 8, base + 64 * ((round + 8) % 16));
    blocker.ld_hold = 1;
    push(0, blocker);
    own = dir_uop(0, `LVL_OP_STORE, 4, low ? w : w + 4, rnd64());
    own.sta_delay = 0;
    own.std_delay = 0;
    push(0, own);
    load = dir_uop(0, `LVL_OP_LOAD, 8, w);
    load.ld_delay = 4 + rnd(4);
    push(0, load);
    push(0, dir_uop(0, `LVL_OP_LOAD, 8, w + 64));

    while (!load.ld_issued) @(posedge clk);
    wait_cycles(wait_after);
    flush_at_seq[0] = load.seq;
    while (flush_at_seq[0] >= 0 && stat_flushes[0] == flushes) @(posedge clk);
    blocker.ld_hold = 0;
    dir_quiet(0);
    dir_quiet(1);
    flush_at_seq[0] = -1;
    if (stat_flushes[0] != flushes) flushed++;
  end
  dir_require(flushed >= 48, $sformatf("%0d of 96 loads flushed after their issue", flushed));
endtask

// PARTIAL COVER BESIDE A PROBE
// Thread 0 stores one half of word W and loads the whole word, so the load takes that half from
// its store and the other half from the L1D. Another core writes the other half, and its probe
// reaches the line 0 to 7 cycles after the load issues, while the load reads the L1D or has just
// returned. The load must return that half from before or after the write, and the reference
// model checks which values are allowed.
task automatic rv_fwd_probe();
  bit [63:0] base = RV_BASE + 64'h5_0000;
  int served = 0;
  for (int round = 0; round < 64; round++) begin
    bit [63:0] w = base + 64 * (round % 16) + 8 * ((round / 16) % 8);
    bit low = round[0];
    lvl_uop own, load;
    int done0;

    dir_init(0, w, rnd64());
    own = dir_uop(0, `LVL_OP_STORE, 4, low ? w : w + 4, rnd64());
    own.sta_delay = 0;
    own.std_delay = 0;
    push(0, own);
    load = dir_uop(0, `LVL_OP_LOAD, 8, w);
    load.ld_delay = 4;
    push(0, load);
    while (!load.ld_issued) @(posedge clk);
    wait_cycles(round % 8);
    done0 = ext_done;
    dir_ext_write(low ? w + 4 : w, 4, rnd64());
    for (int k = 0; k < 5000 && ext_done == done0; k++) @(posedge clk);
    dir_quiet(0);
    if (ext_done != done0) served++;
  end
  dir_require(served == 64, $sformatf("%0d of 64 writes of another core served", served));
endtask

// SELECTOR
task automatic rv_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "rv_amo_grant_err": rv_amo_grant_err();
    "rv_fwd_split_parts": rv_fwd_split_parts();
    "rv_sc_grant_err": rv_sc_grant_err();
    "rv_fwd_drain_window": rv_fwd_drain_window();
    "rv_fwd_flush": rv_fwd_flush();
    "rv_fwd_probe": rv_fwd_probe();
    default: $fatal(1, "unknown test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
