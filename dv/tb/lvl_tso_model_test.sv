`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_tso_model_test
  import lvl_tb_pkg::*;
  import lvl_tso_pkg::*;
;

  localparam bit [55:0] A = 56'h8000_0000;
  localparam bit [55:0] B = 56'h8000_0040;
  localparam bit [55:0] C = 56'h8000_0100;
  localparam bit [55:0] D = 56'h1000_0040;  // an uncached word

  int failures = 0;

  function automatic lvl_uop uop(bit [`LVL_OP_W-1:0] op, int nbytes, bit [63:0] va,
                                 bit [63:0] data);
    lvl_uop u = new();
    u.op = op;
    u.size = nbytes == 1 ? 0 : nbytes == 2 ? 1 : nbytes == 4 ? 2 : 3;
    u.va = va;
    u.data = data;
    u.disp_cycle = cycle;
    return u;
  endfunction

  function automatic void bytes_of(bit [55:0] pa, output bit [55:0] list[8]);
    for (int b = 0; b < 8; b++) list[b] = pa + b;
  endfunction

  // One load check that must pass (legal = 1) or must be refused.
  function automatic void load(int tid, bit [55:0] pa, bit [63:0] value, bit legal, string what,
                               longint disp_ev = 0);
    bit [55:0] list[8];
    longint lo, hi;
    int seen_before = captured;
    bit ok;
    bytes_of(pa, list);
    error_capture = 1;
    ok = model.check_load(tid, list, 8, 1, value, disp_ev, what, lo, hi);
    error_capture = 0;
    if (ok != legal || (captured != seen_before) == legal) begin
      failures++;
      $error("%s: value %h judged %s", what, value, ok ? "legal" : "illegal");
    end
  endfunction

  // A model call that must raise exactly one error.
  task automatic expect_error(string what, int seen_before);
    if (captured != seen_before + 1) begin
      failures++;
      $error("%s: %0d errors raised, expected one", what, captured - seen_before);
    end
  endtask

  function automatic bit [63:0] word_at(bit [55:0] pa);
    bit [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = model.value_now(pa + b);
    return value;
  endfunction

  initial begin
    bit [63:0] init_a, init_b, old_b, init_c;
    bit [55:0] list[8];
    longint lo, hi;
    int seen_before;
    lvl_uop amo;
    lvl_uop sc;
    model  = new();
    init_a = word_at(A);
    init_b = word_at(B);

    // A committed store not yet visible is the only value its own thread may read.
    model.commit_store(0, uop(`LVL_OP_STORE, 8, A, 64'h1111), A, A, 0);
    load(0, A, 64'h1111, 1, "own store seen_before visibility");
    load(0, A, init_a, 0, "memory under an older own store");
    load(1, A, init_a, 1, "other thread seen_before visibility");
    load(1, A, 64'h1111, 0, "other thread sees a store before its record");
    model.vis(0, A, 8'hff, 64'h1111);
    load(1, A, 64'h1111, 1, "other thread after the record");

    // Loads of one thread are ordered: after seeing the later of two writes in memory order,
    // the thread may not see memory from seen_before the earlier one.
    model.ext_write(B[55:6], 64'hff, {448'b0, 64'h2222});
    model.ext_write(A[55:6], 64'hff, {448'b0, 64'h3333});
    load(2, A, 64'h3333, 1, "message passing, flag");
    load(2, B, init_b, 0, "message passing, stale data");
    load(2, B, 64'h2222, 1, "message passing, data");
    load(3, B, init_b, 1, "a thread with no earlier load may read old data");
    load(3, B, init_b, 0, "same thread, a later load may not return to old data", model.ev_count);

    // Records come in program order, each exactly once.
    model.commit_store(0, uop(`LVL_OP_STORE, 4, A + 8, 64'h44), A + 8, A + 8, 0);
    model.commit_store(0, uop(`LVL_OP_STORE, 4, A + 16, 64'h55), A + 16, A + 16, 0);
    seen_before   = captured;
    error_capture = 1;
    model.vis(0, A + 16, 8'h0f, 64'h55);
    error_capture = 0;
    expect_error("younger store visible first", seen_before);
    model.vis(0, A + 8, 8'h0f, 64'h44);
    model.vis(0, A + 16, 8'h0f, 64'h55);
    if (!model.fifo_empty(0)) begin
      failures++;
      $error("store FIFO not empty after both records");
    end

    // A misaligned store is two records, part 0 first.
    model.commit_store(1, uop(`LVL_OP_STORE, 8, A + 60, 64'h0807060504030201), A + 60, A + 64, 0);
    seen_before   = captured;
    error_capture = 1;
    model.vis(1, A + 64, 8'h0f, 64'h08070605);
    error_capture = 0;
    expect_error("part 1 first", seen_before);
    model.vis(1, A + 56, 8'hf0, 64'h04030201_00000000);
    model.vis(1, A + 64, 8'h0f, 64'h08070605);

    // AMO: returns memory before its write and writes the function of it.
    old_b = word_at(B);
    model.vis(2, B, 8'hff, old_b + 5);
    amo = uop(`LVL_OP_AMO, 8, B, 5);
    amo.amo = `LVL_AMO_ADD;
    model.commit_amo(2, amo, B, old_b);
    seen_before = captured;
    error_capture = 1;
    old_b = word_at(B);
    model.vis(2, B, 8'hff, old_b + 5);
    model.commit_amo(2, amo, B, old_b - 5);
    error_capture = 0;
    expect_error("AMO returns a value older than its write", seen_before);

    // SC: success needs the reservation of the same line with no write of another agent.
    cycle = 100;
    model.commit_lr(3, B, 100);
    cycle = 110;
    model.vis(3, B, 8'hff, 64'h77);
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h77), B, 0);
    model.commit_lr(3, B, 120);
    cycle = 130;
    model.ext_write(B[55:6], 64'hff00, {448'b0, 64'h9900});
    cycle = 140;
    seen_before = captured;
    error_capture = 1;
    model.vis(3, B, 8'hff, 64'h78);
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h78), B, 0);
    error_capture = 0;
    expect_error("SC succeeds after another agent wrote the line", seen_before);
    model.commit_lr(3, B, 150);
    seen_before   = captured;
    error_capture = 1;
    model.vis(3, A, 8'hff, 64'h79);
    model.commit_sc(3, uop(`LVL_OP_SC, 8, A, 64'h79), A, 0);
    error_capture = 0;
    expect_error("SC succeeds on another line", seen_before);

    // A flush of younger micro-ops keeps the reservation; killing a younger LR that read clears it.
    cycle = 160;
    model.commit_lr(3, B, 160);
    cycle = 165;
    model.flush(3, 0, 0);
    cycle = 170;
    seen_before = captured;
    error_capture = 1;
    model.vis(3, B, 8'hff, 64'h7a);
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h7a), B, 0);
    error_capture = 0;
    if (captured != seen_before) begin
      failures++;
      $error("SC after a flush of younger micro-ops only was refused");
    end
    model.commit_lr(3, B, 180);
    cycle = 190;
    model.flush(3, 1, 185);
    cycle = 200;
    seen_before = captured;
    error_capture = 1;
    model.vis(3, B, 8'hff, 64'h7b);
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h7b), B, 0);
    error_capture = 0;
    expect_error("SC succeeds after a flush killed the LR that set the reservation", seen_before);

    // An SC may fail only after an event that can clear the reservation.
    cycle = 300;
    model.commit_lr(3, B, 305, 300);
    cycle = 310;
    seen_before = captured;
    error_capture = 1;
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h7c), B, 1);
    model.end_check();
    error_capture = 0;
    expect_error("SC fails with nothing that clears the reservation", seen_before);
    model.commit_lr(3, B, 325, 320);
    cycle = 330;
    model.probe_start(B[55:6]);
    cycle = 335;
    model.probe_done(B[55:6], 330);
    seen_before = captured;
    error_capture = 1;
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h7d), B, 1);
    model.end_check();
    error_capture = 0;
    if (captured != seen_before) begin
      failures++;
      $error("SC failure after a probe of the line was refused");
    end
    model.commit_lr(3, B, 345, 340);
    cycle = 350;
    model.miss_sent({B[55:12] + 44'd1, B[11:6]});
    seen_before = captured;
    error_capture = 1;
    model.commit_sc(3, uop(`LVL_OP_SC, 8, B, 64'h7e), B, 1);
    model.end_check();
    error_capture = 0;
    if (captured != seen_before) begin
      failures++;
      $error("SC failure after a miss in the set of the line was refused");
    end

    // Partial forwarding: the bytes an own store covers come from it, the rest from memory at
    // one point of the global order, and never from under an older own store.
    init_c = word_at(C);
    model.commit_store(0, uop(`LVL_OP_STORE, 4, C, 64'haaaa_aaaa), C, C, 0);
    load(0, C, {init_c[63:32], 32'haaaa_aaaa}, 1, "half covered by an own store, half from memory");
    load(0, C, init_c, 0, "memory under the covered half");
    model.commit_store(1, uop(`LVL_OP_STORE, 4, C + 4, 64'hbbbb_bbbb), C + 4, C + 4, 0);
    model.vis(1, C, 8'hf0, 64'hbbbb_bbbb_0000_0000);
    load(0, C, {32'hbbbb_bbbb, 32'haaaa_aaaa}, 1, "uncovered half after a sibling's write");
    load(0, C, {init_c[63:32], 32'haaaa_aaaa}, 0,
         "uncovered half from before a write already seen");
    model.vis(0, C, 8'h0f, 64'haaaa_aaaa);
    init_c = word_at(C + 8);
    model.commit_store(2, uop(`LVL_OP_STORE, 8, C + 8, 64'h1234_5678_9abc_def0), C + 8, C + 8, 0);
    model.commit_store(2, uop(`LVL_OP_STORE, 4, C + 8, 64'hcccc_cccc), C + 8, C + 8, 0);
    load(2, C + 8, 64'h1234_5678_cccc_cccc, 1, "youngest own store over an older own store");
    load(2, C + 8, {init_c[63:32], 32'hcccc_cccc}, 0,
         "uncovered half from under an older own store");
    model.vis(2, C + 8, 8'hff, 64'h1234_5678_9abc_def0);
    model.vis(2, C + 8, 8'h0f, 64'hcccc_cccc);

    // A store lost to an ownership error does not hold back the uncached write behind it.
    cycle = 400;
    model.commit_store(3, uop(`LVL_OP_STORE, 8, A + 24, 64'hdd), A + 24, A + 24, 0);
    cycle = 401;
    model.grant_error(A[55:6]);
    model.commit_store(3, uop(`LVL_OP_STORE, 8, D, 64'hee), D, D, 1);
    seen_before   = captured;
    error_capture = 1;
    void'(model.mmio_write(D, 8'hff, 64'hee, 0, 8));
    model.mmio_write_done(3);
    error_capture = 0;
    if (captured != seen_before || !model.fifo_empty(3)) begin
      failures++;
      $error("uncached write behind a store lost to an ownership error was refused");
    end

    // A store lost to an ownership error is overlaid until the sticky error rises.
    init_a = word_at(A + 40);
    model.commit_store(2, uop(`LVL_OP_STORE, 8, A + 40, 64'h6666), A + 40, A + 40, 0);
    load(2, A + 40, 64'h6666, 1, "lost store before the sticky error");
    load(2, A + 40, init_a, 0, "memory under a lost store before the sticky error");
    model.st_error_rise(2);
    load(2, A + 40, init_a, 1, "memory under a lost store after the sticky error", model.ev_count);
    load(2, A + 40, 64'h6666, 0, "lost store after the sticky error", model.ev_count);

    // A store lost while the sticky error is already set shows no rise. It counts as visible
    // after its Grant error, so it holds back an SC that started before that error and no other.
    cycle = 410;
    model.commit_store(2, uop(`LVL_OP_STORE, 8, A + 48, 64'h7777), A + 48, A + 48, 0);
    sc = uop(`LVL_OP_SC, 8, A + 56, 64'h7f);
    sc.started = 1;
    sc.start_cycle = 412;
    cycle = 415;
    model.grant_error(A[55:6]);
    cycle = 420;
    seen_before   = captured;
    error_capture = 1;
    model.commit_sc(2, sc, A + 56, 1);
    error_capture = 0;
    expect_error("SC started before the Grant error of an older store", seen_before);
    sc.start_cycle = 418;
    seen_before   = captured;
    error_capture = 1;
    model.commit_sc(2, sc, A + 56, 1);
    error_capture = 0;
    if (captured != seen_before || !model.fifo_empty(2)) begin
      failures++;
      $error("SC behind a store lost with the sticky error already set was refused");
    end

    // A store with no ownership error on its line still holds back the SC.
    model.commit_store(2, uop(`LVL_OP_STORE, 8, B + 16, 64'h8888), B + 16, B + 16, 0);
    seen_before   = captured;
    error_capture = 1;
    model.commit_sc(2, uop(`LVL_OP_SC, 8, A + 56, 64'h80), A + 56, 1);
    error_capture = 0;
    expect_error("SC committed ahead of an older store not yet visible", seen_before);
    model.vis(2, B + 16, 8'hff, 64'h8888);

    // With the sticky error clear, a lost store counts as visible only from the rise.
    cycle = 450;
    model.st_error_fall(2);
    model.commit_store(2, uop(`LVL_OP_STORE, 8, A + 48, 64'h9999), A + 48, A + 48, 0);
    cycle = 460;
    model.grant_error(A[55:6]);
    sc.start_cycle = 465;
    cycle = 470;
    model.st_error_rise(2);
    cycle = 475;
    seen_before   = captured;
    error_capture = 1;
    model.commit_sc(2, sc, A + 56, 1);
    error_capture = 0;
    expect_error("SC started between a Grant error and the rise of the sticky error", seen_before);
    sc.start_cycle = 470;
    seen_before   = captured;
    error_capture = 1;
    model.commit_sc(2, sc, A + 56, 1);
    error_capture = 0;
    if (captured != seen_before || !model.fifo_empty(2)) begin
      failures++;
      $error("SC started at the rise of the sticky error was refused");
    end

    // A fence orders later loads after the visibility of earlier stores.
    model.commit_store(1, uop(`LVL_OP_STORE, 8, B + 8, 64'haa), B + 8, B + 8, 0);
    model.commit_fence(1);
    seen_before   = captured;
    error_capture = 1;
    bytes_of(A + 32, list);
    void'(model.check_load(
        1, list, 8, 1, word_at(A + 32), 0, "load after a fence, store not visible", lo, hi
    ));
    error_capture = 0;
    if (captured == seen_before) begin
      failures++;
      $error("a load after a fence committed seen_before the older store was visible, unnoticed");
    end

    // Lost halves: a load may fault on a byte of a half lost since its dispatch, must not return
    // a byte of a half lost over its whole window, and a whole-half write ends the loss.
    begin
      bit [55:0] lost = C + 8;
      bit [7:0] bytes = 8'h01;
      bit [55:0] half_list[8];
      bytes_of(lost, half_list);
      if (model.loss_explains(half_list, bytes, model.ev_count)) begin
        failures++;
        $error("a fault on a readable half was explained");
      end
      model.set_loss(lost, LOSS_LOST);
      if (!model.loss_explains(half_list, bytes, model.ev_count)) begin
        failures++;
        $error("a fault on a lost half was refused");
      end
      seen_before   = captured;
      error_capture = 1;
      model.check_lost_read(0, half_list, 4, model.ev_count, model.ev_count, "value of a lost half");
      error_capture = 0;
      expect_error("value of a lost half", seen_before);
      seen_before   = captured;
      error_capture = 1;
      model.check_lost_read(0, half_list, 4, model.ev_count - 1, model.ev_count, "lost within the window");
      error_capture = 0;
      if (captured != seen_before) begin
        failures++;
        $error("a value read before the loss was refused");
      end

      // a byte write keeps the loss, a write of the whole half ends it
      void'(model.write_word({lost[55:3], 3'b0}, 8'h02, 64'h5500, 3));
      if (model.loss_now(lost) != LOSS_LOST) begin
        failures++;
        $error("a byte store cleared the loss");
      end
      void'(model.write_word({lost[55:3], 3'b0}, 8'h0f, 64'h1234_5678, 3));
      if (model.loss_now(lost) != LOSS_NONE || model.loss_now(lost + 4) != LOSS_NONE) begin
        failures++;
        $error("a whole-half store left the loss");
      end
      model.check_lost_read(0, half_list, 4, model.ev_count, model.ev_count, "value after the clear");

      // a written-back beat carries poison exactly when it holds a lost half
      model.set_loss(C + 40, LOSS_LOST);
      seen_before   = captured;
      error_capture = 1;
      model.check_beats(C[55:6], 0, 2'b10, "poison in the beat of a lost half");
      error_capture = 0;
      if (captured != seen_before) begin
        failures++;
        $error("poison on the beat of a lost half was refused");
      end
      seen_before   = captured;
      error_capture = 1;
      model.check_beats(C[55:6], 0, 2'b11, "poison in a beat with no lost half");
      error_capture = 0;
      expect_error("poison in a beat with no lost half", seen_before);
      seen_before   = captured;
      error_capture = 1;
      model.check_beats(C[55:6], 0, 2'b00, "lost half without poison");
      error_capture = 0;
      expect_error("lost half without poison", seen_before);
    end

    if (failures == 0 && errors == 0)
      $display("TEST PASSED lvl_tso_model_test (%0d expected errors seen)", captured);
    else $error("TEST FAILED lvl_tso_model_test: %0d failures", failures);
    $finish;
  end

endmodule
