// Store queue testbench for the drain's data code, its error stops and the maintenance groups.
`timescale 1ns / 1ps
`include "lvl_defs.vh"

module tb_sq_ecc;

  parameter THREADS = 4;
  parameter SQ_ENTRIES = 48;
  parameter WATCHDOG = 400;  // cycles per case

  localparam T = THREADS;
  localparam N = SQ_ENTRIES;
  localparam PART = N / T;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam LINES = 4;  // line i sits in set i + 1, way i
  localparam [43:0] TAG = 44'h0_0000_0123;
  localparam int RESERVE_NONE = 0;
  localparam int RESERVE_ALL = 1;
  localparam int RESERVE_PULSE = 2;

  // DUT
  `include "tb_sq_dut.svh"

  int cycle = 0;
  int errors = 0;
  int n_cases = 0;

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------------
  // DATA CODE
  // ---------------------------------------------------------------------------
  // The columns come from the codec through its ports. The rules around them (what is
  // corrected, merged, poisoned and reported) are those of the interface specification,
  // section Error protection.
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

  // ---------------------------------------------------------------------------
  // L1 MODEL
  // ---------------------------------------------------------------------------
  logic [31:0] l1_data[LINES][16];
  logic [6:0] l1_chk[LINES][16];
  logic [1:0] l1_state[LINES];
  logic [7:0] parity_bad = '0;  // ways of every set that read with bad parity
  int n_writes[LINES][16];

  function automatic [5:0] set_of(input int li);
    return 6'(li + 1);
  endfunction

  assign t3_gnt = t3q_valid;
  always @(posedge clk) begin
    if (t3_gnt) begin
      t3r_tags  <= '0;
      t3r_state <= '0;
      t3r_bad   <= '0;
      for (int i = 0; i < LINES; i++) begin
        if (set_of(i) == t3q_set) begin
          t3r_tags[i*44+:44] <= TAG;
          t3r_state[i*2+:2]  <= l1_state[i];
          t3r_bad            <= parity_bad;
        end
      end
    end
  end

  assign drg_gnt = drb_rd | drb_wr;
  assign sc_ok   = 1'b1;
  assign alu_new = alu_opnd;  // every AMO here is a swap

  // Read data two cycles after the grant, from the address of the access cycle
  reg [15:0] rd_own_reg;
  always @(posedge clk) rd_own_reg <= drg_gnt & drb_rd;
  always @(posedge clk) begin
    for (int h = 0; h < 16; h++) begin
      if (rd_own_reg[h] && drb_way < LINES && drb_set == set_of(drb_way)) begin
        drr_data[h*32+:32] <= l1_data[drb_way][h];
        drr_check[h*7+:7]  <= l1_chk[drb_way][h];
      end else begin
        drr_data[h*32+:32] <= 32'hx;
        drr_check[h*7+:7]  <= 7'hx;
      end
    end
  end

  task automatic apply_writes();
    for (int h = 0; h < 16; h++) begin
      int li;
      if (!drb_use[h]) continue;
      li = drb_bank_way[(h/2)*3+:3];
      if (li >= LINES || drb_bank_set[(h/2)*6+:6] != set_of(li)) begin
        fail($sformatf(
             "half %0d written at set %0d way %0d, no line there",
             h,
             drb_bank_set[(h/2)*6+:6],
             drb_bank_way[(h/2)*3+:3]
             ));
        continue;
      end
      l1_data[li][h] = drb_wdata[h*32+:32];
      l1_chk[li][h]  = drb_check[h*7+:7];
      n_writes[li][h]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // OBSERVED EVENTS
  // ---------------------------------------------------------------------------
  int n_vis;
  int n_dsw;
  int n_dde;
  logic [15:0] seen_valid, seen_unc, seen_poison;
  logic [16*7-1:0] seen_synd;
  logic [2:0] seen_reader;
  int n_dtr;
  logic [7:0] seen_dtr_ways;
  logic [2:0] seen_dtr_reader;
  int n_mnd;
  int n_results;
  bit seen_exc;
  logic [4:0] seen_cause;
  logic [63:0] seen_result;
  logic [63:0] seen_tval;

  task automatic clear_seen();
    n_vis = 0;
    n_dsw = 0;
    n_dde = 0;
    seen_valid = '0;
    seen_unc = '0;
    seen_poison = '0;
    seen_synd = '0;
    n_dtr = 0;
    seen_dtr_ways = '0;
    n_mnd = 0;
    n_results = 0;
    seen_exc = 0;
    for (int i = 0; i < LINES; i++) for (int h = 0; h < 16; h++) n_writes[i][h] = 0;
  endtask

  task automatic observe();
    if (vis_valid[0]) n_vis++;
    if (vis_valid[1]) n_vis++;
    if (dsw_valid) begin
      n_dsw++;
      if (dsw_way < LINES && dsw_set == set_of(dsw_way)) l1_state[dsw_way] = `LVL_MESI_M;
      else fail("state write to no line");
    end
    if (dde_valid != 0) begin
      n_dde++;
      seen_valid |= dde_valid;
      seen_unc |= dde_uncorrectable;
      seen_poison |= dde_poison;
      seen_synd   = dde_syndrome;
      seen_reader = dde_reader;
    end
    if (dtr_valid) begin
      n_dtr++;
      seen_dtr_ways   = dtr_ways;
      seen_dtr_reader = dtr_reader;
    end
    if (amores_valid) begin
      n_results++;
      seen_exc = amores_exc;
      seen_cause = amores_cause;
      seen_result = amores_data;
      seen_tval = amores_tval;
    end
    if (ucw_valid) fail("uncached write");
    if (own_valid) fail("ownership request for a line held unique");
    if (drb_use != 0) apply_writes();
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  int tail_idx = 0;
  int rob_next = 0;

  task automatic step();
    @(negedge clk);
    observe();
    @(posedge clk);
    #0.1;
    cycle++;
    disp_valid = '0;
    saw_valid = 0;
    sdw_valid = 0;
    commit_valid = 0;
    ras_end = '0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) step();
  endtask

  // One store of thread 0 from dispatch to commit, with its address in line li. The data is the
  // store's own value, which the queue moves to the lanes of its address.
  task automatic store(input int li, input int half, input logic [7:0] mask,
                       input logic [63:0] data, input bit amo = 0);
    int idx;
    idx = tail_idx;
    disp_valid = 4'b0001;
    disp_tid = 2'd0;
    disp_op[2:0] = amo ? `LVL_OP_AMO : `LVL_OP_STORE;
    case ($countones(
        mask
    ))
      1: disp_size[1:0] = `LVL_SIZE_B;
      2: disp_size[1:0] = `LVL_SIZE_H;
      4: disp_size[1:0] = `LVL_SIZE_W;
      default: disp_size[1:0] = `LVL_SIZE_D;
    endcase
    disp_amo[3:0] = `LVL_AMO_SWAP;
    disp_rob[7:0] = 8'(rob_next);
    disp_pch[7:0] = 8'd0;
    alloc_sq_id[0+:ID_W] = ID_W'(idx);
    step();
    saw_valid = 1;
    saw_id = ID_W'(idx);
    saw_part = 0;
    saw_last = 1;
    saw_word = {TAG, set_of(li), 3'(half / 2)};
    saw_mask = mask;
    saw_mmio = 0;
    saw_exc = 0;
    saw_tval = {8'd0, TAG, set_of(li), 4'(half), 2'd0};
    step();
    sdw_valid = 1;
    sdw_id = ID_W'(idx);
    sdw_data = data;
    step();
    if (amo) begin
      turn_valid[0] = 1'b1;
      turn_rob[7:0] = 8'(rob_next);
    end else begin
      commit_valid = 1;
      commit_tid   = 2'd0;
      commit_count = 3'd1;
    end
    step();
    tail_idx = (tail_idx + 1) % PART;
    rob_next = (rob_next + 1) % 256;
  endtask

  task automatic wait_drained();
    int n;
    n = 0;
    while ((sq_head[POS_W-1:0] != sq_tail[POS_W-1:0]) && n < WATCHDOG) begin
      step();
      n++;
    end
    if (n == WATCHDOG) fail("the store never drained");
    wait_cycles(4);
  endtask

  // Fresh line content, clean, in the given state
  task automatic load_line(input int li, input logic [1:0] state);
    for (int h = 0; h < 16; h++) begin
      l1_data[li][h] = {$urandom};
      l1_chk[li][h]  = encode(l1_data[li][h]);
    end
    l1_state[li] = state;
  endtask

  function automatic logic [31:0] byte_merge(input logic [31:0] old, input logic [3:0] mask,
                                             input logic [31:0] data);
    for (int b = 0; b < 4; b++) if (mask[b]) old[b*8+:8] = data[b*8+:8];
    return old;
  endfunction

  task automatic expect_half(input string name, input int li, input int h, input logic [31:0] data,
                             input logic [6:0] check);
    if (l1_data[li][h] !== data || l1_chk[li][h] !== check)
      fail($sformatf(
           "%s: half %0d holds %h/%h, expected %h/%h",
           name,
           h,
           l1_data[li][h],
           l1_chk[li][h],
           data,
           check
           ));
  endtask

  // ---------------------------------------------------------------------------
  // CASES
  // ---------------------------------------------------------------------------
  // A byte store into a half with one flipped data bit merges over the corrected half.
  task automatic case_store_corrected();
    logic [31:0] good;
    int bit_no;
    clear_seen();
    load_line(0, `LVL_MESI_E);
    good   = l1_data[0][5];
    bit_no = 20;  // byte 2, kept by a store to byte 0
    l1_data[0][5][bit_no] ^= 1'b1;
    store(0, 5, 8'h10, 64'hAB);
    wait_drained();
    expect_half("corrected merge", 0, 5, byte_merge(good, 4'h1, 32'hAB), encode(
                byte_merge(good, 4'h1, 32'hAB)));
    if (seen_valid != 16'h0020 || seen_unc != 0 || seen_poison != 0)
      fail($sformatf("corrected merge reported %h/%h/%h", seen_valid, seen_unc, seen_poison));
    if (seen_synd[5*7+:7] != code_column[bit_no])
      fail($sformatf(
           "corrected merge syndrome %h, column %h", seen_synd[5*7+:7], code_column[bit_no]));
    if (seen_reader != `LVL_READER_DRAIN) fail("corrected merge reader");
    if (n_vis != 1 || l1_state[0] != `LVL_MESI_M) fail("corrected merge not visible or not M");
    n_cases++;
  endtask

  // A check bit flipped in a half is corrected as well.
  task automatic case_store_check_bit();
    logic [31:0] good;
    clear_seen();
    load_line(0, `LVL_MESI_M);
    good = l1_data[0][2];
    l1_chk[0][2][3] ^= 1'b1;
    store(0, 2, 8'h0C, 64'hCDEF);
    wait_drained();
    expect_half("check bit", 0, 2, byte_merge(good, 4'hC, 32'hCDEF_0000), encode(
                byte_merge(good, 4'hC, 32'hCDEF_0000)));
    if (seen_valid != 16'h0004 || seen_unc != 0) fail("check bit error not reported as corrected");
    n_cases++;
  endtask

  // A byte store into an uncorrectable half of an M line writes the merge poisoned.
  task automatic case_store_poison();
    logic [31:0] raw;
    logic [31:0] merged;
    clear_seen();
    load_line(1, `LVL_MESI_M);
    l1_data[1][9][3] ^= 1'b1;
    l1_data[1][9][17] ^= 1'b1;
    raw = l1_data[1][9];
    store(1, 9, 8'h20, 64'h5A);
    wait_drained();
    merged = byte_merge(raw, 4'h2, 32'h0000_5A00);
    expect_half("poisoned merge", 1, 9, merged, encode(merged) ^ 7'h7F);
    if (seen_valid != 16'h0200 || seen_unc != 16'h0200 || seen_poison != 16'h0200)
      fail($sformatf("poisoned merge reported %h/%h/%h", seen_valid, seen_unc, seen_poison));
    if (n_vis != 1) fail("poisoned merge not visible");
    n_cases++;
  endtask

  // A partial store keeps the poison and reports nothing, a whole-half store clears it.
  task automatic case_poisoned_half();
    logic [31:0] merged;
    clear_seen();
    merged = byte_merge(l1_data[1][9], 4'h1, 32'h77);
    store(1, 9, 8'h10, 64'h77);
    wait_drained();
    expect_half("partial over poison", 1, 9, merged, encode(merged) ^ 7'h7F);
    if (seen_valid != 0) fail("a poisoned half was reported");
    clear_seen();
    store(1, 9, 8'hF0, 64'h1234_5678);
    wait_drained();
    expect_half("whole half over poison", 1, 9, 32'h1234_5678, encode(32'h1234_5678));
    if (n_writes[1][8] != 0) fail("the other half of the bank was written");
    n_cases++;
  endtask

  // An uncorrectable half of a clean line stops the store until a maintenance group ends.
  task automatic case_store_stop();
    logic [31:0] good;
    clear_seen();
    load_line(2, `LVL_MESI_E);
    good = l1_data[2][12];
    l1_data[2][12][0] ^= 1'b1;
    l1_data[2][12][31] ^= 1'b1;
    store(2, 12, 8'h01, 64'h42);
    wait_cycles(40);
    if (seen_valid != 16'h1000 || seen_unc != 16'h1000 || seen_poison != 0)
      fail($sformatf("stopped store reported %h/%h/%h", seen_valid, seen_unc, seen_poison));
    if (n_vis != 0 || n_writes[2][12] != 0) fail("stopped store wrote its line");
    if (n_dsw != 0 || l1_state[2] != `LVL_MESI_E) fail("stopped store made its line dirty");
    // The recovery refetches the line, which reads clean again.
    l1_data[2][12] = good;
    l1_chk[2][12] = encode(good);
    ras_end[`LVL_END_MAINT] = 1'b1;
    step();
    wait_drained();
    expect_half("store after recovery", 2, 12, byte_merge(good, 4'h1, 32'h42), encode(
                byte_merge(good, 4'h1, 32'h42)));
    if (n_vis != 1 || l1_state[2] != `LVL_MESI_M) fail("store after recovery not visible");
    n_cases++;
  endtask

  // Bad parity in the third copy sends the store back to D0 until a repair ends.
  task automatic case_parity();
    clear_seen();
    load_line(3, `LVL_MESI_M);
    parity_bad = 8'h09;
    store(3, 0, 8'h0F, 64'h1111_2222);
    wait_cycles(30);
    if (n_dtr == 0 || seen_dtr_ways != 8'h09 || seen_dtr_reader != `LVL_READER_DRAIN)
      fail($sformatf("parity: %0d repair requests, ways %h", n_dtr, seen_dtr_ways));
    if (n_dtr != 1) fail("the store asked for a repair again before the repair ended");
    if (n_vis != 0 || n_writes[3][0] != 0) fail("store wrote a set with bad parity");
    parity_bad = '0;
    ras_end[`LVL_END_REPAIR] = 1'b1;
    step();
    wait_drained();
    expect_half("store after repair", 3, 0, 32'h1111_2222, encode(32'h1111_2222));
    if (n_vis != 1) fail("store after repair not visible");
    n_cases++;
  endtask

  // One maintenance group: the outcome, its syndrome and the half written
  // A reservation is either held for the whole group or raised for the cycle of its hit check.
  task automatic maintenance(input string name, input int li, input int h, input logic [1:0] action,
                             input logic [6:0] synd, input int writes, input int hold,
                             input int reserve = RESERVE_NONE);
    int n;
    clear_seen();
    mnt_valid = 1;
    mnt_set = set_of(li);
    mnt_way = 3'(li);
    mnt_half = 4'(h);
    mnt_urgent = 0;
    mnt_reserved = reserve == RESERVE_ALL;
    n = 0;
    while (!mnd_valid && n < WATCHDOG) begin
      if (reserve == RESERVE_PULSE) mnt_reserved = dut.u_drain.u_group.tag_mnt;
      step();
      n++;
    end
    mnt_reserved = 0;
    if (!mnd_valid) fail($sformatf("%s: the group never ended", name));
    // The head stays offered until the end is taken.
    for (int k = 0; k < hold; k++) begin
      logic [1:0] a;
      a = mnd_action;
      step();
      if (!mnd_valid || mnd_action != a) fail($sformatf("%s: end not held", name));
    end
    if (mnd_action != action || mnd_syndrome != synd)
      fail($sformatf(
           "%s: action %0d syndrome %h, expected %0d %h",
           name,
           mnd_action,
           mnd_syndrome,
           action,
           synd
           ));
    if (action != `LVL_MAINT_NONE && mnd_line != {TAG, set_of(li)})
      fail($sformatf("%s: line %h", name, mnd_line));
    mnd_ready = 1;
    step();
    mnt_valid = 0;
    mnd_ready = 0;
    wait_cycles(4);
    if (mnd_valid) fail($sformatf("%s: end still offered", name));
    if (n_writes[li][h] != writes) fail($sformatf("%s: %0d writes", name, n_writes[li][h]));
    if (n_vis != 0 || n_dsw != 0 || n_dde != 0) fail($sformatf("%s: seen as a store", name));
  endtask

  task automatic case_maintenance();
    logic [31:0] good;
    logic [31:0] raw;
    // clean half
    load_line(0, `LVL_MESI_S);
    maintenance("clean", 0, 3, `LVL_MAINT_NONE, 7'h00, 0, 0);
    // scrub of an S line
    good = l1_data[0][3];
    l1_data[0][3][9] ^= 1'b1;
    maintenance("scrub", 0, 3, `LVL_MAINT_SCRUB, code_column[9], 1, 2);
    expect_half("scrub", 0, 3, good, encode(good));
    // clean recovery leaves the line to the miss unit and writes nothing
    load_line(1, `LVL_MESI_E);
    l1_data[1][14][4] ^= 1'b1;
    l1_data[1][14][5] ^= 1'b1;
    maintenance("clean recovery", 1, 14, `LVL_MAINT_CLEAN, encode(l1_data[1][14]) ^ l1_chk[1][14],
                0, 5);
    // dirty recovery writes the half poisoned with its data as read
    load_line(2, `LVL_MESI_M);
    l1_data[2][7][30] ^= 1'b1;
    l1_chk[2][7][0] ^= 1'b1;
    raw = l1_data[2][7];
    maintenance("dirty recovery", 2, 7, `LVL_MAINT_DIRTY, encode(raw) ^ l1_chk[2][7], 1, 1);
    expect_half("dirty recovery", 2, 7, raw, encode(raw) ^ 7'h7F);
    // a poisoned half is left alone
    maintenance("poisoned", 2, 7, `LVL_MAINT_NONE, 7'h7F, 0, 0);
    // an invalid way ends without action
    load_line(3, `LVL_MESI_I);
    maintenance("invalid way", 3, 1, `LVL_MAINT_NONE, 7'h00, 0, 0);
    // so does a way reserved for a fill, whatever the half holds
    load_line(0, `LVL_MESI_S);
    l1_data[0][5][3] ^= 1'b1;
    maintenance("reserved scrub", 0, 5, `LVL_MAINT_NONE, 7'h00, 0, 0, RESERVE_ALL);
    load_line(2, `LVL_MESI_M);
    l1_data[2][9][1] ^= 1'b1;
    l1_data[2][9][2] ^= 1'b1;
    maintenance("reserved dirty recovery", 2, 9, `LVL_MAINT_NONE, 7'h00, 0, 0, RESERVE_PULSE);
    load_line(1, `LVL_MESI_E);
    l1_data[1][2][8] ^= 1'b1;
    l1_data[1][2][9] ^= 1'b1;
    maintenance("reserved clean recovery", 1, 2, `LVL_MAINT_NONE, 7'h00, 0, 0, RESERVE_PULSE);
    n_cases++;
  endtask

  // A maintenance group meeting bad parity waits for a repair and runs again.
  task automatic case_maintenance_parity();
    int n;
    clear_seen();
    load_line(0, `LVL_MESI_M);
    parity_bad = 8'h01;
    mnt_valid = 1;
    mnt_set = set_of(0);
    mnt_way = 3'd0;
    mnt_half = 4'd6;
    wait_cycles(20);
    if (n_dtr != 1 || seen_dtr_reader != `LVL_READER_MAINT)
      fail("maintenance parity: repair request");
    if (mnd_valid) fail("maintenance parity: group ended over bad parity");
    parity_bad = '0;
    ras_end[`LVL_END_REPAIR] = 1'b1;
    step();
    n = 0;
    while (!mnd_valid && n < WATCHDOG) begin
      step();
      n++;
    end
    if (!mnd_valid || mnd_action != `LVL_MAINT_NONE)
      fail("maintenance parity: no end after repair");
    mnd_ready = 1;
    step();
    mnt_valid = 0;
    mnd_ready = 0;
    wait_cycles(4);
    n_cases++;
  endtask

  // An AMO waits at its turn for its result, and the core then commits it.
  task automatic wait_amo(input bit stopped);
    int n;
    n = 0;
    while (n_results == 0 && n < (stopped ? 40 : WATCHDOG)) begin
      step();
      n++;
    end
    if (stopped) return;
    if (n_results == 0) fail("the AMO never returned");
    turn_valid[0] = 1'b0;
    commit_valid = 1;
    commit_tid = 2'd0;
    commit_count = 3'd1;
    step();
    wait_drained();
  endtask

  // An AMO uses and writes the corrected word, faults on a lost half and stops on an
  // uncorrectable half of a clean line.
  task automatic case_amo();
    logic [31:0] good;
    // corrected
    clear_seen();
    load_line(3, `LVL_MESI_M);
    good = l1_data[3][4];
    l1_data[3][4][7] ^= 1'b1;
    store(3, 4, 8'h0F, 64'hDEAD_BEEF, 1);
    wait_amo(0);
    if (seen_exc || seen_result != {{32{good[31]}}, good})
      fail($sformatf(
           "AMO over a corrected half returns %h (fault %0d), old word %h",
           seen_result,
           seen_exc,
           good
           ));
    expect_half("AMO write", 3, 4, 32'hDEAD_BEEF, encode(32'hDEAD_BEEF));
    if (seen_valid != 16'h0010 || seen_unc != 0 || seen_reader != `LVL_READER_AMO)
      fail("AMO corrected half not reported");
    // poisoned half of an M line
    clear_seen();
    l1_chk[3][6] = encode(l1_data[3][6]) ^ 7'h7F;
    store(3, 6, 8'h0F, 64'h1357_9BDF, 1);
    wait_amo(0);
    if (!seen_exc || seen_cause != `LVL_EXC_ST_ACCESS || seen_tval != {8'd0, TAG, set_of(
            3
        ), 4'd6, 2'd0})
      fail($sformatf(
           "AMO over a poisoned half: fault %0d cause %0d tval %h", seen_exc, seen_cause, seen_tval
           ));
    if (n_writes[3][6] != 0 || n_vis != 0) fail("faulting AMO wrote its half");
    if (seen_valid != 0) fail("poisoned half reported by the AMO");
    // uncorrectable half of an E line
    clear_seen();
    load_line(0, `LVL_MESI_E);
    good = l1_data[0][10];
    l1_data[0][10][1] ^= 1'b1;
    l1_data[0][10][2] ^= 1'b1;
    store(0, 10, 8'h0F, 64'h2468_ACE0, 1);
    wait_amo(1);
    if (n_results != 0 || n_writes[0][10] != 0 || n_dsw != 0) fail("stopped AMO went on");
    if (seen_unc != 16'h0400 || seen_reader != `LVL_READER_AMO) fail("stopped AMO not reported");
    l1_data[0][10] = good;
    l1_chk[0][10] = encode(good);
    ras_end[`LVL_END_MAINT] = 1'b1;
    step();
    wait_amo(0);
    if (seen_exc || seen_result != {{32{good[31]}}, good}) fail("AMO after recovery");
    expect_half("AMO after recovery", 0, 10, 32'h2468_ACE0, encode(32'h2468_ACE0));
    if (l1_state[0] != `LVL_MESI_M) fail("AMO after recovery left its line clean");
    n_cases++;
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    for (int t = 0; t < T; t++) begin
      part_base[t*ID_W+:ID_W]   = ID_W'(t * PART);
      part_size[t*POS_W+:POS_W] = POS_W'(PART);
      part_end[t*POS_W+:POS_W]  = POS_W'(t * PART + PART);
    end
    for (int i = 0; i < LINES; i++) l1_state[i] = `LVL_MESI_I;
    own_tag_bad = 0;
    ras_end = '0;
    mnt_valid = 0;
    mnt_set = '0;
    mnt_way = '0;
    mnt_half = '0;
    mnt_urgent = 0;
    mnt_reserved = 0;
    mnd_ready = 0;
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
    turn_valid = '0;
    turn_rob = '0;
    amores_ready = 1;
    ucw_ready = 1;
    own_status = 0;
    own_id = 0;
    wk_valid = '0;
    wk_kind = '0;
    wk_id = '0;
    wk_err = '0;
    repeat (3) @(posedge clk);
    #0.1 rst = 0;

    case_store_corrected();
    case_store_check_bit();
    case_store_poison();
    case_poisoned_half();
    case_store_stop();
    case_parity();
    case_maintenance();
    case_maintenance_parity();
    case_amo();

    $display("sq_ecc: %0d cases in %0d cycles", n_cases, cycle);
    if (errors != 0) $fatal(1, "sq_ecc: %0d errors", errors);
    $display("sq_ecc: PASS");
    $finish;
  end

endmodule
