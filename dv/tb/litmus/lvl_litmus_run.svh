// Litmus runs through the core BFMs, included inside module tb.

// MICRO-OP BUILDERS
function automatic lvl_uop litmus_uop(int tid, bit [`LVL_OP_W-1:0] op, bit [63:0] va, bit [63:0] data);
  lvl_uop u = new();
  u.seq = next_seq[tid]++;
  u.op = op;
  u.size = `LVL_SIZE_D;
  u.uns = 0;
  u.amo = 0;
  u.va = va;
  u.base = va;
  u.offset = 0;
  u.data = data;
  u.pch = 8'(va[13:6] ^ u.seq[7:0]);
  return u;
endfunction

// The thread has committed every micro-op it was given and its stores are visible.
task automatic litmus_wait_quiet(int tid);
  repeat (2) @(posedge clk);
  while (stream[tid].size() != 0 || inflight[tid] != 0 || !model.fifo_empty(tid)) @(posedge clk);
endtask

// Committed value of the load with the given seq.
function automatic bit litmus_retired_value(int tid, int unsigned seq, output bit [63:0] value);
  for (int i = 0; i < retired[tid].size(); i++)
  if (retired[tid][i].seq == seq) begin
    value = retired[tid][i].res_data;
    return 1;
  end
  value = 0;
  return 0;
endfunction

// ONE TEST
// +litmus=FILE names the test, +litmus_runs=N the number of runs (1,000 by default),
// +litmus_delay=N the largest start delay of a thread in cycles and +litmus_probe=N the
// chance per mille and cycle of a read by another core of a test line.
task automatic litmus_run();
  lvl_litmus_pkg::litmus_test test;
  string path;
  int runs = 1000;
  int delay_max = 24;
  int counts[string];
  int forbidden_seen = 0;

  test = new();
  if (!$value$plusargs("litmus=%s", path)) $fatal(1, "litmus: no +litmus=FILE given");
  void'($value$plusargs("litmus_runs=%d", runs));
  void'($value$plusargs("litmus_delay=%d", delay_max));
  if (test.parse(path) != 0) $fatal(1, "litmus: %s", test.error);
  test.enumerate();
  if (test.error.len() > 0 || test.check_enumeration() != 0) $fatal(1, "litmus: %s", test.error);
  if (test.threads > THREADS)
    $fatal(1, "litmus %s needs %0d threads, the build has %0d", test.name, test.threads, THREADS);
  tb_info($sformatf("litmus %s: %0d runs, %0d outcomes allowed", test.name, runs, test.allowed.size()));

  cfg_keep_retired = 1;
  for (int t = 0; t < THREADS; t++) thread_on[t] = 1;
  // Other cores only read these lines, so every probe is a downgrade that
  // changes no value but moves the drains.
  cfg_ext_read_pct = 100;
  cfg_ext_per_mille = 20;
  void'($value$plusargs("litmus_probe=%d", cfg_ext_per_mille));
  foreach (test.location_addresses[i]) ext_lines.push_back(test.location_addresses[i][`LVL_PA_W-1:6]);

  for (int run = 0; run < runs; run++) begin
    int unsigned load_seq[$];
    int load_thread[$];
    int unsigned final_seq[$];
    longint unsigned register_values[$];
    longint unsigned final_values[$];
    string text;
    int writer = run % test.threads;

    // Start values, written by one thread
    foreach (test.location_addresses[i])
    stream[writer].push_back(litmus_uop(writer, `LVL_OP_STORE, test.location_addresses[i], 0));
    litmus_wait_quiet(writer);
    for (int t = 0; t < THREADS; t++) retired[t].delete();

    // Programs with a random start delay per thread
    foreach (test.register_names[i]) begin
      load_seq.push_back(0);
      load_thread.push_back(0);
    end
    fork
      begin
        for (int t = 0; t < test.threads; t++) begin
          lvl_uop thread_ops[$];
          for (int k = 0; k < test.thread_length[t]; k++) begin
            lvl_litmus_pkg::litmus_op op = test.ops[test.thread_first[t]+k];
            lvl_uop u;
            case (op.kind)
              lvl_litmus_pkg::LITMUS_STORE:
              u = litmus_uop(t, `LVL_OP_STORE, test.location_addresses[op.location], op.value);
              lvl_litmus_pkg::LITMUS_LOAD: begin
                u = litmus_uop(t, `LVL_OP_LOAD, test.location_addresses[op.location], 0);
                load_seq[op.register_index] = u.seq;
                load_thread[op.register_index] = t;
              end
              default: u = litmus_uop(t, `LVL_OP_FENCE, 0, 0);
            endcase
            thread_ops.push_back(u);
          end
          fork
            automatic int thread = t;
            automatic lvl_uop body[$] = thread_ops;
            automatic int delay = rnd(delay_max + 1);
            begin
              repeat (delay) @(posedge clk);
              foreach (body[k]) stream[thread].push_back(body[k]);
            end
          join_none
        end
        wait fork;
      end
    join
    for (int t = 0; t < test.threads; t++) litmus_wait_quiet(t);

    // Final values, read by thread 0 once every store is visible
    foreach (test.final_locations[i]) begin
      lvl_uop u = litmus_uop(0, `LVL_OP_LOAD, test.location_addresses[test.final_locations[i]], 0);
      final_seq.push_back(u.seq);
      stream[0].push_back(u);
    end
    litmus_wait_quiet(0);

    foreach (load_seq[i]) begin
      bit [63:0] value;
      if (!litmus_retired_value(load_thread[i], load_seq[i], value))
        tb_error($sformatf(
                 "litmus %s run %0d: load %s never committed", test.name, run, test.register_names[i]));
      register_values.push_back(value);
    end
    foreach (final_seq[i]) begin
      bit [63:0] value;
      if (!litmus_retired_value(0, final_seq[i], value))
        tb_error($sformatf("litmus %s run %0d: final load never committed", test.name, run));
      final_values.push_back(value);
    end
    text = test.outcome(register_values, final_values);
    if (!counts.exists(text)) counts[text] = 0;
    counts[text]++;
    if (!test.allowed.exists(text)) begin
      forbidden_seen++;
      tb_error($sformatf("litmus %s run %0d: outcome %s is not allowed by TSO", test.name, run, text));
    end
  end

  // REPORT
  foreach (counts[text])
    tb_info(
        $sformatf(
        "litmus %s: %s  %0d%s", test.name, text, counts[text], test.allowed.exists(text) ? "" : "  FORBIDDEN"
        ));
  foreach (test.relaxed[i])
    if (!counts.exists(test.relaxed[i]))
      tb_error($sformatf(
               "litmus %s: relaxed outcome %s never appeared in %0d runs", test.name, test.relaxed[i], runs));
  ext_lines.delete();
  cfg_ext_per_mille = 0;
  cfg_keep_retired = 0;
  tb_info($sformatf(
          "litmus %s: %0d runs, %0d distinct outcomes, %0d forbidden",
          test.name,
          runs,
          counts.size(),
          forbidden_seen
          ));
endtask
