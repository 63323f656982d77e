`timescale 1ps / 1ps
`include "lvl_defs.vh"

module lvl_pf_model_test
  import lvl_tb_pkg::*;
  import lvl_pf_pkg::*;
;

  localparam bit [63:0] A = 64'h8000_1000;  // start of a 4 KiB page
  localparam bit [`LVL_PA_W-1:0] PAGE = 56'h1234_5000;  // its physical page

  lvl_pf_model model;
  int failures = 0;
  longint at = 0;

  function automatic pf_record_t rec(int pipe, bit [7:0] pch, bit [63:0] va, int page_bits = 12,
                                     bit alloc = 0, int tid = 0);
    pf_record_t r;
    r.cycle = at;
    r.pipe = pipe;
    r.tid = tid;
    r.pch = pch;
    r.va = va;
    r.page_bits = page_bits;
    r.page_pa = page_bits == 12 ? PAGE : page_bits == 21 ? 56'h4060_0000 : 56'h8_4000_0000;
    r.alloc = alloc;
    return r;
  endfunction

  // Feed one cycle's records and compare the new targets with the lines worked by hand.
  function automatic void step(pf_record_t recs[$], bit [`LVL_LINE_W-1:0] lines[$], string what);
    int first = model.expected.size();
    int made;
    at++;
    model.cycle_records(recs);
    made = model.expected.size() - first;
    if (made != lines.size()) begin
      failures++;
      $error("%s: %0d targets, expected %0d", what, made, lines.size());
      return;
    end
    foreach (lines[i])
    if (model.expected[first+i].line != lines[i]) begin
      failures++;
      $error("%s: target %0d is line %h, expected %h", what, i, {model.expected[first+i].line, 6'b0},
             {lines[i], 6'b0});
    end
  endfunction

  function automatic void one(bit [7:0] pch, bit [63:0] va, bit [`LVL_LINE_W-1:0] lines[$],
                              string what, int page_bits = 12, bit alloc = 0);
    pf_record_t recs[$];
    recs.push_back(rec(0, pch, va, page_bits, alloc));
    step(recs, lines, what);
  endfunction

  function automatic bit [`LVL_LINE_W-1:0] pa_line(bit [63:0] va);
    return {PAGE[`LVL_PA_W-1:12], va[11:6]};
  endfunction

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  initial begin
    pf_record_t pair[$];
    model = new(2, 16);

    // register: reset, DIST 0, RSV clamp, bits 3 and 2, absent threads
    check(model.ctrl_value() == 64'h4_0000_8080, "reset value");
    model.write_ctrl(64'hff_ffff_ff0f_ff0d);
    check(model.ctrl_value() == 64'hf_0000_f311, $sformatf("written value reads %h", model.ctrl_value()));
    model.write_ctrl(64'h0_0000_0021);
    check(model.ctrl_value() == 64'h0_0000_1021, $sformatf("second write reads %h", model.ctrl_value()));

    // stride 8 at distance 2: allocate, learn, two matches, then a target each line
    model.write_ctrl(64'h4_0000_1021);
    one(8'h13, A, {}, "allocation");
    one(8'h13, A + 8, {}, "first delta sets the stride");
    one(8'h13, A + 16, {}, "confidence 1");
    one(8'h13, A + 24, {pa_line(A + 128)}, "confidence 2, two lines ahead");
    one(8'h13, A + 32, {}, "same target line");
    one(8'h13, A + 32, {}, "zero delta");
    one(8'h13, A + 64, {pa_line(A + 192)}, "four strides count as a match");
    one(8'h13, A + 104, {}, "five strides lower the confidence");
    one(8'h13, A + 112, {}, "a match again, but the line was asked for");
    one(8'h13, A + 64'h1fb0, {}, "a delta of 4 KiB or more clears the confidence");
    one(8'h13, A + 64'h1fb8, {}, "confidence 1 after the clear");
    one(8'h13, A + 64'h1fc0, {}, "confidence 2, but the target is off the page");

    // a mismatch at confidence 0 replaces the stride
    one(8'h23, A + 2048, {}, "another PC allocates");
    one(8'h23, A + 2048 + 192, {}, "stride 192");
    one(8'h23, A + 2048 + 384, {}, "confidence 1");
    one(8'h23, A + 2048 + 384 + 40, {}, "mismatch at confidence 1");
    one(8'h23, A + 2048 + 424 + 72, {}, "mismatch at confidence 0 takes 72");
    one(8'h23, A + 2048 + 496 + 72, {}, "confidence 1 on 72");
    one(8'h23, A + 2048 + 568 + 72, {pa_line(A + 2048 + 640 + 2 * 72)}, "stride 72 of two lines ahead");

    // another tag on the same index allocates
    one(8'h2b, A + 3000, {}, "other tag");
    one(8'h23, A + 2048 + 712, {}, "the first tag was replaced");

    // both pipes of one thread on one entry: pipe 1 is dropped whole
    model.write_ctrl(64'h4_0000_1031);
    one(8'h31, A, {}, "allocation");
    one(8'h31, A - 64, {}, "stride -64");
    one(8'h31, A - 128, {}, "confidence 1");
    pair.push_back(rec(0, 8'h31, A - 192));
    pair.push_back(rec(1, 8'h31, A - 256));
    step(pair, {pa_line(A - 192 - 192)}, "pair, pipe 0 applied");
    one(8'h31, A - 320, {pa_line(A - 320 - 192)}, "two strides from pipe 0's record");

    // pipe 1 of another entry trains, but the queue takes one target a cycle
    one(8'h72, A + 64'h800, {}, "allocation");
    one(8'h72, A + 64'h808, {}, "stride 8");
    one(8'h72, A + 64'h810, {}, "confidence 1");
    pair.delete();
    pair.push_back(rec(0, 8'h31, A - 384));
    pair.push_back(rec(1, 8'h72, A + 64'h818));
    step(pair, {pa_line(A - 384 - 192)}, "pipe 1's target dropped");
    one(8'h72, A + 64'h820, {}, "pipe 1's dropped target was the last request");
    one(8'h72, A + 64'h840, {pa_line(A + 64'h900)}, "next line of the stream");

    // a 2 MiB page keeps the target across 4 KiB, with the page's physical base
    one(8'h41, 64'h40_0000_1f80, {}, "allocation", 21);
    one(8'h41, 64'h40_0000_1fc0, {}, "stride 64", 21);
    one(8'h41, 64'h40_0000_2000, {}, "confidence 1", 21);
    one(8'h41, 64'h40_0000_2040, {50'h4060_2100 >> 6}, "across 4 KiB", 21);

    // next line: only a record that allocated, and a stride target wins
    // The lines asked for so far are taken as evicted, so none of them is dropped as held.
    model.present.delete();
    model.write_ctrl(64'h4_0000_1022);
    one(8'h51, A + 256, {}, "hit", 12, 0);
    one(8'h52, A + 512, {pa_line(A + 576)}, "allocating miss", 12, 1);
    one(8'h53, A + 4032, {}, "last line of the page", 12, 1);
    model.write_ctrl(64'h4_0000_1023);
    one(8'h54, A + 1024, {pa_line(A + 1088)}, "allocation and next line", 12, 1);
    one(8'h54, A + 1024 + 256, {pa_line(A + 1344)}, "stride 256 set, next line", 12, 1);
    one(8'h54, A + 1024 + 512, {pa_line(A + 1600)}, "confidence 1, next line", 12, 1);
    one(8'h54, A + 1024 + 768, {pa_line(A + 1792 + 512)}, "stride wins", 12, 1);

    // a changed byte clears the table, the same value does not
    model.write_ctrl(64'h4_0000_1023);
    one(8'h54, A + 1024 + 1024, {pa_line(A + 2048 + 512)}, "kept over an equal write", 12, 0);
    model.write_ctrl(64'h4_0000_1033);
    one(8'h54, A + 1024 + 1280, {}, "cleared by a changed byte", 12, 0);

    // a target line with one MMIO word is dropped
    mmio_reg_base[0] = {8'h0, PAGE[`LVL_PA_W-1:12], 12'h808};
    mmio_reg_mask[0] = 64'hffff_ffff_ffff_ffff;
    one(8'h61, A + 64'h980, {}, "allocation", 12, 0);
    one(8'h61, A + 64'h940, {}, "stride -64", 12, 0);
    one(8'h61, A + 64'h900, {}, "confidence 1", 12, 0);
    one(8'h61, A + 64'h8c0, {}, "target line 0x800 holds an MMIO word", 12, 0);
    one(8'h61, A + 64'h880, {pa_line(A + 64'h7c0)}, "next target is cacheable", 12, 0);

    if (failures == 0) $display("TEST PASSED lvl_pf_model_test");
    else $error("TEST FAILED lvl_pf_model_test: %0d failures", failures);
    $finish;
  end

endmodule
