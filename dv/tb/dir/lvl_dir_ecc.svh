// Tests of the L1D error protection, included inside module tb after the other tests.

// ADDRESS MAP
localparam bit [63:0] ECC_BASE = 64'h8d00_0000;  // 1 MiB used by no other test

// RAM FAULTS
function automatic bit ras_ready(string what);
  if (RAS_BUILT && ram_faults_built) return 1;
  tb_error($sformatf("%s: the build has no error protection ports or RAM fault module", what));
  return 0;
endfunction

task automatic ram_wait(int served);
  int waited = 0;
  while (ram_served < served) begin
    @(posedge clk);
    if (++waited > 4) begin
      tb_error("RAM fault request not served");
      return;
    end
  end
endtask

task automatic ram_data_op(ram_op_e op, int half, int way, int set, int index = 0, bit value = 0,
                           bit [38:0] word = 0);
  int served = ram_served + 1;
  if (!ras_ready("RAM data fault") || way < 0) return;
  ram_data_reqs[half].push_back('{op: op, way: way, set: set, index: index, value: value,
                                  word: 45'(word)});
  ram_wait(served);
endtask

task automatic ram_tag_op(ram_op_e op, int copy, int way, int set, int index = 0, bit value = 0,
                          bit [44:0] word = 0);
  int served = ram_served + 1;
  if (!ras_ready("RAM tag fault") || way < 0) return;
  if (op == RAM_FLIP || op == RAM_STUCK || op == RAM_POKE) tag_fault_sets[set] = 1;
  ram_tag_reqs[copy][way].push_back('{op: op, way: way, set: set, index: index, value: value,
                                      word: word});
  ram_wait(served);
endtask

task automatic ram_flip_data(int half, int way, int set, int index);
  ram_data_op(RAM_FLIP, half, way, set, index);
endtask

task automatic ram_flip_tag(int copy, int way, int set, int index);
  ram_tag_op(RAM_FLIP, copy, way, set, index);
endtask

task automatic ram_peek_data(int half, int way, int set, output bit [38:0] word);
  ram_data_op(RAM_PEEK, half, way, set);
  word = ram_peeked[ram_data_key(half, way, set)][38:0];
endtask

task automatic ram_peek_tag(int copy, int way, int set, output bit [44:0] word);
  ram_tag_op(RAM_PEEK, copy, way, set);
  word = ram_peeked[ram_tag_key(copy, way, set)];
endtask

// The stuck value is the inverse of the bit as it is now.
task automatic ram_stick_data(int half, int way, int set, int index);
  bit [38:0] word;
  ram_peek_data(half, way, set, word);
  ram_data_op(RAM_STUCK, half, way, set, index, ~word[index]);
endtask

task automatic ram_stick_tag(int copy, int way, int set, int index);
  bit [44:0] word;
  ram_peek_tag(copy, way, set, word);
  ram_tag_op(RAM_STUCK, copy, way, set, index, ~word[index]);
endtask

// WAY OF A LINE
// The tag words of the third copy are searched for the line's tag with good parity. Line
// state is in flops, so a stale tag of an invalid way also matches, and a test calls this
// only while the line has been in the set once since reset.
task automatic ecc_way(bit [63:0] pa, output int way, input int copy = COPY_THIRD,
                       input bit [44:0] flips = 0);
  /*verilator no_inline_task*/
  bit [44:0] word;
  int found = 0;
  way = -1;
  for (int w = 0; w < 8; w++) begin
    ram_peek_tag(copy, w, pa[11:6], word);
    if (word === (tag_word(pa[55:12]) ^ flips)) begin
      way = w;
      found++;
    end
  end
  if (found != 1)
    tb_error($sformatf("line %h: %0d ways of set %0d hold its tag", pa & ~64'h3f, found, pa[11:6]));
endtask

// REGISTERS
task automatic ras_read(bit [7:0] addr, output bit [63:0] value);
  /*verilator no_inline_task*/
  csr_read_reg(addr, value);
endtask

task automatic ras_write(bit [7:0] addr, bit [63:0] value);
  /*verilator no_inline_task*/
  csr_write_reg(addr, value);
endtask

// A read taken in the given cycle exactly, or an error when the port is not ready then.
task automatic ras_read_in(bit [7:0] addr, longint at, output bit [63:0] value);
  value = 0;
  while (cycle < at) @(negedge clk);
  if (cycle != at) begin
    tb_error($sformatf("register read of %h meant for cycle %0d comes too late", addr, at));
    return;
  end
  csr_write = 0;
  csr_addr = addr;
  csr_wdata = 0;
  csr_go = 1;
  @(posedge clk);
  if (!m_csr_ready) tb_error($sformatf("register read of %h not taken in cycle %0d", addr, at));
  @(negedge clk);
  csr_go = 0;
  @(posedge clk);
  value = m_csr_rdata;
endtask

// EVENT CHECKER
// The events that a test expects, in the order of arrival as far as the test knows it. Events
// with one order number come in one cycle and are recorded by the specification's priority.
typedef struct {
  ras_record_t rec;
  int order;
  bit ue;
} ras_event_t;

ras_event_t ras_events[$];  // since RAS_STATUS was last cleared
ras_record_t ras_last_record = '0;  // fields that RAS_STATUS keeps after VALID is cleared
bit ras_record_any = 0;  // the order is unknown, so any expected event may be recorded
int ras_ce = 0;
int ras_ue = 0;
bit [5:0] ras_enable = RAS_CTRL_RESET;
bit ras_fatal_expected = 0;
int ras_checks = 0;

function automatic int ras_rank(int kind);
  case (kind)
    RAS_FATAL: return 0;
    RAS_WAY_RETIRED: return 1;
    RAS_POISONED: return 2;
    RAS_REFETCHED: return 3;
    RAS_TAG_REPAIRED: return 4;
    default: return 5;
  endcase
endfunction

// ue selects the counter of a retirement or fatal error, which is that of the error itself.
function automatic void ras_expect(int kind, int reader, int set, int way, int half,
                                   bit [6:0] syndrome, bit [2:0] copies, int order = 0, int ue = -1);
  ras_event_t event_rec;
  event_rec.rec = '{copies: copies, syndrome: syndrome, half: half[3:0], way: way[2:0], set: set[5:0],
                    reader: reader[3:0], kind: kind[2:0]};
  event_rec.order = order;
  event_rec.ue = ue >= 0 ? ue[0] : kind == RAS_REFETCHED || kind == RAS_POISONED || kind == RAS_FATAL;
  ras_events.push_back(event_rec);
  if (event_rec.ue) ras_ue++;
  else ras_ce++;
  if (kind == RAS_FATAL) ras_fatal_expected = 1;
endfunction

// One event whose reader is one of several, because the specification leaves open which
// reader of the copy or half meets the error first. The record decides between them.
task automatic ras_expect_seen(int kind, int readers[$], int set, int way, int half,
                               bit [6:0] syndrome, bit [2:0] copies);
  bit [63:0] status;
  int reader = readers[0];
  ras_read(REG_RAS_STATUS, status);
  foreach (readers[i]) if (status[0] && ras_status_record(status).reader == readers[i]) reader = readers[i];
  ras_expect(kind, reader, set, way, half, syndrome, copies);
endtask

function automatic bit ras_before(ras_event_t a, ras_event_t b);
  if (a.order != b.order) return a.order < b.order;
  if (ras_rank(a.rec.kind) != ras_rank(b.rec.kind)) return ras_rank(a.rec.kind) < ras_rank(b.rec.kind);
  if (a.rec.reader != b.rec.reader) return a.rec.reader < b.rec.reader;
  return a.rec.half < b.rec.half;
endfunction

function automatic string ras_text(ras_record_t rec);
  return $sformatf("kind %0d reader %0d set %0d way %0d half %0d syndrome %h copies %b", rec.kind,
                   rec.reader, rec.set, rec.way, rec.half, rec.syndrome, rec.copies);
endfunction

// Events of loads arrive at t+6 and the others within 20 cycles of a quiet L1D.
task automatic ras_settle();
  /*verilator no_inline_task*/
  for (int t = 0; t < T; t++) if (thread_on[t]) dir_quiet(t);
  wait_cycles(24);
endtask

task automatic ras_check(string what);
  /*verilator no_inline_task*/
  bit [63:0] status, ce, ue, ctrl;
  bit [5:0] pending = 0;
  ras_record_t expected = ras_last_record;
  bit matched = ras_events.size() == 0;
  ras_checks++;
  ras_read(REG_RAS_STATUS, status);
  ras_read(REG_RAS_CE_COUNT, ce);
  ras_read(REG_RAS_UE_COUNT, ue);
  ras_read(REG_RAS_CTRL, ctrl);
  foreach (ras_events[i]) begin
    pending[ras_events[i].rec.kind] = 1;
    if (ras_record_any && ras_status_record(status) == ras_events[i].rec) matched = 1;
  end
  if (ras_events.size() > 0) begin
    int first = 0;
    foreach (ras_events[i]) if (ras_before(ras_events[i], ras_events[first])) first = i;
    expected = ras_record_any && matched ? ras_status_record(status) : ras_events[first].rec;
  end
  if (status != ras_status_word(ras_events.size() > 0, ras_events.size() > 1, pending, expected))
    tb_error($sformatf(
             "%s: RAS_STATUS %h, expected valid %0d overflow %0d pending %b record %s%s", what,
             status, ras_events.size() > 0, ras_events.size() > 1, pending, ras_text(expected),
             ras_record_any ? " (or another expected event)" : ""));
  if (ce != 64'(ras_ce > 'hFFFF ? 'hFFFF : ras_ce) || ue != 64'(ras_ue > 'hFFFF ? 'hFFFF : ras_ue))
    tb_error($sformatf("%s: RAS_CE_COUNT %0d RAS_UE_COUNT %0d, expected %0d and %0d", what, ce, ue,
                       ras_ce, ras_ue));
  if (ctrl != 64'(ras_enable | 6'h20))
    tb_error($sformatf("%s: RAS_CTRL %h, expected %h", what, ctrl, ras_enable | 6'h20));
  if (m_ras_irq !== {pending[RAS_FATAL], (pending & (ras_enable | 6'h20)) != 0})
    tb_error($sformatf("%s: m_ras_irq %b with pending %b and enable %b", what, m_ras_irq, pending,
                       ras_enable | 6'h20));
  if (ras_events.size() > 0) ras_last_record = expected;
endtask

// Clear the record, the pending kinds and both counters.
task automatic ras_clear();
  /*verilator no_inline_task*/
  ras_write(REG_RAS_STATUS, 64'h3F03);
  ras_write(REG_RAS_CE_COUNT, 0);
  ras_write(REG_RAS_UE_COUNT, 0);
  ras_events.delete();
  ras_record_any = 0;
  ras_ce = 0;
  ras_ue = 0;
  ras_fatal_expected = 0;
endtask

task automatic ras_check_clear(string what);
  /*verilator no_inline_task*/
  ras_settle();
  ras_check(what);
  ras_clear();
endtask

function automatic void ras_reset_state();
  ras_events.delete();
  ras_last_record = '0;
  ras_record_any = 0;
  ras_ce = 0;
  ras_ue = 0;
  ras_enable = RAS_CTRL_RESET;
  ras_fatal_expected = 0;
endfunction

// The fatal bit rises only for an expected fatal error, and neither bit is ever unknown.
always @(posedge clk) begin
  if (rst) ras_reset_state();
  else if (RAS_BUILT) begin
    if ($isunknown(m_ras_irq)) tb_error($sformatf("m_ras_irq is %b", m_ras_irq));
    else if (m_ras_irq[1] && !ras_fatal_expected) tb_error("m_ras_irq[1] set with no fatal error");
  end
end

// A fatal error leaves the block to be reset. The core BFMs and the L2 stop for it.
task automatic ecc_block_reset();
  core_hold = 1;
  for (int t = 0; t < T; t++) stream[t].delete();
  ext_reqs.delete();
  l2_line_hold.delete();
  reset_until = cycle + 4;
  do @(negedge clk); while (!rst);
  do @(negedge clk); while (rst);
  core_hold = 0;
  ras_reset_state();
endtask

// TEST STEPS
function automatic void ecc_setup(int threads);
  dir_need_threads(threads);
  cfg_keep_retired = 1;
  cfg_issue_delay_max = 0;
  cfg_flush_per_mille = 0;
  l2_get_logging = 1;
endfunction

function automatic bit [63:0] ecc_line(int index, int set = -1);
  if (set < 0) return ECC_BASE + 64'(index) * 64;
  return ECC_BASE + 64'(index) * 4096 + 64'(set) * 64;
endfunction

function automatic bit [31:0] ecc_half_value(bit [63:0] pa);
  bit [31:0] value;
  for (int b = 0; b < 4; b++) value[8*b+:8] = model.value_now({pa[`LVL_PA_W-1:2], 2'b0} + b);
  return value;
endfunction

task automatic ecc_load(int tid, bit [63:0] va, int nbytes, int pipe, output lvl_uop u,
                        input bit hit = 0);
  /*verilator no_inline_task*/
  u = dir_uop(tid, `LVL_OP_LOAD, nbytes, va);
  u.ld_pipe_only = pipe;
  u.expect_hit = hit;
  push(tid, u);
  dir_wait_result(u, $sformatf("load of %h", va));
endtask

// Bring a line in clean (shared or exclusive) or dirty, and wait until all is quiet.
task automatic ecc_bring(int tid, bit [63:0] pa, bit dirty, bit exclusive = 0);
  /*verilator no_inline_task*/
  lvl_uop u;
  int saved = cfg_exclusive_pct;
  cfg_exclusive_pct = exclusive ? 100 : 0;
  if (dirty) push(tid, dir_uop(tid, `LVL_OP_STORE, 8, pa & ~64'h7, rnd64()));
  else ecc_load(tid, pa & ~64'h7, 8, -1, u);
  dir_quiet(tid);
  cfg_exclusive_pct = saved;
endtask

task automatic ecc_expect_fault(lvl_uop u, int cause, bit [63:0] tval, string what);
  if (!u.res_exc || u.res_cause != cause || u.res_tval != tval)
    tb_error($sformatf("%s: %s exception %0d cause %0d tval %h, expected cause %0d tval %h", what,
                       u.name(), u.res_exc, u.res_cause, u.res_tval, cause, tval));
endtask

task automatic ecc_expect_value(lvl_uop u, string what);
  if (u.res_exc)
    tb_error($sformatf("%s: %s faulted with cause %0d", what, u.name(), u.res_cause));
endtask

// The half reads clean with the model's data, or poisoned with it.
task automatic ecc_expect_word(bit [63:0] pa, int way, bit poisoned, string what);
  bit [38:0] word;
  bit [31:0] value = ecc_half_value(pa);
  ram_peek_data(pa[5:2], way, pa[11:6], word);
  if (word !== (poisoned ? ecc_poison(value) : ecc_encode(value)))
    tb_error($sformatf("%s: half %0d of line %h way %0d holds %h, expected %h", what, pa[5:2],
                       pa & ~64'h3f, way, word, poisoned ? ecc_poison(value) : ecc_encode(value)));
endtask

// Fetches of the line after the given cycle. With a store to the line, one GETM that follows a
// GETS answered shared is the store's own upgrade and is not counted.
function automatic int fetches_after(bit [63:0] pa, longint after, bit store);
  int count = 0;
  bit shared = 0;
  bit upgraded = 0;
  foreach (l2_get_log[i]) begin
    l2_get_t get = l2_get_log[i];
    if (get.line != line_of(pa) || get.cycle <= after) continue;
    if (get.op == `LVL_L2REQ_GETM && store && shared && !upgraded) upgraded = 1;
    else count++;
    if (get.op == `LVL_L2REQ_GETS) shared = get.granted == 0;
  end
  return count;
endfunction

function automatic bit [6:0] pair_syndrome(int first, int second);
  return ecc_column(first) ^ ecc_column(second);
endfunction

// A different bit of the 39-bit word.
function automatic int other_bit(int index);
  return (index + 1 + rnd(38)) % 39;
endfunction

// SINGLE ERRORS ON LOAD HITS
// Every bit of the word, on both pipes, in lines that stay resident. The load returns its
// value at t+4 without a replay, the half is scrubbed, and the event carries the pipe, the
// set, the way, the half and the bit's column.
task automatic dir_ecc_load_ce();
  ecc_setup(1);
  for (int k = 0; k < 8; k++) ecc_bring(0, ecc_line(k, 8 + k), k % 2);
  ras_check_clear("after the warm-up");
  for (int index = 0; index < 39; index++)
  for (int pipe = 0; pipe < 2; pipe++) begin
    bit [63:0] pa = ecc_line((index + pipe) % 8, 8 + (index + pipe) % 8) + 4 * rnd(16);
    int nbytes = rnd(2) ? 4 : 8;
    bit [63:0] va = nbytes == 8 ? pa & ~64'h7 : pa;
    int way;
    longint replays = stat_replays;
    lvl_uop u;
    ecc_way(pa, way);
    ram_flip_data(pa[5:2], way, pa[11:6], index);
    ras_expect(RAS_CORRECTED, pipe, pa[11:6], way, pa[5:2], ecc_column(index), 0);

    // the counter shows the event in t+6 and not in t+5
    if (index == 7 || index == 35) begin
      bit [63:0] count;
      int offset = index == 7 ? 5 : 6;
      u = dir_uop(0, `LVL_OP_LOAD, nbytes, va);
      u.ld_pipe_only = pipe;
      u.expect_hit = 1;
      push(0, u);
      while (!u.ld_issued) @(negedge clk);
      ras_read_in(REG_RAS_CE_COUNT, u.issue_cycle + offset, count);
      if (count != offset - 5)
        tb_error($sformatf("bit %0d pipe %0d: RAS_CE_COUNT %0d in t+%0d, expected %0d", index, pipe,
                           count, offset, offset - 5));
      dir_wait_result(u, "timed load");
    end else begin
      ecc_load(0, va, nbytes, pipe, u, 1);
    end
    ecc_expect_value(u, "corrected load");
    if (u.ld_pipe != pipe) tb_error($sformatf("load meant for pipe %0d went to pipe %0d", pipe, u.ld_pipe));
    if (stat_replays != replays) tb_error($sformatf("bit %0d pipe %0d: the load replayed", index, pipe));
    ras_check_clear($sformatf("bit %0d pipe %0d", index, pipe));
    ecc_expect_word(pa, way, 0, $sformatf("bit %0d after the scrub", index));
  end
endtask

// DOUBLE ERRORS IN CLEAN LINES
// A load of the half replays and the line is fetched again, in shared and exclusive lines.
// In half the rounds the load takes the half's bytes from an older store of its thread, which
// an older held miss keeps uncommitted; it completes and still has the line recovered.
task automatic dir_ecc_clean_refetch();
  int refetched = 0;
  ecc_setup(1);
  for (int round = 0; round < 8; round++) begin
    bit [63:0] pa = ecc_line(round, 16 + round) + 4 * rnd(16);
    bit forwarded = round % 4 >= 2;
    bit [63:0] held = ecc_line(200 + round, 63);
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    longint start;
    lvl_uop u;
    ecc_bring(0, pa, 0, round % 2);
    ras_clear();
    ecc_way(pa, way);
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    ram_flip_data(pa[5:2], way, pa[11:6], second);
    model.set_loss(pa, LOSS_MAYBE);
    start = cycle;
    if (forwarded) begin
      l2_line_hold[line_of(held)] = 1;
      push(0, dir_uop(0, `LVL_OP_LOAD, 8, held));
      push(0, dir_uop(0, `LVL_OP_STORE, 4, pa & ~64'h3, rnd64()));
      u = fixed(dir_uop(0, `LVL_OP_LOAD, 8, pa & ~64'h7), 8, -1, -1);
      u.ld_pipe_only = round % 2;
      push(0, u);
      dir_wait_result(u, "load that takes the half from a store");
      wait_cycles(60);
      l2_line_hold.delete(line_of(held));
      dir_quiet(0);
    end else begin
      ecc_load(0, pa, 4, rnd(2), u);
    end
    ecc_expect_value(u, "load of a clean line with a double error");
    ras_expect(RAS_REFETCHED, u.ld_pipe, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("round %0d", round));
    model.set_loss(pa, LOSS_NONE);

    // the line is fetched from the L2 once
    ecc_load(0, pa, 4, -1, u);
    ecc_expect_value(u, "load after the recovery");
    if (fetches_after(pa, start, forwarded) != 1)
      tb_error($sformatf("round %0d: %0d fetches of the line after the recovery, expected 1", round,
                         fetches_after(pa, start, forwarded)));
    else refetched++;
    ras_check_clear($sformatf("round %0d reload", round));
  end
  dir_require(refetched == 8, "a clean line with a double error is fetched again");
endtask

// SNOOP EVENT OF A CLEAN RECOVERY
// The recovery invalidates the line as a probe would. A younger load that has read the line
// while an older load of its thread waits at the L2 is squashed no later than the older
// load's result, and an LR reservation on the line is cleared, so the next SC fails.
task automatic dir_ecc_clean_snoop();
  int squashed = 0;
  int failed = 0;
  ecc_setup(1);
  for (int round = 0; round < 8; round++) begin
    bit [63:0] line = ecc_line(300 + round, 8 + round);
    bit [63:0] pa = line + 4 * rnd(8);  // beat 0, so the other loads read beat 1 only
    bit [63:0] other = line + 32 + 8 * rnd(4);
    bit [63:0] held = ecc_line(400 + round, 62);
    int pipe = round % 2;
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    lvl_uop trigger;
    ecc_bring(0, pa, 0, round % 4 >= 2);
    ecc_way(pa, way);
    ras_clear();
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    ram_flip_data(pa[5:2], way, pa[11:6], second);
    model.set_loss(pa, LOSS_MAYBE);
    trigger = dir_uop(0, `LVL_OP_LOAD, 4, pa & ~64'h3);
    trigger.ld_pipe_only = pipe;

    if (round < 4) begin
      lvl_uop older, younger;
      longint squash_at = -1;
      bit [`LVL_ROB_W-1:0] squash_rob = 0;
      l2_line_hold[line_of(held)] = 1;
      older = dir_uop(0, `LVL_OP_LOAD, 8, held);
      younger = dir_uop(0, `LVL_OP_LOAD, 8, other);
      push(0, older);
      push(0, younger);
      dir_wait_result(younger, "younger load of the line");
      push(0, trigger);

      // the hold ends once the squash is seen, or after 1000 cycles without one
      for (int waited = 0; !older.res_valid && waited < 5000; waited++) begin
        if (squash_at >= 0 || waited == 1000) l2_line_hold.delete(line_of(held));
        @(negedge clk);
        if (m_squash_valid[0] && squash_at < 0) begin
          squash_at = cycle;
          squash_rob = m_squash_rob[`LVL_ROB_W-1:0];
        end
      end
      l2_line_hold.delete(line_of(held));
      dir_quiet(0);
      if (squash_at < 0 || squash_at > older.res_cycle)
        tb_error($sformatf("round %0d: no squash by the older load's result in cycle %0d (squash in %0d)",
                           round, older.res_cycle, squash_at));
      else if (squash_rob != younger.rob)
        tb_error($sformatf("round %0d: squash from ROB %0d, the younger load that read the line is %0d",
                           round, squash_rob, younger.rob));
      else squashed++;
    end else begin
      lvl_uop lr, sc;
      lr = dir_uop(0, `LVL_OP_LR, 8, other);
      push(0, lr);
      dir_wait_result(lr, "LR of the line");
      dir_quiet(0);
      push(0, trigger);
      dir_wait_result(trigger, "load of the double error");
      ras_settle();
      model.line_dropped(line_of(pa));
      sc = dir_uop(0, `LVL_OP_SC, 8, other, rnd64());
      push(0, sc);
      dir_quiet(0);
      if (dir_value(0, sc, "SC after the recovery") != 1)
        tb_error($sformatf("round %0d: the SC succeeded after the recovery of its line", round));
      else failed++;
    end
    ecc_expect_value(trigger, "load of a clean line with a double error");
    ras_expect(RAS_REFETCHED, pipe, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("round %0d", round));
    model.set_loss(pa, LOSS_NONE);
  end
  dir_require(squashed == 4, "a clean recovery squashes a younger load that read the line");
  dir_require(failed == 4, "a clean recovery clears the reservation on the line");
endtask

// DOUBLE ERRORS IN DIRTY LINES
// The load faults and the half is poisoned with its data as read. Later loads fault without
// an event. The half leaves with poison on its beat, by a probe and by an eviction, and the
// L2 answers the next miss with an error.
task automatic dir_ecc_poison();
  int beats = 0;
  ecc_setup(1);
  for (int round = 0; round < 4; round++) begin
    bit [63:0] pa = ecc_line(round, 24 + round) + 4 * rnd(16);
    int first = rnd(39);
    int second = other_bit(first);
    int way;
    int logged = u_l2.poison_log.size();
    bit [38:0] word;
    lvl_uop u;
    ecc_bring(0, pa, 1);
    ras_clear();
    ecc_way(pa, way);
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    ram_flip_data(pa[5:2], way, pa[11:6], second);
    ram_peek_data(pa[5:2], way, pa[11:6], word);
    model.set_loss(pa, LOSS_LOST);
    ecc_load(0, pa, 4, rnd(2), u);
    ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa, "load of a dirty line's double error");
    ras_expect(RAS_POISONED, u.ld_pipe, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
    ras_check_clear($sformatf("round %0d", round));
    begin
      bit [38:0] now;
      ram_peek_data(pa[5:2], way, pa[11:6], now);
      if (now !== ecc_poison(word[31:0]))
        tb_error($sformatf("round %0d: poisoned half holds %h, expected %h", round, now,
                           ecc_poison(word[31:0])));
    end

    // a poisoned half is counted once, and the rest of the line reads normally
    ecc_load(0, pa, 1, -1, u);
    ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa, "second load of the poisoned half");
    ecc_load(0, pa ^ 64'h20, 4, -1, u);
    ecc_expect_value(u, "load of another half");
    ras_check_clear($sformatf("round %0d later loads", round));

    // the line leaves by a probe or by seven more lines of its set
    if (round % 2 == 0) begin
      dir_ext_write(pa ^ 64'h38, 1, 8'h5a);
      dir_ext_wait();
      wait_cycles(100);
    end else begin
      for (int k = 1; k <= 8; k++) ecc_bring(0, ecc_line(round + 8 * k, 24 + round), 1);
    end
    ras_settle();
    begin
      int poisoned = 0;
      int op = round % 2 == 0 ? `LVL_L2REQ_PROBE_ACK_DATA : `LVL_L2REQ_PUTM;
      for (int i = logged; i < u_l2.poison_log.size(); i++)
      if (u_l2.poison_log[i].line == line_of(pa)) begin
        poisoned++;
        if (u_l2.poison_log[i].beat != pa[5] || u_l2.poison_log[i].op != op)
          tb_error($sformatf("round %0d: poison on beat %0d of op %0d, the lost half %0d is in beat %0d of op %0d",
                             round, u_l2.poison_log[i].beat, u_l2.poison_log[i].op, pa[5:2], pa[5], op));
      end
      if (poisoned == 1) beats++;
      else tb_error($sformatf("round %0d: %0d poisoned beats of the line, expected one", round, poisoned));
    end
    // a victim or probe read of a half already poisoned is no new event
    ras_check($sformatf("round %0d write-back", round));
    ras_clear();

    // the L2 answers the line with an error
    ecc_load(0, (pa ^ 64'h20) & ~64'h7, 8, -1, u);
    ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, (pa ^ 64'h20) & ~64'h7,
                     "load of a line written back with poison");
  end
  dir_require(beats == 4, "a lost half leaves with poison on its beat");
endtask

// EC-2: THE LINE TURNS DIRTY BEFORE ITS RECOVERY
// Thread 0 loads half 9 of an exclusive line with a double error while thread 1 stores to
// half 0 of it, over a range of offsets. Whichever comes first, the store stays visible and
// later loads read it. The recovery is dirty in at least one round.
task automatic dir_ecc_ec2();
  int dirty = 0;
  ecc_setup(2);
  for (int round = 0; round < 16; round++) begin
    bit [63:0] pa = ecc_line(round, 32 + round % 16) + 36;
    bit [63:0] store_pa = pa & ~64'h3f;
    int way;
    int first = rnd(39);
    int second = other_bit(first);
    bit [63:0] status;
    lvl_uop load, store, after[2];
    ecc_bring(0, pa, 0, 1);
    ras_clear();
    ecc_way(pa, way);
    ram_flip_data(9, way, pa[11:6], first);
    ram_flip_data(9, way, pa[11:6], second);
    model.set_loss(pa, LOSS_MAYBE);
    load = dir_uop(0, `LVL_OP_LOAD, 4, pa);
    load.ld_pipe_only = round % 2;
    store = dir_uop(1, `LVL_OP_STORE, 8, store_pa, 64'hec20_0000 + round);
    fork
      push(0, load);
      begin
        wait_cycles(round % 8);
        push(1, store);
      end
    join
    ras_settle();
    ras_read(REG_RAS_STATUS, status);
    if (ras_status_record(status).kind == RAS_POISONED) begin
      dirty++;
      model.set_loss(pa, LOSS_LOST);
      ras_expect(RAS_POISONED, load.ld_pipe, pa[11:6], way, 9, pair_syndrome(first, second), 0);
    end else begin
      model.set_loss(pa, LOSS_NONE);
      ras_expect(RAS_REFETCHED, load.ld_pipe, pa[11:6], way, 9, pair_syndrome(first, second), 0);
    end
    ras_check($sformatf("round %0d", round));
    ras_clear();

    // the store is in the trace and both threads read it
    for (int t = 0; t < 2; t++) begin
      after[t] = dir_uop(t, `LVL_OP_LOAD, 8, store_pa);
      push(t, after[t]);
    end
    for (int t = 0; t < 2; t++) dir_quiet(t);
    for (int t = 0; t < 2; t++)
    if (dir_value(t, after[t], "load of the store") != 64'hec20_0000 + round)
      tb_error($sformatf("round %0d: thread %0d reads %h after the store", round, t,
                         dir_value(t, after[t], "load of the store")));
  end
  dir_require(dirty > 0, "a recovery requested on an exclusive line finds it dirty");
endtask

// EC-3: STORES AND AN AMO INTO A POISONED HALF
// Byte stores of values of both parities keep the poison, every later load faults, and an
// amoadd.w faults and writes nothing. A whole-half store clears the poison.
task automatic dir_ecc_ec3();
  bit [7:0] bytes[8] = '{8'h00, 8'h01, 8'h03, 8'h07, 8'h80, 8'hFF, 8'h5A, 8'hA5};
  int faults = 0;
  ecc_setup(1);
  for (int round = 0; round < 4; round++) begin
    bit [63:0] pa = ecc_line(round, 40 + round) + 4 * rnd(16);
    int way;
    lvl_uop u;
    bit [38:0] word_before, word_after;
    ecc_bring(0, pa, 1);
    ecc_way(pa, way);
    ras_clear();
    // check bits only, so that the half is poisoned with its own data
    ram_flip_data(pa[5:2], way, pa[11:6], 33);
    ram_flip_data(pa[5:2], way, pa[11:6], 36);
    model.set_loss(pa, LOSS_LOST);
    ecc_load(0, pa, 4, -1, u);
    ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa, "load that poisons the half");
    ras_expect(RAS_POISONED, u.ld_pipe, pa[11:6], way, pa[5:2], pair_syndrome(33, 36), 0);
    ras_check_clear($sformatf("round %0d poison", round));

    foreach (bytes[k]) begin
      push(0, dir_uop(0, `LVL_OP_STORE, 1, pa + k % 4, bytes[k]));
      dir_quiet(0);
      ecc_expect_word(pa, way, 1, $sformatf("round %0d byte store %h", round, bytes[k]));
      ecc_load(0, pa + (k + 1) % 4, 1, -1, u);
      ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa + (k + 1) % 4, "load after a byte store");
      if (u.res_exc) faults++;
    end

    ram_peek_data(pa[5:2], way, pa[11:6], word_before);
    u = dir_amo(0, `LVL_AMO_ADD, 4, pa & ~64'h3, 1);
    push(0, u);
    dir_wait_result(u, "amoadd.w on a poisoned half");
    dir_quiet(0);
    ecc_expect_fault(u, `LVL_EXC_ST_ACCESS, pa & ~64'h3, "amoadd.w on a poisoned half");
    ram_peek_data(pa[5:2], way, pa[11:6], word_after);
    if (word_after !== word_before)
      tb_error($sformatf("round %0d: the AMO changed the half from %h to %h", round, word_before,
                         word_after));
    ras_check_clear($sformatf("round %0d stores and AMO", round));

    // a whole-half store or an SC clears the poison
    if (round % 2 == 0) begin
      push(0, dir_uop(0, `LVL_OP_STORE, 4, pa & ~64'h3, 64'h1234_5678 + round));
    end else begin
      // the LR reserves the line through another half, which is readable
      push(0, dir_uop(0, `LVL_OP_LR, 4, (pa & ~64'h3) ^ 64'h20));
      push(0, dir_uop(0, `LVL_OP_SC, 4, pa & ~64'h3, 64'h8765_4321));
    end
    dir_quiet(0);
    ecc_load(0, pa & ~64'h3, 4, -1, u);
    ecc_expect_value(u, "load after the whole-half write");
    ras_check_clear($sformatf("round %0d clear", round));
  end
  dir_require(faults == 32, "loads of a poisoned half fault after byte stores");
endtask

// DRAIN MERGES
// A partial store into a half with a single error merges the corrected data. Into a double
// error it poisons a dirty line and recovers an exclusive one before it writes.
task automatic dir_ecc_drain_merge();
  ecc_setup(1);
  for (int round = 0; round < 6; round++) begin
    bit [63:0] pa = ecc_line(round, 48 + round) + 4 * rnd(16);
    int kind = round % 3;
    int way;
    int first = kind == 1 ? 32 + rnd(7) : rnd(39);
    int second = kind == 1 ? 32 + (first - 31 + rnd(6)) % 7 : other_bit(first);
    lvl_uop u;
    ecc_bring(0, pa, kind == 1, 1);
    ecc_way(pa, way);
    ras_clear();
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    if (kind != 0) ram_flip_data(pa[5:2], way, pa[11:6], second);
    if (kind == 1) model.set_loss(pa, LOSS_LOST);
    push(0, dir_uop(0, `LVL_OP_STORE, 2, pa & ~64'h1, rnd64()));
    dir_quiet(0);
    case (kind)
      0: begin
        ras_expect(RAS_CORRECTED, READER_DRAIN, pa[11:6], way, pa[5:2], ecc_column(first), 0);
        ras_check_clear($sformatf("round %0d corrected merge", round));
        ecc_expect_word(pa, way, 0, "corrected merge");
      end
      1: begin
        ras_expect(RAS_POISONED, READER_DRAIN, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
        ras_check_clear($sformatf("round %0d dirty merge", round));
        ecc_expect_word(pa, way, 1, "merge into a dirty line's double error");
        ecc_load(0, pa & ~64'h3, 4, -1, u);
        ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa & ~64'h3, "load after the poisoning merge");
      end
      default: begin
        ras_expect(RAS_REFETCHED, READER_DRAIN, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
        ras_check_clear($sformatf("round %0d exclusive merge", round));
        ecc_load(0, pa & ~64'h3, 4, -1, u);
        ecc_expect_value(u, "load after the recovered merge");
        ras_check_clear($sformatf("round %0d reload", round));
      end
    endcase
  end
endtask

// AMOs AND LR
task automatic dir_ecc_amo();
  ecc_setup(1);
  for (int round = 0; round < 8; round++) begin
    bit [63:0] pa = ecc_line(round, 56 + round % 8) + 8 * rnd(8);
    int kind = round % 4;
    int way;
    int first = rnd(39);
    int second = other_bit(first);
    lvl_uop u, sc;
    ecc_bring(0, pa, kind == 2, 1);
    ecc_way(pa, way);
    ras_clear();
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    if (kind != 0) ram_flip_data(pa[5:2], way, pa[11:6], second);
    if (kind == 2 || kind == 3) model.set_loss(pa, kind == 2 ? LOSS_LOST : LOSS_MAYBE);
    if (kind == 3) begin
      // an LR of a lost or recovered half, then an SC, which must fail after a fault
      u = dir_uop(0, `LVL_OP_LR, 4, pa);
      u.ld_pipe_only = 0;
      push(0, u);
      dir_wait_result(u, "LR of a double error");
      dir_quiet(0);
      ecc_expect_value(u, "LR of a recovered half");
      ras_expect(RAS_REFETCHED, u.ld_pipe, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
      ras_check_clear($sformatf("round %0d LR", round));
      model.set_loss(pa, LOSS_NONE);
      continue;
    end
    u = dir_amo(0, `LVL_AMO_ADD, 4, pa, 1 + round);
    push(0, u);
    dir_wait_result(u, "AMO");
    dir_quiet(0);
    case (kind)
      0: ras_expect(RAS_CORRECTED, READER_AMO, pa[11:6], way, pa[5:2], ecc_column(first), 0);
      1: ras_expect(RAS_REFETCHED, READER_AMO, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
      default: begin
        ecc_expect_fault(u, `LVL_EXC_ST_ACCESS, pa, "AMO on a dirty line's double error");
        ras_expect(RAS_POISONED, READER_AMO, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
      end
    endcase
    if (kind < 2) ecc_expect_value(u, "AMO");
    ras_check_clear($sformatf("round %0d AMO", round));
    if (kind == 2) begin
      // an LR of the poisoned half faults and leaves no reservation
      u = dir_uop(0, `LVL_OP_LR, 4, pa);
      sc = dir_uop(0, `LVL_OP_SC, 4, pa, 64'h55);
      push(0, u);
      dir_wait_result(u, "LR of a poisoned half");
      ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, pa, "LR of a poisoned half");
      dir_quiet(0);
      push(0, sc);
      dir_quiet(0);
      if (dir_value(0, sc, "SC after a faulting LR") != 1)
        tb_error($sformatf("round %0d: SC after a faulting LR succeeded", round));
      ras_check_clear($sformatf("round %0d LR", round));
    end
  end
endtask

// PROBE AND VICTIM READS
// Corrected halves leave corrected, and uncorrectable halves of dirty lines leave with poison.
// A probe to S scrubs a corrected half it keeps and recovers an uncorrectable one.
task automatic dir_ecc_probe();
  ecc_setup(1);
  for (int round = 0; round < 8; round++) begin
    bit [63:0] pa = ecc_line(round, round) + 4 * rnd(16);
    bit double = round % 2;
    int path = round / 2;  // probe to I, probe to S, eviction, probe to S
    int way;
    int first = rnd(39);
    int second = other_bit(first);
    int reader = path == 2 ? READER_VICTIM : READER_PROBE;
    ecc_bring(0, pa, 1);
    ecc_way(pa, way);
    ras_clear();
    ram_flip_data(pa[5:2], way, pa[11:6], first);
    if (double) begin
      ram_flip_data(pa[5:2], way, pa[11:6], second);
      model.set_loss(pa, LOSS_LOST);
    end
    case (path)
      0: begin
        dir_ext_write(pa ^ 64'h20, 4, rnd64());
        dir_ext_wait();
      end
      1, 3: begin
        ext_req_t read_req;
        read_req.line = line_of(pa);
        read_req.read = 1;
        read_req.mask = 0;
        read_req.data = 0;
        ext_reqs.push_back(read_req);
        dir_ext_wait();
      end
      default: for (int k = 1; k <= 8; k++) ecc_bring(0, ecc_line(round + 8 * k, round), 1);
    endcase
    wait_cycles(100);
    if (!double)
      ras_expect(RAS_CORRECTED, reader, pa[11:6], way, pa[5:2], ecc_column(first), 0);
    else
      ras_expect(RAS_POISONED, reader, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 0);
    if (double && (path == 1 || path == 3))
      ras_expect(RAS_REFETCHED, reader, pa[11:6], way, pa[5:2], pair_syndrome(first, second), 1);
    ras_check_clear($sformatf("round %0d", round));
    if (!double && (path == 1 || path == 3)) ecc_expect_word(pa, way, 0, "half kept by a probe to S");
  end
endtask

// SET WATCH
// Tag writes of the third copy of every way of the set are timed from here on.
function automatic void ecc_watch_set(int set);
  for (int w = 0; w < 8; w++) begin
    ram_watch[ram_tag_key(COPY_THIRD, w, set)] = 1;
    ram_write_at.delete(ram_tag_key(COPY_THIRD, w, set));
  end
endfunction

function automatic longint tag_written_after(int way, int set, longint after);
  int key = ram_tag_key(COPY_THIRD, way, set);
  if (ram_write_at.exists(key))
    foreach (ram_write_at[key][i]) if (ram_write_at[key][i] > after) return ram_write_at[key][i];
  return -1;
endfunction

function automatic int tag_writes_after(int way, int set, longint after);
  int key = ram_tag_key(COPY_THIRD, way, set);
  int count = 0;
  if (ram_write_at.exists(key)) foreach (ram_write_at[key][i]) if (ram_write_at[key][i] > after) count++;
  return count;
endfunction

// No miss of the set leaves and no other way of it is filled before the repair writes the way.
task automatic ecc_expect_set_held(int set, int way, longint start, string what);
  longint repaired = tag_written_after(way, set, start);
  if (repaired < 0) begin
    tb_error($sformatf("%s: no repair write of way %0d of set %0d", what, way, set));
    return;
  end
  foreach (l2_get_log[i])
  if (l2_get_log[i].cycle > start && l2_get_log[i].cycle < repaired && l2_get_log[i].line[5:0] == set)
    tb_error($sformatf("%s: miss of line %h sent in cycle %0d, before the repair in cycle %0d", what,
                       {l2_get_log[i].line, 6'b0}, l2_get_log[i].cycle, repaired));
  for (int w = 0; w < 8; w++) begin
    longint filled = tag_written_after(w, set, start);
    if (w != way && filled >= 0 && filled < repaired)
      tb_error($sformatf("%s: way %0d of set %0d written in cycle %0d, before the repair in cycle %0d",
                         what, w, set, filled, repaired));
  end
endtask

// Loads of lines in other sets, held at the L2, until every MSHR is busy.
task automatic ecc_fill_mshrs(int tid, int set, int first, output bit [63:0] held[$]);
  int waited = 0;
  held.delete();
  for (int k = 0; k < MSHR_ENTRIES; k++) begin
    bit [63:0] pa = ecc_line(first + k, (set + 1 + k % 8) % 64);
    held.push_back(pa);
    l2_line_hold[line_of(pa)] = 1;
    push(tid, dir_uop(tid, `LVL_OP_LOAD, 8, pa));
  end
  while (l2_gets_open < MSHR_ENTRIES && waited++ < 2000) @(posedge clk);
  if (l2_gets_open < MSHR_ENTRIES)
    tb_error($sformatf("only %0d of %0d MSHRs busy with held misses", l2_gets_open, MSHR_ENTRIES));
endtask

task automatic ecc_release(bit [63:0] held[$]);
  foreach (held[i]) l2_line_hold.delete(line_of(held[i]));
endtask

// TAG TESTS
// EC-1: a flipped tag equal to another way's line. Neither pipe may return the other way's
// bytes, and the repair restores the tag in every copy.
task automatic dir_tag_ec1();
  ecc_setup(1);
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = ECC_BASE + 64'h2040 + 64'(round) * 64'h2_0000;
    bit [63:0] b = a + 64'h1000;
    int copy = round % 2;
    int way_a, way_b;
    bit [44:0] word;
    lvl_uop u;
    ecc_bring(0, a, round >= 2);
    ecc_bring(0, b, 0);
    ecc_way(a, way_a);
    ecc_way(b, way_b);
    ras_clear();
    ram_flip_tag(copy, way_a, a[11:6], 0);
    ecc_load(0, b + 8, 8, copy, u);
    ecc_expect_value(u, "load of the line whose tag the flip copies");
    if (u.res_cycle == u.issue_cycle + 4)
      tb_error($sformatf("round %0d: the load hit at t+4 in a set with bad parity", round));
    ras_expect(RAS_TAG_REPAIRED, copy, a[11:6], way_a, 0, 0, 3'(1 << copy));
    ras_check_clear($sformatf("round %0d", round));
    for (int c = 0; c < 3; c++) begin
      ram_peek_tag(c, way_a, a[11:6], word);
      if (word !== tag_word(a[55:12]))
        tb_error($sformatf("round %0d: copy %0d of way %0d holds %h after the repair", round, c, way_a,
                           word));
    end
  end
endtask

// Single flips in each copy, found by each kind of reader of that copy. The miss pipe reads
// the third copy for a load that waits for an MSHR (round 4) and for a store's ownership
// prefetch (round 9), and neither takes an MSHR or a victim in the set before the repair.
task automatic dir_tag_repair();
  ecc_setup(1);
  for (int round = 0; round < 10; round++) begin
    bit [63:0] pa = ecc_line(round, 20 + round % 8) + 8 * rnd(8);
    bit [63:0] other = pa + 64'h10_0000;  // another line of the set
    int reader = round % 5;  // load 0, load 1, drain, probe, miss
    int copy = reader < 2 ? reader : COPY_THIRD;
    int index = rnd(45);
    int way;
    int expected_reader[5] = '{READER_LOAD0, READER_LOAD1, READER_DRAIN, READER_PROBE, READER_MISS};
    bit [63:0] held[$];
    longint start;
    lvl_uop u;
    ecc_bring(0, pa, round >= 5 || reader == 2);
    ecc_way(pa, way);
    ras_clear();
    ecc_watch_set(pa[11:6]);
    start = cycle;
    ram_flip_tag(copy, way, pa[11:6], index);
    case (reader)
      0, 1: ecc_load(0, pa, 8, reader, u);
      2: begin
        push(0, dir_uop(0, `LVL_OP_STORE, 8, pa, rnd64()));
        dir_quiet(0);
      end
      3: begin
        dir_ext_write(pa, 8, rnd64());
        dir_ext_wait();
      end
      default:
      if (round < 5) begin
        ecc_fill_mshrs(0, pa[11:6], 224, held);
        u = dir_uop(0, `LVL_OP_LOAD, 8, other & ~64'h7);
        push(0, u);
        wait_cycles(30);
        if (u.res_valid) tb_error($sformatf("round %0d: a miss completed with every MSHR busy", round));
        l2_line_hold.delete(line_of(held[0]));
        dir_wait_result(u, "load that waits for an MSHR");
        ecc_release(held);
        dir_quiet(0);
      end else begin
        // an older held miss keeps the store from draining until the repair is done
        held.push_back(ecc_line(240 + round, (pa[11:6] + 1) % 64));
        l2_line_hold[line_of(held[0])] = 1;
        push(0, dir_uop(0, `LVL_OP_LOAD, 8, held[0]));
        push(0, dir_uop(0, `LVL_OP_STORE, 8, other & ~64'h7, rnd64()));
        wait_cycles(40);
        ecc_release(held);
        dir_quiet(0);
        ecc_load(0, other & ~64'h7, 8, -1, u);
      end
    endcase
    ras_settle();
    if (reader == 4) ecc_expect_set_held(pa[11:6], way, start, $sformatf("round %0d", round));
    // a store's ownership prefetch looks up the third copy in the miss pipe before it drains
    if (reader == 2) ras_expect_seen(RAS_TAG_REPAIRED, '{READER_DRAIN, READER_MISS}, pa[11:6], way, 0, 0, 3'b100);
    else ras_expect(RAS_TAG_REPAIRED, expected_reader[reader], pa[11:6], way, 0, 0, 3'(1 << copy));
    ras_check_clear($sformatf("round %0d reader %0d", round, reader));
  end
endtask

// EC-5: two copies flipped at different bits, all three at different bits, and all three at
// one bit of a dirty line, which loses the tag and raises the fatal error.
task automatic dir_tag_ec5();
  bit [63:0] value;
  ecc_setup(1);
  for (int round = 0; round < 3; round++) begin
    bit [63:0] pa = ecc_line(round, 60 + round) + 8 * rnd(8);
    int way;
    bit [44:0] word;
    lvl_uop u;
    ecc_bring(0, pa, 1);
    ecc_way(pa, way);
    ras_clear();
    case (round)
      0: begin
        ram_flip_tag(COPY_LOAD0, way, pa[11:6], 3);
        ram_flip_tag(COPY_THIRD, way, pa[11:6], 30);
      end
      1: for (int c = 0; c < 3; c++) ram_flip_tag(c, way, pa[11:6], 5 + 11 * c);
      default: for (int c = 0; c < 3; c++) ram_flip_tag(c, way, pa[11:6], 12);
    endcase
    if (round < 2) begin
      ecc_load(0, pa, 8, 0, u);
      ecc_expect_value(u, "load after the repair");
      ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, pa[11:6], way, 0, 0, round == 0 ? 3'b101 : 3'b111);
      ras_check_clear($sformatf("round %0d", round));
      for (int c = 0; c < 3; c++) begin
        ram_peek_tag(c, way, pa[11:6], word);
        if (word !== tag_word(pa[55:12]))
          tb_error($sformatf("round %0d: copy %0d holds %h after the repair", round, c, word));
      end
      // the dirty line still answers a probe with its data
      dir_ext_write(pa ^ 64'h8, 8, rnd64());
      dir_ext_wait();
      continue;
    end
    // the L2 holds the refetch back, because its copy is stale and the block must be reset
    ras_expect(RAS_FATAL, READER_LOAD0, pa[11:6], way, 0, 0, 3'b111, 0, 1);
    l2_line_hold[line_of(pa)] = 1;
    u = dir_uop(0, `LVL_OP_LOAD, 8, pa & ~64'h7);
    u.ld_pipe_only = 0;
    push(0, u);
    for (int waited = 0; waited < 2000 && m_ras_irq[1] !== 1; waited++) @(posedge clk);
    dir_require(m_ras_irq[1] === 1, "a lost tag of a dirty line raises the fatal error");
    wait_cycles(30);
    ras_check("fatal");
    ecc_block_reset();
    ras_check("after the reset");
  end
endtask

// EC-4: HARD FAULTS
// A stuck bit in the third copy's tag retires its way after the second repair, the probe is
// answered and the dirty line leaves with its own address, and stores and misses of the set
// finish. Then stuck double faults in the clean lines of one full set retire seven ways, one
// at a time, and the next such error is fatal with no way retired.
task automatic dir_ecc_ec4();
  bit [63:0] pa = ecc_line(0, 9) + 8;
  int way;
  int retired[$];
  longint start;
  bit [63:0] status, ue;
  ecc_setup(1);
  ecc_bring(0, pa, 1);
  ecc_way(pa, way);
  ras_clear();
  ram_stick_tag(COPY_THIRD, way, 9, 20);
  start = cycle;
  dir_ext_write(pa, 8, rnd64());
  dir_ext_wait(20000);
  ras_settle();
  ras_expect(RAS_TAG_REPAIRED, READER_PROBE, 9, way, 0, 0, 3'b100, 0);
  ras_expect(RAS_WAY_RETIRED, READER_PROBE, 9, way, 0, 0, 3'b100, 1, 0);
  ras_check("stuck tag bit");
  ras_clear();
  dir_require(proto_seen(`LVL_L2REQ_PUTM, pa) > start, "the retired dirty line leaves with a PutM");
  for (int k = 0; k < 4; k++) push(0, dir_uop(0, `LVL_OP_STORE, 8, ecc_line(k + 1, 9), rnd64()));
  for (int k = 0; k < 12; k++) push(0, dir_uop(0, `LVL_OP_LOAD, 8, ecc_line(k + 8, 9)));
  ras_check_clear("stores and misses of the set with a retired way");
  ram_tag_op(RAM_FREE, COPY_THIRD, way, 9);

  // A clean recovery empties the way, and in a full set the refetch takes that way again,
  // so the second error on the pair follows at once.
  for (int k = 0; k < 8; k++) ecc_bring(0, ecc_line(16 + k, 13), 0);
  ras_clear();
  for (int step = 0; step < 8; step++) begin
    int target = -1;
    bit [44:0] word;
    bit [63:0] line;
    lvl_uop u;
    for (int w = 7; w >= 0; w--) begin
      bit skip = 0;
      foreach (retired[i]) if (retired[i] == w) skip = 1;
      if (!skip) target = w;
    end
    ram_peek_tag(COPY_THIRD, target, 13, word);
    if ($isunknown(word) || ^word) begin
      tb_error($sformatf("way %0d of set 13 holds no line (tag word %h)", target, word));
      break;
    end
    line = {word[43:0], 6'd13, 6'b0};
    ram_stick_data(0, target, 13, 4);
    ram_stick_data(0, target, 13, 9);
    model.set_loss(line, LOSS_MAYBE);
    u = dir_uop(0, `LVL_OP_LOAD, 4, line);
    u.ld_pipe_only = 0;
    push(0, u);
    if (step < 7) begin
      dir_wait_result(u, "load of a line over a stuck double fault");
      ras_expect(RAS_REFETCHED, u.ld_pipe, 13, target, 0, pair_syndrome(4, 9), 0, 0);
      ras_expect(RAS_WAY_RETIRED, u.ld_pipe, 13, target, 0, pair_syndrome(4, 9), 0, 1, 1);
      ram_data_op(RAM_FREE, 0, target, 13);
      ram_data_op(RAM_FREE, 0, target, 13);
      ras_check_clear($sformatf("retirement %0d", step));
      retired.push_back(target);
    end else begin
      // whether the history keeps the pair after the fatal error is open, so only the first
      // two events are checked, and the stuck bits go as soon as the fatal bit is seen
      ras_fatal_expected = 1;
      for (int waited = 0; waited < 4000 && m_ras_irq[1] !== 1; waited++) @(posedge clk);
      ram_data_op(RAM_FREE, 0, target, 13);
      ram_data_op(RAM_FREE, 0, target, 13);
      dir_require(m_ras_irq[1] === 1, "the error that would retire the eighth way is fatal");
      ras_settle();
      ras_read(REG_RAS_STATUS, status);
      ras_read(REG_RAS_UE_COUNT, ue);
      if (status[12] || !status[13] || !status[9] || ue < 2 ||
          ras_status_record(status) != ras_record_t'{copies: 0, syndrome: pair_syndrome(4, 9), half: 0,
                                         way: target[2:0], set: 13, reader: u.ld_pipe, kind: RAS_REFETCHED})
        tb_error($sformatf("eighth way: RAS_STATUS %h and RAS_UE_COUNT %0d, expected the refetch recorded, FATAL pending and no retirement",
                           status, ue));
      model.set_loss(line, LOSS_NONE);
    end
  end
  dir_require(retired.size() == 7, "seven ways of one set retire");

  // after the reset all eight ways hold lines again
  ecc_block_reset();
  for (int k = 0; k < 8; k++) ecc_bring(0, ecc_line(32 + k, 13), 0);
  for (int k = 0; k < 8; k++) begin
    lvl_uop u;
    ecc_load(0, ecc_line(32 + k, 13), 8, -1, u, 1);
  end
  ras_check_clear("eight ways after the reset");
endtask

// RAS_INJECT: every kind of flip reaches the next fill and is found by the next reader.
// A missed load is issued again by the LSU on either pipe and reads that pipe's copy after the
// fill, so a flip in a load copy is brought in by a store, whose drain looks up only the third
// copy. With all three copies flipped, the fill's own load finds the lost tag.
task automatic dir_ecc_inject();
  ecc_setup(1);
  for (int round = 0; round < 12; round++) begin
    bit [63:0] pa = ecc_line(64 + round, round) + 4 * rnd(16);
    bit [63:0] fill_va = (pa ^ 64'h20) & ~64'h7;
    int way;
    int bit0 = rnd(39);
    int bit1 = other_bit(bit0);
    bit tag = round >= 6;
    int copy = round % 4;
    bit two = round == 1 || round == 2;
    bit [63:0] arm, value;
    lvl_uop u;
    if (round == 2) bit1 = bit0;
    if (round == 3) bit0 = 39 + rnd(24);
    if (tag) bit0 = rnd(45);
    ras_clear();
    arm = ras_inject_word(tag, pa[5:2], copy, bit0, bit1, two);
    ras_write(REG_RAS_INJECT, arm);
    ras_read(REG_RAS_INJECT, value);
    if (value != arm) tb_error($sformatf("round %0d: RAS_INJECT reads %h after %h", round, value, arm));

    // a disarmed flip does nothing, and a Grant with error loses the flip
    if (round == 4) begin
      ras_write(REG_RAS_INJECT, arm & ~64'h1);
    end else if (round == 5) begin
      l2_grant_error[line_of(pa)] = 1;
      ecc_load(0, fill_va, 8, -1, u);
      ecc_expect_fault(u, `LVL_EXC_LD_ACCESS, fill_va, "load answered by a Grant with error");
      l2_grant_error.delete(line_of(pa));
      dir_quiet(0);
    end
    if (tag && copy < 2) push(0, dir_uop(0, `LVL_OP_STORE, 8, fill_va, rnd64()));
    else ecc_load(0, fill_va, 8, -1, u);
    dir_quiet(0);
    ras_read(REG_RAS_INJECT, value);
    if (value[0]) tb_error($sformatf("round %0d: ARM still set after the fill", round));

    if (!tag) begin
      bit [38:0] word;
      bit [38:0] mask = 0;
      ecc_way(pa, way);
      if (round != 4 && round != 5) begin
        if (bit0 < 39) mask[bit0] = 1;
        if (two) mask[bit1] = 1;
      end
      ram_peek_data(pa[5:2], way, pa[11:6], word);
      if (word !== (ecc_encode(ecc_half_value(pa)) ^ mask))
        tb_error($sformatf("round %0d: half holds %h after the fill, expected %h", round, word,
                           ecc_encode(ecc_half_value(pa)) ^ mask));
      if (two && bit1 != bit0) model.set_loss(pa, LOSS_MAYBE);
      ecc_load(0, pa, 4, 0, u);
      ecc_expect_value(u, "load of the injected half");
      if (two && bit1 != bit0)
        ras_expect(RAS_REFETCHED, u.ld_pipe, pa[11:6], way, pa[5:2], pair_syndrome(bit0, bit1), 0);
      else if (mask != 0)
        ras_expect(RAS_CORRECTED, u.ld_pipe, pa[11:6], way, pa[5:2], ecc_column(bit0), 0);
      model.set_loss(pa, LOSS_NONE);
    end else if (copy == 3) begin
      // the tag words are lost with the line, so the way comes from the record
      bit [63:0] status;
      ras_settle();
      ras_read(REG_RAS_STATUS, status);
      ecc_expect_value(u, "load that finds the lost tag");
      ras_expect(RAS_REFETCHED, u.ld_pipe, pa[11:6], ras_status_record(status).way, 0, 0, 3'b111);
    end else begin
      ecc_way(pa, way, copy == 2 ? COPY_THIRD : COPY_LOAD0 + (1 - copy), copy == 2 ? 45'(1) << bit0 : 0);
      for (int c = 0; c < 3; c++) begin
        bit [44:0] word;
        bit [44:0] expected = tag_word(pa[55:12]);
        if (copy == c) expected[bit0] = ~expected[bit0];
        ram_peek_tag(c, way, pa[11:6], word);
        if (word !== expected)
          tb_error($sformatf("round %0d: tag copy %0d holds %h after the fill, expected %h", round, c,
                             word, expected));
      end
      if (copy == 2) begin
        // only the third copy's users see it, here a store to the line
        push(0, dir_uop(0, `LVL_OP_STORE, 8, pa & ~64'h7, rnd64()));
        ras_settle();
        ras_expect_seen(RAS_TAG_REPAIRED, '{READER_DRAIN, READER_MISS}, pa[11:6], way, 0, 0, 3'b100);
      end else begin
        ecc_load(0, pa, 4, copy, u);
        ecc_expect_value(u, "load of the line with an injected tag flip");
        ras_expect(RAS_TAG_REPAIRED, copy, pa[11:6], way, 0, 0, 3'(1 << copy));
      end
    end
    ras_check_clear($sformatf("round %0d", round));
  end
endtask

// MORE ERRORS THAN THE QUEUES HOLD
// Six corrected halves read by loads two per cycle, then three tag errors at once. Dropped
// requests come back with the next reader, and every load completes with its value.
task automatic dir_ecc_queues();
  bit [63:0] lines[6];
  int ways[6];
  int flipped[6];
  lvl_uop burst[6];
  int left = 6;
  ecc_setup(1);
  foreach (lines[k]) begin
    lines[k] = ecc_line(k, 2 * k + 1) + 4 * rnd(16);
    ecc_bring(0, lines[k], k % 2);
    ecc_way(lines[k], ways[k]);
  end
  ras_clear();
  foreach (lines[k]) begin
    flipped[k] = rnd(39);
    ram_flip_data(lines[k][5:2], ways[k], lines[k][11:6], flipped[k]);
  end
  @(posedge clk);
  foreach (lines[k]) begin
    burst[k] = fixed(dir_uop(0, `LVL_OP_LOAD, 4, lines[k]), 0, -1, -1);
    burst[k].ld_pipe_only = k % 2;
    burst[k].expect_hit = 1;
    push(0, burst[k]);
  end
  ras_settle();
  foreach (lines[k])
    ras_expect(RAS_CORRECTED, k % 2, lines[k][11:6], ways[k], lines[k][5:2], ecc_column(flipped[k]),
               0, int'(burst[k].issue_cycle));

  // loads of the halves still unscrubbed find them again
  for (int pass = 0; pass < 8 && left > 0; pass++) begin
    left = 0;
    foreach (lines[k]) begin
      bit [38:0] word;
      bit [31:0] data;
      int bit_index;
      lvl_uop u;
      ram_peek_data(lines[k][5:2], ways[k], lines[k][11:6], word);
      if (ecc_decode(word, data, bit_index) == ECC_CLEAN) continue;
      left++;
      ecc_load(0, lines[k], 4, 0, u, 1);
      ras_settle();
      ras_expect(RAS_CORRECTED, READER_LOAD0, lines[k][11:6], ways[k], lines[k][5:2],
                 ecc_column(flipped[k]), 0, int'(u.issue_cycle));
    end
  end
  dir_require(left == 0, "every corrected half is scrubbed in the end");
  ras_check("six corrected halves");
  ras_clear();

  // both pipes read one corrected half in one cycle: two events, pipe 0 recorded
  begin
    lvl_uop pair[2];
    bit group_random = cfg_group_random;
    ram_flip_data(lines[0][5:2], ways[0], lines[0][11:6], 11);
    for (int p = 0; p < 2; p++) begin
      pair[p] = fixed(dir_uop(0, `LVL_OP_LOAD, 4, lines[0]), 0, -1, -1);
      pair[p].ld_pipe_only = p;
      pair[p].expect_hit = 1;
    end
    // both in one dispatch group, so that both issue in the cycle after it
    cfg_group_random = 0;
    @(posedge clk);
    push(0, pair[0]);
    push(0, pair[1]);
    ras_settle();
    cfg_group_random = group_random;
    if (pair[0].issue_cycle == pair[1].issue_cycle) begin
      for (int p = 0; p < 2; p++)
      ras_expect(RAS_CORRECTED, p, lines[0][11:6], ways[0], lines[0][5:2], ecc_column(11), 0);
      ras_check("one half on both pipes");
    end else begin
      tb_error("the two loads of one half were not issued in one cycle");
    end
    ras_clear();
  end

  // three tag errors at once, with a repair queue of two
  for (int k = 0; k < 3; k++) ram_flip_tag(COPY_LOAD0, ways[k], lines[k][11:6], rnd(45));
  @(posedge clk);
  for (int k = 0; k < 3; k++) begin
    burst[k] = fixed(dir_uop(0, `LVL_OP_LOAD, 8, lines[k] & ~64'h7), 0, -1, -1);
    burst[k].ld_pipe_only = 0;
    push(0, burst[k]);
    ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, lines[k][11:6], ways[k], 0, 0, 3'b001, k);
  end
  ras_record_any = 1;
  ras_check_clear("three tag errors");
endtask

// RESET WITH ERRORS IN FLIGHT
// Scrubs, repairs and a retirement are under way when the reset comes. The registers read
// their reset values in the first cycle after it, a register read presented during reset is
// taken then, nothing from before the reset is reported after it, and every way is usable.
task automatic dir_ecc_reset();
  ecc_setup(2);
  for (int round = 0; round < 3; round++) begin
    bit [63:0] value;
    bit [63:0] stuck = ecc_line(8 * round, 5);
    lvl_uop first_load;
    longint first_cycle;
    int way;
    for (int k = 0; k < 6; k++) ecc_bring(k % 2, ecc_line(k + 8 * round, 5 + k), k % 3 == 0);
    ecc_way(stuck, way);
    ras_clear();
    ras_write(REG_RAS_CTRL, 6'h3F);
    ras_enable = 6'h3F;
    ram_stick_tag(COPY_THIRD, way, 5, 7 + round);
    for (int k = 1; k < 6; k++) begin
      int kway;
      ecc_way(ecc_line(k + 8 * round, 5 + k), kway);
      if (k % 2) ram_flip_data(rnd(16), kway, 5 + k, rnd(39));
      else ram_flip_tag(rnd(3), kway, 5 + k, rnd(45));
    end
    ras_write(REG_RAS_INJECT, ras_inject_word(0, 3, 0, 5, 0, 0));

    // traffic over those lines, then the reset
    for (int k = 0; k < 24; k++)
      push(k % 2, dir_uop(k % 2, rnd(3) ? `LVL_OP_LOAD : `LVL_OP_STORE, 8,
                          ecc_line(k % 6 + 8 * round, 5 + k % 6) + 8 * rnd(8), rnd64()));
    dir_ext_write(stuck, 8, rnd64());
    wait_cycles(10 + rnd(30));
    ram_tag_op(RAM_FREE, COPY_THIRD, way, 5);
    core_hold = 1;
    for (int t = 0; t < 2; t++) stream[t].delete();
    ext_reqs.delete();
    reset_until = cycle + 4;
    csr_write = 0;
    csr_addr = REG_RAS_STATUS;
    csr_go = 1;
    do @(negedge clk); while (!rst);

    // a load that waits through the reset is dispatched in the first cycle after it
    first_load = fixed(dir_uop(0, `LVL_OP_LOAD, 8, ecc_line(100 + 8 * round, 5)), 0, -1, -1);
    push(0, first_load);
    core_hold = 0;
    do @(negedge clk); while (rst);
    first_cycle = cycle;
    if (m_ras_irq !== 2'b00) tb_error($sformatf("first cycle after reset: m_ras_irq %b", m_ras_irq));
    if (m_disp_ready != {T{1'b1}} || m_ld_ready != 2'b11 || !m_sta_ready || !m_std_ready || !m_csr_ready)
      tb_error($sformatf("first cycle after reset: readies disp %b ld %b sta %b std %b csr %b",
                         m_disp_ready, m_ld_ready, m_sta_ready, m_std_ready, m_csr_ready));
    @(posedge clk);
    @(negedge clk);
    csr_go = 0;
    @(posedge clk);
    if (!m_csr_rvalid || m_csr_rdata != 0)
      tb_error($sformatf("RAS_STATUS read in the first cycle after reset: valid %b data %h",
                         m_csr_rvalid, m_csr_rdata));
    core_hold = 0;
    ras_reset_state();
    ras_read(REG_RAS_CE_COUNT, value);
    if (value != 0) tb_error($sformatf("RAS_CE_COUNT %h after reset", value));
    ras_read(REG_RAS_UE_COUNT, value);
    if (value != 0) tb_error($sformatf("RAS_UE_COUNT %h after reset", value));
    ras_read(REG_RAS_CTRL, value);
    if (value != 64'h3C) tb_error($sformatf("RAS_CTRL %h after reset", value));
    ras_read(REG_RAS_INJECT, value);
    if (value != 0) tb_error($sformatf("RAS_INJECT %h after reset", value));
    wait_idle(20000, "traffic after the reset");
    if (first_load.disp_cycle != first_cycle)
      tb_error($sformatf("round %0d: load dispatched in cycle %0d, the first cycle after reset is %0d", round,
                         first_load.disp_cycle, first_cycle));
    ecc_expect_value(first_load, "load dispatched in the first cycle after reset");

    // all eight ways of the set hold lines again, and nothing of before is reported
    for (int k = 0; k < 8; k++) ecc_bring(0, ecc_line(100 + k + 8 * round, 5), 0);
    for (int k = 0; k < 8; k++) begin
      lvl_uop u;
      ecc_load(0, ecc_line(100 + k + 8 * round, 5), 8, -1, u, 1);
    end
    ras_check_clear($sformatf("round %0d after the reset", round));
  end
endtask

// RANDOM TRAFFIC WITH FLIPS
// Every flip_period cycles a single flip goes into a random half of a held line, and every
// fourth flip is a double flip in a clean line (every flip in a clean line with
// ecc_double_clean). Values go through the reference model, and the counters lie within what
// the testbench saw read.
int ecc_flip_period = 0;
int ecc_flip_loads = 0;  // flip after this many committed loads instead
bit ecc_double_clean = 0;  // every flip in a clean line is double
bit ecc_flip_writers = 0;  // flip halves that the next stores and AMOs read
int ecc_flips = 0;
int ecc_doubles = 0;
bit ecc_flip_stop = 0;
int ecc_flipped[int];  // writes seen on a flipped word when it was flipped

typedef struct {
  int key;
  bit [63:0] pa;
  longint cycle;
  bit double;
} ecc_flip_t;
ecc_flip_t ecc_flip_log[$];
bit [63:0] ecc_flip_lines[$];

function automatic longint loads_committed();
  longint total = 0;
  for (int t = 0; t < T; t++) total += stat_loads_committed[t];
  return total;
endfunction

// A half that one of the next micro-ops of a random thread reads before it writes. A store of
// one or two bytes merges the half in the drain, and an aligned AMO reads its word. The run
// is untranslated, so the VA is the PA.
function automatic bit writer_half(output bit [63:0] pa);
  int tid = rnd(threads_used);
  int ahead = stream[tid].size() < 8 ? stream[tid].size() : 8;
  lvl_uop u;
  int half;
  if (ahead == 0) return 0;
  u = stream[tid][rnd(ahead)];
  if (u.op == `LVL_OP_STORE && (u.size == `LVL_SIZE_B || u.size == `LVL_SIZE_H && u.va[1:0] != 3))
    half = u.va[2];
  else if (u.op == `LVL_OP_AMO && u.size == `LVL_SIZE_W32 && u.va[1:0] == 0)
    half = u.va[2];
  else if (u.op == `LVL_OP_AMO && u.size == `LVL_SIZE_D && u.va[2:0] == 0)
    half = rnd(2);
  else
    return 0;
  pa = {u.va[63:3], half[0], 2'b0};
  return !other_half_written(pa);
endfunction

// A committed store or one of the next micro-ops of some thread writes a byte of the line
// outside the half. Such a write would make the line dirty ahead of the reader of the half,
// and the half would then be lost and the line poisoned in the L2 for the rest of the run.
function automatic bit other_half_written(bit [63:0] pa);
  bit [63:0] other = ~(64'hF << (4 * pa[5:2]));
  for (int t = 0; t < threads_used; t++) begin
    foreach (model.stores[t][i])
    for (int p = model.stores[t][i].done; p < model.stores[t][i].nparts; p++)
    if (model.stores[t][i].addr[p][`LVL_PA_W-1:6] == pa[`LVL_PA_W-1:6] &&
        (64'(model.stores[t][i].mask[p]) << (8 * model.stores[t][i].addr[p][5:3]) & other) != 0)
      return 1;
    for (int i = 0; i < stream[t].size() && i < 8; i++) begin
      lvl_uop u = stream[t][i];
      int nbytes = 1 << u.size;
      if ((u.op == `LVL_OP_STORE || u.op == `LVL_OP_AMO || u.op == `LVL_OP_SC) &&
          u.va[63:6] == pa[63:6] && ((64'((1 << nbytes) - 1) << u.va[5:0]) & other) != 0)
        return 1;
    end
  end
  return 0;
endfunction

// A fill writes its data two cycles ahead of its tag, so a way that a clean line left
// silently can hold the data of another line of the set under the old tag. This tells
// whether such a tag write came at or after the given cycle.
function automatic bit set_refilled(bit [63:0] pa, longint since);
  foreach (l2_fill_at[line])
  if (line[5:0] == pa[11:6] && line != line_of(pa) && l2_fill_at[line] >= since) return 1;
  return 0;
endfunction

task automatic ecc_flipper();
  longint next_loads = ecc_flip_loads;
  while (!ecc_flip_stop) begin
    bit [63:0] pa;
    int way;
    int found = 0;
    bit double;
    bit [44:0] word;
    longint looked;
    if (ecc_flip_loads > 0) begin
      while (loads_committed() < next_loads && !ecc_flip_stop) @(posedge clk);
      next_loads += ecc_flip_loads;
    end else begin
      wait_cycles(ecc_flip_period);
    end
    if (ecc_flip_stop) break;
    if (ecc_flip_writers) begin
      if (!writer_half(pa) || u_l2.l1_dirty(line_of(pa))) continue;
    end else begin
      if (ecc_flip_lines.size() > 0) pa = ecc_flip_lines[rnd(ecc_flip_lines.size())];
      else if (regions.size() > 0) pa = pick_line();
      else pa = {l2_last_grant, 6'b0};
      pa = {pa[63:6], 4'(rnd(16)), 2'b0};
    end
    // a miss in flight may fill the line into another way than the one its tag names
    if (!u_l2.l1_may_hold(line_of(pa)) || u_l2.l1_miss_open(line_of(pa))) continue;
    looked = cycle;
    for (int w = 0; w < 8; w++) begin
      ram_peek_tag(COPY_THIRD, w, pa[11:6], word);
      if (word === tag_word(pa[55:12])) begin
        way = w;
        found++;
      end
    end
    if (set_refilled(pa, looked - 1)) continue;
    // a word flipped before and not written since keeps its error, so it is left alone
    if (found != 1 || ecc_flipped.exists(ram_data_key(pa[5:2], way, pa[11:6])) &&
        ecc_flipped[ram_data_key(pa[5:2], way, pa[11:6])] == ram_writes[ram_data_key(pa[5:2], way, pa[11:6])])
      continue;
    ram_watch[ram_data_key(pa[5:2], way, pa[11:6])] = 1;
    if (!ram_writes.exists(ram_data_key(pa[5:2], way, pa[11:6]))) ram_writes[ram_data_key(pa[5:2], way, pa[11:6])] = 0;
    ecc_flipped[ram_data_key(pa[5:2], way, pa[11:6])] = ram_writes[ram_data_key(pa[5:2], way, pa[11:6])];
    double = ecc_flip_loads == 0 && (ecc_double_clean || ecc_flips % 4 == 3) && !u_l2.l1_dirty(line_of(pa));
    tb_debug($sformatf("flip %h way %0d double %0d", pa, way, double));
    ecc_flip_log.push_back('{key: ram_data_key(pa[5:2], way, pa[11:6]), pa: pa, cycle: cycle,
                             double: double});
    begin
      int first = rnd(39);
      ram_flip_data(pa[5:2], way, pa[11:6], first);
      if (double) begin
        ram_flip_data(pa[5:2], way, pa[11:6], other_bit(first));
        model.set_loss(pa, LOSS_MAYBE);
        ecc_doubles++;
      end
    end
    ecc_flips++;
  end
endtask

// Load results that surely read a single flip: the pass read the word after the flip and
// before its first write, and before the line could have moved, which takes a miss.
function automatic int ecc_certain_reads();
  int count = 0;
  foreach (ecc_flip_log[i]) begin
    ecc_flip_t flip = ecc_flip_log[i];
    longint window_end = cycle;
    if (flip.double) continue;
    if (ram_write_at.exists(flip.key))
      foreach (ram_write_at[flip.key][w])
      if (ram_write_at[flip.key][w] > flip.cycle && ram_write_at[flip.key][w] < window_end)
        window_end = ram_write_at[flip.key][w];
    foreach (l2_get_log[g])
    if (l2_get_log[g].line == line_of(flip.pa) && l2_get_log[g].cycle > flip.cycle &&
        l2_get_log[g].cycle < window_end)
      window_end = l2_get_log[g].cycle;
    foreach (ld_results[r])
    if (ld_results[r].cycle >= flip.cycle + 8 && ld_results[r].cycle + 4 <= window_end &&
        ld_result_reads(ld_results[r], flip.pa[`LVL_PA_W-1:2]))
      count++;
  end
  return count;
endfunction

task automatic ecc_random_end();
  /*verilator no_inline_task*/
  bit [63:0] ce, ue;
  int certain = ecc_certain_reads();
  ras_read(REG_RAS_CE_COUNT, ce);
  ras_read(REG_RAS_UE_COUNT, ue);
  tb_info($sformatf("error protection: %0d flips (%0d double), %0d corrected and %0d uncorrectable events, %0d load results surely read a flip, %0d faults on lost halves",
                    ecc_flips, ecc_doubles, ce, ue, certain, model.lost_faults));
  if (ce < certain)
    tb_error($sformatf("RAS_CE_COUNT %0d below the %0d load results that read a single flip", ce, certain));
  if (m_ras_irq[1] !== 0) tb_error("fatal error in random traffic");
  if (ecc_doubles == 0 && ue != 0) tb_error($sformatf("RAS_UE_COUNT %0d with single flips only", ue));
  if (ue > ecc_doubles + u_l2.poison_log.size())
    tb_error($sformatf("RAS_UE_COUNT %0d above the %0d double flips and %0d poisoned beats", ue,
                       ecc_doubles, u_l2.poison_log.size()));
  if (test_name == "rnd_ecc" && ecc_flips > 0 && ce == 0) tb_error("no corrected event for any flip");
endtask

// A target run with +ecc_loads=N flips one bit after every N committed loads, in the given
// lines or in the line of the last Grant, and reports its figures with the suffix _ecc.
task automatic ecc_target_flips(bit [63:0] base, int lines);
  int every = 0;
  if (!$value$plusargs("ecc_loads=%d", every) || every <= 0) return;
  if (!ras_ready(test_name)) finish_test();
  target_suffix = "_ecc";
  ecc_flip_loads = every;
  l2_get_logging = 1;
  for (int k = 0; k < lines; k++) ecc_flip_lines.push_back(base + 64 * k);
  fork
    ecc_flipper();
  join_none
endtask

// SELECTOR
task automatic ecc_dir_run(string name);
  /*verilator no_inline_task*/
  if (!ras_ready(name)) return;
  case (name)
    "dir_ecc_load_ce": dir_ecc_load_ce();
    "dir_ecc_clean_refetch": dir_ecc_clean_refetch();
    "dir_ecc_clean_snoop": dir_ecc_clean_snoop();
    "dir_ecc_poison": dir_ecc_poison();
    "dir_ecc_ec2": dir_ecc_ec2();
    "dir_ecc_ec3": dir_ecc_ec3();
    "dir_ecc_drain_merge": dir_ecc_drain_merge();
    "dir_ecc_amo": dir_ecc_amo();
    "dir_ecc_probe": dir_ecc_probe();
    "dir_tag_ec1": dir_tag_ec1();
    "dir_tag_repair": dir_tag_repair();
    "dir_tag_ec5": dir_tag_ec5();
    "dir_ecc_ec4": dir_ecc_ec4();
    "dir_ecc_inject": dir_ecc_inject();
    "dir_ecc_queues": dir_ecc_queues();
    "dir_ecc_reset": dir_ecc_reset();
    "dir_tag_own": dir_tag_own();
    "dir_ecc_retire_lock": dir_ecc_retire_lock();
    "dir_ecc_victim": dir_ecc_victim();
    "dir_ecc_maint_stream": dir_ecc_maint_stream();
    default: $fatal(1, "unknown error protection test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
