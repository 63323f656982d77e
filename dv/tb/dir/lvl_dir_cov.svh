// Directed tests for coverage holes, included inside module tb after the other tests.

// PORT EVENT COUNTS
// Counted from the ports since reset, to compare with the performance registers.
longint cov_ldres = 0;
longint cov_replays = 0;
longint cov_vis = 0;
longint cov_probes = 0;
longint cov_squash_rises = 0;
logic [T-1:0] cov_squash_prev = '0;

always @(posedge clk) begin
  if (rst) begin
    cov_ldres <= 0;
    cov_replays <= 0;
    cov_vis <= 0;
    cov_probes <= 0;
    cov_squash_rises <= 0;
    cov_squash_prev <= '0;
  end else begin
    cov_ldres <= cov_ldres + m_ldres_valid[0] + m_ldres_valid[1];
    cov_replays <= cov_replays + m_replay_valid[0] + m_replay_valid[1];
    cov_vis <= cov_vis + m_vis_valid[0] + m_vis_valid[1];
    cov_probes <= cov_probes + s_l2prb_valid;
    cov_squash_rises <= cov_squash_rises + $countones(m_squash_valid & ~cov_squash_prev);
    cov_squash_prev <= m_squash_valid;
  end
end

// HELPERS
task automatic cov_expect_reg(bit [`LVL_CSR_ADDR_W-1:0] addr, bit [63:0] expected, string what);
  bit [63:0] value;
  csr_read_reg(addr, value);
  if (value != expected)
    tb_error($sformatf("cov: %s (register %h) reads %h, expected %h", what, addr, value, expected));
endtask

// REGISTER MAP
// Every register and unused offset after reset, the read-write registers written
// and read back, the read-only ones left unchanged by a write, the error registers
// with nothing recorded, and the event counters compared with the events seen on
// the ports during random traffic.
task automatic cov_csr();
  bit [`LVL_CSR_ADDR_W-1:0] read_write[6] = '{8'h10, 8'h18, 8'h20, 8'h28, 8'h30, 8'h38};
  bit [`LVL_CSR_ADDR_W-1:0] counters[6] = '{8'h80, 8'h88, 8'h90, 8'h98, 8'hA0, 8'hA8};
  bit [63:0] id = {28'd0, 4'(T), 32'h4C56_4C53};
  bit [63:0] value;
  bit [63:0] written[6];
  bit [63:0] old_loads;
  longint stores = 0;

  // after reset
  cov_expect_reg(8'h00, id, "ID");
  csr_read_reg(8'h08, value);
  for (int t = 0; t < T; t++)
    if (value[t] != s_active[t]) tb_error($sformatf("cov: STATUS active bit %0d reads %b", t, value[t]));
  cov_expect_reg(8'h30, 64'd256, "SHARE_THRESH after reset");
  cov_expect_reg(8'h38, 64'd65536, "MDP_INTERVAL after reset");
  cov_expect_reg(8'h40, 64'd0, "ST_ERROR after reset");
  cov_expect_reg(8'h50, 64'd0, "LQ_COUNT after reset");
  foreach (counters[i]) cov_expect_reg(counters[i], 64'd0, "counter after reset");
  cov_expect_reg(8'h58, pf_ctrl_reset(), "PF_CTRL after reset");
  cov_expect_reg(8'hB0, 64'd0, "PERF_PF_GETS after reset");
  cov_expect_reg(8'hB8, 64'd0, "PERF_PF_USEFUL after reset");
  cov_expect_reg(REG_RAS_STATUS, 64'd0, "RAS_STATUS after reset");
  cov_expect_reg(REG_RAS_CTRL, 64'(RAS_CTRL_RESET), "RAS_CTRL after reset");
  cov_expect_reg(REG_RAS_INJECT, 64'd0, "RAS_INJECT after reset");
  cov_expect_reg(REG_RAS_CE_COUNT, 64'd0, "RAS_CE_COUNT after reset");
  cov_expect_reg(REG_RAS_UE_COUNT, 64'd0, "RAS_UE_COUNT after reset");

  // read-write registers, within the PA for the MMIO regions
  foreach (read_write[i]) begin
    written[i] = rnd64() & ((64'd1 << `LVL_PA_W) - 1);
    if (read_write[i] == 8'h30) written[i] = 64'(rnd_range(1, 4095));
    if (read_write[i] == 8'h38) written[i] = 64'(rnd_range(4096, 1 << 20));
    csr_write_reg(read_write[i], written[i]);
  end
  foreach (read_write[i]) cov_expect_reg(read_write[i], written[i], "read-write register");
  csr_write_reg(8'h10, 64'd0);
  csr_write_reg(8'h18, 64'd0);
  csr_write_reg(8'h20, 64'd0);
  csr_write_reg(8'h28, 64'd0);
  csr_write_reg(8'h30, 64'd256);
  csr_write_reg(8'h38, 64'd65536);

  // read-only registers, a write-one-to-clear register with nothing set, unused offsets
  csr_write_reg(8'h00, ~id);
  cov_expect_reg(8'h00, id, "ID after a write");
  csr_write_reg(8'h40, 64'hffff_ffff_ffff_ffff);
  cov_expect_reg(8'h40, 64'd0, "ST_ERROR after writing ones");
  csr_write_reg(8'h78, rnd64());
  cov_expect_reg(8'h78, 64'd0, "unused offset");
  for (int addr = 8'hD0; addr <= 8'hF8; addr += 8) begin
    csr_write_reg(addr[7:0], rnd64());
    cov_expect_reg(addr[7:0], 64'd0, "unused offset");
  end

  // error registers with no error recorded
  csr_write_reg(REG_RAS_STATUS, rnd64());
  cov_expect_reg(REG_RAS_STATUS, 64'd0, "RAS_STATUS after a write with nothing recorded");
  for (int k = 0; k < 4; k++) begin
    bit [63:0] enable = rnd64();
    csr_write_reg(REG_RAS_CTRL, enable);
    cov_expect_reg(REG_RAS_CTRL, (enable & 64'h1F) | 64'h20, "RAS_CTRL after a write");
  end
  csr_write_reg(REG_RAS_CTRL, 64'd0);
  cov_expect_reg(REG_RAS_CTRL, 64'h20, "RAS_CTRL with every enable written 0");
  csr_write_reg(REG_RAS_CTRL, 64'(RAS_CTRL_RESET));
  for (int k = 0; k < 2; k++) begin
    csr_write_reg(k ? REG_RAS_UE_COUNT : REG_RAS_CE_COUNT, rnd64());
    cov_expect_reg(REG_RAS_CE_COUNT, 64'd0, "RAS_CE_COUNT after a write");
    cov_expect_reg(REG_RAS_UE_COUNT, 64'd0, "RAS_UE_COUNT after a write");
  end

  // No fill runs here, so an armed flip stays armed until the disarming write.
  for (int k = 0; k < 4; k++) begin
    bit [63:0] inject = rnd64();
    inject[0] = k % 2;
    csr_write_reg(REG_RAS_INJECT, inject);
    cov_expect_reg(REG_RAS_INJECT, inject & 64'h013F_3FFF, "RAS_INJECT after a write");
  end
  csr_write_reg(REG_RAS_INJECT, 64'd0);
  cov_expect_reg(REG_RAS_INJECT, 64'd0, "RAS_INJECT disarmed");

  // plain loads and stores, so that every load result is a load's
  default_regions();
  mix_fence = 0;
  mix_amo = 0;
  mix_lrsc = 0;
  mix_misalign = 0;
  mix_cross_page = 0;
  cfg_ext_per_mille = 20;
  ext_from_regions(64);
  feed_random(600);
  wait_idle(cfg_watchdog * 4, "cov_csr traffic");
  wait_stores(20000);
  wait_cycles(8);
  for (int t = 0; t < T; t++) stores += stat_stores_committed[t];
  if (cov_ldres < 100 || stores < 50 || cov_probes == 0)
    tb_error($sformatf("cov: only %0d load results, %0d stores and %0d probes", cov_ldres, stores,
                       cov_probes));

  cov_expect_reg(8'h80, 64'(cov_ldres), "PERF_LOADS");
  cov_expect_reg(8'h90, 64'(cov_replays), "PERF_REPLAYS");
  cov_expect_reg(8'hA8, 64'(cov_probes), "PERF_PROBES");
  // A coalesced drain makes several stores visible in one write, so the count
  // lies between the writes and the committed stores.
  csr_read_reg(8'h88, value);
  if (value < 64'(cov_vis) || value > 64'(stores))
    tb_error($sformatf("cov: PERF_STORES %0d outside %0d writes to %0d stores", value, cov_vis, stores));
  csr_read_reg(8'h98, value);
  if (value < 64'(cov_squash_rises))
    tb_error($sformatf("cov: PERF_SQUASHES %0d below %0d raised requests", value, cov_squash_rises));
  csr_read_reg(8'hA0, value);
  if (value == 0 || value > 64'(stat_grants))
    tb_error($sformatf("cov: PERF_FILLS %0d with %0d grants", value, stat_grants));
  tb_info($sformatf("cov: %0d load results, %0d replays, %0d probes, %0d writes of %0d stores checked",
                    cov_ldres, cov_replays, cov_probes, cov_vis, stores));

  // random traffic without flips records no error
  cov_expect_reg(REG_RAS_STATUS, 64'd0, "RAS_STATUS after traffic");
  cov_expect_reg(REG_RAS_CE_COUNT, 64'd0, "RAS_CE_COUNT after traffic");
  cov_expect_reg(REG_RAS_UE_COUNT, 64'd0, "RAS_UE_COUNT after traffic");
  if (RAS_BUILT && m_ras_irq !== 2'b00) tb_error($sformatf("cov: m_ras_irq %b after traffic", m_ras_irq));

  csr_read_reg(8'h80, old_loads);
  csr_write_reg(8'h80, 64'd0);
  cov_expect_reg(8'h80, old_loads, "PERF_LOADS after a write");
endtask

task automatic cov_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "cov_csr": cov_csr();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
