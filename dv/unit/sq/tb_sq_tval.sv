// Store queue testbench for AMO and SC faults, from translation and from Grant errors, with their tval.
`timescale 1ns / 1ps
`include "lvl_defs.vh"

module tb_sq_tval;

  parameter THREADS = 4;
  parameter SQ_ENTRIES = 48;
  parameter ROUNDS = 60;  // dispatch groups per thread
  parameter WATCHDOG = 40000;

  localparam T = THREADS;
  localparam N = SQ_ENTRIES;
  localparam PART = N / T;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;

  // DUT
  `include "tb_sq_dut.svh"

  // ---------------------------------------------------------------------------
  // OPERATIONS
  // ---------------------------------------------------------------------------
  typedef struct {
    int idx;
    int disp_cycle;
    int rob;
    bit sc;
    bit fault;  // translation fault at the store address
    bit [1:0] size;
    logic [63:0] va;
    logic [55:0] pa;
    bit saw;
    bit sdw;
    bit result;
  } op_t;

  op_t ops[T][$];  // oldest first, until commit
  int tail_idx[T];
  int rob_next[T];
  int rounds_left[T];
  int cycle = 0;
  int errors = 0;
  int n_grant = 0, n_fault = 0, n_sc = 0, n_bare = 0, n_sv39 = 0, n_sv48 = 0, n_early = 0;
  int n_st_err = 0;
  bit use_sc, check_st_error;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Virtual and physical addresses of one access. The page offset is shared, the rest is drawn
  // for the translation mode: bare (the PA is the VA), Sv39 or Sv48 with canonical addresses.
  task automatic make_address(inout op_t op);
    logic [63:0] va;
    logic [55:0] pa;
    int mode;
    pa = {$urandom, $urandom};
    pa = pa & ~56'(op.size == `LVL_SIZE_D ? 7 : 3);
    va = {$urandom, $urandom};
    mode = $urandom_range(0, 2);
    case (mode)
      0: begin
        va = {8'd0, pa};
        n_bare++;
      end
      1: begin
        va = {{25{va[38]}}, va[38:12], pa[11:0]};
        n_sv39++;
      end
      default: begin
        va = {{16{va[47]}}, va[47:12], pa[11:0]};
        n_sv48++;
      end
    endcase
    op.va = va;
    op.pa = pa;
  endtask

  function automatic [7:0] byte_mask(input op_t op);
    byte_mask = (op.size == `LVL_SIZE_D) ? 8'hff : (8'h0f << op.pa[2:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic clear_inputs();
    disp_valid = '0;
    saw_valid = 0;
    sdw_valid = 0;
    commit_valid = 0;
    flush_valid = 0;
    fq_valid = '0;
    fq_kill = '0;
    fq_pred_valid = '0;
    ucw_rsp_valid = 0;
    ucw_rsp_error = 0;
    saw_exc = 0;
    saw_mmio = 0;
  endtask

  // A group of one to four AMOs and SCs for a thread whose earlier group has committed
  task automatic do_dispatch();
    int t, count;
    t = $urandom_range(0, T - 1);
    if (ops[t].size() != 0 || rounds_left[t] == 0) return;
    if (flush_valid && flush_tid == t) return;
    count = $urandom_range(1, PART < 4 ? PART : 4);
    disp_tid = 2'(t);
    for (int k = 0; k < count; k++) begin
      op_t op;
      op = '{idx: tail_idx[t], disp_cycle: cycle, rob: rob_next[t], sc: use_sc && $urandom_range(0, 2) == 0,
             fault: $urandom_range(0, 5) == 0, size: 2'($urandom_range(2, 3)), default: 0};
      make_address(op);
      disp_valid[k] = 1;
      disp_op[k*3+:3] = op.sc ? `LVL_OP_SC : `LVL_OP_AMO;
      disp_size[k*2+:2] = op.size;
      disp_amo[k*4+:4] = 4'($urandom_range(0, 8));
      disp_rob[k*8+:8] = 8'(op.rob);
      disp_pch[k*8+:8] = 8'($urandom);
      alloc_sq_id[k*ID_W+:ID_W] = ID_W'(op.idx);
      ops[t].push_back(op);
      rob_next[t] = (rob_next[t] + 1) % 256;
      tail_idx[t] = (tail_idx[t] + 1 == (t + 1) * PART) ? t * PART : tail_idx[t] + 1;
    end
    rounds_left[t]--;
  endtask

  // Store address of a random operation, in any order
  task automatic do_saw();
    int cands_t[$], cands_k[$], c, t, k;
    for (int i = 0; i < T; i++)
    for (int j = 0; j < ops[i].size(); j++)
    if (!ops[i][j].saw && ops[i][j].disp_cycle < cycle) begin
      cands_t.push_back(i);
      cands_k.push_back(j);
    end
    if (cands_t.size() == 0) return;
    c = $urandom_range(0, cands_t.size() - 1);
    t = cands_t[c];
    k = cands_k[c];
    if (k > 0) n_early++;
    saw_valid = 1;
    saw_id = ID_W'(ops[t][k].idx);
    saw_part = 0;
    saw_last = 1;
    saw_word = ops[t][k].pa[55:3];
    saw_mask = byte_mask(ops[t][k]);
    saw_tval = ops[t][k].va;
    saw_exc = ops[t][k].fault;
    saw_cause = `LVL_EXC_ST_PAGE;
    ops[t][k].saw = 1;
  endtask

  task automatic do_sdw();
    int cands_t[$], cands_k[$], c;
    for (int i = 0; i < T; i++)
    for (int j = 0; j < ops[i].size(); j++)
    if (!ops[i][j].sdw && ops[i][j].disp_cycle < cycle) begin
      cands_t.push_back(i);
      cands_k.push_back(j);
    end
    if (cands_t.size() == 0) return;
    c = $urandom_range(0, cands_t.size() - 1);
    sdw_valid = 1;
    sdw_id = ID_W'(ops[cands_t[c]][cands_k[c]].idx);
    sdw_data = {$urandom, $urandom};
    ops[cands_t[c]][cands_k[c]].sdw = 1;
  endtask

  // A started AMO or SC commits after its result, even a faulting one. A translation fault never
  // starts, so the core flushes it together with the younger operations of its thread.
  task automatic do_commit();
    int t;
    t = $urandom_range(0, T - 1);
    if (ops[t].size() == 0 || !ops[t][0].result) return;
    if (ops[t][0].fault) begin
      flush_valid = 1;
      flush_tid = 2'(t);
      flush_rob = 8'(ops[t][0].rob);
      tail_idx[t] = ops[t][0].idx;
      ops[t].delete();
    end else begin
      commit_valid = 1;
      commit_tid = 2'(t);
      commit_count = 3'd1;
      void'(ops[t].pop_front());
    end
  endtask

  // ---------------------------------------------------------------------------
  // L2 SIDE: every ownership request gets a Grant with an error
  // ---------------------------------------------------------------------------
  // Half the requests join an MSHR that is already filling the line (attach) instead of
  // allocating one. Either way the fill's Grant carries the error.
  typedef struct {
    int id;
    int at;
  } wake_t;
  wake_t wakes[$];
  bit own_pend = 0;
  int own_next_id = 0;
  bit own_seen[T];  // the waiting AMO or SC of the thread has asked for ownership
  int n_attach = 0;

  assign t3_gnt = t3q_valid;
  always @(posedge clk) begin
    t3r_tags  <= '0;
    t3r_state <= '0;
  end
  assign drg_gnt = drb_rd | drb_wr;
  assign sc_ok = 1'b1;

  task automatic drive_l2();
    own_status = 2'($urandom);
    own_id = 4'($urandom);
    if (own_pend) begin
      own_pend = 0;
      own_status = $urandom_range(0, 1) ? 2'd1 : 2'd0;
      if (own_status == 2'd0) n_attach++;
      own_id = 4'(own_next_id);
      wakes.push_back('{id: own_next_id, at: cycle + $urandom_range(2, 12)});
      own_next_id = (own_next_id + 1) % 16;
    end
    wk_valid = {3'($urandom), 1'b0};
    wk_kind = {9'($urandom), 3'd0};
    wk_id = {21'($urandom), 7'd0};
    wk_err = 4'($urandom);
    wk_err[0] = 0;
    foreach (wakes[k]) begin
      if (wakes[k].at <= cycle) begin
        wk_valid[0] = 1;
        wk_kind[2:0] = `LVL_WAKE_FILL;
        wk_id[6:0] = 7'(wakes[k].id);
        wk_err[0] = 1;
        wakes.delete(k);
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic observe();
    if (own_valid) begin
      n_grant++;
      own_pend = 1;
      if (own_seen[own_tid])
        fail($sformatf("thread %0d asks for ownership again after a Grant error", own_tid));
      own_seen[own_tid] = 1;
    end
    if (vis_valid != 0) fail("a store write became visible, but every AMO and SC faults");
    if (ucw_valid) fail("uncached write without an MMIO store");
    for (int t = 0; t < T; t++) begin
      if (st_err_set[t]) begin
        n_st_err++;
        if (check_st_error) fail($sformatf("thread %0d sets ST_ERROR, but it lost no store", t));
      end
    end
    if (amores_valid) begin
      int t;
      t = amores_tid;
      if (ops[t].size() == 0 || ops[t][0].result || 8'(ops[t][0].rob) != amores_rob) begin
        fail($sformatf("result for thread %0d ROB %0d, which waits for none", t, amores_rob));
      end else begin
        op_t op;
        op = ops[t][0];
        if (!amores_exc)
          fail($sformatf("%s at VA %h gets no exception (data %h)", op.sc ? "SC" : "AMO", op.va,
                         amores_data));
        else if (amores_cause != (op.fault ? `LVL_EXC_ST_PAGE : `LVL_EXC_ST_ACCESS))
          fail($sformatf("%s at VA %h: cause %0d", op.sc ? "SC" : "AMO", op.va, amores_cause));
        else if (amores_tval !== op.va)
          fail($sformatf("%s at VA %h PA %h: tval %h", op.sc ? "SC" : "AMO", op.va, op.pa,
                         amores_tval));
        if (op.fault) n_fault++;
        if (op.sc) n_sc++;
        ops[t][0].result = 1;
        own_seen[t] = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  initial begin
    int rounds;
    bit busy;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = ROUNDS;
    use_sc = $test$plusargs("sc");
    check_st_error = $test$plusargs("st_error");
    for (int t = 0; t < T; t++) begin
      part_base[t*ID_W+:ID_W] = ID_W'(t * PART);
      part_size[t*POS_W+:POS_W] = POS_W'(PART);
      part_end[t*POS_W+:POS_W] = POS_W'(t * PART + PART);
      tail_idx[t] = t * PART;
      rob_next[t] = $urandom_range(0, 255);
      rounds_left[t] = rounds;
    end
    clear_inputs();
    turn_valid = '0;
    turn_rob = '0;
    amores_ready = 1;
    ucw_ready = 1;
    drr_data = '0;
    drr_check = '0;
    t3r_bad = '0;
    own_tag_bad = 0;
    ras_end = '0;
    mnt_valid = 0;
    mnt_set = '0;
    mnt_way = '0;
    mnt_half = '0;
    mnt_urgent = 0;
    mnt_reserved = 0;
    mnd_ready = 0;
    own_status = 0;
    own_id = 0;
    wk_valid = '0;
    wk_kind = '0;
    wk_id = '0;
    wk_err = '0;
    repeat (3) @(posedge clk);
    #0.1 rst = 0;
    forever begin
      clear_inputs();
      if ($urandom_range(0, 99) < 40) do_commit();
      if ($urandom_range(0, 99) < 30) do_dispatch();
      if ($urandom_range(0, 99) < 50) do_saw();
      if ($urandom_range(0, 99) < 50) do_sdw();
      for (int t = 0; t < T; t++) begin
        turn_valid[t] = ops[t].size() != 0;
        turn_rob[t*8+:8] = (ops[t].size() != 0) ? 8'(ops[t][0].rob) : 8'd0;
      end
      amores_ready = $urandom_range(0, 99) < 70;
      drive_l2();
      sqe_id = ID_W'($urandom_range(0, N - 1));

      @(negedge clk);
      observe();

      @(posedge clk);
      #0.1;
      cycle++;
      busy = 0;
      for (int t = 0; t < T; t++) if (rounds_left[t] != 0 || ops[t].size() != 0) busy = 1;
      if (!busy) break;
      if (cycle >= WATCHDOG) begin
        fail("watchdog: operations still wait for their results");
        break;
      end
    end

    $display("sq_tval: %0d cycles, %0d Grant errors, %0d translation faults, %0d SCs, %0d ST_ERROR sets",
             cycle, n_grant, n_fault, n_sc, n_st_err);
    $display("sq_tval: addresses bare %0d Sv39 %0d Sv48 %0d, %0d store addresses ahead of an older one",
             n_bare, n_sv39, n_sv48, n_early);
    $display("sq_tval: %0d ownership requests attached to a filling MSHR", n_attach);
    if (n_grant == 0 || n_attach == 0 || n_fault == 0 || n_early == 0) fail("a case was not reached");
    if (use_sc && n_sc == 0) fail("no SC was checked");
    if (errors != 0) $fatal(1, "sq_tval: %0d errors", errors);
    $display("sq_tval: PASS");
    $finish;
  end

endmodule
