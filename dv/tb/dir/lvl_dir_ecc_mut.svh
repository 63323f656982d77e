// Tests for faults of the error path, included inside module tb after lvl_dir_ecc_rules.svh.

// INSTALL IN ANOTHER SET
// Thread 0 hits a line of one set in a stream of loads while thread 1 misses on the line of the
// same tag in another set. The install is compared with loads of its own set only, so every load
// of the stream returns the value stored to its line. The fill's set holds 0 to 7 other lines,
// so the install lands in several ways, above and below the way of the hit line.
localparam int INSTALL_HOME_SET = 12;

task automatic dir_ecc_install_tag();
  bit [63:0] value[8];
  int probe;
  int probe_way;
  int above = 0;
  ecc_setup(2);

  // home set full, each line with its own value
  for (int k = 0; k < 8; k++) begin
    value[k] = rnd64();
    dir_init(0, ecc_line(k, INSTALL_HOME_SET), value[k]);
  end

  // probe the line of the lowest way
  probe = -1;
  probe_way = 8;
  for (int k = 0; k < 8; k++) begin
    int way;
    ecc_way(ecc_line(k, INSTALL_HOME_SET), way);
    if (way >= 0 && way < probe_way) begin
      probe = k;
      probe_way = way;
    end
  end
  if (probe < 0) begin
    tb_error("install: the home set holds none of its lines");
    return;
  end

  for (int round = 0; round < 8; round++) begin
    int set = 40 + round;
    bit [63:0] fill_pa = ecc_line(probe, set);
    int fill_way;
    lvl_uop loads[$];

    for (int k = 0; k < round; k++) ecc_bring(1, ecc_line(8 + k, set), 0);

    // the miss and the stream start together
    push(1, dir_uop(1, `LVL_OP_LOAD, 8, fill_pa));
    for (int k = 0; k < 240; k++) begin
      lvl_uop u = dir_uop(0, `LVL_OP_LOAD, 8, ecc_line(probe, INSTALL_HOME_SET));
      loads.push_back(u);
      push(0, u);
    end
    dir_quiet(1);
    dir_quiet(0);

    foreach (loads[k]) begin
      bit [63:0] got = dir_value(0, loads[k], "stream load");
      ecc_expect_value(loads[k], $sformatf("round %0d stream load %0d", round, k));
      if (got != value[probe])
        tb_error($sformatf("round %0d: load %0d of line %h read %h, expected %h", round, k,
                           ecc_line(probe, INSTALL_HOME_SET), got, value[probe]));
    end

    ecc_way(fill_pa, fill_way);
    if (fill_way > probe_way) above++;
  end

  if (above == 0)
    tb_error($sformatf("install: no fill landed above way %0d of the hit line", probe_way));
endtask

task automatic ecc_mut_run(string name);
  if (!ras_ready(name)) return;
  case (name)
    "dir_ecc_install_tag": dir_ecc_install_tag();
    default: $fatal(1, "unknown error mutant test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
