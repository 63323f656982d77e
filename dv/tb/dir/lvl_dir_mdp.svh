// ADDRESS MAP
localparam bit [63:0] MDPC_BASE = 64'h8880_0000;  // 16 lines used by no other test

// PREDICTOR CLEAR
// Each round waits out a predictor clear and then trains a store set with a store-address
// squash. While the squash waits for its flush, a load of the set hits behind about forty
// stores of other sets whose addresses are held. No store of the set was dispatched since the
// clear, so the load must return at t+4. A store of the set follows the load. There are more
// rounds than store-set IDs, so every ID is trained again after a clear and finds the SQ
// position of an old store in its table entry.
longint mdpc_flush_cycle = -1;

task automatic mdpc_flush_monitor();
  forever begin
    @(posedge clk);
    if (s_flush_valid && s_flush_tid == 0) mdpc_flush_cycle = cycle;
  end
endtask

task automatic dir_mdp_clear();
  localparam int INTERVAL = 128;
  localparam bit [`LVL_PCH_W-1:0] STORE_PC = 8'd60;
  localparam bit [`LVL_PCH_W-1:0] LOAD_PC = 8'd61;
  int rounds = (1 << `LVL_SSID_W) + 32;
  int checked = 0;
  int squashed = 0;
  bit [63:0] back;
  cfg_squash_delay_max = 1000;
  csr_write_reg(8'h38, INTERVAL);
  csr_read_reg(8'h38, back);
  if (back != INTERVAL) tb_error($sformatf("dir_mdp_clear: MDP_INTERVAL reads %0d after a write of %0d",
                                           back, INTERVAL));
  warm_lines(MDPC_BASE, 16);
  fork
    mdpc_flush_monitor();
  join_none

  for (int round = 0; round < rounds; round++) begin
    bit [63:0] x = MDPC_BASE + 64 * (round % 4) + 8 * rnd(8);
    bit [63:0] y = MDPC_BASE + 64 * (4 + round % 4) + 8 * rnd(8);
    lvl_uop held[$];
    lvl_uop st, ld, probe, writer;
    longint issued;
    int count = 30 + rnd(13);
    wait_cycles(INTERVAL + 4);

    // squash that trains the set
    for (int k = 0; k < count; k++) begin
      lvl_uop u = dir_uop(0, `LVL_OP_STORE, 8, MDPC_BASE + 64 * (8 + rnd(8)) + 8 * rnd(8), rnd64());
      u.pch = 8'(100 + k);
      u.sta_hold = 1;
      held.push_back(u);
      push(0, u);
    end
    st = dir_uop(0, `LVL_OP_STORE, 8, x, rnd64());
    st.pch = STORE_PC;
    st.sta_hold = 1;
    ld = dir_uop(0, `LVL_OP_LOAD, 8, x);
    ld.pch = LOAD_PC;
    ld.ld_delay = 0;
    push(0, st);
    push(0, ld);
    dir_wait_result(ld, "load ahead of the store address");
    mdpc_flush_cycle = -1;
    st.sta_hold = 0;
    while (!m_squash_valid[0] && mdpc_flush_cycle < 0 && !st.stdone) @(posedge clk);
    if (m_squash_valid[0]) squashed++;

    // load of the set before the flush
    @(posedge clk);
    probe = dir_uop(0, `LVL_OP_LOAD, 8, y);
    probe.pch = LOAD_PC;
    probe.ld_delay = 0;
    push(0, probe);

    // A store of the set right behind the load writes the table before the next clear can
    // drop the set. The flush takes it out, and it is dispatched again on the same position.
    writer = dir_uop(0, `LVL_OP_STORE, 8, x ^ 64'h8, rnd64());
    writer.pch = STORE_PC;
    push(0, writer);
    // a flush before the issue dispatches a copy of the load, which goes unchecked
    do @(negedge clk); while (!probe.ld_issued && mdpc_flush_cycle < 0);
    issued = probe.issue_cycle;
    if (probe.ld_issued) while (cycle <= issued + 4) @(negedge clk);
    if (probe.ld_issued && (mdpc_flush_cycle < 0 || mdpc_flush_cycle >= issued + 4)) begin
      checked++;
      if (!probe.res_valid || probe.res_cycle != issued + 4)
        tb_error($sformatf(
                 "dir_mdp_clear round %0d: load of a store set with no store since the predictor clear issued at %0d, %s",
                 round,
                 issued,
                 probe.res_valid ? $sformatf("result at %0d", probe.res_cycle) : "no result at t+4"
                 ));
    end
    foreach (held[k]) held[k].sta_hold = 0;
    dir_quiet(0);
  end
  disable fork;
  dir_require(squashed == rounds, $sformatf("store sets trained by a squash in %0d of %0d rounds",
                                            squashed, rounds));
  dir_require(checked >= rounds / 2, $sformatf(
              "load of the set issued before the flush and checked in %0d of %0d rounds", checked, rounds));
endtask
