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

  // ---------------------------------------------------------------------------
  // DUT SIGNALS
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg [3:0] disp_valid;
  reg [1:0] disp_tid;
  reg [4*3-1:0] disp_op;
  reg [4*2-1:0] disp_size;
  reg [4*4-1:0] disp_amo;
  reg [4*8-1:0] disp_rob;
  reg [4*8-1:0] disp_pch;
  reg [4*ID_W-1:0] alloc_sq_id;
  reg [T*ID_W-1:0] part_base;
  reg [T*POS_W-1:0] part_size;
  reg [T*POS_W-1:0] part_end;
  wire [T*POS_W-1:0] sq_head, sq_tail;
  wire [T*POS_W-1:0] sq_tail_raw;
  reg [ID_W-1:0] sqe_id = '0;
  wire [1:0] sqe_tid;
  wire [POS_W-1:0] sqe_pos;
  wire [2:0] sqe_op;
  wire [1:0] sqe_size;
  wire [7:0] sqe_pch;
  reg saw_valid;
  reg [ID_W-1:0] saw_id;
  reg saw_part;
  reg [52:0] saw_word;
  reg [7:0] saw_mask;
  reg saw_mmio, saw_exc, saw_last;
  reg [4:0] saw_cause;
  reg [63:0] saw_tval;
  reg sdw_valid;
  reg [ID_W-1:0] sdw_id;
  reg [63:0] sdw_data;
  reg commit_valid;
  reg [1:0] commit_tid;
  reg [2:0] commit_count;
  reg flush_valid;
  reg [1:0] flush_tid;
  reg [7:0] flush_rob;
  reg [T-1:0] turn_valid;
  reg [T*8-1:0] turn_rob;
  reg [1:0] fq_valid;
  reg [2*2-1:0] fq_tid;
  reg [2*9-1:0] fq_idx;
  reg [2*8-1:0] fq_mask;
  reg [2*POS_W-1:0] fq_tail;
  reg [1:0] fq_pred_valid;
  reg [2*POS_W-1:0] fq_pred_pos;
  reg [2*44-1:0] fq_pa_hi;
  reg [1:0] fq_kill;
  wire [1:0] fr_hit, fr_wait_data, fr_wait_drain, fr_pred_wait;
  wire [2*64-1:0] fr_data;
  wire [2*8-1:0] fr_mask;
  wire [2*POS_W-1:0] fr_pos, fr_wait_pos;
  wire stdone_valid, stdone_exc;
  wire [1:0] stdone_tid;
  wire [7:0] stdone_rob;
  wire [4:0] stdone_cause;
  wire [63:0] stdone_tval;
  wire t3q_valid;
  wire [5:0] t3q_set;
  wire t3_gnt;
  reg [8*44-1:0] t3r_tags;
  reg [8*2-1:0] t3r_state;
  wire [15:0] drb_rd, drb_wr, drb_use;
  wire drb_urgent;
  wire [15:0] drg_gnt;
  wire [5:0] drb_set;
  wire [2:0] drb_way;
  wire [8*6-1:0] drb_bank_set;
  wire [8*3-1:0] drb_bank_way;
  wire [511:0] drb_wdata;
  reg [511:0] drr_data;
  wire dsw_valid;
  wire [5:0] dsw_set;
  wire [2:0] dsw_way;
  wire own_valid;
  wire [49:0] own_line;
  wire [5:0] own_set;
  wire [1:0] own_tid;
  reg [1:0] own_status;
  reg [3:0] own_id;
  reg [3:0] wk_valid;
  reg [11:0] wk_kind;
  reg [27:0] wk_id;
  reg [3:0] wk_err;
  wire [5:0] lk_valid;
  wire [6*50-1:0] lk_line;
  wire [6*6-1:0] lk_set;
  wire [6*3-1:0] lk_way;
  wire [1:0] vis_valid;
  wire [3:0] vis_tid;
  wire [2*56-1:0] vis_addr;
  wire [15:0] vis_mask;
  wire [127:0] vis_data;
  wire ucw_valid;
  wire [55:0] ucw_addr;
  wire [1:0] ucw_size;
  wire [7:0] ucw_mask;
  wire [63:0] ucw_data;
  reg ucw_ready;
  reg ucw_rsp_valid, ucw_rsp_error;
  wire [3:0] alu_func;
  wire [1:0] alu_size;
  wire [63:0] alu_old, alu_opnd;
  wire [63:0] alu_new;
  wire scq_valid;
  wire [1:0] scq_tid;
  wire [49:0] scq_line;
  wire sc_ok;
  wire amores_valid, amores_exc;
  wire [1:0] amores_tid;
  wire [7:0] amores_rob;
  wire [63:0] amores_data, amores_tval;
  wire [4:0] amores_cause;
  reg amores_ready;
  wire sqst_valid;
  wire [1:0] sqst_tid;
  wire [7:0] sqst_rob;
  wire [T-1:0] st_err_set;

  lvl_sq #(
      .THREADS   (T),
      .SQ_ENTRIES(N)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_disp_valid        (disp_valid),
      .s_disp_tid          (disp_tid),
      .s_disp_op           (disp_op),
      .s_disp_size         (disp_size),
      .s_disp_amo          (disp_amo),
      .s_disp_rob          (disp_rob),
      .s_disp_pch          (disp_pch),
      .s_alloc_sq_id       (alloc_sq_id),
      .s_alloc_sq_part_base(part_base),
      .s_alloc_sq_part_size(part_size),
      .s_alloc_sq_part_end (part_end),
      .s_alloc_sq_part_upd ({T{1'b0}}),
      .m_sq_head           (sq_head),
      .m_sq_tail           (sq_tail),
      .m_sq_tail_raw       (sq_tail_raw),
      .s_sqe_sq_id         (sqe_id),
      .m_sqe_tid           (sqe_tid),
      .m_sqe_pos           (sqe_pos),
      .m_sqe_op            (sqe_op),
      .m_sqe_size          (sqe_size),
      .m_sqe_pch           (sqe_pch),
      .s_saw_valid         (saw_valid),
      .s_saw_sq_id         (saw_id),
      .s_saw_part          (saw_part),
      .s_saw_word          (saw_word),
      .s_saw_mask          (saw_mask),
      .s_saw_mmio          (saw_mmio),
      .s_saw_exc           (saw_exc),
      .s_saw_cause         (saw_cause),
      .s_saw_tval          (saw_tval),
      .s_saw_last          (saw_last),
      .s_sdw_valid         (sdw_valid),
      .s_sdw_sq_id         (sdw_id),
      .s_sdw_data          (sdw_data),
      .s_commit_valid      (commit_valid),
      .s_commit_tid        (commit_tid),
      .s_commit_sq_count   (commit_count),
      .s_flush_valid       (flush_valid),
      .s_flush_tid         (flush_tid),
      .s_flush_rob         (flush_rob),
      .s_turn_valid        (turn_valid),
      .s_turn_rob          (turn_rob),
      .s_fwdq_valid        (fq_valid),
      .s_fwdq_tid          (fq_tid),
      .s_fwdq_idx          (fq_idx),
      .s_fwdq_mask         (fq_mask),
      .s_fwdq_tail         (fq_tail),
      .s_fwdq_pred_valid   (fq_pred_valid),
      .s_fwdq_pred_pos     (fq_pred_pos),
      .s_fwdq_pa_hi        (fq_pa_hi),
      .s_fwdq_kill         (fq_kill),
      .m_fwdr_hit          (fr_hit),
      .m_fwdr_data         (fr_data),
      .m_fwdr_mask         (fr_mask),
      .m_fwdr_pos          (fr_pos),
      .m_fwdr_wait_data    (fr_wait_data),
      .m_fwdr_wait_drain   (fr_wait_drain),
      .m_fwdr_pred_wait    (fr_pred_wait),
      .m_fwdr_wait_pos     (fr_wait_pos),
      .m_stdone_valid      (stdone_valid),
      .m_stdone_tid        (stdone_tid),
      .m_stdone_rob        (stdone_rob),
      .m_stdone_exc        (stdone_exc),
      .m_stdone_cause      (stdone_cause),
      .m_stdone_tval       (stdone_tval),
      .m_t3q_valid         (t3q_valid),
      .m_t3q_set           (t3q_set),
      .s_t3_gnt            (t3_gnt),
      .s_t3r_tags          (t3r_tags),
      .s_t3r_state         (t3r_state),
      .m_drb_rd_halves     (drb_rd),
      .m_drb_wr_halves     (drb_wr),
      .m_drb_urgent        (drb_urgent),
      .s_drg_gnt           (drg_gnt),
      .m_drb_set           (drb_set),
      .m_drb_way           (drb_way),
      .m_drb_wdata         (drb_wdata),
      .m_drb_wr_use        (drb_use),
      .m_drb_bank_set      (drb_bank_set),
      .m_drb_bank_way      (drb_bank_way),
      .s_drr_data          (drr_data),
      .m_dsw_valid         (dsw_valid),
      .m_dsw_set           (dsw_set),
      .m_dsw_way           (dsw_way),
      .m_own_valid         (own_valid),
      .m_own_line          (own_line),
      .m_own_set           (own_set),
      .m_own_tid           (own_tid),
      .s_own_status        (own_status),
      .s_own_id            (own_id),
      .s_wk_valid          (wk_valid),
      .s_wk_kind           (wk_kind),
      .s_wk_id             (wk_id),
      .s_wk_err            (wk_err),
      .m_lk_valid          (lk_valid),
      .m_lk_line           (lk_line),
      .m_lk_set            (lk_set),
      .m_lk_way            (lk_way),
      .m_vis_valid         (vis_valid),
      .m_vis_tid           (vis_tid),
      .m_vis_addr          (vis_addr),
      .m_vis_mask          (vis_mask),
      .m_vis_data          (vis_data),
      .m_ucw_valid         (ucw_valid),
      .m_ucw_addr          (ucw_addr),
      .m_ucw_size          (ucw_size),
      .m_ucw_mask          (ucw_mask),
      .m_ucw_data          (ucw_data),
      .s_ucw_ready         (ucw_ready),
      .s_ucw_rsp_valid     (ucw_rsp_valid),
      .s_ucw_rsp_error     (ucw_rsp_error),
      .m_alu_func          (alu_func),
      .m_alu_size          (alu_size),
      .m_alu_old           (alu_old),
      .m_alu_opnd          (alu_opnd),
      .s_alu_new           (alu_new),
      .m_scq_valid         (scq_valid),
      .m_scq_tid           (scq_tid),
      .m_scq_line          (scq_line),
      .s_sc_ok             (sc_ok),
      .m_amores_valid      (amores_valid),
      .m_amores_tid        (amores_tid),
      .m_amores_rob        (amores_rob),
      .m_amores_data       (amores_data),
      .m_amores_exc        (amores_exc),
      .m_amores_cause      (amores_cause),
      .m_amores_tval       (amores_tval),
      .s_amores_ready      (amores_ready),
      .m_sqst_valid        (sqst_valid),
      .m_sqst_tid          (sqst_tid),
      .m_sqst_rob          (sqst_rob),
      .m_st_err_set        (st_err_set)
  );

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
  typedef struct {
    int id;
    int at;
  } wake_t;
  wake_t wakes[$];
  bit own_pend = 0;
  int own_next_id = 0;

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
      own_status = 2'd1;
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
    if (n_grant == 0 || n_fault == 0 || n_early == 0) fail("a case was not reached");
    if (use_sc && n_sc == 0) fail("no SC was checked");
    if (errors != 0) $fatal(1, "sq_tval: %0d errors", errors);
    $display("sq_tval: PASS");
    $finish;
  end

endmodule
