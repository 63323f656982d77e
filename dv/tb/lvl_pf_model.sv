`timescale 1ps / 1ps
`include "lvl_defs.vh"

package lvl_pf_pkg;
  import lvl_tb_pkg::*;

  localparam int PF_ENTRIES = 8;
  localparam int PF_THREADS = `LVL_MAX_THREADS;

  // One training pass as the testbench knows it
  typedef struct {
    longint cycle;
    int pipe;
    int tid;
    bit [`LVL_PCH_W-1:0] pch;
    bit [63:0] va;
    bit [`LVL_PA_W-1:0] page_pa;  // physical base of the page
    int page_bits;  // 12, 21 or 30
    bit alloc;  // the pass allocated a new MSHR
  } pf_record_t;

  // One line that the prefetcher is expected to request
  typedef struct {
    longint cycle;  // cycle of the training record
    int tid;
    bit stride;  // stride target, else next line
    bit [`LVL_LINE_W-1:0] line;
  } pf_target_t;

  typedef struct {
    bit valid;
    bit [4:0] tag;
    bit [63:0] last;
    longint stride;
    int conf;
    bit req_valid;
    bit [57:0] req_line;  // virtual line of the last request
  } pf_entry_t;

  class lvl_pf_model;
    int threads;
    int mshr_entries;

    // PF_CTRL as the register holds it
    bit [7:0] ctrl_byte[PF_THREADS];
    int reserve;

    pf_entry_t table_entry[PF_THREADS][PF_ENTRIES];

    // Lines the L1D holds or has a miss for, as far as the test knows. A target
    // to such a line is dropped in the miss pipe and sends nothing.
    bit present[bit [`LVL_LINE_W-1:0]];

    pf_target_t expected[$];

    // counts of targets by fate
    int made_stride = 0;
    int made_next = 0;
    int dropped_same = 0;
    int dropped_page = 0;
    int dropped_mmio = 0;
    int dropped_pair = 0;
    int dropped_present = 0;
    int records = 0;
    int records_pair_dropped = 0;

    function new(int threads, int mshr_entries);
      this.threads = threads;
      this.mshr_entries = mshr_entries;
      reset();
    endfunction

    function void clear_thread(int tid);
      for (int e = 0; e < PF_ENTRIES; e++) table_entry[tid][e] = '{default: 0};
    endfunction

    function void reset();
      for (int t = 0; t < PF_THREADS; t++) begin
        ctrl_byte[t] = t < threads ? 8'h80 : 8'h00;
        clear_thread(t);
      end
      reserve = mshr_entries / 4;
      present.delete();
      expected.delete();
    endfunction

    // REGISTER
    function bit [63:0] ctrl_value();
      bit [63:0] value = 0;
      for (int t = 0; t < threads; t++) value[8*t+:8] = ctrl_byte[t];
      value[35:32] = 4'(reserve);
      return value;
    endfunction

    function void write_ctrl(bit [63:0] value);
      for (int t = 0; t < threads; t++) begin
        bit [7:0] next_byte = value[8*t+:8] & 8'hf3;
        if (next_byte[7:4] == 0) next_byte[7:4] = 1;
        if (next_byte != ctrl_byte[t]) clear_thread(t);
        ctrl_byte[t] = next_byte;
      end
      reserve = value[35:32] > mshr_entries - 1 ? mshr_entries - 1 : int'(value[35:32]);
    endfunction

    function bit stride_on(int tid);
      return ctrl_byte[tid][0];
    endfunction

    function bit next_on(int tid);
      return ctrl_byte[tid][1];
    endfunction

    function int distance(int tid);
      return ctrl_byte[tid][7:4];
    endfunction

    // TRAINING
    // Returns the table update of one record and its stride target, if any.
    // A stride target dropped as a repeat still sets repeated, because it
    // takes the place of a next-line target.
    function bit train(pf_record_t rec, output bit [57:0] target_line, output bit repeated);
      int index = rec.pch[2:0];
      bit [4:0] tag = rec.pch[7:3];
      longint delta;
      longint magnitude;
      bit match = 0;
      target_line = 0;
      repeated = 0;
      records++;
      if (!table_entry[rec.tid][index].valid || table_entry[rec.tid][index].tag != tag) begin
        table_entry[rec.tid][index] = '{valid: 1, tag: tag, last: rec.va, default: 0};
        return 0;
      end
      delta = longint'(rec.va - table_entry[rec.tid][index].last);
      magnitude = delta < 0 ? -delta : delta;
      if (delta == 0) return 0;
      if (magnitude >= 4096) begin
        table_entry[rec.tid][index].conf = 0;
        table_entry[rec.tid][index].last = rec.va;
        return 0;
      end
      if (table_entry[rec.tid][index].stride != 0)
        for (int k = 1; k <= 4; k++) if (delta == k * table_entry[rec.tid][index].stride) match = 1;
      table_entry[rec.tid][index].last = rec.va;
      if (!match) begin
        if (table_entry[rec.tid][index].conf > 0) table_entry[rec.tid][index].conf--;
        else table_entry[rec.tid][index].stride = delta;
        return 0;
      end
      if (table_entry[rec.tid][index].conf < 3) table_entry[rec.tid][index].conf++;
      if (table_entry[rec.tid][index].conf < 2 || !stride_on(rec.tid)) return 0;

      begin
        longint stride = table_entry[rec.tid][index].stride;
        longint ahead = distance(rec.tid);
        if (stride >= 64 || stride <= -64) target_line = 58'((rec.va + 64'(ahead * stride)) >> 6);
        else target_line = rec.va[63:6] + 58'(stride > 0 ? ahead : -ahead);
      end
      if (table_entry[rec.tid][index].req_valid && table_entry[rec.tid][index].req_line == target_line) begin
        dropped_same++;
        repeated = 1;
        return 0;
      end
      table_entry[rec.tid][index].req_valid = 1;
      table_entry[rec.tid][index].req_line = target_line;
      return 1;
    endfunction

    // The target of one record after the page and MMIO rules; 0 when it has none.
    function bit target_of(pf_record_t rec, output pf_target_t target);
      bit [57:0] stride_line;
      bit [57:0] line;
      bit [63:0] target_va;
      bit [63:0] page_mask = (64'd1 << rec.page_bits) - 1;
      bit [`LVL_PA_W-1:0] pa;
      bit repeated;
      bit is_stride = train(rec, stride_line, repeated);
      target = '{default: 0};
      if (is_stride) line = stride_line;
      else if (!repeated && next_on(rec.tid) && rec.alloc) line = rec.va[63:6] + 1;
      else return 0;
      if (is_stride) made_stride++;
      else made_next++;
      target_va = {line, 6'b0};
      if ((target_va & ~page_mask) != (rec.va & ~page_mask)) begin
        dropped_page++;
        return 0;
      end
      pa = (rec.page_pa & ~`LVL_PA_W'(page_mask)) | `LVL_PA_W'(target_va & page_mask);
      if (is_mmio_reg_line(pa[`LVL_PA_W-1:6])) begin
        dropped_mmio++;
        return 0;
      end
      target = '{cycle: rec.cycle, tid: rec.tid, stride: is_stride, line: pa[`LVL_PA_W-1:6]};
      return 1;
    endfunction

    // All records of one cycle. Same-entry pairs keep pipe 0's record, and a
    // thread's queue takes one target a cycle, pipe 0's first.
    function void cycle_records(pf_record_t recs[$]);
      pf_record_t by_pipe[PF_THREADS][2];
      bit has[PF_THREADS][2];
      for (int t = 0; t < PF_THREADS; t++) has[t] = '{0, 0};
      foreach (recs[i]) begin
        by_pipe[recs[i].tid][recs[i].pipe] = recs[i];
        has[recs[i].tid][recs[i].pipe] = 1;
      end
      for (int t = 0; t < PF_THREADS; t++) begin
        bit taken = 0;
        if (has[t][0] && has[t][1] && by_pipe[t][0].pch[2:0] == by_pipe[t][1].pch[2:0]) begin
          has[t][1] = 0;
          records_pair_dropped++;
        end
        for (int p = 0; p < 2; p++) begin
          pf_target_t target;
          if (!has[t][p]) continue;
          if (!target_of(by_pipe[t][p], target)) continue;
          if (taken) begin
            dropped_pair++;
            continue;
          end
          taken = 1;
          queue_target(target);
        end
      end
    endfunction

    // The miss pipe sends a target whose line is neither held nor missing.
    // The queue is taken as drained between targets, which the tests ensure.
    function void queue_target(pf_target_t target);
      if (present.exists(target.line)) begin
        dropped_present++;
        return;
      end
      present[target.line] = 1;
      expected.push_back(target);
    endfunction

    function string summary();
      return $sformatf(
          "%0d records (%0d pipe 1 records dropped), %0d stride and %0d next-line targets; dropped: %0d repeated, %0d off the page, %0d MMIO, %0d second in a cycle, %0d held lines; %0d expected",
          records, records_pair_dropped, made_stride, made_next, dropped_same, dropped_page,
          dropped_mmio, dropped_pair, dropped_present, expected.size());
    endfunction
  endclass

endpackage
