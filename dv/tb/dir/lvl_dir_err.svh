// Directed tests of Grant errors on atomics, included inside module tb after the other tests.

// ADDRESS MAP
localparam bit [63:0] ERR_BASE = 64'h8c00_0000;  // 256 lines used by no other test
localparam int ERR_LINES = 256;

// Map the test's lines for every thread under the translated context.
function automatic void err_map_lines(int threads);
  regions.delete();
  add_region(ERR_BASE, ERR_LINES, 64, 1);
  for (int t = 0; t < threads; t++) map_regions(t, 0);
endfunction

function automatic bit [63:0] err_word(bit [63:0] pa);
  bit [63:0] value;
  for (int b = 0; b < 8; b++) value[8*b+:8] = model.value_now(pa + b);
  return value;
endfunction

// GRANT ERROR ON THE OWNERSHIP REQUEST OF AN AMO OR SC
// Each round gives every thread its own line and one kind of atomic: the nine
// AMO functions and SC, on W and D. An AMO finds its line absent or, in odd
// rounds, shared, and an SC follows an LR that brought its line in shared, so
// each sends GetM. Every Grant of those lines carries an error. Each atomic
// must return a store/AMO access fault with its VA as tval, write nothing and
// leave the sticky store error clear. The same atomic then runs again without
// the error, and the reference model checks its value.
task automatic dir_err_atomic_grant(int threads);
  bit [`LVL_AMO_W-1:0] funcs[9] = '{
      `LVL_AMO_SWAP,
      `LVL_AMO_ADD,
      `LVL_AMO_XOR,
      `LVL_AMO_AND,
      `LVL_AMO_OR,
      `LVL_AMO_MIN,
      `LVL_AMO_MAX,
      `LVL_AMO_MINU,
      `LVL_AMO_MAXU
  };
  int faults = 0;
  int requests = 0;
  bit [63:0] value;
  dir_need_threads(threads);
  cfg_keep_retired = 1;
  cfg_exclusive_pct = 0;
  for (int round = 0; round < 20; round++) begin
    bit sc = round >= 18;
    int nbytes = round % 2 ? 4 : 8;
    bit [63:0] pa[`LVL_MAX_THREADS];
    bit [63:0] va[`LVL_MAX_THREADS];
    bit [63:0] old[`LVL_MAX_THREADS];
    longint start;
    lvl_uop atomic[`LVL_MAX_THREADS];
    lvl_uop retry[`LVL_MAX_THREADS];
    lvl_uop reload[`LVL_MAX_THREADS];

    // line of each thread, shared for an SC and for AMOs of odd rounds
    for (int t = 0; t < threads; t++) begin
      pa[t] = ERR_BASE + 64'(round * threads + t) * 64 + 64'(8 * ((t + round) % 8));
      if (nbytes == 4) pa[t] += 4 * (round / 2 % 2);
      va[t] = va_of(pa[t]);
      if (sc) push(t, dir_uop(t, `LVL_OP_LR, nbytes, va[t]));
      else if (round % 4 >= 2) push(t, dir_uop(t, `LVL_OP_LOAD, 8, va_of(pa[t] & ~64'h7)));
    end
    for (int t = 0; t < threads; t++) dir_quiet(t);
    for (int t = 0; t < threads; t++) begin
      old[t] = err_word(pa[t] & ~64'h7);
      l2_grant_error[pa[t][`LVL_PA_W-1:6]] = 1;
    end

    // the atomics of all threads at once
    start = cycle;
    for (int t = 0; t < threads; t++) begin
      atomic[t] = sc ? dir_uop(t, `LVL_OP_SC, nbytes, va[t], 64'h5c00 + round) :
          dir_amo(t, funcs[round / 2], nbytes, va[t], rnd64());
      push(t, atomic[t]);
    end
    for (int t = 0; t < threads; t++) dir_wait_result(atomic[t], "atomic with a failed Grant");
    for (int t = 0; t < threads; t++) l2_grant_error.delete(pa[t][`LVL_PA_W-1:6]);
    for (int t = 0; t < threads; t++) begin
      if (proto_seen(`LVL_L2REQ_GETM, pa[t]) > start && grant_err_at.exists(line_of(pa[t])) &&
          grant_err_at[line_of(pa[t])] > start)
        requests++;
      if (atomic[t].res_exc && atomic[t].res_cause == `LVL_EXC_ST_ACCESS &&
          atomic[t].res_tval == va[t])
        faults++;
      else
        tb_error($sformatf(
                 "dir_err_atomic_grant round %0d thread %0d: %s returned %h, exception %0d cause %0d tval %h, expected a store/AMO access fault at %h",
                 round, t, atomic[t].name(), atomic[t].res_data, atomic[t].res_exc,
                 atomic[t].res_cause, atomic[t].res_tval, va[t]));
    end
    for (int t = 0; t < threads; t++) dir_quiet(t);
    if (m_st_error != 0)
      tb_error($sformatf("dir_err_atomic_grant round %0d: sticky store error %b after failed atomics",
                         round, m_st_error));

    // nothing written, and the atomic works without the error
    for (int t = 0; t < threads; t++) begin
      reload[t] = dir_uop(t, `LVL_OP_LOAD, 8, va_of(pa[t] & ~64'h7));
      push(t, reload[t]);
      if (sc) push(t, dir_uop(t, `LVL_OP_LR, nbytes, va[t]));
      retry[t] = atomic[t].copy();
      retry[t].seq = next_seq[t]++;
      push(t, retry[t]);
    end
    for (int t = 0; t < threads; t++) dir_quiet(t);
    for (int t = 0; t < threads; t++) begin
      if (dir_value(t, reload[t], "reload") != old[t])
        tb_error($sformatf("dir_err_atomic_grant round %0d thread %0d: line written by the failed atomic, %h reads %h, was %h",
                           round, t, va[t], dir_value(t, reload[t], "reload"), old[t]));
      void'(dir_value(t, retry[t], "atomic without the error"));
    end
  end
  csr_read_reg(8'h40, value);
  if (value != 0) tb_error($sformatf("dir_err_atomic_grant: ST_ERROR reads %h", value));
  dir_require(requests == 20 * threads,
              $sformatf("GetM of an atomic answered by a failed Grant (%0d of %0d)", requests,
                        20 * threads));
  dir_require(faults == 20 * threads,
              $sformatf("store/AMO access fault at the VA (%0d of %0d)", faults, 20 * threads));
endtask

// SELECTOR
task automatic err_dir_run(string name);
  /*verilator no_inline_task*/
  case (name)
    "dir_err_atomic_grant", "dir_err_atomic_grant_sv39": dir_err_atomic_grant(T);
    default: $fatal(1, "unknown error test %s", name);
  endcase
  cfg_keep_retired = 0;
endtask
