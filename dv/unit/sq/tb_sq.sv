// Store queue unit testbench with a reference model of forwarding, drain order and memory.
`timescale 1ns / 1ps
`include "lvl_defs.vh"

module tb_sq;

  parameter THREADS = 4;
  parameter SQ_ENTRIES = 48;
  parameter CYCLES = 20000;

  localparam T = THREADS;
  localparam N = SQ_ENTRIES;
  localparam PART = N / T;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam LINES = 16;  // line pool: sets 0 to 7, ways 0 and 1
  localparam NONE = 32'h7fff_ffff;

  // DUT
  `include "tb_sq_dut.svh"

  // ---------------------------------------------------------------------------
  // KNOBS AND COUNTERS
  // ---------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int p_disp = 60, p_saw = 70, p_sdw = 70, p_commit = 70, p_flush = 1, p_fwd = 60;
  int p_bank = 70, p_t3 = 85, p_probe = 2, p_exc = 2, p_mmio = 2, p_amo = 4, p_sc = 4, p_fence = 1;
  int p_split = 8, p_fill_err = 5, p_amores = 80, p_lr = 5, p_ucw_err = 10;
  int n_fwd_part = 0, n_fwd_shadow = 0;
  int n_vis = 0, n_fwd_hit = 0, n_fwd_data = 0, n_fwd_drain = 0, n_fwd_pred = 0, n_fwd_none = 0;
  int n_fwd_fence = 0, n_fwd_sc_hold = 0, n_fwd_amosc = 0, n_fwd_bypass = 0, n_amo = 0, n_sc_ok = 0, n_sc_fail = 0;
  int n_drop = 0, n_mmio = 0, n_stdone = 0, n_flush = 0, n_resets = 0;
  int n_own = 0, n_two_bank = 0;
  bit perf;
  int perf_start_vis, perf_start_cycle;
  longint occ_sum, committed_sum;
  int slot_hist[16];

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // ADDRESS POOL AND L1 MODEL
  // ---------------------------------------------------------------------------
  function automatic [49:0] line_addr(input int i);
    line_addr = {44'h100 + 44'(i / 8), 6'(i % 8)};
  endfunction
  function automatic int line_index(input [49:0] line);
    line_index = -1;
    for (int i = 0; i < LINES; i++) if (line_addr(i) == line) line_index = i;
  endfunction

  logic [63:0] l1_mem[LINES][8];  // data the bank writes leave in the L1
  logic [63:0] ref_mem[LINES][8];  // reference memory from the visibility trace
  logic [6:0] l1_chk[LINES][16];  // check bits of each half

  // Data code
  // The columns are taken from the codec through its ports, because the code itself is the
  // codec's to check. The testbench says when they differ from the masks of the interface
  // specification, section Error protection.
  localparam logic [31:0] CODE_MASK[7] = '{
      32'h0894_965B,
      32'h1129_2AAD,
      32'h224E_4D36,
      32'h4470_71C7,
      32'h8783_81F8,
      32'hF803_FE00,
      32'hFFFC_0000
  };
  wire [6:0] code_column[32];
  for (genvar i = 0; i < 32; i++) begin : g_column
    lvl_secded u_column (
        .s_data         (32'd1 << i),
        .s_check        (7'd0),
        .s_poison       (1'b0),
        .m_check        (code_column[i]),
        .m_data         (),
        .m_single       (),
        .m_uncorrectable(),
        .m_poisoned     (),
        .m_syndrome     ()
    );
  end
  function automatic logic [6:0] encode(input logic [31:0] d);
    encode = '0;
    for (int i = 0; i < 32; i++) if (d[i]) encode = encode ^ code_column[i];
  endfunction
  initial begin
    bit spec_code;
    #0.5;
    spec_code = 1;
    for (int i = 0; i < 32; i++)
      for (int j = 0; j < 7; j++) if (code_column[i][j] != CODE_MASK[j][i]) spec_code = 0;
    if (!spec_code) $display("sq: note: the codec's columns differ from the specification's masks");
    for (int i = 0; i < LINES; i++)
      for (int w = 0; w < 8; w++) begin
        l1_chk[i][w*2] = encode(l1_mem[i][w][31:0]);
        l1_chk[i][w*2+1] = encode(l1_mem[i][w][63:32]);
      end
  end
  logic [1:0] l1_state[LINES];
  int fill_pending[LINES];  // cycle of fill, or NONE
  int fill_id[LINES];
  bit fill_err[LINES];
  bit fill_alloc[LINES];
  int fill_owner[LINES];
  bit failed_line[T][LINES];  // ownership of the line failed for the thread's drain
  int own_req_tid;

  function automatic bit locked(input int li);
    locked = 0;
    for (int s = 0; s < 6; s++) if (lk_valid[s] && lk_line[s*50+:50] == line_addr(li)) locked = 1;
  endfunction

  // Tag response for the requested set, one cycle after the grant
  reg t3_allow;
  assign t3_gnt = t3q_valid && t3_allow;
  always @(posedge clk) begin
    if (t3_gnt) begin
      t3r_tags  <= '0;
      t3r_state <= '0;
      for (int i = 0; i < LINES; i++) begin
        if (i % 8 == t3q_set) begin
          t3r_tags[(i/8)*44+:44] <= 44'h100 + 44'(i / 8);
          t3r_state[(i/8)*2+:2]  <= l1_state[i];
        end
      end
    end
  end

  // Bank grants: a busy bank refuses both of its halves
  reg [7:0] bank_busy;
  function automatic [15:0] grant(input [15:0] want, input [7:0] busy, input urgent);
    grant = '0;
    for (int b = 0; b < 8; b++) if (urgent || !busy[b]) grant[b*2+:2] = want[b*2+:2];
  endfunction
  assign drg_gnt = grant(drb_rd | drb_wr, bank_busy, drb_urgent);

  // Read data two cycles after the request, from the address of the access cycle
  reg [15:0] rd_own_reg;
  always @(posedge clk) rd_own_reg <= drg_gnt & drb_rd;
  always @(posedge clk) begin
    for (int h = 0; h < 16; h++) begin
      if (rd_own_reg[h]) begin
        int li;
        li = -1;
        for (int i = 0; i < LINES; i++) if (i % 8 == drb_set && i / 8 == drb_way) li = i;
        drr_data[h*32+:32] <= (li >= 0) ? l1_mem[li][h/2][(h%2)*32+:32] : 32'hdead_beef;
        drr_check[h*7+:7] <= (li >= 0) ? l1_chk[li][h] : 7'h55;
      end else begin
        drr_data[h*32+:32]  <= 32'hx;
        drr_check[h*7+:7] <= 7'hx;
      end
    end
  end

  // ALU reference
  function automatic [63:0] amo_calc(input [3:0] f, input [1:0] size, input [63:0] a,
                                     input [63:0] b);
    logic [63:0] x, y, r;
    bit w;
    w = size != 2'd3;
    x = w ? {{32{a[31]}}, a[31:0]} : a;
    y = w ? {{32{b[31]}}, b[31:0]} : b;
    case (f)
      `LVL_AMO_SWAP: r = y;
      `LVL_AMO_ADD: r = x + y;
      `LVL_AMO_XOR: r = x ^ y;
      `LVL_AMO_AND: r = x & y;
      `LVL_AMO_OR: r = x | y;
      `LVL_AMO_MIN: r = ($signed(x) < $signed(y)) ? x : y;
      `LVL_AMO_MAX: r = ($signed(x) < $signed(y)) ? y : x;
      `LVL_AMO_MINU: r = (w ? (x[31:0] < y[31:0]) : (x < y)) ? x : y;
      default: r = (w ? (x[31:0] < y[31:0]) : (x < y)) ? y : x;
    endcase
    amo_calc = w ? {{32{r[31]}}, r[31:0]} : r;
  endfunction
  assign alu_new = amo_calc(alu_func, alu_size, alu_old, alu_opnd);

  // Reservations
  bit resv_valid[T];
  bit resv_clear[T];  // reservation lost at the end of this cycle
  logic [49:0] resv_line[T];
  assign sc_ok = resv_valid[scq_tid] && resv_line[scq_tid] == scq_line;

  // ---------------------------------------------------------------------------
  // QUEUE MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int inst;
    bit wrap;
    int tid;
    int op;
    int size;
    int amo;
    int rob;
    bit committed;
    bit started;
    int alloc_cycle;
    int gone_cycle;
    int saw0_cycle;
    int saw1_cycle;
    int done_cycle;
    int split_cycle;
    int sdw_cycle;
    bit split;
    bit err;
    bit mmio;
    bit p0;
    bit p1;
    logic [52:0] word0;
    logic [52:0] word1;
    logic [7:0] mask0;
    logic [7:0] mask1;
    logic [63:0] raw;
    int units_done;
    bit stdone;
    bit result;
    bit sc_pass;
    bit sc_checked;
    int size_bytes;
    int offset;
  } entry_t;

  entry_t ent[N];
  int inst_count = 0;
  int rob_next[T];
  int tail_idx[T];
  bit tail_wrap[T];
  int ucw_wait = NONE;
  logic [49:0] own_req_line[T];
  int last_own_line[T];

  function automatic int base_of(input int t);
    base_of = t * PART;
  endfunction
  function automatic bit older(input bit aw, input int ai, input bit bw, input int bi);
    older = (aw == bw) ? (ai < bi) : (ai >= bi);
  endfunction
  function automatic [63:0] lanes(input int e);
    lanes = (ent[e].raw << (8 * ent[e].offset)) | (ent[e].offset == 0 ? 64'd0 : ent[e].raw >> (64 - 8 * ent[e].offset));
  endfunction
  function automatic bit present(input int e, input int c);
    present = ent[e].alloc_cycle < c && ent[e].gone_cycle > c;
  endfunction
  function automatic int units_of(input int e);
    if (ent[e].op == `LVL_OP_FENCE || ent[e].err || ent[e].mmio) units_of = 0;
    else if (ent[e].op == `LVL_OP_SC) units_of = ent[e].sc_pass ? 1 : 0;
    else if (ent[e].op == `LVL_OP_STORE && ent[e].split) units_of = 2;
    else units_of = 1;
  endfunction

  // Count of valid model entries per thread
  function automatic int occupancy(input int t);
    occupancy = 0;
    for (int e = 0; e < N; e++) if (ent[e].valid && ent[e].tid == t) occupancy++;
  endfunction

  // Oldest uncommitted valid entry of a thread, or -1
  function automatic int oldest_uncommitted(input int t);
    int best;
    best = -1;
    for (int e = 0; e < N; e++) begin
      if (ent[e].valid && ent[e].tid == t && !ent[e].committed) begin
        if (best < 0 || older(ent[e].wrap, e, ent[best].wrap, best)) best = e;
      end
    end
    oldest_uncommitted = best;
  endfunction

  // ---------------------------------------------------------------------------
  // FORWARDING MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int start;
    int tid;
    logic [8:0] idx;
    logic [7:0] mask;
    bit tail_w;
    int tail_i;
    bit pred_valid;
    bit pred_w;
    int pred_i;
    logic [43:0] hi;
    bit kill;
    int cand_e[$];
    int cand_inst[$];
    int cand_part[$];
    bit cand_cover[$];
    logic [7:0] cand_mask[$];
    logic [7:0] hit_bytes;
    int fence_e[$];
    int fence_inst[$];
    int sel;
    int sel_part;
    bit sel_cover;
    int fsel;
  } query_t;

  query_t q[2][4];  // per pipe, by LS0 cycle modulo 4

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
    wk_valid = '0;
    ucw_rsp_valid = 0;
    ucw_rsp_error = 0;
    saw_exc = 0;
    saw_mmio = 0;
  endtask

  task automatic model_reset();
    for (int e = 0; e < N; e++) begin
      ent[e].valid = 0;
      ent[e].gone_cycle = NONE;
      ent[e].alloc_cycle = NONE;
    end
    for (int t = 0; t < T; t++) begin
      tail_idx[t] = base_of(t);
      tail_wrap[t] = 0;
      resv_valid[t] = 0;
      last_own_line[t] = -1;
      err_balance[t] = 0;
      pending_amo[t] = 0;
      for (int i = 0; i < LINES; i++) failed_line[t][i] = 0;
      resv_clear[t] = 0;
    end
    for (int i = 0; i < LINES; i++) begin
      fill_pending[i] = NONE;
      l1_state[i] = perf ? 2'd2 : 2'($urandom_range(0, 3));
    end
    for (int p = 0; p < 2; p++) for (int k = 0; k < 4; k++) q[p][k].valid = 0;
    ucw_wait = NONE;
    wakes.delete();
    left_amo.delete();
    own_pend = -1;
  endtask

  // Dispatch a group for one thread
  task automatic do_dispatch();
    int t, count, free, e;
    t = perf ? 0 : $urandom_range(0, T - 1);
    count = $urandom_range(1, 4);
    free = PART - occupancy(t);
    // The core dispatches no group of a thread in the cycle of its flush.
    if (flush_valid && flush_tid == t) return;
    if (count > free) return;
    disp_tid = 2'(t);
    for (int k = 0; k < count; k++) begin
      int op, r;
      r = $urandom_range(0, 99);
      op = (r < p_amo) ? `LVL_OP_AMO : (r < p_amo + p_sc) ? `LVL_OP_SC :
           (r < p_amo + p_sc + p_fence) ? `LVL_OP_FENCE : `LVL_OP_STORE;
      disp_valid[k] = 1;
      disp_op[k*3+:3] = 3'(op);
      disp_size[k*2+:2] = (op == `LVL_OP_AMO || op == `LVL_OP_SC || perf) ?
          2'($urandom_range(2, 3)) : 2'($urandom_range(0, 3));
      disp_amo[k*4+:4] = 4'($urandom_range(0, 8));
      disp_rob[k*8+:8] = 8'(rob_next[t]);
      disp_pch[k*8+:8] = 8'($urandom);
      alloc_sq_id[k*ID_W+:ID_W] = ID_W'(tail_idx[t]);
      e = tail_idx[t];
      if (ent[e].valid) begin
        fail($sformatf(
             "model: dispatch onto a valid entry %0d (occupancy %0d, dut head %h tail %h)",
             e,
             occupancy(
                 t
             ),
             sq_head[t*POS_W+:POS_W],
             sq_tail[t*POS_W+:POS_W]
             ));
        for (int i = 0; i < N; i++)
        if (ent[i].valid)
          $display(
              "  e%0d w%0d rob %0d c %0d op %0d",
              i,
              ent[i].wrap,
              ent[i].rob,
              ent[i].committed,
              ent[i].op
          );
      end
      ent[e] = '{
          valid: 1,
          inst: inst_count,
          wrap: tail_wrap[t],
          tid: t,
          op: op,
          size: disp_size[k*2+:2],
          amo: disp_amo[k*4+:4],
          rob: rob_next[t],
          alloc_cycle: cycle,
          gone_cycle: NONE,
          saw0_cycle: NONE,
          saw1_cycle: NONE,
          done_cycle: NONE,
          split_cycle: NONE,
          sdw_cycle: NONE,
          default: 0
      };
      ent[e].size_bytes = 1 << disp_size[k*2+:2];
      inst_count++;
      rob_next[t] = (rob_next[t] + 1) % 256;
      tail_idx[t]++;
      if (tail_idx[t] == base_of(t) + PART) begin
        tail_idx[t]  = base_of(t);
        tail_wrap[t] = !tail_wrap[t];
      end
    end
  endtask

  // Store address of one part
  task automatic do_saw();
    int cands[$];
    int e, li, w, off, bytes;
    for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].op != `LVL_OP_FENCE && ent[i].alloc_cycle < cycle &&
          ent[i].done_cycle == NONE && !ent[i].err)
        cands.push_back(i);
    if (cands.size() == 0) return;
    e = cands[$urandom_range(0, cands.size()-1)];
    if (perf)
      for (int i = 0; i < cands.size(); i++)
        if (older(ent[cands[i]].wrap, cands[i], ent[e].wrap, e)) e = cands[i];
    saw_valid = 1;
    saw_id = ID_W'(e);
    saw_mmio = 0;
    saw_exc = 0;
    if (ent[e].saw0_cycle == NONE) begin
      li = $urandom_range(0, LINES - 1);
      w = $urandom_range(0, 7);
      bytes = ent[e].size_bytes;
      if (ent[e].op == `LVL_OP_STORE && $urandom_range(
              0, 99
          ) < p_split && bytes > 1 && !(li % 8 == 7 && w == 7))
        off = $urandom_range(8 - bytes + 1, 7);
      else off = ($urandom_range(0, 7) / bytes) * bytes % 8;
      if (off + bytes > 8) ent[e].split = 1;
      ent[e].offset = off;
      ent[e].word0  = {line_addr(li), 3'(w)};
      ent[e].word1  = ent[e].word0 + 1;
      ent[e].mask0  = 8'((((1 << bytes) - 1) << off) & 8'hff);
      ent[e].mask1  = 8'(((1 << bytes) - 1) >> (8 - off));
      ent[e].mmio   = ent[e].op == `LVL_OP_STORE && !ent[e].split && $urandom_range(0, 99) < p_mmio;
      if (ent[e].op == `LVL_OP_SC && $urandom_range(0, 99) < 60) begin
        resv_valid[ent[e].tid] = 1;
        resv_line[ent[e].tid]  = line_addr(li);
      end
      saw_part = 0;
      saw_word = ent[e].word0;
      saw_mask = ent[e].mask0;
      saw_last = !ent[e].split;
      saw_mmio = ent[e].mmio;
      if ($urandom_range(0, 199) < p_exc) begin
        saw_exc = 1;
        saw_cause = `LVL_EXC_ST_PAGE;
        saw_tval = {$urandom, $urandom};
        ent[e].err = 1;
        ent[e].raw = saw_tval;
        ent[e].done_cycle = cycle;
      end else begin
        ent[e].p0 = 1;
        ent[e].saw0_cycle = cycle;
        if (ent[e].split) ent[e].split_cycle = cycle;
        else ent[e].done_cycle = cycle;
      end
    end else begin
      saw_part = 1;
      saw_word = ent[e].word1;
      saw_mask = ent[e].mask1;
      saw_last = 1;
      ent[e].p1 = 1;
      ent[e].saw1_cycle = cycle;
      ent[e].done_cycle = cycle;
    end
  endtask

  task automatic do_sdw();
    int cands[$];
    int e;
    for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].op != `LVL_OP_FENCE && ent[i].alloc_cycle < cycle && ent[i].sdw_cycle == NONE)
        cands.push_back(i);
    if (cands.size() == 0) return;
    e = cands[$urandom_range(0, cands.size()-1)];
    if (perf)
      for (int i = 0; i < cands.size(); i++)
        if (older(ent[cands[i]].wrap, cands[i], ent[e].wrap, e)) e = cands[i];
    sdw_valid = 1;
    sdw_id = ID_W'(e);
    sdw_data = {$urandom, $urandom};
    if (ent[e].size_bytes < 8) sdw_data = sdw_data & ((64'd1 << (8 * ent[e].size_bytes)) - 1);
    if (!ent[e].err) ent[e].raw = sdw_data;
    ent[e].sdw_cycle = cycle;
  endtask

  // Commit the oldest completed micro-ops of one thread, or flush an excepting one
  task automatic do_commit();
    int t, n, e;
    t = perf ? 0 : $urandom_range(0, T - 1);
    n = 0;
    if (pending_amo[t]) begin
      if (!pending_amo_result[t]) return;
      pending_amo[t] = 0;
      n = 1;
    end
    for (int k = n; k < 4; k++) begin
      e = oldest_uncommitted(t);
      if (e < 0) break;
      if (ent[e].err) begin
        if (n == 0 && ent[e].stdone | ent[e].result | (ent[e].op != `LVL_OP_STORE)) begin
          flush_valid = 1;
          flush_tid   = 2'(t);
          flush_rob   = 8'(ent[e].rob);
        end
        break;
      end
      if (ent[e].op == `LVL_OP_STORE && !ent[e].stdone) break;
      if ((ent[e].op == `LVL_OP_AMO || ent[e].op == `LVL_OP_SC) && !ent[e].result) break;
      ent[e].committed = 1;
      n++;
    end
    if (n > 0) begin
      commit_valid = 1;
      commit_tid   = 2'(t);
      commit_count = 3'(n);
    end
  endtask

  task automatic do_flush();
    int t, e, cands[$];
    t = $urandom_range(0, T - 1);
    for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == t && !ent[i].committed && !ent[i].started)
        cands.push_back(i);
    if (cands.size() == 0) return;
    e = cands[$urandom_range(0, cands.size()-1)];
    flush_valid = 1;
    flush_tid = 2'(t);
    flush_rob = 8'(ent[e].rob);
  endtask

  // Apply a flush to the model
  task automatic model_flush(input int t, input int rob);
    int killed;
    killed = 0;
    for (int e = 0; e < N; e++) begin
      if (ent[e].valid && ent[e].tid == t && !ent[e].committed && !ent[e].started &&
          ((ent[e].rob - rob) & 255) < 128) begin
        ent[e].valid = 0;
        ent[e].gone_cycle = cycle + 1;
        killed++;
        if ($test$plusargs("trace"))
          $display("[%0d] flush t%0d rob %0d kills e%0d rob %0d", cycle, t, rob, e, ent[e].rob);
      end
    end
    // The ROB hands out the flushed IDs again.
    rob_next[t] = rob;

    // Loads of the thread in flight are flushed with it.
    for (int p = 0; p < 2; p++) for (int k = 0; k < 4; k++) if (q[p][k].tid == t) q[p][k].valid = 0;
    for (int k = 0; k < killed; k++) begin
      if (tail_idx[t] == base_of(t)) begin
        tail_idx[t]  = base_of(t) + PART - 1;
        tail_wrap[t] = !tail_wrap[t];
      end else tail_idx[t]--;
    end
    n_flush++;
  endtask

  // Forwarding query on one pipe
  task automatic do_fwd(input int p);
    int t, li, w, bytes, off, back, e;
    int cands[$];
    t = $urandom_range(0, T - 1);
    li = $urandom_range(0, LINES - 1);
    w = $urandom_range(0, 7);
    bytes = 1 << $urandom_range(0, 3);
    off = ($urandom_range(0, 7) / bytes) * bytes % 8;
    // Most loads aim at a word that a store of the thread writes.
    if ($urandom_range(0, 99) < 70) begin
      for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == t && ent[i].saw0_cycle != NONE) cands.push_back(i);
      if (cands.size() > 0) begin
        e  = cands[$urandom_range(0, cands.size()-1)];
        li = line_index(ent[e].word0[52:3]);
        w  = ent[e].word0[2:0];
        if ($urandom_range(0, 1)) begin
          bytes = ent[e].size_bytes;
          off   = ent[e].offset;
          if (off + bytes > 8) bytes = 1;
        end
      end
      cands.delete();
    end
    fq_valid[p] = 1;
    fq_tid[p*2+:2] = 2'(t);
    fq_idx[p*9+:9] = {line_addr(li), 3'(w)} & 9'h1ff;
    fq_mask[p*8+:8] = 8'(((1 << bytes) - 1) << off);
    // The load sits at the tail or a few stores before it.
    e = tail_idx[t];
    fq_tail[p*POS_W+:POS_W] = {tail_wrap[t], ID_W'(tail_idx[t])};
    back = $urandom_range(0, 3);
    for (int k = 0; k < back; k++) begin
      int prev;
      bit pw;
      prev = (e == base_of(t)) ? base_of(t) + PART - 1 : e - 1;
      pw   = (e == base_of(t)) ? !fq_tail[p*POS_W+ID_W] : fq_tail[p*POS_W+ID_W];
      if (!ent[prev].valid || ent[prev].tid != t || ent[prev].alloc_cycle >= cycle) break;
      e = prev;
      fq_tail[p*POS_W+:POS_W] = {pw, ID_W'(e)};
    end
    for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == t && older(
              ent[i].wrap, i, fq_tail[p*POS_W+ID_W], fq_tail[p*POS_W+:ID_W]
          ))
        cands.push_back(i);
    fq_pred_valid[p] = cands.size() > 0 && $urandom_range(0, 3) == 0;
    if (fq_pred_valid[p]) begin
      int pe;
      pe = cands[$urandom_range(0, cands.size()-1)];
      fq_pred_pos[p*POS_W+:POS_W] = {ent[pe].wrap, ID_W'(pe)};
    end
    begin
      int k;
      k = cycle % 4;
      q[p][k].valid = 1;
      q[p][k].start = cycle;
      q[p][k].tid = t;
      q[p][k].idx = fq_idx[p*9+:9];
      q[p][k].mask = fq_mask[p*8+:8];
      q[p][k].tail_w = fq_tail[p*POS_W+ID_W];
      q[p][k].tail_i = fq_tail[p*POS_W+:ID_W];
      q[p][k].pred_valid = fq_pred_valid[p];
      q[p][k].pred_w = fq_pred_pos[p*POS_W+ID_W];
      q[p][k].pred_i = fq_pred_pos[p*POS_W+:ID_W];
      q[p][k].hi = line_addr(li) >> 6;
      q[p][k].kill = 0;
      q[p][k].sel = -1;
      q[p][k].sel_part = 0;
      q[p][k].sel_cover = 0;
      q[p][k].fsel = -1;
      q[p][k].cand_e.delete();
      q[p][k].cand_inst.delete();
      q[p][k].cand_part.delete();
      q[p][k].cand_cover.delete();
      q[p][k].cand_mask.delete();
      q[p][k].hit_bytes = 0;
      q[p][k].fence_e.delete();
      q[p][k].fence_inst.delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN LOOP
  // ---------------------------------------------------------------------------
  int reset_at;
  int stop_at;

  initial begin
    for (int t = 0; t < T; t++) begin
      part_base[t*ID_W+:ID_W] = ID_W'(base_of(t));
      part_size[t*POS_W+:POS_W] = POS_W'(PART);
      part_end[t*POS_W+:POS_W] = POS_W'(base_of(t) + PART);
      rob_next[t] = $urandom_range(0, 255);
    end
    for (int i = 0; i < LINES; i++)
    for (int w = 0; w < 8; w++) begin
      l1_mem[i][w]  = {$urandom, $urandom};
      ref_mem[i][w] = l1_mem[i][w];
    end
    if (!$value$plusargs("cycles=%d", stop_at)) stop_at = CYCLES;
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
    if ($test$plusargs("noflush")) p_flush = 0;
    // Store bandwidth: one thread, aligned words to random resident lines, 1.7 loads a cycle holding 21% of the banks
    perf = $test$plusargs("perf");
    if (perf) begin
      p_disp = 100;
      p_saw = 100;
      p_sdw = 100;
      p_commit = 100;
      p_flush = 0;
      p_fwd = 0;
      p_bank = 79;
      p_t3 = 100;
      p_probe = 0;
      p_exc = 0;
      p_mmio = 0;
      p_amo = 0;
      p_sc = 0;
      p_fence = 0;
      p_split = 0;
      p_fill_err = 0;
    end
    reset_at = perf ? stop_at + 1 : stop_at / 2;
    clear_inputs();
    model_reset();
    bank_busy = '0;
    t3_allow = 1;
    amores_ready = 1;
    ucw_ready = 0;
    turn_valid = '0;
    repeat (3) @(posedge clk);
    #0.1 rst = 0;
    forever begin
      // Inputs for this cycle
      clear_inputs();
      if (rst) begin
        @(negedge clk);
        @(posedge clk);
        #0.1;
        continue;
      end
      if ($urandom_range(0, 999) < p_flush * 10) do_flush();
      else if ($urandom_range(0, 99) < p_commit) do_commit();
      if ($urandom_range(0, 99) < p_disp) do_dispatch();
      if ($urandom_range(0, 99) < p_saw) do_saw();
      if ($urandom_range(0, 99) < p_sdw) do_sdw();
      for (int p = 0; p < 2; p++) if ($urandom_range(0, 99) < p_fwd) do_fwd(p);
      for (int p = 0; p < 2; p++) begin
        int s;
        s = (cycle - 2) % 4;
        if (cycle >= 2 && q[p][s].valid && q[p][s].start == cycle - 2) begin
          fq_pa_hi[p*44+:44] = q[p][s].hi;
          fq_kill[p] = $urandom_range(0, 19) == 0;
          q[p][s].kill = fq_kill[p];
        end
      end
      for (int t = 0; t < T; t++) begin
        int e;
        e = oldest_uncommitted(t);
        turn_valid[t] = e >= 0 || pending_amo[t];
        turn_rob[t*8+:8] = pending_amo[t] ? 8'(pending_amo_rob[t]) : (e >= 0) ? 8'(ent[e].rob) : 8'd0;
      end
      for (int b = 0; b < 8; b++) bank_busy[b] = $urandom_range(0, 99) >= p_bank;
      t3_allow = $urandom_range(0, 99) < p_t3;
      amores_ready = $urandom_range(0, 99) < p_amores;
      ucw_ready = $urandom_range(0, 1);
      drive_wakes();
      if (ucw_wait != NONE && cycle >= ucw_wait) begin
        ucw_rsp_valid = 1;
        ucw_rsp_error = $urandom_range(0, 99) < p_ucw_err;
        ucw_wait = NONE;
      end
      sqe_id = ID_W'($urandom_range(0, N - 1));

      @(negedge clk);
      observe();

      @(posedge clk);
      #0.1;
      cycle++;
      if (cycle == reset_at) begin
        rst = 1;
        n_resets++;
        repeat (2) begin
          clear_inputs();
          @(posedge clk);
          #0.1;
          cycle++;
        end
        model_reset();
        rst = 0;
      end
      if (perf) begin
        occ_sum += occupancy(0);
        for (int e = 0; e < N; e++) if (ent[e].valid && ent[e].committed) committed_sum++;
        for (int sl = 0; sl < 6; sl++) slot_hist[dut.u_drain.u_group.sl_state_reg[sl]]++;
      end
      if (cycle == stop_at / 2) begin
        perf_start_vis   = n_vis;
        perf_start_cycle = cycle;
      end
      if (cycle >= stop_at) finish();
    end
  end

  // ---------------------------------------------------------------------------
  // L2 SIDE: OWNERSHIP, FILLS, WAKES, PROBES
  // ---------------------------------------------------------------------------
  int own_pend = -1;  // line index asked last cycle
  int own_next_id = 0;
  typedef struct {
    int kind;
    int id;
    bit err;
    int at;
  } wake_t;
  wake_t wakes[$];

  task automatic drive_wakes();
    // Status of last cycle's ownership request
    if (own_pend >= 0) begin
      int li, r;
      li = own_pend;
      own_pend = -1;
      r = $urandom_range(0, 99);
      if (fill_pending[li] != NONE) begin
        own_status = 2'd0;
        own_id = 4'(fill_id[li]);
      end else if (r < 10) begin
        own_status = 2'd2;
        own_id = 0;
        wakes.push_back('{kind: `LVL_WAKE_MSHR_FREE, id: 0, err: 0,
                        at: cycle + $urandom_range(2, 20)});
      end else if (r < 18) begin
        own_status = 2'd3;
        own_id = 4'($urandom_range(0, 3));
        wakes.push_back('{kind: `LVL_WAKE_PUT_ACK, id: own_id, err: 0,
                        at: cycle + $urandom_range(2, 20)});
      end else begin
        own_status = 2'd1;
        own_id = 4'(own_next_id);
        own_next_id = (own_next_id + 1) % 16;
        fill_id[li] = own_id;
        fill_err[li] = $urandom_range(0, 99) < p_fill_err;
        fill_alloc[li] = 1;
        fill_owner[li] = own_req_tid;
        fill_pending[li] = cycle + $urandom_range(3, 30);
      end
    end else begin
      own_status = 2'($urandom);
      own_id = 4'($urandom);
    end

    // Fills complete
    for (int i = 0; i < LINES; i++) begin
      if (fill_pending[i] != NONE && cycle >= fill_pending[i]) begin
        fill_pending[i] = NONE;
        // A second ownership fill of a line that another group has since made M leaves it M.
        if (!fill_err[i] && l1_state[i] != 2'd3) l1_state[i] = 2'd2;
        else failed_line[fill_owner[i]][i] = 1;
        wakes.push_back('{kind: `LVL_WAKE_FILL, id: fill_id[i], err: fill_err[i], at: cycle});
      end
    end

    // One wake event a cycle on slot 0, with other slots carrying noise
    for (int k = 0; k < wakes.size(); k++) begin
      if (wakes[k].at <= cycle) begin
        wk_valid[0] = 1;
        wk_kind[2:0] = 3'(wakes[k].kind);
        wk_id[6:0] = 7'(wakes[k].id);
        wk_err[0] = wakes[k].err;
        wakes.delete(k);
        break;
      end
    end
    wk_valid[3:1] = 3'($urandom);
    wk_kind[11:3] = 9'($urandom);
    wk_id[27:7]   = 21'($urandom);

    // Probes and LRs on unlocked lines
    if ($urandom_range(0, 99) < p_probe) begin
      int li;
      li = $urandom_range(0, LINES - 1);
      if (!locked(li) && l1_state[li] != 0) begin
        l1_state[li] = $urandom_range(0, 1);
        for (int t = 0; t < T; t++) if (resv_line[t] == line_addr(li)) resv_valid[t] = 0;
      end
    end
    for (int t = 0; t < T; t++) begin
      if (resv_clear[t]) resv_valid[t] = 0;
      resv_clear[t] = 0;
      if ($urandom_range(0, 99) < p_lr) begin
        resv_valid[t] = 1;
        resv_line[t]  = line_addr($urandom_range(0, LINES - 1));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // OBSERVE AND CHECK
  // ---------------------------------------------------------------------------
  // Bank writes land at the end of the access cycle.
  task automatic apply_bank_write();
    int banks;
    banks = 0;
    for (int b = 0; b < 8; b++) begin
      int li;
      if (drb_use[b*2+:2] == 0) continue;
      banks++;
      li = -1;
      for (int i = 0; i < LINES; i++)
        if (i % 8 == drb_bank_set[b*6+:6] && i / 8 == drb_bank_way[b*3+:3]) li = i;
      if (li < 0) begin
        fail($sformatf("bank %0d write to set %0d way %0d holds no pool line", b, drb_bank_set[b*6+:6],
                       drb_bank_way[b*3+:3]));
        continue;
      end
      // The line state goes to M after the lookup, before the first write.
      if (l1_state[li] != 2'd3) fail($sformatf("bank write to line %0d in state %0d", li, l1_state[li]));
      for (int h = b * 2; h < b * 2 + 2; h++) begin
        if (!drb_use[h]) continue;
        l1_mem[li][h/2][(h%2)*32+:32] = drb_wdata[h*32+:32];
        l1_chk[li][h] = drb_check[h*7+:7];
        if (drb_check[h*7+:7] !== encode(drb_wdata[h*32+:32]))
          fail($sformatf("line %0d half %0d written with check %h, code of its data %h", li, h,
                         drb_check[h*7+:7], encode(drb_wdata[h*32+:32])));
      end
    end
    if (banks == 2) n_two_bank++;
  endtask

  // The oldest entry of a thread that still has units to write
  function automatic int next_writer(input int t);
    int best;
    best = -1;
    for (int e = 0; e < N; e++) begin
      if (ent[e].valid && ent[e].tid == t && ent[e].units_done < units_of(e)) begin
        if (best < 0 || older(ent[e].wrap, e, ent[best].wrap, best)) best = e;
      end
    end
    next_writer = best;
  endfunction

  task automatic check_vis(input int slot);
    int t, e, li, w;
    logic [55:0] addr;
    logic [ 7:0] mask;
    logic [63:0] data, exp_data, old;
    logic [52:0] word;
    logic [ 7:0] exp_mask;
    t = vis_tid[slot*2+:2];
    addr = vis_addr[slot*56+:56];
    mask = vis_mask[slot*8+:8];
    data = vis_data[slot*64+:64];
    li = line_index(addr[55:6]);
    w = addr[5:3];
    n_vis++;
    if (li < 0) begin
      fail($sformatf("vis address %h outside the pool", addr));
      return;
    end
    // Decide SC outcomes that the drain has fixed by now.
    e = next_writer(t);
    if (e < 0) begin
      fail($sformatf("vis from thread %0d with no store left to write", t));
      return;
    end
    // Every older entry of the thread must already have left.
    for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == t && older(
              ent[i].wrap, i, ent[e].wrap, e
          ) && units_of(
              i
          ) > ent[i].units_done)
        fail($sformatf("vis of entry %0d before older entry %0d", e, i));
    // Part 0 of a store split across lines is dropped alone after an ownership error on its line.
    if (ent[e].units_done == 0 && ent[e].split && addr == {ent[e].word1, 3'b000} &&
        failed_line[t][line_index(
            ent[e].word0[52:3]
        )] && ent[e].word1[52:3] != ent[e].word0[52:3]) begin
      ent[e].units_done = 1;
      err_balance[t]--;
      n_drop++;
    end
    word = (ent[e].units_done == 0) ? ent[e].word0 : ent[e].word1;
    exp_mask = (ent[e].units_done == 0) ? ent[e].mask0 : ent[e].mask1;
    if (!ent[e].committed && ent[e].op == `LVL_OP_STORE)
      fail($sformatf("vis of uncommitted store %0d", e));
    if (addr != {word, 3'b000} || mask != exp_mask) begin
      fail($sformatf(
           "vis t%0d entry %0d: addr %h mask %h, expected %h mask %h (op %0d split %0d done %0d units %0d committed %0d)",
           t,
           e,
           addr,
           mask,
           {
             word, 3'b000
           },
           exp_mask,
           ent[e].op,
           ent[e].split,
           ent[e].units_done,
           units_of(
               e
           ),
           ent[e].committed
           ));
      for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == t && ({ent[i].word0, 3'b000} == addr || {ent[i].word1, 3'b000} == addr))
        $display(
            "  candidate entry %0d op %0d split %0d mask0 %h mask1 %h committed %0d mmio %0d err %0d units_done %0d",
            i,
            ent[i].op,
            ent[i].split,
            ent[i].mask0,
            ent[i].mask1,
            ent[i].committed,
            ent[i].mmio,
            ent[i].err,
            ent[i].units_done
        );
      return;
    end
    old = ref_mem[li][w];
    if (ent[e].op == `LVL_OP_AMO) begin
      logic [63:0] o, opnd, r;
      o = old >> (8 * ent[e].offset);
      opnd = ent[e].raw;
      r = amo_calc(4'(ent[e].amo), 2'(ent[e].size), o, opnd);
      exp_data = r << (8 * ent[e].offset);
      ent[e].raw = (ent[e].size == 3) ? o : {{32{o[31]}}, o[31:0]};  // expected result
      n_amo++;
    end else exp_data = lanes(e);
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) begin
        if (data[b*8+:8] !== exp_data[b*8+:8])
          fail($sformatf(
               "vis t%0d entry %0d byte %0d: %h, expected %h",
               t,
               e,
               b,
               data[b*8+:8],
               exp_data[b*8+:8]
               ));
        ref_mem[li][w][b*8+:8] = exp_data[b*8+:8];
      end
    end
    // Reservations of other threads on the line are lost.
    for (int o = 0; o < T; o++) if (o != t && resv_line[o] == addr[55:6]) resv_clear[o] = 1;
    failed_line[t][li] = 0;
    ent[e].units_done++;
  endtask

  int head_prev[T];
  int vis_lines[$];

  task automatic observe();
    int c;
    bit found;
    c = cycle;

    // Error reports
    check_errors();

    // Dispatch IDs and tails
    for (int t = 0; t < T; t++)
      if (sq_tail[t*POS_W+:POS_W] != {tail_wrap[t], ID_W'(tail_idx[t])} && !(disp_valid != 0 && disp_tid == t))
        fail($sformatf(
             "tail of thread %0d: %h, model %h",
             t,
             sq_tail[t*POS_W+:POS_W],
             {
               tail_wrap[t], ID_W'(tail_idx[t])
             }
             ));

    // Entry read port
    if (ent[sqe_id].valid && ent[sqe_id].alloc_cycle < c &&
        (sqe_tid != ent[sqe_id].tid || sqe_pos != {ent[sqe_id].wrap, sqe_id} || sqe_op != ent[sqe_id].op))
      fail($sformatf("entry read port for %0d", sqe_id));

    // Started
    if (sqst_valid) begin
      int e;
      e = next_writer(sqst_tid);
      if (e < 0 || ent[e].rob != sqst_rob) begin
        int f;
        f = -1;
        for (int i = 0; i < N; i++)
        if (ent[i].valid && ent[i].tid == sqst_tid && ent[i].rob == sqst_rob) f = i;
        if (f < 0 || (ent[f].op != `LVL_OP_AMO && ent[f].op != `LVL_OP_SC))
          fail("start of an unknown AMO or SC");
        else ent[f].started = 1;
      end else ent[e].started = 1;
      if (turn_rob[sqst_tid*8+:8] != sqst_rob || !turn_valid[sqst_tid])
        fail("AMO or SC started out of its turn");
    end

    // SC decision: the model's reservation answers the check
    if (scq_valid) begin
      for (int i = 0; i < N; i++) begin
        if (ent[i].valid && ent[i].tid == scq_tid && ent[i].op == `LVL_OP_SC && ent[i].started && !ent[i].result &&
            !ent[i].sc_checked) begin
          ent[i].sc_checked = 1;
          ent[i].sc_pass = sc_ok;
          if (line_addr(line_index(scq_line)) != ent[i].word0[52:3])
            fail("SC check on the wrong line");
          if (sc_ok) n_sc_ok++;
          else n_sc_fail++;
        end
      end
      resv_clear[scq_tid] = 1;
    end

    // Visibility trace
    for (int s = 0; s < 2; s++) if (vis_valid[s]) check_vis(s);
    // Both parts of a store split inside one line become visible together.
    for (int e = 0; e < N; e++)
      if (ent[e].valid && ent[e].split && ent[e].units_done == 1 && ent[e].word0[52:3] == ent[e].word1[52:3])
        fail($sformatf("entry %0d: part 0 visible without part 1 in one line", e));
    if (vis_valid == 2'b10) fail("vis slot 1 without slot 0");
    if (dsw_valid) begin
      int li;
      li = -1;
      for (int i = 0; i < LINES; i++) if (i % 8 == dsw_set && i / 8 == dsw_way) li = i;
      if (li < 0 || !locked(li)) fail("state write to a line without a lock");
      else if (l1_state[li] != 2'd2 && l1_state[li] != 2'd3)
        fail($sformatf("state write to line %0d in state %0d", li, l1_state[li]));
      else l1_state[li] = 2'd3;
    end
    if (drb_use != 0) apply_bank_write();

    // Head movement: what left must have finished
    for (int t = 0; t < T; t++) begin
      logic [POS_W-1:0] h;
      h = sq_head[t*POS_W+:POS_W];
      for (int e = 0; e < N; e++) begin
        if (ent[e].valid && ent[e].tid == t && older(ent[e].wrap, e, h[ID_W], h[ID_W-1:0]))
          entry_left(e, t);
      end
    end

    // Entry valid bits agree with the model
    for (int e = 0; e < N; e++)
      if (ent[e].alloc_cycle != c && dut.ent_valid_reg[e] != ent[e].valid)
        fail($sformatf("entry %0d valid %0d, model %0d", e, dut.ent_valid_reg[e], ent[e].valid));

    // Every valid entry lies between head and tail
    for (int e = 0; e < N; e++) begin
      int t;
      logic [POS_W-1:0] h, tl;
      if (!dut.ent_valid_reg[e]) continue;
      t  = dut.ent_tid_reg[e*2+:2];
      h  = sq_head[t*POS_W+:POS_W];
      tl = sq_tail[t*POS_W+:POS_W];
      if (older(
              dut.ent_wrap_reg[e], e, h[ID_W], h[ID_W-1:0]
          ) || !older(
              dut.ent_wrap_reg[e], e, tl[ID_W], tl[ID_W-1:0]
          ))
        fail($sformatf("entry %0d (w%0d) outside head %h and tail %h", e, dut.ent_wrap_reg[e], h, tl
             ));
    end

    // Ownership request
    if (own_valid) begin
      int li;
      li = line_index(own_line);
      n_own++;
      if (li < 0) fail("ownership request outside the pool");
      else if (t3r_tags[(li/8)*44+:44] == 44'h100 + 44'(li / 8) && t3r_state[(li/8)*2+:2] >= 2'd2)
        fail("ownership request for a line that the lookup found unique");
      own_pend = li;
      own_req_tid = own_tid;
      own_req_line[own_tid] = own_line;
      last_own_line[own_tid] = li;
    end

    // Uncached writes
    if (ucw_valid && ucw_ready) begin
      int e;
      bit found;
      found = 0;
      for (int i = 0; i < N; i++) begin
        if (ent[i].valid && ent[i].mmio && ent[i].committed && {ent[i].word0, 3'(ent[i].offset)} == ucw_addr &&
            ent[i].mask0 == ucw_mask && sq_head[ent[i].tid*POS_W+:POS_W] == {ent[i].wrap, ID_W'(i)}) begin
          found = 1;
          ucw_tid_last = ent[i].tid;
          for (int b = 0; b < 8; b++) begin
            logic [63:0] d;
            d = lanes(i) >> (8 * b);
            if (ucw_mask[b] && ucw_data[b*8+:8] !== d[7:0]) fail("uncached write data");
          end
        end
      end
      if (!found) fail($sformatf("uncached write %h matches no committed MMIO store", ucw_addr));
      if (ucw_wait != NONE) fail("second uncached write in flight");
      ucw_wait = c + $urandom_range(2, 10);
      n_mmio++;
    end

    // Completion
    if (stdone_valid) begin
      int f;
      f = -1;
      n_stdone++;
      for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == stdone_tid && ent[i].rob == stdone_rob && ent[i].op == `LVL_OP_STORE)
        f = i;
      if (f < 0) fail($sformatf("stdone for unknown store t%0d rob %0d", stdone_tid, stdone_rob));
      else begin
        if (ent[f].stdone) fail("second stdone for one store");
        if (ent[f].err != stdone_exc) fail("stdone exception flag");
        if (!ent[f].err && (ent[f].done_cycle >= c || ent[f].sdw_cycle >= c))
          fail("stdone before address and data");
        if (ent[f].err && stdone_tval != ent[f].raw) fail("stdone tval");
        ent[f].stdone = 1;
      end
    end

    // AMO and SC results
    if (amores_valid) begin
      int f;
      f = -1;
      for (int i = 0; i < N; i++)
      if (ent[i].valid && ent[i].tid == amores_tid && ent[i].rob == amores_rob &&
            (ent[i].op == `LVL_OP_AMO || ent[i].op == `LVL_OP_SC))
        f = i;
      if (f < 0) begin
        // The entry may have left already: look for it by instance in the leavers.
        amo_left_match(found);
        if (!found) fail($sformatf("AMO result for unknown t%0d rob %0d", amores_tid, amores_rob));
      end else begin
        if (ent[f].err) begin
          if (!amores_exc || amores_tval != ent[f].raw) fail("AMO exception result");
        end else fail("AMO result while its entry is still queued");
        ent[f].result = 1;
      end
    end

    // Flush and commit
    if (flush_valid) model_flush(flush_tid, flush_rob);

    // Store errors, which may come a few cycles before or after the entry leaves
    for (int t = 0; t < T; t++) begin
      if (st_err_set[t]) err_balance[t]++;
      if (st_err_set[t] && $test$plusargs("trace"))
        $display("[%0d] st_err t%0d balance %0d", cycle, t, err_balance[t]);
      if (err_balance[t] > 1 || err_balance[t] < -1) begin
        fail($sformatf("store errors of thread %0d do not match dropped stores", t));
        err_balance[t] = 0;
      end
    end
    if (ucw_rsp_valid && ucw_rsp_error) err_balance[ucw_tid_last]--;

    check_forwarding();
  endtask

  int err_balance[T];
  int last_drop_cycle[T];
  int ucw_tid_last;
  typedef struct {
    int tid;
    int rob;
    bit sc;
    bit pass;
    logic [63:0] value;
    bit exc;
  } left_t;
  left_t left_amo[$];

  task automatic amo_left_match(output bit found);
    found = 0;
    for (int k = 0; k < left_amo.size(); k++) begin
      if (left_amo[k].tid == amores_tid && left_amo[k].rob == amores_rob) begin
        found = 1;
        if (pending_amo[amores_tid] && pending_amo_rob[amores_tid] == amores_rob)
          pending_amo_result[amores_tid] = 1;
        if (left_amo[k].exc) begin
          if (!amores_exc) fail("AMO after an ownership error returns no exception");
        end else if (left_amo[k].sc) begin
          if (amores_data != (left_amo[k].pass ? 64'd0 : 64'd1) || amores_exc)
            fail($sformatf("SC result %0d, expected %0d", amores_data, !left_amo[k].pass));
        end else if (amores_data != left_amo[k].value || amores_exc)
          fail($sformatf("AMO result %h, expected %h", amores_data, left_amo[k].value));
        left_amo.delete(k);
        break;
      end
    end
  endtask

  // An entry passed by the head
  task automatic entry_left(input int e, input int t);
    bit ok;
    ok = 1;
    case (ent[e].op)
      `LVL_OP_FENCE: ok = ent[e].committed;
      `LVL_OP_STORE: begin
        if (ent[e].mmio) ok = ent[e].committed;
        else if (ent[e].units_done < units_of(e)) begin
          // A dropped group after an ownership error
          ok = ent[e].committed &&
              failed_line[t][line_index(ent[e].units_done?ent[e].word1[52:3] : ent[e].word0[52:3])];
          // One error for the whole dropped group
          if (ok && last_drop_cycle[t] != cycle) begin
            err_balance[t]--;
            n_drop++;
            last_drop_cycle[t] = cycle;
          end
        end else ok = ent[e].committed || ent[e].err;
      end
      default: begin
        bit dropped;
        ok = ent[e].started || ent[e].err;
        dropped = ent[e].units_done == 0 && !ent[e].err && !(ent[e].op == `LVL_OP_SC && ent[e].sc_checked);
        if (dropped) err_balance[t]--;
        if (ent[e].err) ok = 0;
        left_amo.push_back('{tid: t, rob: ent[e].rob, sc: ent[e].op == `LVL_OP_SC,
                           pass: ent[e].sc_pass && !dropped, value: ent[e].raw,
                           exc: dropped && ent[e].op == `LVL_OP_AMO});
        pending_amo[t] = 1;
        pending_amo_rob[t] = ent[e].rob;
        pending_amo_result[t] = 0;
      end
    endcase
    if (!ok)
      fail($sformatf(
           "entry %0d (op %0d) left the queue too early: committed %0d units %0d/%0d err %0d mmio %0d line %h last own %0d started %0d",
           e,
           ent[e].op,
           ent[e].committed,
           ent[e].units_done,
           units_of(
               e
           ),
           ent[e].err,
           ent[e].mmio,
           ent[e].word0[52:3],
           last_own_line[t],
           ent[e].started
           ));
    ent[e].valid = 0;
    ent[e].gone_cycle = cycle;
  endtask

  bit pending_amo[T];  // left the queue, not yet committed
  int pending_amo_rob[T];
  bit pending_amo_result[T];

  // ---------------------------------------------------------------------------
  // FORWARDING CHECK
  // ---------------------------------------------------------------------------
  task automatic check_forwarding();
    int c;
    c = cycle;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 4; k++) begin
        query_t qq;
        qq = q[p][k];
        if (!qq.valid) continue;

        // LS0: low compare, with this cycle's store address included
        if (qq.start == c) begin
          for (int e = 0; e < N; e++) begin
            if (!present(
                    e, c
                ) || ent[e].tid != qq.tid || !older(
                    ent[e].wrap, e, qq.tail_w, qq.tail_i
                ))
              continue;
            // An older SC holds the load like a fence, until the SC itself has drained.
            if (ent[e].op == `LVL_OP_FENCE || ent[e].op == `LVL_OP_SC) begin
              q[p][k].fence_e.push_back(e);
              q[p][k].fence_inst.push_back(ent[e].inst);
            end
            for (int part = 0; part < 2; part++) begin
              int sc;
              logic [52:0] wd;
              logic [7:0] m;
              sc = part ? ent[e].saw1_cycle : ent[e].saw0_cycle;
              wd = part ? ent[e].word1 : ent[e].word0;
              m  = part ? ent[e].mask1 : ent[e].mask0;
              if (sc <= c && wd[8:0] == qq.idx && (m & qq.mask) != 0) begin
                q[p][k].cand_e.push_back(e);
                q[p][k].cand_inst.push_back(ent[e].inst);
                q[p][k].cand_part.push_back(part);
                q[p][k].cand_cover.push_back((qq.mask & ~m) == 0);
                q[p][k].cand_mask.push_back(m);
                if (sc == c) n_fwd_bypass++;
              end
            end
          end
        end

        // LS2: high compare and youngest-older select
        if (qq.start == c - 2) begin
          int best, bpart;
          bit bcovered, p1;
          best = -1;
          p1   = 0;
          for (int j = 0; j < qq.cand_e.size(); j++) begin
            int e;
            logic [52:0] wd;
            e = qq.cand_e[j];
            if (ent[e].inst != qq.cand_inst[j] || !present(e, c)) continue;
            // Every candidate still present counts against a partial cover, whatever its upper
            // address.
            q[p][k].hit_bytes |= qq.cand_mask[j] & qq.mask;
            wd = qq.cand_part[j] ? ent[e].word1 : ent[e].word0;
            if (wd[52:9] != qq.hi) continue;
            if (best < 0 || older(ent[best].wrap, best, ent[e].wrap, e)) begin
              best = e;
              bpart = qq.cand_part[j];
              bcovered = qq.cand_cover[j];
              p1 = qq.cand_part[j];
            end else if (best == e) begin
              p1 = p1 | qq.cand_part[j];
              if (!qq.cand_part[j]) bcovered = qq.cand_cover[j];
            end
          end
          q[p][k].sel = best;
          q[p][k].sel_part = p1;
          q[p][k].sel_cover = bcovered && !p1;
          q[p][k].fsel = -1;
          for (int j = 0; j < qq.fence_e.size(); j++) begin
            int e;
            e = qq.fence_e[j];
            if (ent[e].inst != qq.fence_inst[j] || !present(e, c)) continue;
            if (q[p][k].fsel < 0 || older(ent[q[p][k].fsel].wrap, q[p][k].fsel, ent[e].wrap, e))
              q[p][k].fsel = e;
          end
        end

        // LS3: flags and data
        if (qq.start == c - 3) begin
          bit any, amosc, split, covered, ready, fwait, pwait, ewait_data, ewait_drain, ehit;
          bit shadowed, usable, epart;
          logic [7:0] lent;
          int e, f;
          logic [POS_W-1:0] head, exp_pos;
          q[p][k].valid = 0;
          if (qq.kill) begin
            if (fr_hit[p] || fr_wait_data[p] || fr_wait_drain[p] || fr_pred_wait[p])
              fail("forwarding response for a killed load");
            continue;
          end
          e = qq.sel;
          any = e >= 0;
          amosc = any && (ent[e].op == `LVL_OP_AMO || ent[e].op == `LVL_OP_SC);
          split = any && ((ent[e].split_cycle < c) || qq.sel_part);
          covered = qq.sel_cover;
          ready = any && ent[e].sdw_cycle < c;
          head = sq_head[qq.tid*POS_W+:POS_W];
          f = qq.fsel;
          fwait = f >= 0 && present(f, c) &&
              (ent[f].op == `LVL_OP_SC || {ent[f].wrap, ID_W'(f)} != head);
          pwait = 0;
          if (qq.pred_valid) begin
            int pe;
            pe = qq.pred_i;
            pwait = present(pe, c) && ent[pe].wrap == qq.pred_w && ent[pe].tid == qq.tid &&
                older(qq.pred_w, pe, qq.tail_w, qq.tail_i) && ent[pe].done_cycle >= c;
          end
          // A partial cover lends its bytes when no other older store overlaps the rest of the
          // load and the store is cacheable; the load takes the rest from the L1D.
          shadowed = any && (ent[e].mmio || (qq.hit_bytes & ~ent[e].mask0) != 0);
          usable = any && !amosc && !split && (covered || !shadowed);
          ewait_data = usable && !ready;
          ewait_drain = !ewait_data && ((any && !usable) || fwait);
          ehit = any && covered && !ewait_data && !ewait_drain && !pwait;
          epart = any && !covered && !ewait_data && !ewait_drain && !pwait;
          lent = fr_mask[p*8+:8] & qq.mask;
          if (!any && lent != 0) fail($sformatf("fwd pipe %0d lends bytes %h with no store", p, lent));
          if (fr_hit[p] != ehit || fr_wait_data[p] != ewait_data || fr_wait_drain[p] != ewait_drain ||
              fr_pred_wait[p] != (pwait && !ewait_data && !ewait_drain)) begin
            fail($sformatf(
                 "fwd pipe %0d (LS0 %0d t%0d idx %h mask %h): hit %b data %b drain %b pred %b, expected %b %b %b %b (sel %0d fence %0d)",
                 p,
                 qq.start,
                 qq.tid,
                 qq.idx,
                 qq.mask,
                 fr_hit[p],
                 fr_wait_data[p],
                 fr_wait_drain[p],
                 fr_pred_wait[p],
                 ehit,
                 ewait_data,
                 ewait_drain,
                 pwait && !ewait_data && !ewait_drain,
                 e,
                 f
                 ));
            $display("  dut sel %h / %h; dut fwd pos %h wait pos %h",
                     dut.g_fwd[0].u_fwd.ls3_sel_reg, dut.g_fwd[1].u_fwd.ls3_sel_reg,
                     fr_pos[p*POS_W+:POS_W], fr_wait_pos[p*POS_W+:POS_W]);
            for (int j = 0; j < qq.cand_e.size(); j++)
            $display(
                "  cand e%0d inst %0d/%0d part %0d cover %0d present %0d w0 %h w1 %h sdw %0d split %0d",
                qq.cand_e[j],
                qq.cand_inst[j],
                ent[qq.cand_e[j]].inst,
                qq.cand_part[j],
                qq.cand_cover[j],
                present(
                    qq.cand_e[j], c
                ),
                ent[qq.cand_e[j]].word0,
                ent[qq.cand_e[j]].word1,
                ent[qq.cand_e[j]].sdw_cycle,
                ent[qq.cand_e[j]].split_cycle
            );
            continue;
          end
          if (ehit || epart) begin
            logic [63:0] d;
            if (ehit) n_fwd_hit++;
            else n_fwd_part++;
            d = lanes(e);
            if (lent != (ent[e].mask0 & qq.mask))
              fail($sformatf("fwd pipe %0d lends bytes %h, store covers %h of the load", p, lent,
                             ent[e].mask0 & qq.mask));
            for (int b = 0; b < 8; b++)
            if (lent[b] && fr_data[p*64+b*8+:8] !== d[b*8+:8])
              fail($sformatf("fwd data pipe %0d byte %0d", p, b));
            if (fr_pos[p*POS_W+:POS_W] != {ent[e].wrap, ID_W'(e)}) fail("fwd source position");
          end else if (ewait_data) begin
            n_fwd_data++;
            if (fr_wait_pos[p*POS_W+:POS_W] != {ent[e].wrap, ID_W'(e)}) fail("wait-data position");
          end else if (ewait_drain) begin
            n_fwd_drain++;
            if (amosc) n_fwd_amosc++;
            if (any && !usable) begin
              exp_pos = {ent[e].wrap, ID_W'(e)};
              if (!amosc && !split) n_fwd_shadow++;
            end
            else if (ent[f].op == `LVL_OP_SC) begin
              n_fwd_sc_hold++;
              exp_pos = {ent[f].wrap, ID_W'(f)};
            end else begin
              n_fwd_fence++;
              exp_pos = (f == base_of(qq.tid)) ?
                  {!ent[f].wrap, ID_W'(base_of(qq.tid) + PART - 1)} : {ent[f].wrap, ID_W'(f - 1)};
            end
            if (fr_wait_pos[p*POS_W+:POS_W] != exp_pos) fail("wait-drain position");
          end else if (pwait) begin
            n_fwd_pred++;
            if (fr_wait_pos[p*POS_W+:POS_W] != {qq.pred_w, ID_W'(qq.pred_i)})
              fail("predictor wait position");
          end else n_fwd_none++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // ERROR REPORTS
  // ---------------------------------------------------------------------------
  // Without injected errors every half reads clean and the drain reports nothing.
  task automatic check_errors();
    if (dde_valid != 0) fail($sformatf("error report on halves %h with no error injected", dde_valid));
    if (dtr_valid) fail("tag repair request with no error injected");
    if (mnd_valid) fail("maintenance group end with no maintenance request");
  endtask

  // ---------------------------------------------------------------------------
  // END OF TEST
  // ---------------------------------------------------------------------------
  task automatic finish();
    $display(
        "sq: %0d cycles, %0d vis, %0d stdone, fwd hit %0d partial %0d data %0d drain %0d (amo/sc %0d fence %0d sc hold %0d shadowed %0d) pred %0d none %0d bypass %0d",
        cycle, n_vis, n_stdone, n_fwd_hit, n_fwd_part, n_fwd_data, n_fwd_drain, n_fwd_amosc, n_fwd_fence,
        n_fwd_sc_hold, n_fwd_shadow, n_fwd_pred, n_fwd_none, n_fwd_bypass);
    $display(
        "sq: amo %0d sc ok %0d fail %0d, drops %0d, mmio %0d, flushes %0d, resets %0d, own %0d, two-bank writes %0d",
        n_amo, n_sc_ok, n_sc_fail, n_drop, n_mmio, n_flush, n_resets, n_own, n_two_bank);
    for (int i = 0; i < LINES; i++)
      for (int w = 0; w < 8; w++)
        if (l1_mem[i][w] !== ref_mem[i][w])
          fail($sformatf("L1 line %0d word %0d: %h, reference %h", i, w, l1_mem[i][w], ref_mem[i][w]
               ));
    if (n_vis < stop_at / 20) fail($sformatf("only %0d stores became visible", n_vis));
    if (perf) begin
      real rate;
      rate = real'(n_vis - perf_start_vis) / real'(cycle - perf_start_cycle);
      $display(
          "sq: one thread drains %0.3f stores per cycle with 21%% of the bank accesses refused",
          rate);
      $display("sq: mean occupancy %0.1f, committed %0.1f; slot states %p", real'(occ_sum) / cycle,
               real'(committed_sum) / cycle, slot_hist);
      if (rate < 0.8) fail("store drain below 0.8 per cycle");
    end
    if (errors != 0) $fatal(1, "sq: %0d errors", errors);
    $display("sq: PASS");
    $finish;
  endtask

endmodule
