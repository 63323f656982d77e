// Directed tests of a tag repair write that meets a probe's state write or a victim choice in its set.

// REPAIR WRITE WATCH
// Every repair write is recorded with the probe and victim state writes of its cycle, read from
// the L1D's ports. The test uses the record only to show that a round reached its case. A
// netlist keeps no L1D instance, so the record stays empty there.
typedef struct {
  longint cycle;
  int set;
  int way;
  bit probe;  // a probe wrote the repaired way's state
  bit [`LVL_MESI_W-1:0] probe_state;
  bit victim;  // a victim of the repaired set was invalidated
  int victim_way;
} repair_write_t;

repair_write_t repair_writes[$];

`ifndef LVL_NETLIST
always @(posedge clk) begin
  if (!rst && `LVL_RAM_DCACHE.s_fil_valid && `LVL_RAM_DCACHE.s_fil_repair) begin
    repair_write_t record;
    record.cycle = cycle;
    record.set = int'(`LVL_RAM_DCACHE.s_fil_set);
    record.way = int'(`LVL_RAM_DCACHE.s_fil_way);
    record.probe = `LVL_RAM_DCACHE.s_psw_valid && `LVL_RAM_DCACHE.s_psw_set == `LVL_RAM_DCACHE.s_fil_set &&
        `LVL_RAM_DCACHE.s_psw_way == `LVL_RAM_DCACHE.s_fil_way;
    record.probe_state = `LVL_RAM_DCACHE.s_psw_state;
    record.victim = `LVL_RAM_DCACHE.s_vic_valid && `LVL_RAM_DCACHE.s_vic_set == `LVL_RAM_DCACHE.s_fil_set;
    record.victim_way = int'(`LVL_RAM_DCACHE.s_vic_way);
    repair_writes.push_back(record);
  end
end
`endif

// The repair write of the way after the given cycle, or a record with cycle -1.
function automatic repair_write_t repair_write_of(int set, int way, longint after);
  repair_write_t none;
  none.cycle = -1;
  foreach (repair_writes[i])
  if (repair_writes[i].cycle > after && repair_writes[i].set == set && repair_writes[i].way == way)
    return repair_writes[i];
  return none;
endfunction

// LINE WITH A FLIPPED LOAD COPY
// RAS_INJECT flips one bit of load copy 0 in the fill of a store's GetM. The drain looks up only
// the third copy, so the flip stays until a load on pipe 0 reads the set.
task automatic repair_flipped_line(bit [63:0] pa, bit [63:0] value, string what, output int way);
  bit [63:0] arm;
  bit [44:0] word;
  ras_write(REG_RAS_INJECT, ras_inject_word(1, 0, COPY_LOAD0, rnd(45), 0, 0));
  push(0, dir_uop(0, `LVL_OP_STORE, 8, pa, value));
  dir_quiet(0);
  ras_read(REG_RAS_INJECT, arm);
  if (arm[0]) tb_error($sformatf("%s: ARM still set after the fill of %h", what, pa));
  ecc_way(pa, way);
  ram_peek_tag(COPY_LOAD0, way, pa[11:6], word);
  if (word === tag_word(pa[55:12]))
    tb_error($sformatf("%s: load copy 0 of way %0d holds %h, the flip did not reach it", what, way, word));
endtask

// The load that finds the flip, dispatched and held at its port.
function automatic lvl_uop repair_held_load(bit [63:0] pa, int pipe);
  lvl_uop u = dir_uop(0, `LVL_OP_LOAD, 8, pa);
  u.ld_pipe_only = pipe;
  u.ld_hold = 1;
  return u;
endfunction

// The repair is reported whenever the line stayed, and may go unreported when the line left,
// because no port shows whether it left before or after the repair's write.
task automatic repair_expect_event(int set, int way, bit line_left, string what);
  bit [63:0] status;
  ras_settle();
  ras_read(REG_RAS_STATUS, status);
  if (!line_left || status[0]) ras_expect(RAS_TAG_REPAIRED, READER_LOAD0, set, way, 0, 0, 3'b001);
  ras_check_clear(what);
endtask

task automatic repair_expect_tags(bit [63:0] pa, int way, string what);
  for (int c = 0; c < 3; c++) begin
    bit [44:0] word;
    ram_peek_tag(c, way, pa[11:6], word);
    if (word !== tag_word(pa[55:12]))
      tb_error($sformatf("%s: copy %0d of way %0d holds %h after the repair", what, c, way, word));
  end
endtask

// PROBE IN THE REPAIR'S WRITE CYCLE
// A dirty line X has a flipped load copy 0. A load of X on pipe 0 finds it and requests the
// repair, and the L2 probes X 0 to REPAIR_PROBE_OFFSETS-1 cycles after the load is released,
// to I with another core's write in the first half of the rounds and to S in the second. The
// probe to S always leaves X valid, so the repair must be reported and all three copies must
// hold X's tag. The probe to I may come before or after the repair's write.
localparam int REPAIR_PROBE_OFFSETS = 16;

task automatic repair_probe_meet();
  int met[2] = '{0, 0};
  ecc_setup(1);
  for (int round = 0; round < 2 * REPAIR_PROBE_OFFSETS; round++) begin
    bit to_shared = round >= REPAIR_PROBE_OFFSETS;
    int offset = round % REPAIR_PROBE_OFFSETS;
    int set = 1 + round;
    bit [63:0] x = ecc_line(16 + round % 8, set) + 8 * rnd(8);
    bit [63:0] value = 64'h0370_0000_0000 + 64'(round);
    bit [63:0] written = 64'h0371_0000_0000 + 64'(round);
    bit [63:0] expected = to_shared ? value : written;
    string what = $sformatf("probe to %s, offset %0d", to_shared ? "S" : "I", offset);
    race_probe_t probe;
    repair_write_t record;
    int way;
    longint start, released, acked;
    lvl_uop load;

    ras_clear();
    repair_flipped_line(x, value, what, way);
    ras_check_clear($sformatf("%s: fill", what));

    // the load and the probe
    if (to_shared) begin
      probe.line = line_of(x);
      probe.to_shared = 1;
      probe.mask = 0;
      probe.data = 0;
    end else begin
      probe = race_probe_write(x, written);
    end
    start = cycle;
    load = repair_held_load(x, 0);
    push(0, load);
    repeat (20) @(posedge clk);
    released = cycle + 2;
    race_until(released);
    load.ld_hold = 0;
    if (offset > 0) race_until(released + offset);
    race_probe_queue.push_back(probe);
    proto_wait_req(`LVL_L2REQ_PROBE_ACK_DATA, x, start, $sformatf("%s: answer of the probe", what));
    acked = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, x);
    dir_wait_result(load, $sformatf("%s: load of X", what));
    dir_quiet(0);

    // reach, event, tags and values
    record = repair_write_of(set, way, start);
    if (record.cycle >= 0 && record.probe) met[to_shared]++;
    tb_info($sformatf("%s: load issued in cycle %0d, probe in %0d, answered in %0d, repair write in %0d%s", what,
                      load.issue_cycle, proto_probed(x), acked, record.cycle,
                      record.cycle >= 0 && record.probe ? $sformatf(", probe writes state %0d in that cycle",
                                                                      record.probe_state) : ""));
    repair_expect_event(set, way, !to_shared, what);
    if (to_shared) repair_expect_tags(x, way, what);
    ecc_expect_value(load, $sformatf("%s: load of X", what));
    ecc_expect_read_back(x, 8, expected, 1, $sformatf("%s: load of X after the probe", what));
    if (err_word(x) != expected)
      tb_error($sformatf("%s: the reference model holds %h at %h, expected %h", what, err_word(x), x, expected));
  end
  tb_info($sformatf("probe state writes in the repair's write cycle: %0d to I, %0d to S", met[0], met[1]));
  dir_require(met[0] > 0, "a probe to I writes the repaired way's state in the repair's write cycle");
  dir_require(met[1] > 0, "a probe to S writes the repaired way's state in the repair's write cycle");
endtask

// VICTIM IN THE REPAIR'S WRITE CYCLE
// Set S holds seven shared lines and the dirty line X with a flipped load copy 0, and loads on
// pipe 1 make X's way the PLRU victim. A load of X on pipe 0 requests the repair, and a load of
// line Y of the set on pipe 1 is released 0 to REPAIR_VICTIM_OFFSETS-1 cycles later, so its miss
// chooses a victim in the set before, during or after the repair. A way in the repair queue is
// never a victim, so a victim chosen in the repair's write cycle is another way, and the L1D
// checker stops the run on a victim write to the repaired way. X leaves only by a PutM, and while
// no PutM of X is seen the repair must be reported and all three copies must hold X's tag.
localparam int REPAIR_VICTIM_OFFSETS = 16;

task automatic repair_victim_meet();
  int met = 0;
  int evicted = 0;
  ecc_setup(1);
  for (int round = 0; round < REPAIR_VICTIM_OFFSETS; round++) begin
    int offset = round;
    int set = 1 + round;
    bit [63:0] lines[8];
    int ways[8];
    bit [63:0] x = ecc_line(7, set) + 8 * rnd(8);
    bit [63:0] y = ecc_line(8, set) + 8 * rnd(8);
    bit [63:0] value = 64'h0380_0000_0000 + 64'(round);
    string what = $sformatf("victim offset %0d", offset);
    repair_write_t record;
    bit left;
    longint start, released;
    lvl_uop load_x, load_y;

    // seven shared lines, then X in the last free way, then X's way made the PLRU victim
    for (int k = 0; k < 7; k++) begin
      lines[k] = ecc_line(k, set);
      ecc_bring(0, lines[k], 0);
    end
    lines[7] = x & ~64'h3f;
    ras_clear();
    repair_flipped_line(x, value, what, ways[7]);
    for (int k = 0; k < 7; k++) ecc_way(lines[k], ways[k]);
    for (int level = 0; level < 3; level++) begin
      lvl_uop u;
      foreach (ways[k]) if (ways[k] == (ways[7] ^ (1 << level))) ecc_load(0, lines[k], 8, 1, u, 1);
    end
    ras_check_clear($sformatf("%s: set filled", what));

    // the load that requests the repair and the miss beside it
    start = cycle;
    load_x = repair_held_load(x, 0);
    load_y = repair_held_load(y, 1);
    push(0, load_x);
    push(0, load_y);
    repeat (20) @(posedge clk);
    released = cycle + 2;
    race_until(released);
    load_x.ld_hold = 0;
    if (offset > 0) race_until(released + offset);
    load_y.ld_hold = 0;
    dir_wait_result(load_x, $sformatf("%s: load of X", what));
    dir_wait_result(load_y, $sformatf("%s: load of Y", what));
    dir_quiet(0);

    // reach, event, tags and values
    record = repair_write_of(set, ways[7], start);
    if (record.cycle >= 0 && record.victim) met++;
    left = proto_seen(`LVL_L2REQ_PUTM, x) > start;
    if (left) evicted++;
    tb_info($sformatf("%s: loads issued in cycles %0d and %0d, repair write in %0d%s%s", what, load_x.issue_cycle,
                      load_y.issue_cycle, record.cycle,
                      record.cycle >= 0 && record.victim ? $sformatf(", victim way %0d in that cycle",
                                                                       record.victim_way) : "",
                      left ? ", X written back" : ""));
    repair_expect_event(set, ways[7], left, what);
    if (!left) repair_expect_tags(x, ways[7], what);
    ecc_expect_value(load_x, $sformatf("%s: load of X", what));
    ecc_expect_value(load_y, $sformatf("%s: load of Y", what));
    ecc_expect_read_back(x, 8, value, 1, $sformatf("%s: load of X after the miss", what));
    if (err_word(x) != value)
      tb_error($sformatf("%s: the reference model holds %h at %h, expected %h", what, err_word(x), x, value));
  end
  tb_info($sformatf("victims of the repaired set in the repair's write cycle: %0d, X written back in %0d rounds",
                    met, evicted));
  dir_require(met > 0, "a miss of the repaired set chooses its victim in the repair's write cycle");
endtask

// SELECTOR
task automatic repair_meet_run(string name);
  /*verilator no_inline_task*/
  if (!ras_ready(name)) return;
  case (name)
    "dir_repair_probe": repair_probe_meet();
    "dir_repair_victim": repair_victim_meet();
    default: $fatal(1, "unknown repair meet test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
