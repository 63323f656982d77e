// Prefetcher tests and the PF_CTRL start-up write, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] PF_BASE = 64'h9000_0000;  // 128 MiB used by no other test
localparam bit [63:0] PF_STREAM_VA = 64'h31_0000_0000;  // streams under Sv39, 2 MiB aligned
localparam bit [`LVL_CSR_ADDR_W-1:0] PF_CTRL = 8'h58;
localparam bit [`LVL_CSR_ADDR_W-1:0] PF_GETS = 8'hB0;
localparam bit [`LVL_CSR_ADDR_W-1:0] PF_USEFUL = 8'hB8;

typedef bit [`LVL_LINE_W-1:0] pf_line_t;

// START-UP WRITE
// +pf=XX writes byte XX (hex) for every thread after each reset, and
// +pf_rsv=N the reserve, MSHR_ENTRIES / 4 unless given.
bit pf_startup = 0;
bit [7:0] pf_byte = 8'h83;
int pf_rsv = MSHR_ENTRIES / 4;
int pf_resets = 0;  // start-up writes, one per reset

function automatic bit [63:0] pf_ctrl_value(bit [7:0] thread_byte, int rsv);
  bit [63:0] value = 0;
  for (int t = 0; t < `LVL_MAX_THREADS; t++) value[8*t+:8] = thread_byte;
  value[35:32] = 4'(rsv);
  return value;
endfunction

// The value PF_CTRL reads back after a write, by the register rules.
function automatic bit [63:0] pf_ctrl_expect(bit [63:0] written);
  bit [63:0] value = 0;
  for (int t = 0; t < T; t++) begin
    bit [7:0] field = written[8*t+:8];
    field[3:2] = 0;
    if (field[7:4] == 0) field[7:4] = 1;
    value[8*t+:8] = field;
  end
  value[35:32] = written[35:32] > MSHR_ENTRIES - 1 ? 4'(MSHR_ENTRIES - 1) : written[35:32];
  return value;
endfunction

function automatic bit [63:0] pf_ctrl_reset();
  bit [63:0] value = 0;
  for (int t = 0; t < T; t++) value[8*t+:8] = 8'h80;
  value[35:32] = 4'(MSHR_ENTRIES / 4);
  return value;
endfunction

task automatic pf_write_ctrl(bit [63:0] value);
  /*verilator no_inline_task*/
  bit [63:0] back;
  csr_write_reg(PF_CTRL, value);
  csr_read_reg(PF_CTRL, back);
  if (back != pf_ctrl_expect(value))
    tb_error($sformatf("PF_CTRL reads %h after a write of %h, expected %h", back, value,
                       pf_ctrl_expect(value)));
endtask

task automatic pf_set(bit [7:0] thread_byte, int rsv = MSHR_ENTRIES / 4);
  /*verilator no_inline_task*/
  pf_write_ctrl(pf_ctrl_value(thread_byte, rsv));
endtask

// One byte per thread, the rest of the register as pf_set.
task automatic pf_set_threads(bit [7:0] bytes[`LVL_MAX_THREADS], int rsv = MSHR_ENTRIES / 4);
  bit [63:0] value = pf_ctrl_value(0, rsv);
  for (int t = 0; t < `LVL_MAX_THREADS; t++) value[8*t+:8] = bytes[t];
  pf_write_ctrl(value);
endtask

task automatic pf_read(bit [`LVL_CSR_ADDR_W-1:0] addr, output longint value);
  /*verilator no_inline_task*/
  bit [63:0] raw;
  csr_read_reg(addr, raw);
  value = longint'(raw);
endtask

// The counters at the end of a test run with +pf. A random test over the
// cold lines without a reset in the middle must have sent some prefetch. The
// other tests can have none: the fill test keeps nearly every MSHR busy, and
// the litmus and atomic tests use a few lines.
task automatic pf_report();
  /*verilator no_inline_task*/
  longint gets, useful;
  pf_read(PF_GETS, gets);
  pf_read(PF_USEFUL, useful);
  tb_info($sformatf("prefetch: PERF_PF_GETS %0d, PERF_PF_USEFUL %0d since the last reset", gets, useful));
  if (gets == 0 && pf_resets == 1 && pf_byte[1:0] != 0 &&
      (test_name == "rnd_basic" || test_name == "rnd_probe" || test_name == "rnd_park" ||
       test_name == "rnd_mix" || test_name == "rnd_mix_sv39"))
    tb_error("prefetch on, but no prefetch GETS was sent");
endtask

// L2 AND LOAD PORT LOG
// PUTM and Grants per physical line and the first load issue per virtual line,
// since the last pf_log_clear. GETS and GETM come from the L2 BFM's log.
bit pf_log_on = 0;
int pf_putm[pf_line_t];
longint pf_grant_last[pf_line_t];
int pf_grant_errors[pf_line_t];
pf_line_t pf_id_line[int];
longint pf_load_first[pf_line_t];
longint pf_fill_cycle[$];
pf_line_t pf_fill_line[$];

function automatic void pf_logging(bit on);
  pf_log_on = on;
  l2_get_logging = on;
endfunction

function automatic void pf_log_clear();
  l2_get_log.delete();
  pf_putm.delete();
  pf_grant_last.delete();
  pf_grant_errors.delete();
  pf_load_first.delete();
  pf_fill_cycle.delete();
  pf_fill_line.delete();
endfunction

localparam int PF_LOG_GETS = 0;
localparam int PF_LOG_GETM = 1;
localparam int PF_LOG_PUTM = 2;
localparam int PF_LOG_GRANT_ERR = 3;

function automatic void pf_bump(int kind, pf_line_t line);
  case (kind)
    PF_LOG_PUTM: pf_putm[line] = pf_putm.exists(line) ? pf_putm[line] + 1 : 1;
    default: pf_grant_errors[line] = pf_grant_errors.exists(line) ? pf_grant_errors[line] + 1 : 1;
  endcase
endfunction

pf_line_t pf_req_line;
pf_line_t pf_rsp_line;
bit [63:0] pf_ld_va;

always @(posedge clk) begin
  if (rst) begin
    pf_id_line.delete();
  end else if (pf_log_on) begin
    if (m_l2req_valid && !m_l2req_beat) begin
      pf_req_line = m_l2req_addr[`LVL_PA_W-1:6];
      if (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM)
        pf_id_line[m_l2req_id] = pf_req_line;
      if (m_l2req_op == `LVL_L2REQ_PUTM) pf_bump(PF_LOG_PUTM, pf_req_line);
    end
    if (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_beat &&
        pf_id_line.exists(s_l2rsp_id)) begin
      pf_rsp_line = pf_id_line[s_l2rsp_id];
      pf_grant_last[pf_rsp_line] = cycle;
      if (s_l2rsp_error) pf_bump(PF_LOG_GRANT_ERR, pf_rsp_line);
      else begin
        pf_fill_cycle.push_back(cycle);
        pf_fill_line.push_back(pf_rsp_line);
      end
    end
    for (int p = 0; p < 2; p++)
    if (s_ld_valid[p] && m_ld_ready[p]) begin
      pf_ld_va = s_ld_base[p*64+:64] +
          {{52{s_ld_offset[p*`LVL_OFF_W+`LVL_OFF_W-1]}}, s_ld_offset[p*`LVL_OFF_W+:`LVL_OFF_W]};
      if (!pf_load_first.exists(pf_ld_va[`LVL_PA_W-1:6]))
        pf_load_first[pf_ld_va[`LVL_PA_W-1:6]] = cycle;
    end
  end
end

function automatic int pf_count(int kind, bit [63:0] pa);
  pf_line_t line = pa[`LVL_PA_W-1:6];
  int count = 0;
  case (kind)
    PF_LOG_GETS, PF_LOG_GETM: begin
      int op = kind == PF_LOG_GETS ? `LVL_L2REQ_GETS : `LVL_L2REQ_GETM;
      foreach (l2_get_log[i]) if (l2_get_log[i].op == op && l2_get_log[i].line == line) count++;
      return count;
    end
    PF_LOG_PUTM: return pf_putm.exists(line) ? pf_putm[line] : 0;
    default: return pf_grant_errors.exists(line) ? pf_grant_errors[line] : 0;
  endcase
endfunction

// Cycle of the line's first GETS in the log, or -1.
function automatic longint pf_first_gets(pf_line_t line);
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETS && l2_get_log[i].line == line) return l2_get_log[i].cycle;
  return -1;
endfunction

// Fills in [from, to) of lines that a load has read by now.
function automatic longint pf_read_fills(longint from, longint to);
  longint count = 0;
  foreach (pf_fill_cycle[i])
  if (pf_fill_cycle[i] >= from && pf_fill_cycle[i] < to && pf_load_first.exists(pf_fill_line[i]))
    count++;
  return count;
endfunction

// Wait until the line has had count GETS since the log was cleared.
task automatic pf_wait_gets(bit [63:0] pa, int count, string what, int timeout = 400,
                            bit quiet = 0);
  int waited = 0;
  while (pf_count(PF_LOG_GETS, pa) < count) begin
    @(posedge clk);
    #1;
    if (++waited > timeout) begin
      if (!quiet) tb_error($sformatf("pf: no %s within %0d cycles", what, timeout));
      return;
    end
  end
endtask

task automatic pf_wait_grant(bit [63:0] pa, longint after, string what, int timeout = 2000);
  int waited = 0;
  while (!pf_grant_last.exists(line_of(pa)) || pf_grant_last[line_of(pa)] <= after) begin
    @(posedge clk);
    #1;
    if (++waited > timeout) begin
      tb_error($sformatf("pf: no Grant of %s within %0d cycles", what, timeout));
      return;
    end
  end
endtask

function automatic lvl_uop pf_load(int tid, bit [63:0] va);
  lvl_uop u = dir_uop(tid, `LVL_OP_LOAD, 8, va);
  push(tid, u);
  return u;
endfunction

// Load a line with the prefetcher of the thread off, so it is resident and clean.
task automatic pf_bring(int tid, bit [63:0] va);
  void'(pf_load(tid, va));
endtask

// DIRTY VICTIMS
// Every line of the lower 32 sets of the L1D is dirty, and the upper 32 sets
// hold clean lines. Demand loads and stores then miss in the even sets, and
// every load's next-line target falls in the odd set above it. A prefetch into
// a lower odd set finds only dirty victims and must be dropped, one into an
// upper odd set may take a clean victim, so no odd set ever sends PUTM. A
// demand miss of an upper set has a clean victim too, so no PUTM of its own
// holds the request channel when its next-line prefetch comes. The
// same accesses run with the prefetcher off after a reset, and their
// latencies are compared. Margin of the comparison: 10% plus 2 cycles.
task automatic pf_dirty_run(bit on, output real load_lat, output real store_lat,
                            output int low_gets, output int high_gets, output int odd_putm);
  lvl_uop loads[$];
  lvl_uop stores[$];
  longint perf_gets;
  real load_sum = 0, store_sum = 0;
  int stores_seen = 0;
  for (int k = 0; k < 512; k++) begin
    int set = k % 64;
    bit [63:0] va = PF_BASE + 64 * k;
    if (set >= 32) pf_bring(0, va);
    else push(0, dir_uop(0, `LVL_OP_STORE, 8, va, rnd64()));
  end
  dir_quiet(0, 60000);
  wait_cycles(50);
  pf_log_clear();
  pf_logging(1);
  if (on) pf_set(8'h82);
  for (int k = 0; k < 32; k++) begin
    lvl_uop load = dir_uop(0, `LVL_OP_LOAD, 8, PF_BASE + 64'h10_0000 + 128 * k);
    lvl_uop store = dir_uop(0, `LVL_OP_STORE, 8, PF_BASE + 64'h20_0000 + 128 * k + 8, rnd64());
    load.ld_delay = 0;
    store.sta_delay = 0;
    store.std_delay = 0;
    push(0, load);
    push(0, store);
    loads.push_back(load);
    stores.push_back(store);
    wait_cycles(40);
  end
  dir_quiet(0);
  wait_cycles(100);
  foreach (loads[i]) load_sum += real'(loads[i].res_cycle - loads[i].issue_cycle);
  foreach (stores[i]) begin
    pf_line_t line = line_of(stores[i].va);
    if (proto_vis_at.exists(0) && proto_vis_at[0].exists(line)) begin
      store_sum += real'(proto_vis_at[0][line] - stores[i].sta_cycle);
      stores_seen++;
    end
  end
  if (stores_seen != stores.size())
    tb_error($sformatf("pf_dirty_victim: %0d of %0d stores seen on the visibility port", stores_seen,
                       stores.size()));
  load_lat  = load_sum / loads.size();
  store_lat = store_sum / (stores_seen > 0 ? stores_seen : 1);
  low_gets  = 0;
  high_gets = 0;
  odd_putm  = 0;
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETS) begin
    int set = l2_get_log[i].line[5:0];
    if (set % 2 == 1 && set < 33) low_gets++;
    if (set % 2 == 1 && set >= 33) high_gets++;
  end
  foreach (pf_putm[line]) if (line[0]) odd_putm += pf_putm[line];
  pf_read(PF_GETS, perf_gets);
  if (perf_gets != low_gets + high_gets)
    tb_error($sformatf("pf_dirty_victim: PERF_PF_GETS %0d, %0d GETS of next lines seen", perf_gets,
                       low_gets + high_gets));
  pf_logging(0);
  tb_info($sformatf(
          "MEASURE dir_pf_dirty_victim prefetch %s: load latency %0.1f, store latency %0.1f, GETS in dirty odd sets %0d, in clean odd sets %0d, PUTM in odd sets %0d",
          on ? "on" : "off", load_lat, store_lat, low_gets, high_gets, odd_putm));
endtask

task automatic dir_pf_dirty_victim();
  real load_lat[2], store_lat[2];
  int low_gets[2], high_gets[2], odd_putm[2];
  cfg_exclusive_pct = 100;
  pf_dirty_run(0, load_lat[0], store_lat[0], low_gets[0], high_gets[0], odd_putm[0]);
  reset_until = cycle + 4;
  do @(negedge clk); while (!rst);
  wait_reset_done();
  pf_dirty_run(1, load_lat[1], store_lat[1], low_gets[1], high_gets[1], odd_putm[1]);
  if (low_gets[0] + high_gets[0] != 0)
    tb_error($sformatf("pf_dirty_victim: %0d next-line GETS with the prefetcher off",
                       low_gets[0] + high_gets[0]));
  if (low_gets[1] != 0)
    tb_error($sformatf("pf_dirty_victim: %0d prefetches took a dirty victim", low_gets[1]));
  if (odd_putm[0] + odd_putm[1] != 0)
    tb_error($sformatf("pf_dirty_victim: %0d PUTM from sets only prefetches reach",
                       odd_putm[0] + odd_putm[1]));
  if (load_lat[1] > 1.1 * load_lat[0] + 2.0)
    tb_error($sformatf("pf_dirty_victim: demand load latency %0.1f with prefetches, %0.1f without",
                       load_lat[1], load_lat[0]));
  if (store_lat[1] > 1.1 * store_lat[0] + 2.0)
    tb_error($sformatf("pf_dirty_victim: store drain latency %0.1f with prefetches, %0.1f without",
                       store_lat[1], store_lat[0]));
  dir_require(high_gets[1] > 0, "prefetches with clean victims beside the dirty sets");
endtask

// MSHR RESERVE
// A load of a held line leaves n MSHRs busy, then the last of them, with
// next-line prefetch on, allocates the n-th. Its prefetch needs more than RSV
// free MSHRs, so it is sent for n = MSHR_ENTRIES - RSV - 1 and dropped for
// n = MSHR_ENTRIES - RSV.
task automatic pf_reserve_case(int rsv, int busy, int round);
  bit [63:0] base = PF_BASE + 64'h40_0000 + 64'(round) * 64'h2_0000;
  bit [63:0] trigger = base + 64'(busy - 1) * 64'h1000 + 64'(busy - 1) * 128;
  bit expect_sent = MSHR_ENTRIES - busy > rsv;
  longint gets0, gets1;
  pf_set(8'h80, rsv);
  pf_log_clear();
  for (int i = 0; i < busy; i++) l2_line_hold[line_of(base + 64'(i) * 64'h1000 + 64'(i) * 128)] = 1;
  for (int i = 0; i < busy - 1; i++) void'(pf_load(0, base + 64'(i) * 64'h1000 + 64'(i) * 128));
  for (int i = 0; i < busy - 1; i++)
  pf_wait_gets(base + 64'(i) * 64'h1000 + 64'(i) * 128, 1, "GETS of a held line");
  wait_cycles(4);
  pf_set(8'h82, rsv);
  pf_read(PF_GETS, gets0);
  void'(pf_load(0, trigger));
  pf_wait_gets(trigger, 1, "GETS of the trigger line");
  pf_wait_gets(trigger + 64, 1, "GETS of the next line", 120, 1);
  wait_cycles(8);
  pf_read(PF_GETS, gets1);
  tb_info($sformatf("pf_reserve: RSV %0d, %0d busy after the trigger: next line %s, PERF_PF_GETS +%0d",
                    rsv, busy, pf_count(PF_LOG_GETS, trigger + 64) > 0 ? "sent" : "dropped",
                    gets1 - gets0));
  if ((pf_count(PF_LOG_GETS, trigger + 64) > 0) != expect_sent)
    tb_error($sformatf("pf_reserve: RSV %0d with %0d of %0d MSHRs busy: prefetch %s, expected %s",
                       rsv, busy, MSHR_ENTRIES, pf_count(PF_LOG_GETS, trigger + 64) > 0 ? "sent" : "dropped",
                       expect_sent ? "sent" : "dropped"));
  if (gets1 - gets0 != (expect_sent ? 1 : 0))
    tb_error($sformatf("pf_reserve: PERF_PF_GETS rose by %0d", gets1 - gets0));
  for (int i = 0; i < busy; i++) l2_line_hold.delete(line_of(base + 64'(i) * 64'h1000 + 64'(i) * 128));
  dir_quiet(0);
  pf_set(8'h80, rsv);
endtask

// Every MSHR is busy on held lines, four loads of thread 0 wait for one and
// so does the drain of a committed store of thread 1. Thread 1 then streams
// hits with stride prefetch on, whose targets are not resident, so prefetches
// are offered all the time. The held lines are released one by one, and no
// prefetch may send GETS before every waiting load and the store have sent
// their own requests. RSV is 0, so a freed MSHR is the only thing that holds
// prefetches back.
task automatic pf_reserve_waiters(int round);
  bit [63:0] held_base = PF_BASE + 64'h60_0000 + 64'(round) * 64'h4_0000;
  bit [63:0] wait_base = PF_BASE + 64'h70_0000 + 64'(round) * 64'h1_0000;
  bit [63:0] hit_base = PF_BASE + 64'h78_0000 + 64'(round) * 64'h1_0000;
  bit [7:0] bytes[`LVL_MAX_THREADS] = '{8'h80, 8'h81, 8'h80, 8'h80};
  bit [63:0] held[$];
  bit [63:0] waiter[$];
  bit is_waiter[pf_line_t];
  bit is_target[pf_line_t];
  longint last_waiter = -1, first_prefetch = -1;
  bit done = 0;
  int pages = 4;

  // thread 1's resident lines: 40 to 55 of four pages, so sets 0 to 39 stay free for the rest
  pf_set(8'h80, 0);
  for (int p = 0; p < pages; p++)
  for (int l = 40; l < 56; l++) pf_bring(1, hit_base + 64'(p) * 64'h1000 + 64'(l) * 64);
  dir_quiet(1);
  for (int p = 0; p < pages; p++)
  for (int l = 56; l < 64; l++) is_target[line_of(hit_base + 64'(p) * 64'h1000 + 64'(l) * 64)] = 1;

  pf_log_clear();
  for (int i = 0; i < MSHR_ENTRIES; i++) begin
    held.push_back(held_base + 64'(i) * 64'h1000 + 64'(i % 40) * 64);
    l2_line_hold[line_of(held[i])] = 1;
    void'(pf_load(0, held[i]));
  end
  foreach (held[i]) pf_wait_gets(held[i], 1, "GETS of a held line");
  for (int j = 0; j < 4; j++) begin
    waiter.push_back(wait_base + 64'(j) * 64'h1000 + 64'(j % 40) * 64);
    is_waiter[line_of(waiter[j])] = 1;
    void'(pf_load(0, waiter[j]));
  end
  waiter.push_back(wait_base + 64'h8000 + 64'd20 * 64);
  push(1, dir_uop(1, `LVL_OP_STORE, 8, waiter[4], 64'h5707E));
  wait_cycles(30);
  pf_set_threads(bytes, 0);

  fork
    begin
      int step = 0;
      while (!done) begin
        while (stream[1].size() < 32) begin
          bit [63:0] page = hit_base + 64'((step / 128) % pages) * 64'h1000;
          lvl_uop u = dir_uop(1, `LVL_OP_LOAD, 8, page + 64'd40 * 64 + 64'(8 * (step % 128)));
          u.pch = 8'h5c;
          u.ld_delay = 0;
          push(1, u);
          step++;
        end
        @(posedge clk);
      end
    end
    begin
      wait_cycles(200);
      foreach (held[i]) begin
        l2_line_hold.delete(line_of(held[i]));
        wait_cycles(60);
      end
      dir_quiet(0);
      wait_cycles(300);
      done = 1;
    end
  join
  dir_quiet(1);
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETS) begin
    if (is_waiter.exists(l2_get_log[i].line)) last_waiter = l2_get_log[i].cycle;
    if (is_target.exists(l2_get_log[i].line) && first_prefetch < 0) first_prefetch = l2_get_log[i].cycle;
  end
  if (pf_count(PF_LOG_GETM, waiter[4]) == 0) begin
    tb_error("pf_reserve: the waiting store never sent GETM");
    last_waiter = -1;
  end
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETM && l2_get_log[i].line == line_of(waiter[4]) &&
      l2_get_log[i].cycle > last_waiter)
    last_waiter = l2_get_log[i].cycle;
  tb_info($sformatf("pf_reserve round %0d: last request of a waiting access at %0d, first prefetch GETS at %0d",
                    round, last_waiter, first_prefetch));
  foreach (waiter[j])
  if (j < 4 && pf_count(PF_LOG_GETS, waiter[j]) == 0) tb_error("pf_reserve: a waiting load never sent GETS");
  if (first_prefetch >= 0 && first_prefetch < last_waiter)
    tb_error($sformatf("pf_reserve: a prefetch sent GETS at %0d while a load or store still waited for an MSHR",
                       first_prefetch));
  dir_require(first_prefetch > last_waiter, "prefetches sent once no access waits for an MSHR");
  pf_set(8'h80);
endtask

task automatic dir_pf_reserve();
  int rsvs[$] = '{0, 1, MSHR_ENTRIES / 4, MSHR_ENTRIES / 2, MSHR_ENTRIES - 2, MSHR_ENTRIES - 1};
  int round = 0;
  bit [63:0] value;
  dir_need_threads(2);
  cfg_issue_delay_max = 0;
  pf_logging(1);
  csr_read_reg(PF_CTRL, value);
  // Thread 0 keeps up to 21 loads waiting on misses. A miss-bound thread's LQ
  // cap would hold some of them back at dispatch, so no thread is miss-bound.
  csr_write_reg(8'h30, 64'hffff_ffff);
  if (value != pf_ctrl_reset())
    tb_error($sformatf("PF_CTRL reads %h after reset, expected %h", value, pf_ctrl_reset()));
  pf_set(8'h80, 15);
  pf_set(8'h00, 15);
  pf_set(8'h0c, MSHR_ENTRIES);
  foreach (rsvs[i]) begin
    if (MSHR_ENTRIES - rsvs[i] - 1 >= 1) pf_reserve_case(rsvs[i], MSHR_ENTRIES - rsvs[i] - 1, round++);
    pf_reserve_case(rsvs[i], MSHR_ENTRIES - rsvs[i], round++);
  end
  for (int r = 0; r < 2; r++) pf_reserve_waiters(r);
endtask

// JOIN
// Thread 0's load of X allocates, and its next-line prefetch of P = X + 64 is
// held at the L2. Thread 1 then loads P, which joins the prefetch MSHR and
// counts as useful, or stores to P, which meets the MSHR and keeps its mark.
// Only one GETS of P may leave. With a unique Grant the store writes the
// prefetched line without GETM and a later load counts it as useful. With a
// shared Grant the store sends exactly one GETM after the Grant.
task automatic dir_pf_join();
  bit [7:0] bytes[`LVL_MAX_THREADS] = '{8'h82, 8'h80, 8'h80, 8'h80};
  int joined = 0;
  int paired = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  pf_set_threads(bytes);
  pf_logging(1);
  for (int round = 0; round < 12; round++) begin
    int kind = round % 3;  // 0 load, 1 store with a unique Grant, 2 store with a shared Grant
    bit [63:0] x = PF_BASE + 64'h100_0000 + 64'(round) * 64'h1000 + 64'(round % 16) * 128;
    bit [63:0] p = x + 64;
    bit [63:0] value = 64'hF00D_0000 + round;
    longint useful0, useful1, useful2, granted;
    lvl_uop access, reload;

    cfg_exclusive_pct = kind == 2 ? 0 : 100;
    pf_log_clear();
    l2_line_hold[line_of(p)] = 1;
    void'(pf_load(0, x));
    pf_wait_gets(p, 1, "prefetch GETS of the next line");
    pf_read(PF_USEFUL, useful0);
    if (kind == 0) access = pf_load(1, p + 8 * (round % 8));
    else begin
      access = dir_uop(1, `LVL_OP_STORE, 8, p + 8 * (round % 8), value);
      push(1, access);
    end
    // the load joins and waits, the store completes, commits and meets the MSHR
    wait_cycles(40);
    pf_read(PF_USEFUL, useful1);
    if (useful1 - useful0 != (kind == 0 ? 1 : 0))
      tb_error($sformatf("pf_join round %0d: PERF_PF_USEFUL rose by %0d at the %s", round,
                         useful1 - useful0, kind == 0 ? "joining load" : "store"));
    if (pf_count(PF_LOG_GETM, p) != 0)
      tb_error($sformatf("pf_join round %0d: GETM of P while its prefetch GETS is outstanding", round));
    granted = cycle;
    l2_line_hold.delete(line_of(p));
    pf_wait_grant(p, granted - 1, "the prefetched line");
    dir_quiet(1);
    dir_quiet(0);
    reload = pf_load(0, p + 8 * (round % 8));
    dir_quiet(0);
    pf_read(PF_USEFUL, useful2);
    if (pf_count(PF_LOG_GETS, p) != 1)
      tb_error($sformatf("pf_join round %0d: %0d GETS of P", round, pf_count(PF_LOG_GETS, p)));
    if (kind == 1 && pf_count(PF_LOG_GETM, p) != 0)
      tb_error($sformatf("pf_join round %0d: GETM after a unique Grant", round));
    if (kind == 2 && pf_count(PF_LOG_GETM, p) != 1)
      tb_error($sformatf("pf_join round %0d: %0d GETM after a shared Grant", round,
                         pf_count(PF_LOG_GETM, p)));
    if (kind != 0 && dir_value(0, reload, "load after the store") != value)
      tb_error($sformatf("pf_join round %0d: load after the store returned %h, the store wrote %h",
                         round, dir_value(0, reload, "load after the store"), value));
    if (kind == 0 && useful2 != useful1)
      tb_error($sformatf("pf_join round %0d: a line whose mark the join cleared counted as useful again",
                         round));
    if (kind == 1 && useful2 - useful1 != 1)
      tb_error($sformatf("pf_join round %0d: PERF_PF_USEFUL rose by %0d at the first load of the prefetched line",
                         round, useful2 - useful1));
    if (kind == 0 && access.res_valid && !access.res_exc) joined++;
  end

  // two loads that find one prefetched line in one cycle count once
  cfg_group_random = 0;
  for (int round = 0; round < 8; round++) begin
    bit [63:0] x = PF_BASE + 64'h180_0000 + 64'(round) * 64'h1000 + 64'(round % 16) * 128;
    bit [63:0] p = x + 64;
    longint gets_at, useful0, useful1;
    lvl_uop first, second;

    pf_log_clear();
    gets_at = cycle;
    void'(pf_load(0, x));
    pf_wait_gets(p, 1, "prefetch GETS of the next line");
    pf_wait_grant(p, gets_at, "the prefetched line");
    dir_quiet(0);
    wait_cycles(10);
    pf_read(PF_USEFUL, useful0);
    first = dir_uop(0, `LVL_OP_LOAD, 8, p + 8);
    second = dir_uop(0, `LVL_OP_LOAD, 8, p + 8);
    first.ld_delay = 0;
    second.ld_delay = 0;
    push(0, first);
    push(0, second);
    dir_quiet(0);
    pf_read(PF_USEFUL, useful1);
    if (first.issue_cycle == second.issue_cycle) begin
      paired++;
      if (useful1 - useful0 != 1)
        tb_error($sformatf("pf_join pair round %0d: two loads of a prefetched line in one cycle counted %0d times",
                           round, useful1 - useful0));
    end else if (useful1 - useful0 != 1) begin
      tb_error($sformatf("pf_join pair round %0d: PERF_PF_USEFUL rose by %0d for one prefetched line",
                         round, useful1 - useful0));
    end
    if (pf_count(PF_LOG_GETS, p) != 1)
      tb_error($sformatf("pf_join pair round %0d: %0d GETS of the prefetched line", round,
                         pf_count(PF_LOG_GETS, p)));
  end
  pf_logging(0);
  dir_require(joined > 0, "load of another thread joining a prefetch MSHR");
  dir_require(paired > 0, "two loads of one prefetched line in one cycle");
endtask

// WAY MODEL
// The testbench's own record of the set and way of every line, kept from the
// ports by the PLRU and victim rules. The model chooses a victim when the GETS
// or GETM leaves, later than the MSHR's allocation, so the tests keep every
// other touch out of the miss's set around that time.
localparam int WAY_SETS = 64;
localparam int WAY_WAYS = 8;

typedef struct {
  int id;
  pf_line_t line;
  int set;
  int way;
  bit upgrade;
  longint first_beat;
  longint last_beat;
  longint tag_write;
  bit error;
} way_fill_t;

bit way_model_on = 0;
bit way_model_late = 0;  // a Grant came before the model was on
bit way_valid[WAY_SETS][WAY_WAYS];
pf_line_t way_line[WAY_SETS][WAY_WAYS];
bit way_reserved[WAY_SETS][WAY_WAYS];
bit [6:0] way_plru[WAY_SETS];
way_fill_t way_open[int];  // by MSHR ID, from the request to the tag write
way_fill_t way_due[$];  // last beat taken, tag write to come
way_fill_t way_fills[$];  // tag writes since the window opened

// The ways of every set at each tag write, one image per entry of way_fills
typedef struct {
  bit valid[WAY_SETS][WAY_WAYS];
  pf_line_t line[WAY_SETS][WAY_WAYS];
} way_image_t;
way_image_t way_images[$];

function automatic void way_model_reset();
  for (int s = 0; s < WAY_SETS; s++) begin
    way_plru[s] = 0;
    for (int w = 0; w < WAY_WAYS; w++) begin
      way_valid[s][w] = 0;
      way_reserved[s][w] = 0;
    end
  end
  way_open.delete();
  way_due.delete();
endfunction

function automatic int way_set_of(pf_line_t line);
  return int'(line[5:0]);
endfunction

function automatic int way_find(pf_line_t line);
  int set = way_set_of(line);
  for (int w = 0; w < WAY_WAYS; w++) if (way_valid[set][w] && way_line[set][w] == line) return w;
  return -1;
endfunction

function automatic void way_touch(int set, int way);
  way_plru[set][0] = !way[2];
  way_plru[set][1+way[2]] = !way[1];
  way_plru[set][3+way[2:1]] = !way[0];
endfunction

function automatic bit way_side_open(bit allowed[WAY_WAYS], int first, int count);
  for (int w = first; w < first + count; w++) if (allowed[w]) return 1;
  return 0;
endfunction

// Victim walk, or -1 when the set has no way the miss may take.
function automatic int way_victim(int set);
  bit allowed[WAY_WAYS];
  bit any_invalid = 0;
  int half, pair, way;
  for (int w = 0; w < WAY_WAYS; w++) begin
    allowed[w] = !way_reserved[set][w];
    if (allowed[w] && !way_valid[set][w]) any_invalid = 1;
  end
  if (any_invalid) for (int w = 0; w < WAY_WAYS; w++) allowed[w] &= !way_valid[set][w];
  if (!way_side_open(allowed, 0, WAY_WAYS)) return -1;

  half = way_plru[set][0];
  if (!way_side_open(allowed, 4 * half, 4)) half = 1 - half;
  pair = 2 * half + way_plru[set][1+half];
  if (!way_side_open(allowed, 2 * pair, 2)) pair = pair ^ 1;
  way = 2 * pair + way_plru[set][3+pair];
  if (!allowed[way]) way = way ^ 1;
  return way;
endfunction

// Tag hash of the tag-write rule: bit i is the XOR of PA[12+i+4k], k = 0 to 10.
function automatic bit [3:0] way_hash(pf_line_t line);
  bit [63:0] pa = 64'(line) << 6;
  bit [3:0] hash = 0;
  for (int i = 0; i < 4; i++) for (int k = 0; k <= 10; k++) hash[i] ^= pa[12+i+4*k];
  return hash;
endfunction

// Virtual address of the load that the core issued with this ROB ID, at or
// before the given cycle.
function automatic lvl_uop fh_load_uop(int tid, bit [`LVL_ROB_W-1:0] rob, longint latest);
  for (int i = ld_issue_log.size() - 1; i >= 0; i--)
  if (ld_issue_log[i].tid == tid && ld_issue_log[i].cycle <= latest && ld_issue_log[i].uop.rob == rob)
    return ld_issue_log[i].uop;
  return null;
endfunction

function automatic bit fh_load_va(int tid, bit [`LVL_ROB_W-1:0] rob, longint latest,
                                  output bit [63:0] va);
  lvl_uop load = fh_load_uop(tid, rob, latest);
  va = load == null ? 0 : load.va;
  return load != null;
endfunction

// Ready and core issues per cycle while the window is open
bit fh_window_on = 0;
bit [1:0] fh_ready[longint];
bit [1:0] fh_core_issue[longint];

function automatic void way_install(way_fill_t fill);
  way_image_t image;
  way_valid[fill.set][fill.way] = 1;
  way_line[fill.set][fill.way] = fill.line;
  way_reserved[fill.set][fill.way] = 0;
  way_touch(fill.set, fill.way);
  if (fh_window_on) begin
    image.valid = way_valid;
    image.line  = way_line;
    way_fills.push_back(fill);
    way_images.push_back(image);
  end
endfunction

function automatic void way_hit(string what, bit [63:0] pa);
  pf_line_t line = pa[`LVL_PA_W-1:6];
  int way = way_find(line);
  if (way < 0)
    tb_error($sformatf("way model: %s of %h hit a line that the model does not hold", what, pa));
  else way_touch(way_set_of(line), way);
endfunction

function automatic void way_request(int id, bit [`LVL_PA_W-1:0] pa);
  way_fill_t fill;
  fill.id = id;
  fill.line = pa[`LVL_PA_W-1:6];
  fill.set = way_set_of(fill.line);
  fill.way = way_find(fill.line);
  fill.upgrade = fill.way >= 0;
  fill.first_beat = -1;
  fill.error = 0;
  if (!fill.upgrade) begin
    fill.way = way_victim(fill.set);
    if (fill.way < 0) begin
      tb_error($sformatf("way model: no victim way in set %0d for line %h", fill.set, pa));
      return;
    end
    way_valid[fill.set][fill.way] = 0;
  end
  way_reserved[fill.set][fill.way] = 1;
  way_open[id] = fill;
endfunction

always @(posedge clk) begin
  if (rst) begin
    way_model_reset();
  end else begin
    if (!way_model_on && s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT) way_model_late = 1;
    if (way_model_on) begin
      bit [63:0] va;

      // tag writes
      while (way_due.size() > 0 && way_due[0].tag_write <= cycle) way_install(way_due.pop_front());

      // load hits and store writes
      for (int p = 0; p < 2; p++) begin
        if (m_ldres_valid[p] && !m_ldres_exc[p]) begin
          if (fh_load_va(m_ldres_tid[p*`LVL_TID_W+:`LVL_TID_W], m_ldres_rob[p*`LVL_ROB_W+:`LVL_ROB_W],
                         cycle, va))
            way_hit("load hit", va);
          else tb_error($sformatf("way model: result on port %0d at %0d for no load the core issued", p, cycle));
        end
        if (m_vis_valid[p]) way_hit("store write", 64'(m_vis_addr[p*`LVL_PA_W+:`LVL_PA_W]));
      end

      // misses and upgrades
      if (m_l2req_valid && !m_l2req_beat &&
          (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM))
        way_request(int'(m_l2req_id), m_l2req_addr);

      // Grant beats
      if (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT) begin
        int id;
        way_fill_t fill;
        id = int'(s_l2rsp_id);
        if (!way_open.exists(id)) tb_error($sformatf("way model: Grant for MSHR %0d, which has no request", id));
        else if (!s_l2rsp_beat) way_open[id].first_beat = cycle;
        else begin
          fill = way_open[id];
          way_open.delete(id);
          fill.last_beat = cycle;
          fill.tag_write = cycle + 2;
          fill.error = s_l2rsp_error;
          if (fill.error) begin
            way_reserved[fill.set][fill.way] = 0;
            if (fill.upgrade) way_valid[fill.set][fill.way] = 0;
          end else way_due.push_back(fill);
        end
      end

      if (s_l2prb_valid) tb_error("way model: a probe arrived, and the model does not follow probes");

      if (fh_window_on) begin
        fh_ready[cycle] = m_ld_ready;
        fh_core_issue[cycle] = s_ld_valid & m_ld_ready;
      end
    end
  end
end

function automatic void way_model_start();
  if (way_model_late) tb_error("way model: started after the first Grant since reset");
  way_model_on = 1;
endfunction

// FILLS MEETING LOADS
// Every pass of thread 1 in a round's window is predicted from the rules on
// fill data, fill tag writes and two loads in one bank, and compared with
// what it did. Counts are kept per round kind: 0 load misses, 1 upgrades.
localparam int FH_BANK0 = 1;  // first Grant beat on banks 0 to 3
localparam int FH_BANK1 = 2;  // second beat on banks 4 to 7
localparam int FH_PIPE1 = 4;  // pipe 0 reads another word of the bank
localparam int FH_TAG = 8;  // tag write of a fill in another set

longint fh_window_start;
int fh_passes[2];
int fh_replays[2];
int fh_wrong[2];
int fh_tag_replays[2][2];  // by kind and pipe, the tag rule alone
int fh_tag_hits[2][2];  // passes issued in W that returned their result
int fh_bank_replays[2][2];  // by kind and beat, the bank rule alone
int fh_pipe1_replays[2];
int fh_ready_low[2];  // cycles with ready low, each taken by an LSU replay
int fh_ready_checked[2];  // W, the beats' issue cycles and the beats' write cycles

function automatic void fh_window_open();
  ld_pass_log.delete();
  way_fills.delete();
  way_images.delete();
  fh_ready.delete();
  fh_core_issue.delete();
  fh_window_start = cycle;
  fh_window_on = 1;
endfunction

function automatic int fh_bank(bit [63:0] pa);
  return int'(pa[5:3]);
endfunction

// The tag-write rule for a load issued in the tag write cycle of a fill.
function automatic bit fh_tag_replay(way_fill_t fill, way_image_t image, bit [63:0] pa);
  pf_line_t line = pa[`LVL_PA_W-1:6];
  int set = way_set_of(line);
  if (set == fill.set) return 0;
  for (int w = 0; w < WAY_WAYS; w++)
  if (w != fill.way && image.valid[set][w] && image.line[set][w] == line) return 0;
  return image.valid[set][fill.way] && way_hash(image.line[set][fill.way]) == way_hash(line);
endfunction

function automatic string fh_reasons(int reasons);
  string text = "";
  if (reasons & FH_BANK0) text = {text, " first-beat bank"};
  if (reasons & FH_BANK1) text = {text, " second-beat bank"};
  if (reasons & FH_PIPE1) text = {text, " pipe-0 bank"};
  if (reasons & FH_TAG) text = {text, " tag write"};
  return reasons == 0 ? " none" : text;
endfunction

function automatic void fh_report(string name, int round, string text);
  if (fh_wrong[0] + fh_wrong[1] <= 12) tb_error($sformatf("%s round %0d: %s", name, round, text));
  else tb_info($sformatf("%s round %0d: %s", name, round, text));
endfunction

function automatic void fh_check_window(string name, int round, int kind);
  int pass_at[longint];
  longint window_end = cycle;
  fh_window_on = 0;

  foreach (ld_pass_log[i]) pass_at[2*ld_pass_log[i].cycle+ld_pass_log[i].pipe] = i;

  // predicted outcome of each pass of thread 1
  foreach (ld_pass_log[i])
  if (ld_pass_log[i].tid == 1) begin
    ld_pass_t pass = ld_pass_log[i];
    bit [63:0] pa;
    int reasons = 0;
    bit at_tag_write = 0;
    bit replayed = pass.outcome == PASS_REPLAY;
    if (!fh_load_va(1, pass.rob, pass.cycle + 1, pa)) begin
      fh_wrong[kind]++;
      fh_report(name, round, $sformatf("no issued load of thread 1 for the pass on pipe %0d at %0d", pass.pipe,
                                       pass.cycle));
      continue;
    end
    if (way_find(pa[`LVL_PA_W-1:6]) < 0) begin
      fh_wrong[kind]++;
      fh_report(name, round, $sformatf("thread 1's line %h is not in the way model", pa));
      continue;
    end

    foreach (way_fills[f])
    if (!way_fills[f].error) begin
      if (pass.cycle == way_fills[f].first_beat + 1 && fh_bank(pa) < 4) reasons |= FH_BANK0;
      if (pass.cycle == way_fills[f].last_beat + 1 && fh_bank(pa) >= 4) reasons |= FH_BANK1;
      if (pass.cycle == way_fills[f].tag_write) begin
        at_tag_write = 1;
        if (fh_tag_replay(way_fills[f], way_images[f], pa)) reasons |= FH_TAG;
      end
    end

    if (pass.pipe == 1 && pass_at.exists(2 * pass.cycle)) begin
      ld_pass_t other = ld_pass_log[pass_at[2*pass.cycle]];
      bit [63:0] other_pa;
      if (!fh_load_va(other.tid, other.rob, other.cycle + 1, other_pa)) begin
        fh_wrong[kind]++;
        fh_report(name, round, $sformatf("no issued load of thread %0d for the pass on pipe 0 at %0d", other.tid,
                                         other.cycle));
        continue;
      end
      if (fh_bank(other_pa) == fh_bank(pa) && other_pa[`LVL_PA_W-1:3] != pa[`LVL_PA_W-1:3])
        reasons |= FH_PIPE1;
    end

    fh_passes[kind]++;
    if (replayed) fh_replays[kind]++;
    if (pass.outcome != PASS_RESULT && pass.outcome != PASS_REPLAY) begin
      fh_wrong[kind]++;
      fh_report(name, round, $sformatf("thread 1's load of %h on pipe %0d at %0d gave neither a result nor a replay at t+4",
                                       pa, pass.pipe, pass.cycle));
    end else if (replayed != (reasons != 0)) begin
      fh_wrong[kind]++;
      fh_report(name, round, $sformatf("thread 1's load of %h (bank %0d) on pipe %0d at %0d: expected %s (rules:%s), seen %s",
                                       pa, fh_bank(pa), pass.pipe, pass.cycle, reasons != 0 ? "replay" : "result",
                                       fh_reasons(reasons), replayed ? "replay" : "result"));
    end else begin
      if (reasons == FH_TAG) fh_tag_replays[kind][pass.pipe]++;
      if (reasons == 0 && at_tag_write) fh_tag_hits[kind][pass.pipe]++;
      if (reasons == FH_BANK0) fh_bank_replays[kind][0]++;
      if (reasons == FH_BANK1) fh_bank_replays[kind][1]++;
      if (reasons == FH_PIPE1) fh_pipe1_replays[kind]++;
    end

    // a replayed load must still commit the reference model's value
    if (replayed) begin
      lvl_uop load = fh_load_uop(1, pass.rob, pass.cycle + 1);
      if (load != null) void'(dir_value(1, load, "replayed load of thread 1"));
    end
  end

  // Ready falls only for the LSU's own replays, which then take the pipe.
  for (longint c = fh_window_start; c < window_end; c++)
  if (fh_ready.exists(c))
    for (int p = 0; p < 2; p++)
    if (!fh_ready[c][p]) begin
      if (pass_at.exists(2 * c + p)) fh_ready_low[kind]++;
      else begin
        fh_wrong[kind]++;
        fh_report(name, round, $sformatf("m_ld_ready[%0d] low at %0d, and no replay of the LSU entered the pipe", p, c));
      end
    end
  foreach (way_fills[f])
  if (!way_fills[f].error) begin
    longint meets[5] = '{way_fills[f].first_beat + 1, way_fills[f].last_beat + 1, way_fills[f].tag_write,
                         way_fills[f].first_beat + 3, way_fills[f].last_beat + 3};
    foreach (meets[m])
    if (!fh_ready.exists(meets[m])) begin
      fh_wrong[kind]++;
      fh_report(name, round, $sformatf("the window closed before cycle %0d of the fill of %h", meets[m],
                                       64'(way_fills[f].line) << 6));
    end else fh_ready_checked[kind]++;
  end
endfunction

function automatic void fh_summary(string name, int kind);
  tb_info($sformatf("%s: %0d passes of thread 1 predicted, %0d replays, %0d wrong; tag-write replays pipe 0 %0d, pipe 1 %0d; tag-write results pipe 0 %0d, pipe 1 %0d; bank replays first beat %0d, second beat %0d; pipe-1 bank replays %0d; ready low %0d times for a replay, checked in %0d fill cycles",
                    name, fh_passes[kind], fh_replays[kind], fh_wrong[kind], fh_tag_replays[kind][0],
                    fh_tag_replays[kind][1], fh_tag_hits[kind][0], fh_tag_hits[kind][1],
                    fh_bank_replays[kind][0], fh_bank_replays[kind][1], fh_pipe1_replays[kind],
                    fh_ready_low[kind], fh_ready_checked[kind]));
  for (int pipe = 0; pipe < 2; pipe++) begin
    dir_require(fh_tag_replays[kind][pipe] > 0, $sformatf("%s: tag-write replay on pipe %0d", name, pipe));
    dir_require(fh_tag_hits[kind][pipe] > 0, $sformatf("%s: result of a load issued in W on pipe %0d", name, pipe));
  end
  dir_require(fh_bank_replays[kind][0] > 0, $sformatf("%s: bank replay for the first Grant beat", name));
  dir_require(fh_bank_replays[kind][1] > 0, $sformatf("%s: bank replay for the second Grant beat", name));
endfunction

// UPGRADE
// Thread 0's next-line prefetch of P is granted shared, and thread 0's store
// to P then needs ownership, so P is upgraded by a GETM while it is
// resident. Only a load pass, an eviction or a probe to I clears the
// prefetched bit, so the first load of P after the upgrade counts as useful.
// Thread 1 keeps both pipes busy with hits on its own lines meanwhile, and
// the store's start and P's latency are swept so that loads of thread 1 on
// either pipe are issued in the tag-write cycle (last Grant beat plus 2).
localparam bit [63:0] PF_UPGRADE_HOT = PF_BASE + 64'h300_0000;  // thread 1's resident lines
localparam int FH_HOT_SET = 32;  // no round's miss uses sets 32 to 39

function automatic bit [63:0] fh_hot_line(int index);
  return PF_UPGRADE_HOT + 64 * (FH_HOT_SET + index);
endfunction

// Thread 1's eight lines, one in each of sets 32 to 39. Thread 0 first puts
// lines of its own there: none in sets 32 and 33, one in 34 and 35, and one
// in every way of sets 36 to 39. A second hit on the first line of sets 36
// and 37 turns their PLRU walk from way 0 to way 4. Thread 1's lines then
// take way 0 in sets 32, 33, 38 and 39 and way 4 in the others. Those of
// sets 36 to 39 evict, and only the touch rules tell which way.
function automatic int fh_fillers(int index);
  return index < 2 ? 0 : index < 4 ? 1 : WAY_WAYS;
endfunction

function automatic bit [63:0] fh_filler(int index, int level);
  return fh_hot_line(index) + 64'h1000 * (level + 1);
endfunction

task automatic fill_hit_setup();
  for (int level = 0; level < WAY_WAYS; level++) begin
    for (int index = 0; index < 8; index++) if (level < fh_fillers(index)) pf_bring(0, fh_filler(index, level));
    dir_quiet(0);
  end
  for (int index = 4; index < 6; index++) pf_bring(0, fh_filler(index, 0));
  dir_quiet(0);
  for (int index = 0; index < 8; index++) pf_bring(1, fh_hot_line(index));
  dir_quiet(1);
endtask

// Passes of thread 1 issued in the tag-write cycle, and those that returned a result
function automatic void fill_hit_met(longint tag_write, ref int passes[2], ref int hits[2]);
  foreach (ld_pass_log[i])
  if (ld_pass_log[i].tid == 1 && ld_pass_log[i].cycle == tag_write) begin
    passes[ld_pass_log[i].pipe]++;
    if (ld_pass_log[i].outcome == PASS_RESULT) hits[ld_pass_log[i].pipe]++;
  end
endfunction

// Two hits of thread 1 per cycle while it has room, until the line's fill has
// been installed for eight cycles. The words sweep all eight banks.
task automatic fill_hit_stream(bit [63:0] pa, bit need_getm);
  int waited = 0;
  while (waited++ < 3000 && (need_getm && pf_count(PF_LOG_GETM, pa) == 0 || !l2_fill_at.exists(line_of(pa)) ||
                             cycle < l2_fill_at[line_of(pa)] + 8)) begin
    if (stream[1].size() < 8)
      for (int k = 0; k < 2; k++) begin
        lvl_uop hit = dir_uop(1, `LVL_OP_LOAD, 8, fh_hot_line((waited + 3 * k) % 8) + 8 * ((3 * waited + 4 * k) % 8));
        hit.ld_delay = 0;
        push(1, hit);
      end
    @(posedge clk);
  end
endtask

task automatic dir_pf_upgrade(bit check_results = 0);
  bit [7:0] bytes[`LVL_MAX_THREADS] = '{8'h82, 8'h80, 8'h80, 8'h80};
  int rounds = 24;
  int met[2] = '{0, 0};  // rounds with a pass issued in the tag-write cycle
  int hit_met[2] = '{0, 0};  // the same, where the pass returned its result
  int met_rounds = 0;
  int replays = 0;
  int counted = 0;
  longint useful_start, useful_end;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  ld_issue_logging = 1;
  if (!check_results) fill_hit_setup();
  dir_quiet(1);
  pf_set_threads(bytes);
  pf_logging(1);
  pf_read(PF_USEFUL, useful_start);

  for (int round = 0; round < rounds; round++) begin
    bit [63:0] x = PF_BASE + 64'h310_0000 + 64'(round) * 64'h1000 + 64'(round % 16) * 128;
    bit [63:0] p = x + 64;
    bit [63:0] word = p + 8 * (round % 8);
    bit [63:0] other = p + 8 * ((round + 3) % 8);
    bit [63:0] value = 64'h5EED_0000_0000 + 64'(round);
    int lead = round % 12;
    longint gets_at, useful0, useful1, useful2, install = -1;
    int passes[2] = '{0, 0};
    int hits[2] = '{0, 0};
    lvl_uop store, reload, neighbour;

    // prefetch of P, granted shared
    pf_log_clear();
    l2_line_latency[line_of(p)] = cfg_l2_latency + round / 12;
    gets_at = cycle;
    void'(pf_load(0, x));
    pf_wait_gets(p, 1, "prefetch GETS of the next line");
    pf_wait_grant(p, gets_at, "the prefetched line");
    dir_quiet(0);
    wait_cycles(10);
    pf_read(PF_USEFUL, useful0);

    // the store's upgrade under a stream of hits on both pipes
    fh_window_open();
    l2_fill_at.delete();
    fork
      fill_hit_stream(p, 1);
      begin
        wait_cycles(8 + lead);
        store = dir_uop(0, `LVL_OP_STORE, 8, word, value);
        push(0, store);
      end
    join
    dir_quiet(0);
    dir_quiet(1);
    if (l2_fill_at.exists(line_of(p))) install = l2_fill_at[line_of(p)];
    if (check_results) fh_check_window("pf_upgrade", round, 1);
    else fh_window_on = 0;
    fill_hit_met(install, passes, hits);
    foreach (ld_pass_log[i]) if (ld_pass_log[i].tid == 1 && ld_pass_log[i].outcome == PASS_REPLAY) replays++;
    for (int pipe = 0; pipe < 2; pipe++) begin
      if (passes[pipe] > 0) met[pipe]++;
      if (hits[pipe] > 0) hit_met[pipe]++;
    end
    if (hits[0] + hits[1] > 0) met_rounds++;
    pf_read(PF_USEFUL, useful1);

    // first loads of P after the upgrade
    reload = pf_load(0, word);
    neighbour = pf_load(0, other);
    dir_quiet(0);
    pf_read(PF_USEFUL, useful2);
    l2_line_latency.delete(line_of(p));

    tb_info($sformatf("pf_upgrade round %0d: store %0d cycles into the stream, tag write at %0d, passes issued then: pipe 0 %0d (%0d results), pipe 1 %0d (%0d results)",
                      round, 8 + lead, install, passes[0], hits[0], passes[1], hits[1]));
    if (pf_count(PF_LOG_GETS, p) != 1)
      tb_error($sformatf("pf_upgrade round %0d: %0d GETS of P", round, pf_count(PF_LOG_GETS, p)));
    if (pf_count(PF_LOG_GETM, p) != 1)
      tb_error($sformatf("pf_upgrade round %0d: %0d GETM of P after a shared Grant", round,
                         pf_count(PF_LOG_GETM, p)));
    if (useful1 != useful0)
      tb_error($sformatf("pf_upgrade round %0d: PERF_PF_USEFUL rose by %0d over the store and the other lines' hits",
                         round, useful1 - useful0));
    if (useful2 - useful1 != 1)
      tb_error($sformatf("pf_upgrade round %0d: PERF_PF_USEFUL rose by %0d at the first loads of the upgraded prefetched line",
                         round, useful2 - useful1));
    if (dir_value(0, reload, "load of the stored word") != value)
      tb_error($sformatf("pf_upgrade round %0d: the stored word reads %h, the store wrote %h", round,
                         dir_value(0, reload, "load of the stored word"), value));
    void'(dir_value(0, neighbour, "load of another word of P"));

    // the testbench's count: a prefetch GETS, no later GETS, and a load after it
    if (pf_count(PF_LOG_GETS, p) == 1 && pf_first_gets(line_of(p)) >= 0 &&
        pf_load_first.exists(line_of(p)) && pf_load_first[line_of(p)] > pf_first_gets(line_of(p)))
      counted++;
  end
  pf_read(PF_USEFUL, useful_end);
  pf_logging(0);
  tb_info($sformatf("pf_upgrade: %0d rounds, %0d with a result of a load issued in the tag-write cycle (pipe 0 in %0d, pipe 1 in %0d); a pass was issued then on pipe 0 in %0d rounds and on pipe 1 in %0d; %0d replays of thread 1's loads",
                    rounds, met_rounds, hit_met[0], hit_met[1], met[0], met[1], replays));
  tb_info($sformatf("pf_upgrade: PERF_PF_USEFUL rose by %0d, the testbench counts %0d", useful_end - useful_start,
                    counted));
  if (useful_end - useful_start != counted)
    tb_error($sformatf("pf_upgrade: PERF_PF_USEFUL rose by %0d, the testbench counts %0d useful prefetches",
                       useful_end - useful_start, counted));
  dir_require(counted > 0, "prefetched line upgraded by a store and loaded afterwards");
  dir_require(met[0] > 0, "load of another line on pipe 0 issued in the upgrade's tag-write cycle");
  dir_require(met[1] > 0, "load of another line on pipe 1 issued in the upgrade's tag-write cycle");
  if (check_results) fh_summary("pf_upgrade", 1);
endtask

// FILLS MEETING HITS
// Thread 0's load misses a cold line while thread 1 keeps both pipes busy
// with hits on its own resident lines. The load's start and the line's
// latency are swept so that thread 1's loads meet the Grant beats and the
// tag write on either pipe. The upgrade rounds follow under the same
// predictions.
task automatic dir_fill_hit_result();
  int rounds = 24;
  dir_need_threads(2);
  way_model_start();
  cfg_keep_retired = 1;
  ld_issue_logging = 1;
  fill_hit_setup();
  for (int index = 0; index < 8; index++)
    tb_info($sformatf("fill_hit_result: thread 1's line %h in set %0d way %0d", fh_hot_line(index),
                      FH_HOT_SET + index, way_find(line_of(fh_hot_line(index)))));
  pf_logging(1);

  for (int round = 0; round < rounds; round++) begin
    bit [63:0] miss = PF_BASE + 64'h320_0000 + 64'(round) * 64'h1000 + 64'(round % 16) * 128;
    int lead = round % 12;
    longint install = -1;
    int passes[2] = '{0, 0};
    int hits[2] = '{0, 0};
    lvl_uop load;

    pf_log_clear();
    fh_window_open();
    l2_fill_at.delete();
    l2_line_latency[line_of(miss)] = cfg_l2_latency + round / 12;
    fork
      fill_hit_stream(miss, 0);
      begin
        wait_cycles(8 + lead);
        load = pf_load(0, miss);
      end
    join
    dir_quiet(0);
    dir_quiet(1);
    l2_line_latency.delete(line_of(miss));
    if (l2_fill_at.exists(line_of(miss))) install = l2_fill_at[line_of(miss)];
    fh_check_window("fill_hit_result", round, 0);
    fill_hit_met(install, passes, hits);
    void'(dir_value(0, load, "load of the missed line"));
    tb_info($sformatf("fill_hit_result round %0d: load %0d cycles into the stream, line in set %0d way %0d, tag write at %0d, passes issued then: pipe 0 %0d (%0d results), pipe 1 %0d (%0d results)",
                      round, 8 + lead, way_set_of(line_of(miss)), way_find(line_of(miss)), install, passes[0],
                      hits[0], passes[1], hits[1]));
  end
  pf_logging(0);
  fh_summary("fill_hit_result load misses", 0);

  dir_pf_upgrade(1);

  // The end-of-test checks probe every line, which the way model does not follow.
  way_model_on = 0;
endtask

// PROBES
// Before the Grant: P was shared and silently dropped, so the L2 still lists
// the L1D as a sharer. The prefetch of P is held, and another core's write
// probes P to I while the GETS is outstanding. The Grant then brings the new
// value, which a later load returns without a second GETS.
// After the Grant: another core writes Q, whose prefetch has been granted,
// k cycles after the Grant, so the probe comes right after GRANT_ACK. The
// line is gone, a later load misses and does not count as useful. A read by
// another core (a probe to S) leaves the prefetched bit, so a later load hits
// and counts.
task automatic dir_pf_probe();
  int early = 0, late = 0;
  cfg_keep_retired = 1;
  pf_logging(1);
  for (int round = 0; round < 6; round++) begin
    bit [63:0] p = PF_BASE + 64'h200_0000 + 64'(round) * 64'h1000 + 64'(round % 8) * 128 + 64;
    bit [63:0] value = 64'hBEEF_0000 + round;
    longint gets_at, useful0, useful1;
    lvl_uop reload;

    pf_set(8'h80);
    cfg_exclusive_pct = 0;
    proto_drop_shared(p);
    pf_set(8'h82);
    pf_log_clear();
    l2_line_hold[line_of(p)] = 1;
    void'(pf_load(0, p - 64));
    pf_wait_gets(p, 1, "prefetch GETS of P");
    gets_at = pf_first_gets(line_of(p)) >= 0 ? pf_first_gets(line_of(p)) : cycle;
    proto_ext_write(p + 8, value);
    if (proto_probed(p) > gets_at && !pf_grant_last.exists(line_of(p))) early++;
    l2_line_hold.delete(line_of(p));
    pf_wait_grant(p, gets_at, "P");
    dir_quiet(0);
    wait_cycles(10);
    pf_read(PF_USEFUL, useful0);
    reload = pf_load(0, p + 8);
    dir_quiet(0);
    pf_read(PF_USEFUL, useful1);
    if (dir_value(0, reload, "load of P") != value)
      tb_error($sformatf("pf_probe round %0d: P reads %h after the probe, the other core wrote %h", round,
                         dir_value(0, reload, "load of P"), value));
    if (pf_count(PF_LOG_GETS, p) != 1)
      tb_error($sformatf("pf_probe round %0d: %0d GETS of P", round, pf_count(PF_LOG_GETS, p)));
    if (useful1 - useful0 != 1)
      tb_error($sformatf("pf_probe round %0d: PERF_PF_USEFUL rose by %0d at the first load of P", round,
                         useful1 - useful0));
  end
  for (int round = 0; round < 16; round++) begin
    bit to_shared = round >= 12;
    bit [63:0] q = PF_BASE + 64'h210_0000 + 64'(round) * 64'h1000 + 64'(round % 8) * 128 + 64;
    bit [63:0] value = 64'hCAFE_0000 + round;
    longint gets_at, granted, useful0, useful1;
    lvl_uop reload;

    cfg_exclusive_pct = 100;
    pf_log_clear();
    gets_at = cycle;
    void'(pf_load(0, q - 64));
    pf_wait_gets(q, 1, "prefetch GETS of Q");
    pf_wait_grant(q, gets_at, "Q");
    granted = cycle;
    wait_cycles(round % 8);
    if (to_shared) begin
      ext_req_t request;
      request.line = line_of(q);
      request.read = 1;
      request.mask = 0;
      request.data = 0;
      ext_reqs.push_back(request);
      dir_ext_wait();
    end else begin
      proto_ext_write(q + 8, value);
    end
    dir_quiet(0);
    wait_cycles(10);
    if (proto_probed(q) > granted) late++;
    pf_read(PF_USEFUL, useful0);
    reload = pf_load(0, q + 8);
    dir_quiet(0);
    pf_read(PF_USEFUL, useful1);
    if (!to_shared && dir_value(0, reload, "load of Q") != value)
      tb_error($sformatf("pf_probe round %0d: Q reads %h, the other core wrote %h", round,
                         dir_value(0, reload, "load of Q"), value));
    if (pf_count(PF_LOG_GETS, q) != (to_shared ? 1 : 2))
      tb_error($sformatf("pf_probe round %0d: %0d GETS of Q after a probe to %s", round,
                         pf_count(PF_LOG_GETS, q), to_shared ? "S" : "I"));
    if (useful1 - useful0 != (to_shared ? 1 : 0))
      tb_error($sformatf("pf_probe round %0d: PERF_PF_USEFUL rose by %0d at the load after a probe to %s",
                         round, useful1 - useful0, to_shared ? "S" : "I"));
  end
  pf_logging(0);
  dir_require(early > 0, "probe to I of a line whose prefetch GETS is outstanding");
  dir_require(late > 0, "probe of a prefetched line after its Grant");
endtask

// GRANT ERRORS
// A prefetch whose Grant carries an error and that no load joined installs
// nothing and reports nothing, so a later load of the line misses again and
// returns its value. A load that joined it takes the access fault.
task automatic dir_pf_grant_err();
  bit [63:0] value;
  int faults = 0;
  cfg_keep_retired = 1;
  pf_set(8'h82);
  pf_logging(1);
  for (int round = 0; round < 8; round++) begin
    bit joined = round % 2;
    bit [63:0] x = PF_BASE + 64'h300_0000 + 64'(round) * 64'h1000 + 64'(round % 16) * 128;
    bit [63:0] p = x + 64;
    longint gets_at;
    lvl_uop trigger, access, reload;

    pf_log_clear();
    l2_grant_error[line_of(p)] = 1;
    if (joined) l2_line_hold[line_of(p)] = 1;
    gets_at = cycle;
    trigger = pf_load(0, x);
    pf_wait_gets(p, 1, "prefetch GETS of P");
    if (joined) begin
      access = dir_uop(0, `LVL_OP_LOAD, 8, p + 16);
      push(0, access);
      wait_cycles(30);
      l2_line_hold.delete(line_of(p));
      dir_wait_result(access, "load that joined the prefetch");
      if (!access.res_exc || access.res_cause != `LVL_EXC_LD_ACCESS || access.res_tval != access.va)
        tb_error($sformatf("pf_grant_err round %0d: joined load got exc %0d cause %0d tval %h, expected an access fault at %h",
                           round, access.res_exc, access.res_cause, access.res_tval, access.va));
      else faults++;
    end
    pf_wait_grant(p, gets_at, "P");
    dir_quiet(0);
    wait_cycles(20);
    l2_grant_error.delete(line_of(p));
    if (trigger.res_exc) tb_error($sformatf("pf_grant_err round %0d: the trigger load faulted", round));
    if (m_st_error != 0) tb_error($sformatf("pf_grant_err round %0d: sticky store error set", round));
    reload = pf_load(0, p + 24);
    dir_quiet(0);
    if (reload.res_exc)
      tb_error($sformatf("pf_grant_err round %0d: load after the failed prefetch faulted", round));
    if (pf_count(PF_LOG_GETS, p) != 2)
      tb_error($sformatf("pf_grant_err round %0d: %0d GETS of P, the failed Grant installs nothing",
                         round, pf_count(PF_LOG_GETS, p)));
  end
  csr_read_reg(8'h40, value);
  if (value != 0) tb_error($sformatf("pf_grant_err: ST_ERROR reads %h", value));
  pf_logging(0);
  dir_require(faults == 4, $sformatf("access fault of a load that joined a failed prefetch (%0d of 4)",
                                     faults));
endtask

// VICTIMS
// Set S holds eight clean lines of thread 0. Thread 1's loads miss on line
// S - 1 of fresh pages, and each one's next-line prefetch goes to set S.
// Round kinds: an LR reservation on one line of S whose SC is held back until
// the prefetches are done and must then succeed; an AMO, and a store drain, on
// a line of S while the prefetches arrive; a demand miss of S held at the L2,
// so a way of S is reserved for its fill. The reference model checks every
// value.
localparam int PF_SET = 40;

int pf_trigger_page = 0;

task automatic pf_victim_triggers(int count, int spacing);
  for (int k = 0; k < count; k++) begin
    void'(pf_load(1, PF_BASE + 64'h400_0000 + 64'(pf_trigger_page++) * 64'h1000 + 64'(PF_SET - 1) * 64));
    wait_cycles(spacing);
  end
endtask

function automatic int pf_set_gets(longint from, longint to);
  int count = 0;
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETS && l2_get_log[i].cycle >= from && l2_get_log[i].cycle <= to &&
      l2_get_log[i].line[5:0] == PF_SET)
    count++;
  return count;
endfunction

task automatic dir_pf_victim();
  bit [7:0] bytes[`LVL_MAX_THREADS] = '{8'h80, 8'h82, 8'h80, 8'h80};
  int lr_rounds = 0, in_window = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 100;
  pf_logging(1);
  for (int round = 0; round < 16; round++) begin
    int kind = round % 4;
    bit [63:0] page0 = PF_BASE + 64'h500_0000 + 64'(round) * 64'h10_0000;
    bit [63:0] line[8];
    longint from;
    lvl_uop lr, sc, atomic, miss;

    pf_set(8'h80);
    for (int w = 0; w < 8; w++) begin
      line[w] = page0 + 64'(w) * 64'h1000 + 64'(PF_SET) * 64;
      pf_bring(0, line[w]);
    end
    dir_quiet(0);
    pf_log_clear();
    pf_set_threads(bytes);
    from = cycle;
    case (kind)
      0: begin
        lr = dir_uop(0, `LVL_OP_LR, 8, line[0]);
        sc = dir_uop(0, `LVL_OP_SC, 8, line[0], 64'h5C00 + round);
        sc.sta_hold = 1;
        sc.std_hold = 1;
        push(0, lr);
        push(0, sc);
        dir_wait_result(lr, "LR");
        pf_victim_triggers(16, 8);
        dir_quiet(1);
        wait_cycles(50);
        sc.sta_hold = 0;
        sc.std_hold = 0;
        dir_quiet(0);
        if (!sc.res_valid || sc.res_exc || sc.res_data != 0)
          tb_error($sformatf("pf_victim round %0d: SC after prefetches into the set of its LR returned %h exc %0d",
                             round, sc.res_data, sc.res_exc));
        else lr_rounds++;
      end
      1: begin
        // the AMO follows the trigger by 0 to 15 cycles over the rounds
        for (int k = 0; k < 8; k++) begin
          atomic = dir_amo(0, `LVL_AMO_ADD, 8, line[k] + 8, 64'(round + 1));
          pf_victim_triggers(1, 2 * k + round / 4 % 2);
          push(0, atomic);
          dir_wait_result(atomic, "AMO");
          if (pf_set_gets(atomic.start_cycle, atomic.res_cycle) > 0) in_window++;
          dir_quiet(1);
        end
      end
      2: begin
        for (int k = 0; k < 8; k++) begin
          push(0, dir_uop(0, `LVL_OP_STORE, 8, line[k] + 16, rnd64()));
          pf_victim_triggers(2, k % 4);
        end
      end
      default: begin
        bit [63:0] fresh = page0 + 64'h8000 + 64'(PF_SET) * 64;
        l2_line_hold[line_of(fresh)] = 1;
        miss = pf_load(0, fresh);
        pf_wait_gets(fresh, 1, "GETS of the held demand miss");
        pf_victim_triggers(12, 6);
        dir_quiet(1);
        l2_line_hold.delete(line_of(fresh));
      end
    endcase
    dir_quiet(1);
    dir_quiet(0);
    // everything of the set read again, under the reference model
    for (int w = 0; w < 8; w++) void'(pf_load(0, line[w] + 8 * (w % 8)));
    dir_quiet(0);
    tb_info($sformatf("pf_victim round %0d kind %0d: %0d prefetch GETS into the set", round, kind,
                      pf_set_gets(from, cycle)));
  end
  pf_set(8'h80);
  pf_logging(0);
  dir_require(lr_rounds == 4, "SC success after prefetches into the set of its LR");
  dir_require(in_window > 0, "prefetch into the set of a running AMO");
endtask

// RESET
// Threads stream loads with every prefetcher on while other traffic runs, and
// reset comes once prefetch GETS have left, so prefetches are queued and in
// flight. A register read and the pending micro-ops are presented during reset
// and must be taken in the first cycle after it, PF_CTRL and the two counters
// read their reset values, and traffic with the prefetchers on resumes.
task automatic dir_pf_reset();
  bit [63:0] value;
  longint gets;
  default_regions();
  ext_from_regions(64);
  cfg_ext_per_mille = 10;
  for (int round = 0; round < 3; round++) begin
    int waited = 0;
    pf_set(8'h83);
    fork
      feed_random(300);
    join_none
    for (int t = 0; t < threads_used; t++)
    for (int k = 0; k < 64; k++) begin
      lvl_uop u = make_uop(t, `LVL_OP_LOAD, 8,
                           PF_BASE + 64'h600_0000 + 64'(round * 4 + t) * 64'h1_0000 + 64'(k) * 16);
      u.pch = 8'h71;
      push(t, u);
    end
    do begin
      pf_read(PF_GETS, gets);
      waited++;
    end while (gets < 4 && waited < 2000);
    if (gets < 4) tb_error($sformatf("pf_reset round %0d: only %0d prefetch GETS before the reset", round, gets));
    reset_until = cycle + 3 + rnd(3);
    do @(negedge clk); while (!rst);
    disable fork;
    for (int t = 0; t < threads_used; t++) for (int k = 0; k < 4; k++) gen_random(t);
    csr_write = 0;
    csr_addr = PF_CTRL;
    csr_go = 1;
    do @(negedge clk); while (rst);
    if (m_disp_ready != {T{1'b1}} || m_ld_ready != 2'b11 || !m_sta_ready || !m_std_ready || !m_csr_ready)
      tb_error($sformatf("pf_reset: first cycle after reset: readies disp %b ld %b sta %b std %b csr %b",
                         m_disp_ready, m_ld_ready, m_sta_ready, m_std_ready, m_csr_ready));
    @(posedge clk);
    if (!m_csr_ready) tb_error("pf_reset: register read not taken in the first cycle after reset");
    @(negedge clk);
    csr_go = 0;
    @(posedge clk);
    value = m_csr_rdata;
    if (!m_csr_rvalid || value != pf_ctrl_reset())
      tb_error($sformatf("pf_reset: PF_CTRL read in the first cycle after reset: valid %b data %h, expected %h",
                         m_csr_rvalid, value, pf_ctrl_reset()));
    pf_read(PF_USEFUL, gets);
    if (gets != 0) tb_error($sformatf("pf_reset: PERF_PF_USEFUL reads %0d after reset", gets));
    csr_read_reg(PF_GETS, value);
    if (value != 0)
      tb_error($sformatf("pf_reset: PERF_PF_GETS reads %0d with the prefetchers off since reset", value));
    wait_idle(8000, "traffic after the reset");
  end
  pf_set(8'h83);
  feed_random(400);
  for (int t = 0; t < threads_used; t++)
  for (int k = 0; k < 64; k++) begin
    lvl_uop u = make_uop(t, `LVL_OP_LOAD, 8, PF_BASE + 64'h680_0000 + 64'(t) * 64'h1_0000 + 64'(k) * 16);
    u.pch = 8'h71;
    push(t, u);
  end
  wait_idle(8000, "traffic after the last reset");
  pf_read(PF_GETS, gets);
  if (gets == 0) tb_error("pf_reset: no prefetch GETS after the last reset");
endtask

// STREAM
// One thread loads 8 bytes at a time through a buffer mapped with 2 MiB (or
// 4 KiB) pages, with at most eight loads in flight. A line is covered when its
// GETS left before the first load of the line was issued, or it needed none.
localparam bit [63:0] PF_STREAM_PA = 64'h9200_0000;  // 2 MiB aligned, 16 MiB

task automatic pf_stream_map(bit [63:0] va, bit [63:0] pa, int kib, bit small_pages);
  if (!small_pages) begin
    for (int k = 0; k < (kib + 2047) / 2048; k++)
    pt_map(ctx_root[0], ctx_mode[0], va + 64'(k) * 64'h20_0000, pa + 64'(k) * 64'h20_0000, 1, 8'hcf);
  end else begin
    // neighbouring pages swapped, so a target past a page edge cannot reach the right line
    for (int k = 0; k < kib / 4; k++)
    pt_map(ctx_root[0], ctx_mode[0], va + 64'(k) * 64'h1000, pa + 64'(k ^ 1) * 64'h1000, 0, 8'hcf);
  end
endtask

task automatic pf_stream_run(string name, bit [63:0] va, int kib, int stride, bit [7:0] thread_byte,
                             output real rate, output real covered);
  longint span = longint'(kib) * 1024;
  longint step = stride;  // signed, so a negative stride is not zero-extended below
  longint count = span / (step < 0 ? -step : step);
  longint loads0, start, lines = 0, hits = 0;
  longint gets_first[pf_line_t];
  bit [63:0] first = step > 0 ? va : va + 64'(span + step);
  pf_set(thread_byte);
  pf_log_clear();
  pf_logging(1);
  loads0 = stat_loads_committed[0];
  start = cycle;
  fork
    begin
      for (longint i = 0; i < count; i++) begin
        longint offset = i * step;
        lvl_uop u = dir_uop(0, `LVL_OP_LOAD, 8, first + 64'(offset));
        u.pch = 8'h2a;
        while (stream[0].size() >= 32) @(posedge clk);
        push(0, u);
      end
    end
  join
  wait_idle(20000, name);
  rate = real'(stat_loads_committed[0] - loads0) / real'(cycle - start);
  foreach (l2_get_log[i])
  if (l2_get_log[i].op == `LVL_L2REQ_GETS && !gets_first.exists(l2_get_log[i].line))
    gets_first[l2_get_log[i].line] = l2_get_log[i].cycle;
  foreach (pf_load_first[vline]) begin
    bit exc;
    bit [`LVL_EXC_W-1:0] cause;
    bit [`LVL_PA_W-1:0] pa;
    pf_line_t line;
    translate(0, {8'b0, vline, 6'b0}, 0, exc, cause, pa);
    line = pa[`LVL_PA_W-1:6];
    lines++;
    if (!gets_first.exists(line) || gets_first[line] < pf_load_first[vline]) hits++;
  end
  covered = lines > 0 ? real'(hits) / real'(lines) : 0.0;
  pf_logging(0);
  tb_info($sformatf("MEASURE %s prefetch %s: %0.3f loads per cycle, %0d loads, %0d lines, %0.1f%% covered",
                    name, thread_byte[0] ? "on" : "off", rate, count, lines, 100.0 * covered));
endtask

task automatic tgt_pf_stream();
  int stride = 8;
  int kib = 1024;
  int off_kib = 64;
  bit small_pages = 0;
  string name = test_name;
  real rate_off, covered_off, rate_on, covered_on;
  void'($value$plusargs("pf_stride=%d", stride));
  void'($value$plusargs("pf_kib=%d", kib));
  void'($value$plusargs("pf_off_kib=%d", off_kib));
  if ($test$plusargs("pf_pages_4k")) small_pages = 1;
  pf_stream_map(PF_STREAM_VA, PF_STREAM_PA, off_kib, small_pages);
  pf_stream_map(PF_STREAM_VA + 64'h100_0000, PF_STREAM_PA + 64'h80_0000, kib, small_pages);
  pf_stream_run(name, PF_STREAM_VA, off_kib, stride, 8'h80, rate_off, covered_off);
  pf_stream_run(name, PF_STREAM_VA + 64'h100_0000, kib, stride, 8'h81, rate_on, covered_on);
  if (name == "tgt_pf_stream") begin
    target("tgt_pf_stream_loads", rate_on, 1.0);
    target("tgt_pf_stream_covered", covered_on, 0.9);
  end
endtask

// SELECTOR
task automatic pf_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_pf_dirty_victim": dir_pf_dirty_victim();
    "dir_pf_reserve": dir_pf_reserve();
    "dir_pf_join": dir_pf_join();
    "dir_pf_upgrade": dir_pf_upgrade();
    "dir_fill_hit_result": dir_fill_hit_result();
    "dir_pf_probe": dir_pf_probe();
    "dir_pf_grant_err": dir_pf_grant_err();
    "dir_pf_victim": dir_pf_victim();
    "dir_pf_reset": dir_pf_reset();
    default: tgt_pf_stream();
  endcase
  cfg_keep_retired = 0;
endtask
