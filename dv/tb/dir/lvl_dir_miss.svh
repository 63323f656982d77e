// Directed tests of miss handling, the L1D and the atomics unit, included inside module tb.

// ADDRESS MAP
localparam bit [63:0] PROTO_BASE = 64'h8840_0000;  // 4 MiB used by no other test
localparam bit [63:0] SET_STRIDE = 64'h1000;  // lines this far apart share a set

// MESSAGE MONITOR
// Cycle of the last request-channel message and probe seen per line and kind.
longint proto_req_at[int][bit [`LVL_LINE_W-1:0]];
longint proto_probe_at[bit [`LVL_LINE_W-1:0]];
longint proto_put_ack_at[int];
int proto_probe_ack_data = 0;
bit [63:0] proto_write_on_putm[bit [`LVL_LINE_W-1:0]];  // another core writes word 1 at the PutM
longint proto_vis_at[int][bit [`LVL_LINE_W-1:0]];  // last store visibility per thread and line

always @(posedge clk) begin
  if (!rst && m_l2req_valid && !m_l2req_beat) begin
    proto_req_at[m_l2req_op][m_l2req_addr[`LVL_PA_W-1:6]] = cycle;
    if (m_l2req_op == `LVL_L2REQ_PROBE_ACK_DATA) proto_probe_ack_data++;
    if (m_l2req_op == `LVL_L2REQ_PUTM && proto_write_on_putm.exists(m_l2req_addr[`LVL_PA_W-1:6])) begin
      dir_ext_write({m_l2req_addr[`LVL_PA_W-1:6], 6'd8}, 8,
                    proto_write_on_putm[m_l2req_addr[`LVL_PA_W-1:6]]);
      proto_write_on_putm.delete(m_l2req_addr[`LVL_PA_W-1:6]);
    end
  end
  if (!rst && s_l2prb_valid) proto_probe_at[s_l2prb_addr[`LVL_PA_W-1:6]] = cycle;
  for (int slot = 0; slot < 2; slot++)
  if (!rst && m_vis_valid[slot])
    proto_vis_at[m_vis_tid[slot*`LVL_TID_W+:`LVL_TID_W]][m_vis_addr[slot*`LVL_PA_W+6+:`LVL_LINE_W]] = cycle;
  if (!rst && s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_PUT_ACK) proto_put_ack_at[s_l2rsp_id] = cycle;
end

function automatic bit [`LVL_LINE_W-1:0] line_of(bit [63:0] pa);
  return pa[`LVL_PA_W-1:6];
endfunction

function automatic longint proto_seen(int op, bit [63:0] pa);
  if (!proto_req_at.exists(op) || !proto_req_at[op].exists(line_of(pa))) return -1;
  return proto_req_at[op][line_of(pa)];
endfunction

function automatic longint proto_probed(bit [63:0] pa);
  return proto_probe_at.exists(line_of(pa)) ? proto_probe_at[line_of(pa)] : -1;
endfunction

// Wait until a message of this kind for the line is sent after the given cycle.
task automatic proto_wait_req(int op, bit [63:0] pa, longint after, string what,
                              int timeout = 5000);
  int waited = 0;
  while (proto_seen(op, pa) <= after) begin
    @(posedge clk);
    #1;
    if (++waited > timeout) begin
      tb_error($sformatf("proto: no %s after %0d cycles", what, timeout));
      return;
    end
  end
endtask

function automatic bit [63:0] proto_word(bit [63:0] pa);
  bit [63:0] value;
  for (int b = 0; b < 8; b++) value[8*b+:8] = mem_byte(pa + b);
  return value;
endfunction

// Another core writes a word and the L2 finishes serving it.
task automatic proto_ext_write(bit [63:0] pa, bit [63:0] value, int timeout = 5000);
  int done0 = ext_done;
  int waited = 0;
  dir_ext_write(pa, 8, value);
  while (ext_done == done0) begin
    @(posedge clk);
    if (++waited > timeout) begin
      tb_error($sformatf("proto: write of %h by another core not served", pa));
      return;
    end
  end
endtask

task automatic proto_load(int tid, bit [63:0] va, output lvl_uop u);
  /*verilator no_inline_task*/
  u = dir_uop(tid, `LVL_OP_LOAD, 8, va);
  push(tid, u);
endtask

// PROBE MEETS GETM
// A is S. A store to A sends GetM A, which the L2 holds unserved, and another
// core writes A, so the probe meets the outstanding GetM with the S copy in
// place. An older load of Y waits unserved and a younger load has read the S
// copy. Once the probe is answered the other core writes Y, so Y returns the
// new value and the probe's snoop event must have squashed the younger load.
// The Grant carries the other core's value and the store lands in it.
task automatic lvl_dir_probe_meets_getm();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'(round) * 64'h40;
    bit [63:0] y = PROTO_BASE + 64'h10_0000 + 64'(round) * 64'h40;
    bit [63:0] store_value = 64'h5100_0000 + round;
    bit [63:0] other_value = 64'h5200_0000 + round;
    bit [63:0] new_y = 64'h5300_0000 + round;
    longint start;
    lvl_uop first, older, younger, reload, reload8;

    proto_load(0, a, first);
    dir_quiet(0);
    l2_line_hold[line_of(a)] = 1;
    l2_line_hold[line_of(y)] = 1;
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, store_value));
    proto_load(0, y, older);
    proto_load(0, a + 8, younger);
    proto_wait_req(`LVL_L2REQ_GETM, a, start, "GetM A");
    dir_wait_result(younger, "younger load of A");
    proto_ext_write(a + 8, other_value);
    if (proto_seen(`LVL_L2REQ_PROBE_ACK, a) > start && !older.res_valid && younger.res_valid &&
        younger.res_cycle < proto_probed(a))
      reached++;
    tb_info($sformatf("probe_meets_getm round %0d: GetM at %0d, probe at %0d, answer at %0d, older load %s",
                      round, proto_seen(`LVL_L2REQ_GETM, a), proto_probed(a),
                      proto_seen(`LVL_L2REQ_PROBE_ACK, a), older.res_valid ? "done" : "pending"));
    proto_ext_write(y, new_y);
    l2_line_hold.delete(line_of(y));
    l2_line_hold.delete(line_of(a));
    dir_quiet(0);

    proto_load(0, a, reload);
    proto_load(0, a + 8, reload8);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A") != store_value)
      tb_error($sformatf("probe_meets_getm round %0d: store lost, A holds %h", round,
                         dir_value(0, reload, "reload of A")));
    if (dir_value(0, reload8, "reload of A+8") != other_value)
      tb_error($sformatf("probe_meets_getm round %0d: Grant did not bring the other core's value",
                         round));
    if (dir_value(0, older, "load of Y") != new_y)
      tb_error($sformatf("probe_meets_getm round %0d: Y reads %h, the L2 model held it for the value %h", round,
                         dir_value(0, older, "load of Y"), new_y));
    else if (dir_value(0, younger, "younger load") != other_value)
      tb_error($sformatf("probe_meets_getm round %0d: the younger load kept A+8 %h from the S copy, behind the new Y",
                         round, dir_value(0, younger, "younger load")));
  end
  dir_require(reached > 0, "probe to I while GetM A is outstanding and A is S");
endtask

// Load A in S, then evict it silently with loads of other lines of its set,
// so the L2 still records the L1D as a sharer.
task automatic proto_drop_shared(bit [63:0] a);
  lvl_uop first;
  proto_load(0, a, first);
  dir_quiet(0);
  for (int k = 1; k <= 16; k++) push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 64'(k) * SET_STRIDE));
  dir_quiet(0);
endtask

// PROBE MEETS GETS
// A was S and is gone. A load of A sends GetS A, which the L2 holds, and
// another core writes A. The probe finds the line in I with the GetS
// outstanding, is answered without data, and the Grant brings the new value.
task automatic lvl_dir_probe_meets_gets();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h08_0000 + 64'(round) * 64'h40;
    longint start;
    lvl_uop load;

    proto_drop_shared(a);
    l2_line_hold[line_of(a)] = 1;
    start = cycle;
    proto_load(0, a, load);
    proto_wait_req(`LVL_L2REQ_GETS, a, start, "GetS A");
    proto_ext_write(a, 64'hB100_0000 + round);
    if (proto_seen(`LVL_L2REQ_PROBE_ACK, a) > start && !load.res_valid) reached++;
    l2_line_hold.delete(line_of(a));
    dir_quiet(0);
    if (dir_value(0, load, "load of A") != 64'hB100_0000 + round)
      tb_error($sformatf("probe_meets_gets round %0d: load returned %h, not the value written after the probe",
                         round, dir_value(0, load, "load of A")));
  end
  dir_require(reached > 0, "probe to I while GetS A is outstanding");
endtask

// GETM FROM A DROPPED SHARER
// A was S and is gone, and the L2 still records the L1D as a sharer. A store
// to A sends GetM, whose Grant must carry the whole line.
task automatic lvl_dir_getm_without_data();
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h09_0000 + 64'(round) * 64'h40;
    bit [63:0] other = proto_word(a + 32);
    longint start;
    lvl_uop reload, reload_other;

    proto_drop_shared(a);
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, 64'hB200_0000 + round));
    dir_quiet(0);
    if (proto_seen(`LVL_L2REQ_GETM, a) <= start)
      tb_error($sformatf("getm_without_data round %0d: no GetM for the store", round));
    proto_load(0, a, reload);
    proto_load(0, a + 32, reload_other);
    dir_quiet(0);
    if (dir_value(0, reload, "reload") != 64'hB200_0000 + round)
      tb_error($sformatf("getm_without_data round %0d: store lost", round));
    if (dir_value(0, reload_other, "reload of the rest") != other)
      tb_error($sformatf("getm_without_data round %0d: the rest of the line reads %h, the L2 held %h", round,
                         dir_value(0, reload_other, "reload of the rest"), other));
  end
endtask

// MISS ON A LINE IN THE WRITEBACK BUFFER
// A is M. Loads of other lines of its set evict it, and PutAck is late. A
// load of A must send no GetS before PutAck and must return the stored value.
task automatic lvl_dir_miss_on_writeback();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_put_ack_delay = 300;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h0A_0000 + 64'(round) * 64'h40;
    longint start, putm_at, gets_at, put_ack, asked;
    int filler = 1;
    lvl_uop reload;

    dir_init(0, a, 64'hB300_0000 + round);
    start = cycle;
    while (proto_seen(`LVL_L2REQ_PUTM, a) <= start && filler < 40) begin
      push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 64'(filler) * SET_STRIDE));
      filler++;
      for (int k = 0; k < 120 && proto_seen(`LVL_L2REQ_PUTM, a) <= start; k++) @(posedge clk);
    end
    putm_at = proto_seen(`LVL_L2REQ_PUTM, a);
    if (putm_at <= start) begin
      tb_error($sformatf("miss_on_writeback round %0d: A was never written back", round));
      continue;
    end
    asked = cycle;
    proto_load(0, a, reload);
    dir_quiet(0);
    gets_at = proto_seen(`LVL_L2REQ_GETS, a);
    put_ack = -1;
    foreach (proto_put_ack_at[id]) if (proto_put_ack_at[id] > putm_at) put_ack = proto_put_ack_at[id];
    if (gets_at > putm_at && put_ack > 0) begin
      if (gets_at < put_ack)
        tb_error($sformatf("miss_on_writeback round %0d: GetS A at %0d before PutAck A at %0d", round,
                           gets_at, put_ack));
      else if (asked < put_ack) reached++;
    end
    if (dir_value(0, reload, "reload of A") != 64'hB300_0000 + round)
      tb_error($sformatf("miss_on_writeback round %0d: reload returned %h", round,
                         dir_value(0, reload, "reload of A")));
  end
  dir_require(reached > 0, "load of A while A waits in the writeback buffer");
endtask

// PROBE ON A WRITEBACK ENTRY BEFORE ITS PUTM
// Eight dirty lines fill a set. The L2 keeps request credits back, so the
// L1D holds one. A store to a ninth line of the set spends it on GetM, and its
// dirty victim waits in the writeback buffer with its PutM not started. Then
// every line of the set is probed. All eight answers carry data, one of them
// from the writeback entry, and no PutM is ever sent.
task automatic lvl_dir_probe_unsent_putm();
  int reached = 0;
  cfg_keep_retired = 1;
  for (int round = 0; round < 2; round++) begin
    bit [63:0] base = PROTO_BASE + 64'h20_0000 + 64'(round) * 64'h40;
    bit [63:0] b = base + 8 * SET_STRIDE;
    longint putm0, start;
    int with_data0;
    lvl_uop reload[8];

    for (int k = 0; k < 8; k++)
    push(0, dir_uop(0, `LVL_OP_STORE, 8, base + 64'(k) * SET_STRIDE, 64'h6100_0000 + 16 * round + k));
    dir_quiet(0);
    while (!l2_credits_home) @(posedge clk);
    repeat (4) @(posedge clk);
    l2_req_credit_hold = 1;
    putm0 = stat_putm;
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, b, 64'h6200_0000 + round));
    proto_wait_req(`LVL_L2REQ_GETM, b, start, "GetM B");
    dir_quiet(0);

    with_data0 = proto_probe_ack_data;
    for (int k = 0; k < 8; k++) begin
      proto_ext_write(base + 64'(k) * SET_STRIDE + 16, 64'h6300_0000 + 16 * round + k);
    end
    if (proto_probe_ack_data - with_data0 == 8 && stat_putm == putm0) reached++;
    else
      tb_info($sformatf("probe_unsent_putm round %0d: %0d probe answers with data, %0d PutM", round,
                        proto_probe_ack_data - with_data0, stat_putm - putm0));
    l2_req_credit_hold = 0;
    repeat (200) @(posedge clk);
    if (stat_putm != putm0)
      tb_error($sformatf("probe_unsent_putm round %0d: a PutM was sent after the probe took the line",
                         round));

    for (int k = 0; k < 8; k++) proto_load(0, base + 64'(k) * SET_STRIDE + 16, reload[k]);
    dir_quiet(0);
    for (int k = 0; k < 8; k++)
    if (dir_value(0, reload[k], "reload") != 64'h6300_0000 + 16 * round + k)
      tb_error($sformatf("probe_unsent_putm round %0d line %0d: reload returned %h", round, k,
                         dir_value(0, reload[k], "reload")));
  end
  dir_require(reached > 0, "probe of a writeback entry whose PutM has not started");
  race_putm_sweeps("probe_unsent_putm");
endtask

// PROBE MEETS AN UNSENT GET
// Needs a build with one REQ credit. The L2 model keeps that credit back once
// a GetS of another line has spent it, so a store to A, which is S, waits with
// its GetM ready to send, and in odd rounds a load of A, which was S and has
// been dropped, waits with its GetS. Another core then writes A, so the probe
// meets the MSHR before its request has left. The answer carries no data and
// the MSHR keeps waiting. Once the credit is back, the request leaves and its
// Grant brings the other core's value, under the store's bytes in even rounds.
task automatic lvl_dir_probe_unsent_get();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 8; round++) begin
    bit is_load = round % 2;
    bit [63:0] a = PROTO_BASE + 64'h10_0000 + 64'(round) * 64'h40;
    bit [63:0] b = PROTO_BASE + 64'h13_0800 + 64'(round) * 64'h40;  // outside A's set
    bit [63:0] store_value = 64'hC500_0000 + round;
    bit [63:0] other_value = 64'hC600_0000 + round;
    int op = is_load ? `LVL_L2REQ_GETS : `LVL_L2REQ_GETM;
    longint start, asked, probe_at, answer_at, request_at;
    int waited = 0;
    lvl_uop first, spend, access, reload, reload8;

    if (is_load) proto_drop_shared(a);
    else begin
      proto_load(0, a, first);
      dir_quiet(0);
    end
    while (!l2_credits_home && waited++ < 2000) @(posedge clk);
    repeat (4) @(posedge clk);

    // GetS B spends the only REQ credit, which the L2 model then keeps
    start = cycle;
    l2_req_credit_hold = 1;
    proto_load(0, b, spend);
    proto_wait_req(`LVL_L2REQ_GETS, b, start, "GetS B");
    dir_wait_result(spend, "load of B");

    asked = cycle;
    if (is_load) proto_load(0, a, access);
    else push(0, dir_uop(0, `LVL_OP_STORE, 8, a, store_value));
    repeat (60) @(posedge clk);
    dir_ext_write(a + 8, 8, other_value);
    while (proto_seen(`LVL_L2REQ_PROBE_ACK, a) <= asked && waited++ < 3000) @(posedge clk);
    probe_at = proto_probed(a);
    answer_at = proto_seen(`LVL_L2REQ_PROBE_ACK, a);
    if (probe_at >= asked + 60 && answer_at > probe_at && proto_seen(op, a) <= asked &&
        proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) <= asked)
      reached++;
    repeat (20) @(posedge clk);
    if (proto_seen(op, a) > asked)
      tb_error($sformatf("probe_unsent_get round %0d: %s A left at %0d with no REQ credit", round,
                         is_load ? "GetS" : "GetM", proto_seen(op, a)));
    l2_req_credit_hold = 0;
    proto_wait_req(op, a, asked, is_load ? "GetS A after the credit" : "GetM A after the credit");
    request_at = proto_seen(op, a);
    dir_quiet(0);
    tb_info($sformatf("probe_unsent_get round %0d: %s at %0d, probe of A at %0d, answered at %0d, %s A at %0d",
                      round, is_load ? "load" : "store", asked, probe_at, answer_at,
                      is_load ? "GetS" : "GetM", request_at));

    proto_load(0, a, reload);
    proto_load(0, a + 8, reload8);
    dir_quiet(0);
    if (is_load && dir_value(0, access, "load of A") != proto_word(a))
      tb_error($sformatf("probe_unsent_get round %0d: load of A returned %h, A holds %h", round,
                         dir_value(0, access, "load of A"), proto_word(a)));
    if (!is_load && dir_value(0, reload, "reload of A") != store_value)
      tb_error($sformatf("probe_unsent_get round %0d: store lost, A reads %h", round,
                         dir_value(0, reload, "reload of A")));
    if (dir_value(0, reload8, "reload of A+8") != other_value)
      tb_error($sformatf("probe_unsent_get round %0d: the other core's write is lost, A+8 reads %h", round,
                         dir_value(0, reload8, "reload of A+8")));
  end
  dir_require(reached == 8, $sformatf("probe of A while its MSHR waits with the request unsent (%0d of 8 rounds)",
                                      reached));
endtask

// PROBE FREES A WRITEBACK ENTRY
// As above, a victim waits in the writeback buffer with its PutM not started.
// A load of the victim waits on the entry. Another core reads the line, and
// the probe takes the entry's data. Freeing the entry must wake the load,
// which misses and returns the stored value.
task automatic lvl_dir_probe_frees_writeback();
  int reached = 0;
  cfg_keep_retired = 1;
  for (int round = 0; round < 2; round++) begin
    bit [63:0] base = PROTO_BASE + 64'h24_0000 + 64'(round) * 64'h40;
    bit [63:0] b = base + 8 * SET_STRIDE;
    longint putm0, start;
    int victim = -1;
    int done0;
    lvl_uop probe_load[8];
    ext_req_t request;

    for (int k = 0; k < 8; k++)
    push(0, dir_uop(0, `LVL_OP_STORE, 8, base + 64'(k) * SET_STRIDE, 64'hC100_0000 + 16 * round + k));
    dir_quiet(0);
    while (!l2_credits_home) @(posedge clk);
    repeat (4) @(posedge clk);
    l2_req_credit_hold = 1;
    putm0 = stat_putm;
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, b, 64'hC200_0000 + round));
    proto_wait_req(`LVL_L2REQ_GETM, b, start, "GetM B");
    dir_quiet(0);

    // the line whose load does not hit is the one in the writeback buffer
    for (int k = 0; k < 8 && victim < 0; k++) begin
      proto_load(0, base + 64'(k) * SET_STRIDE, probe_load[k]);
      repeat (40) @(posedge clk);
      if (!probe_load[k].res_valid) victim = k;
    end
    if (victim < 0) begin
      tb_error($sformatf("probe_frees_writeback round %0d: every line of the set still hits", round));
      l2_req_credit_hold = 0;
      dir_quiet(0);
      continue;
    end
    request.line = line_of(base + 64'(victim) * SET_STRIDE);
    request.read = 1;
    request.mask = 0;
    request.data = 0;
    done0 = ext_done;
    ext_reqs.push_back(request);
    for (int k = 0; k < 2000 && ext_done == done0; k++) @(posedge clk);
    if (ext_done == done0) tb_error($sformatf("probe_frees_writeback round %0d: read not served", round));
    if (!probe_load[victim].res_valid && stat_putm == putm0) reached++;
    l2_req_credit_hold = 0;
    dir_quiet(0);
    if (proto_seen(`LVL_L2REQ_PUTM, base + 64'(victim) * SET_STRIDE) > start)
      tb_error($sformatf("probe_frees_writeback round %0d: a PutM was sent for the probed entry", round));
    if (dir_value(0, probe_load[victim], "load of the victim") != 64'hC100_0000 + 16 * round + victim)
      tb_error($sformatf("probe_frees_writeback round %0d: load of the victim returned %h", round,
                         dir_value(0, probe_load[victim], "load of the victim")));
  end
  dir_require(reached > 0, "load waiting on a writeback entry that a probe takes");
endtask

// PROBE RIGHT AFTER GRANTACK
// Thread 1 stores to a line it does not hold, and the L2 probes the line to I
// in the first cycle after it takes the GrantAck. The probe must find the
// installed line, and neither the store nor the other core's write is lost.
// The fill's stages count from the cycle that accepts the last Grant beat, so
// the tag write is two cycles after it and GrantAck no earlier than three.
task automatic lvl_dir_probe_passes_grant();
  int reached = 0;
  int timed = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 8; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h0C_0000 + 64'(round) * 64'h40;
    longint start, gack_at, last_beat;
    lvl_uop reload, reload8;

    start = cycle;
    push(1, dir_uop(1, `LVL_OP_STORE, 8, a, 64'hD100_0000 + round));
    proto_wait_req(`LVL_L2REQ_GRANT_ACK, a, start, "GrantAck of A");
    gack_at = cycle;
    last_beat = race_granted(a);
    if (last_beat <= start)
      tb_error($sformatf("probe_passes_grant round %0d: GrantAck of A with no Grant", round));
    else if (proto_seen(`LVL_L2REQ_GRANT_ACK, a) < last_beat + 3)
      tb_error($sformatf("probe_passes_grant round %0d: GrantAck at %0d, before the tag write of the fill whose last beat was at %0d",
                         round, proto_seen(`LVL_L2REQ_GRANT_ACK, a), last_beat));
    else timed++;
    repeat (round % 4) @(posedge clk);
    proto_ext_write(a + 8, 64'hD200_0000 + round);
    if (proto_probed(a) > gack_at && proto_probed(a) <= gack_at + 1) reached++;
    dir_quiet_all();
    if (proto_seen(`LVL_L2REQ_PROBE_ACK, a) <= gack_at && proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) <= gack_at)
      tb_error($sformatf("probe_passes_grant round %0d: the probe was not answered", round));
    proto_load(1, a, reload);
    proto_load(1, a + 8, reload8);
    dir_quiet(1);
    if (dir_value(1, reload, "reload of A") != 64'hD100_0000 + round)
      tb_error($sformatf("probe_passes_grant round %0d: store lost, A reads %h", round,
                         dir_value(1, reload, "reload of A")));
    if (dir_value(1, reload8, "reload of A+8") != 64'hD200_0000 + round)
      tb_error($sformatf("probe_passes_grant round %0d: other core's write lost", round));
  end
  dir_require(reached > 0, "probe in the first cycle after the GrantAck");
  dir_require(timed == 8, $sformatf("GrantAck timed against its last Grant beat (%0d of 8 rounds)", timed));
endtask

// PROBE PASSES A PUTM
// A is M. Loads of other lines of its set evict it, and the L2 probes A in the
// cycle after the first PutM beat, holding PutAck back. The probe must wait for
// PutAck, and the answer then carries no data.
task automatic lvl_dir_probe_passes_putm();
  int reached = 0;
  cfg_keep_retired = 1;
  cfg_put_ack_delay = 200;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h30_0000 + 64'(round) * 64'h40;
    bit [63:0] value = 64'h7100_0000 + round;
    bit [63:0] other_value = 64'h7200_0000 + round;
    longint start, putm_at, probe_at, ack_at;
    int filler = 1;
    int done0;
    lvl_uop reload, reload8;

    dir_init(0, a, value);
    start = cycle;
    done0 = ext_done;
    proto_write_on_putm[line_of(a)] = other_value;
    while (proto_seen(`LVL_L2REQ_PUTM, a) <= start && filler < 40) begin
      push(0, dir_uop(0, `LVL_OP_LOAD, 8, a + 64'(filler) * SET_STRIDE));
      filler++;
      for (int k = 0; k < 120 && proto_seen(`LVL_L2REQ_PUTM, a) <= start; k++) begin
        @(posedge clk);
        #1;
      end
    end
    putm_at = proto_seen(`LVL_L2REQ_PUTM, a);
    if (putm_at <= start) begin
      tb_error($sformatf("probe_passes_putm round %0d: A was never written back", round));
      proto_write_on_putm.delete(line_of(a));
      continue;
    end
    for (int k = 0; k < 2000 && ext_done == done0; k++) @(posedge clk);
    if (ext_done == done0) tb_error($sformatf("probe_passes_putm round %0d: write not served", round));
    dir_quiet(0);
    probe_at = proto_probed(a);
    ack_at = proto_seen(`LVL_L2REQ_PROBE_ACK, a);
    if (probe_at > putm_at && ack_at > probe_at) begin
      longint put_ack = -1;
      foreach (proto_put_ack_at[id]) if (proto_put_ack_at[id] > putm_at) put_ack = proto_put_ack_at[id];
      if (put_ack > probe_at) begin
        reached++;
        if (ack_at <= put_ack)
          tb_error($sformatf("probe_passes_putm round %0d: ProbeAck at %0d before PutAck at %0d",
                             round, ack_at, put_ack));
      end
    end

    proto_load(0, a, reload);
    proto_load(0, a + 8, reload8);
    dir_quiet(0);
    if (dir_value(0, reload, "reload of A") != value)
      tb_error($sformatf("probe_passes_putm round %0d: A reads %h", round,
                         dir_value(0, reload, "reload of A")));
    if (dir_value(0, reload8, "reload of A+8") != other_value)
      tb_error($sformatf("probe_passes_putm round %0d: other core's write lost", round));
  end
  dir_require(reached > 0, "probe for A after the first PutM beat and before PutAck");
  cfg_put_ack_delay = 20;
  race_putm_sweeps("probe_passes_putm");
endtask

// PROBE ON A LOCKED LINE
// A probe meets A while an AMO and, in other rounds, a drain holds A locked.
// The answer carries the locked write. The probe waits no longer than the lock
// lasts (eight cycles for an AMO, four for a drain) more than a probe of an
// unlocked M line, plus one cycle for the banks in this otherwise quiet test.
task automatic lvl_dir_probe_on_lock();
  longint base_latency = -1;
  int amo_waits = 0;
  int drain_waits = 0;
  cfg_keep_retired = 1;

  // unlocked M line
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h40_0000 - 64'h1000 + 64'(round) * 64'h40;
    longint start;
    dir_init(0, a, 64'h8100_0000 + round);
    start = cycle;
    proto_ext_write(a + 8, 64'h8200_0000 + round);
    if (proto_probed(a) > start && proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) > start) begin
      longint latency = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) - proto_probed(a);
      if (base_latency < 0 || latency > base_latency) base_latency = latency;
    end
  end
  if (base_latency < 0) begin
    tb_error("probe_on_lock: the unlocked probes were never answered with data");
    return;
  end
  tb_info($sformatf("probe_on_lock: unlocked probe answered after %0d cycles", base_latency));

  // AMO lock, taken when the Grant of a cold line arrives
  for (int round = 0; round < 8; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h38_0000 + 64'(round) * 64'h40;
    bit [63:0] old = proto_word(a);
    longint start, latency;
    lvl_uop amo, reload;

    start = cycle;
    amo = dir_amo(0, `LVL_AMO_ADD, 8, a, 64'h10 + round);
    push(0, amo);
    proto_wait_req(`LVL_L2REQ_GRANT_ACK, a, start, "GrantAck of the AMO's line");
    repeat (round % 4) @(posedge clk);
    proto_ext_write(a + 8, 64'h8300_0000 + round);
    dir_quiet(0);
    latency = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) - proto_probed(a);
    if (proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) <= start) begin
      tb_error($sformatf("probe_on_lock AMO round %0d: the probe of the AMO's line got no data", round));
      continue;
    end
    if (latency > base_latency) amo_waits++;
    if (latency > base_latency + 9)
      tb_error($sformatf("probe_on_lock AMO round %0d: probe waited %0d cycles, unlocked %0d", round,
                         latency, base_latency));
    if (dir_value(0, amo, "AMO") != old)
      tb_error($sformatf("probe_on_lock AMO round %0d: AMO returned %h, memory held %h", round,
                         dir_value(0, amo, "AMO"), old));
    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload") != old + 64'h10 + round)
      tb_error($sformatf("probe_on_lock AMO round %0d: AMO result lost, A reads %h", round,
                         dir_value(0, reload, "reload")));
  end

  // drain lock of a store to an M line
  for (int round = 0; round < 24; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h3C_0000 + 64'(round) * 64'h40;
    longint start, latency;
    lvl_uop reload;

    dir_init(0, a, 64'h8400_0000 + round);
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, 64'h8500_0000 + round));
    repeat (round) @(posedge clk);
    proto_ext_write(a + 8, 64'h8600_0000 + round);
    dir_quiet(0);
    if (proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) <= start) begin
      tb_error($sformatf("probe_on_lock drain round %0d: the probe got no data", round));
      continue;
    end
    latency = proto_seen(`LVL_L2REQ_PROBE_ACK_DATA, a) - proto_probed(a);
    if (latency > base_latency) drain_waits++;
    if (latency > base_latency + 5)
      tb_error($sformatf("probe_on_lock drain round %0d: probe waited %0d cycles, unlocked %0d",
                         round, latency, base_latency));
    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload") != 64'h8500_0000 + round)
      tb_error($sformatf("probe_on_lock drain round %0d: store lost, A reads %h", round,
                         dir_value(0, reload, "reload")));
  end
  dir_require(amo_waits > 0, $sformatf("probe held by an AMO lock (%0d of 8 rounds)", amo_waits));
  dir_require(drain_waits > 0, $sformatf("probe held by a drain lock (%0d of 24 rounds)", drain_waits));
endtask

// EVICTION CLEARS A RESERVATION
// Thread 0 holds an LR reservation on A, which is S. Thread 1's loads of other
// lines of the set evict A silently, then another core writes A and its probe
// finds nothing. Thread 0's SC of A must fail.
task automatic lvl_dir_evict_clears_reservation();
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h28_0000 + 64'(round) * 64'h40;
    lvl_uop lr, sc, reload;

    lr = dir_uop(0, `LVL_OP_LR, 8, a);
    push(0, lr);
    dir_quiet(0);
    for (int k = 1; k <= 16; k++) push(1, dir_uop(1, `LVL_OP_LOAD, 8, a + 64'(k) * SET_STRIDE));
    dir_quiet(1);
    proto_ext_write(a, 64'h9100_0000 + round);
    sc = dir_uop(0, `LVL_OP_SC, 8, a, 64'h9200_0000 + round);
    push(0, sc);
    dir_quiet(0);
    if (dir_value(0, sc, "SC") == 0)
      tb_error($sformatf("evict_clears_reservation round %0d: SC succeeded after another core wrote A",
                         round));
    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload") != 64'h9100_0000 + round)
      tb_error($sformatf("evict_clears_reservation round %0d: A reads %h", round,
                         dir_value(0, reload, "reload")));
  end
endtask

// EVICTION OF A LINE THAT AN EXECUTED LOAD HAS READ
// Thread 0's load of Y waits unserved at the L2, and its younger load of A has
// read A. Thread 1's loads evict A. The eviction's snoop event must squash the
// younger load before any probe, because another core may now write A and then
// Y without the L1D being asked.
task automatic lvl_dir_evict_executed_load();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h2C_0000 + 64'(round) * 64'h40;
    bit [63:0] y = PROTO_BASE + 64'h2E_0000 + 64'(round) * 64'h40;
    lvl_uop warm, older, younger;
    longint squashes;
    bit [63:0] value_a, value_y;

    proto_load(0, a, warm);
    dir_quiet(0);
    l2_line_hold[line_of(y)] = 1;
    squashes = stat_squashes[0];
    proto_load(0, y, older);
    proto_load(0, a, younger);
    dir_wait_result(younger, "younger load of A");
    for (int k = 1; k <= 16; k++) push(1, dir_uop(1, `LVL_OP_LOAD, 8, a + 64'(k) * SET_STRIDE));
    dir_quiet(1);
    repeat (20) @(posedge clk);
    if (stat_squashes[0] != squashes) reached++;
    else tb_error($sformatf("evict_executed_load round %0d: no squash after A was evicted", round));

    proto_ext_write(a, 64'hA100_0000 + round);
    proto_ext_write(y, 64'hA200_0000 + round);
    l2_line_hold.delete(line_of(y));
    dir_quiet(0);
    value_y = dir_value(0, older, "load of Y");
    value_a = dir_value(0, younger, "load of A");
    if (value_y == 64'hA200_0000 + round && value_a != 64'hA100_0000 + round)
      tb_error($sformatf("evict_executed_load round %0d: new Y with old A %h, which TSO forbids", round,
                         value_a));
  end
  dir_require(reached > 0, "eviction of a line read by an executed load with an older load pending");
endtask

// DR-2: READ-MODIFY-WRITES OF ONE HALF BY TWO THREADS
// Two threads store two bytes each into the same 32-bit half of an M line in
// the same few cycles, so both drains read, merge and write that half. The
// line lock must keep the second read behind the first write.
task automatic dir_dr2();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 24; round++) begin
    bit [63:0] x = PROTO_BASE + 64'h18_0000 + 64'(round) * 64'h40 + 8 * (round % 8);
    bit [15:0] low = 16'h3300 + round;
    bit [15:0] high = 16'h4400 + round;
    lvl_uop check;
    longint vis0, vis1;

    dir_init(0, x, 0);
    push(0, dir_uop(0, `LVL_OP_STORE, 2, x, 64'(low)));
    repeat (round % 3) @(posedge clk);
    push(1, dir_uop(1, `LVL_OP_STORE, 2, x + 2, 64'(high)));
    dir_quiet_all();
    vis0 = proto_vis_at[0][line_of(x)];
    vis1 = proto_vis_at[1][line_of(x)];
    // a drain takes at least five cycles from D0, so the second one was in
    // flight while the first held the line
    if (vis0 - vis1 <= 8 && vis1 - vis0 <= 8) reached++;
    check = dir_uop(0, `LVL_OP_LOAD, 4, x);
    push(0, check);
    dir_quiet(0);
    if (dir_value(0, check, "half check") != {32'h0, high, low})
      tb_error($sformatf("dir_dr2 round %0d: half reads %h after both stores", round,
                         dir_value(0, check, "half check")));
  end
  dir_require(reached > 0, $sformatf("two read-modify-writes of one half within eight cycles (%0d of 24 rounds)",
                                     reached));
endtask

// DR-5: A SIBLING AMO
// Thread 0 holds an LR reservation on A and has a younger load of A executed
// behind an older load that waits at the L2. Thread 1's AMO to A is an L1D
// write by another thread, so it must squash the younger load and clear the
// reservation, and thread 0's SC of A must fail.
task automatic dir_dr5();
  int reached = 0;
  dir_need_threads(2);
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h1A_0000 + 64'(round) * 64'h40;
    bit [63:0] y = PROTO_BASE + 64'h1C_0000 + 64'(round) * 64'h40;
    lvl_uop lr, older, younger, amo, sc, reload;
    longint squashes;
    bit [63:0] old_value;

    dir_init(1, a, 64'h100 * round);
    lr = dir_uop(0, `LVL_OP_LR, 8, a);
    push(0, lr);
    dir_quiet(0);
    old_value = dir_value(0, lr, "LR");
    l2_line_hold[line_of(y)] = 1;
    squashes = stat_squashes[0];
    proto_load(0, y, older);
    proto_load(0, a, younger);
    dir_wait_result(younger, "younger load of A");
    amo = dir_amo(1, `LVL_AMO_ADD, 8, a, 64'h1);
    push(1, amo);
    dir_quiet(1);
    repeat (20) @(posedge clk);
    if (stat_squashes[0] != squashes) reached++;
    else tb_error($sformatf("dir_dr5 round %0d: the sibling AMO squashed no younger load", round));
    l2_line_hold.delete(line_of(y));
    dir_quiet(0);
    if (dir_value(0, younger, "younger load") != old_value + 1)
      tb_error($sformatf("dir_dr5 round %0d: younger load committed %h, the AMO had written %h", round,
                         dir_value(0, younger, "younger load"), old_value + 1));
    sc = dir_uop(0, `LVL_OP_SC, 8, a, 64'h5);
    push(0, sc);
    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, sc, "SC") == 0)
      tb_error($sformatf("dir_dr5 round %0d: SC succeeded after the sibling AMO", round));
    if (dir_value(0, reload, "reload") != old_value + 1)
      tb_error($sformatf("dir_dr5 round %0d: A reads %h", round, dir_value(0, reload, "reload")));
  end
  dir_require(reached > 0, "sibling AMO to a line read by an executed younger load");
endtask

// PLRU: THE LINE TOUCHED LAST IS NEVER THE NEXT VICTIM
// One set holds eight dirty lines. Each round loads the line installed in the
// round before, so that line is the most recently used, and then stores to a
// new line of the set. A tree PLRU never picks its most recently used way, so
// the PutM of the victim must name another line.
task automatic dir_plru();
  bit [63:0] base = PROTO_BASE + 64'h14_0000;
  bit [63:0] last = base + 7 * SET_STRIDE;
  int evictions = 0;
  cfg_keep_retired = 1;
  for (int k = 0; k < 8; k++) push(0, dir_uop(0, `LVL_OP_STORE, 8, base + 64'(k) * SET_STRIDE, 64'(k)));
  dir_quiet(0);
  for (int round = 0; round < 24; round++) begin
    bit [63:0] line = base + 64'(8 + round) * SET_STRIDE;
    longint putm0 = stat_putm;
    longint start;
    lvl_uop touch;

    proto_load(0, last, touch);
    dir_wait_result(touch, "load of the line installed last");
    dir_quiet(0);
    start = cycle;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, line, 64'h100 + round));
    dir_quiet(0);
    repeat (50) @(posedge clk);
    if (stat_putm != putm0) evictions++;
    if (proto_seen(`LVL_L2REQ_PUTM, last) > start)
      tb_error($sformatf("dir_plru round %0d: the line used last (%h) was the victim", round, last));
    last = line;
  end
  dir_require(evictions >= 16, $sformatf("dirty victims in the set (%0d of 24 rounds)", evictions));
endtask

// ERRORS OF THE MISS PATH
// A Grant with error for a load gives an access fault and installs nothing,
// so the next load of the line asks the L2 again. The error Grant still gets
// its GrantAck.
task automatic dir_err_grant_load();
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h1E_0000 + 64'(round) * 64'h40 + 8 * round;
    longint start;
    lvl_uop load, reload;

    l2_grant_error[line_of(a)] = 1;
    start = cycle;
    proto_load(0, a, load);
    dir_wait_result(load, "load with a failed Grant");
    l2_grant_error.delete(line_of(a));
    if (!load.res_exc || load.res_cause != `LVL_EXC_LD_ACCESS || load.res_tval != a)
      tb_error($sformatf("dir_err_grant_load round %0d: exception %0d cause %0d tval %h, expected an access fault at %h",
                         round, load.res_exc, load.res_cause, load.res_tval, a));
    dir_quiet(0);
    if (proto_seen(`LVL_L2REQ_GRANT_ACK, a) <= start)
      tb_error($sformatf("dir_err_grant_load round %0d: no GrantAck for the failed Grant", round));
    start = cycle;
    proto_load(0, a, reload);
    dir_quiet(0);
    if (proto_seen(`LVL_L2REQ_GETS, a) <= start && proto_seen(`LVL_L2REQ_GETM, a) <= start)
      tb_error($sformatf("dir_err_grant_load round %0d: the line was installed from the failed Grant", round));
    if (dir_value(0, reload, "reload") != proto_word(a))
      tb_error($sformatf("dir_err_grant_load round %0d: reload returned %h, the L2 holds %h", round,
                         dir_value(0, reload, "reload"), proto_word(a)));
  end
endtask

// An ownership request for a committed store that fails drops the write and
// sets the thread's sticky store error, seen on m_st_error and in ST_ERROR.
task automatic dir_err_store_own();
  bit [63:0] value;
  cfg_keep_retired = 1;
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = PROTO_BASE + 64'h1F_0000 + 64'(round) * 64'h40;
    bit [63:0] old = proto_word(a);
    int waited = 0;
    lvl_uop reload;

    l2_grant_error[line_of(a)] = 1;
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a, 64'hE100_0000 + round));
    while (!m_st_error[0] && waited++ < 2000) @(posedge clk);
    l2_grant_error.delete(line_of(a));
    if (!m_st_error[0]) begin
      tb_error($sformatf("dir_err_store_own round %0d: no sticky store error", round));
      continue;
    end
    // the reference model drops a lost store when a younger one of its thread becomes visible
    push(0, dir_uop(0, `LVL_OP_STORE, 8, a + 64'h8000, 64'hE200_0000 + round));
    dir_quiet(0);
    csr_read_reg(8'h40, value);
    if (value[0] != 1'b1)
      tb_error($sformatf("dir_err_store_own round %0d: ST_ERROR reads %h", round, value));
    proto_load(0, a, reload);
    dir_quiet(0);
    if (dir_value(0, reload, "reload") != old)
      tb_error($sformatf("dir_err_store_own round %0d: the dropped store is visible, A reads %h", round,
                         dir_value(0, reload, "reload")));
    csr_write_reg(8'h40, 64'h1);
    repeat (2) @(posedge clk);
    if (m_st_error[0]) tb_error($sformatf("dir_err_store_own round %0d: ST_ERROR not cleared", round));
  end
endtask

// An uncached read that fails gives the MMIO load an access fault.
task automatic dir_err_uc_read();
  cfg_keep_retired = 1;
  enable_mmio();
  for (int round = 0; round < 4; round++) begin
    bit [63:0] a = MMIO_BASE + 64'(round) * 8;
    lvl_uop load, good;

    l2_uc_error_next = 1;
    proto_load(0, a, load);
    dir_wait_result(load, "MMIO load with a failed read");
    if (!load.res_exc || load.res_cause != `LVL_EXC_LD_ACCESS || load.res_tval != a)
      tb_error($sformatf("dir_err_uc_read round %0d: exception %0d cause %0d tval %h, expected an access fault at %h",
                         round, load.res_exc, load.res_cause, load.res_tval, a));
    dir_quiet(0);
    if (l2_uc_error_next) tb_error($sformatf("dir_err_uc_read round %0d: no uncached read was sent", round));
    proto_load(0, a, good);
    dir_quiet(0);
    if (good.res_exc) tb_error($sformatf("dir_err_uc_read round %0d: the next read faulted too", round));
  end
endtask

// SELECTOR
task automatic miss_dir_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_err_grant_load": dir_err_grant_load();
    "dir_err_store_own": dir_err_store_own();
    "dir_err_uc_read": dir_err_uc_read();
    "dir_plru": dir_plru();
    "dir_dr2": dir_dr2();
    "dir_dr5": dir_dr5();
    "lvl_dir_probe_meets_getm": lvl_dir_probe_meets_getm();
    "lvl_dir_probe_meets_gets": lvl_dir_probe_meets_gets();
    "lvl_dir_probe_passes_grant": lvl_dir_probe_passes_grant();
    "lvl_dir_probe_frees_writeback": lvl_dir_probe_frees_writeback();
    "lvl_dir_getm_without_data": lvl_dir_getm_without_data();
    "lvl_dir_miss_on_writeback": lvl_dir_miss_on_writeback();
    "lvl_dir_probe_unsent_putm": lvl_dir_probe_unsent_putm();
    "lvl_dir_probe_unsent_get": lvl_dir_probe_unsent_get();
    "lvl_dir_probe_passes_putm": lvl_dir_probe_passes_putm();
    "lvl_dir_probe_on_lock": lvl_dir_probe_on_lock();
    "lvl_dir_evict_clears_reservation": lvl_dir_evict_clears_reservation();
    "lvl_dir_evict_executed_load": lvl_dir_evict_executed_load();
    default: $fatal(1, "unknown protocol test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
