// Checking rule. Memory is flat, and every write to it is an event in one global order. Each
// thread's committed stores wait in a FIFO, and each visibility record must be the next part of
// the head store of its thread. A committed load is legal when some event index, not below the
// thread's previous load, fence, AMO or the load's dispatch and not above its commit, gives its
// value from memory overlaid with the thread's own older stores not yet visible; the smallest
// such index is kept. An AMO returns memory just before its write. An SC succeeds only while its
// LR reservation stands, and it fails only when some event since the LR's dispatch may have
// cleared that reservation.

`timescale 1ps / 1ps
`include "lvl_defs.vh"

package lvl_tso_pkg;
  import lvl_tb_pkg::*;

  localparam int EXT_WRITER = 15;

  typedef struct {
    longint ev;
    longint cycle;
    bit [7:0] value;
    int writer;
  } write_t;

  // Loss of a half from an event on: 0 readable, 1 may be lost, 2 lost
  localparam int LOSS_NONE = 0;
  localparam int LOSS_MAYBE = 1;
  localparam int LOSS_LOST = 2;

  typedef struct {
    longint ev;
    int state;
  } loss_t;

  class lvl_st_rec;
    int tid;
    int nparts;
    bit mmio;
    bit [`LVL_PA_W-1:0] byte_addr;
    int nbytes;
    bit [`LVL_PA_W-1:0] addr[2];
    bit [7:0] mask[2];
    bit [63:0] data[2];
    bit visible[2];
    longint vis_ev[2];
    int done;
    bit dropped;
    longint disp_cycle;
    longint drain_cycle = -1;  // last part visible, or the store counted visible after its loss
    string name;
  endclass

  class lvl_atomic_write;
    bit [`LVL_PA_W-1:0] addr;
    bit [7:0] mask;
    bit [63:0] data;
    bit [63:0] old;
    longint ev;
    longint cycle;
  endclass

  class lvl_probe_rec;
    longint sent;
    longint acked;
  endclass

  class lvl_sc_rec;
    int tid;
    bit [`LVL_LINE_W-1:0] line;
    longint from;
    string what;
  endclass

  class lvl_miss_rec;
    bit [`LVL_LINE_W-1:0] line;
    bit gets;
    longint sent;
    longint granted;  // first GRANT beat, -1 while outstanding
    bit err;
  endclass

  class lvl_tso_model extends lvl_mem_view;
    write_t hist[bit [`LVL_PA_W-1:0]][$];
    bit [7:0] base[bit [`LVL_PA_W-1:0]];
    bit written_lines[bit [`LVL_LINE_W-1:0]];
    longint ev_count = 0;

    lvl_st_rec stores[`LVL_MAX_THREADS][$];
    lvl_atomic_write stash[`LVL_MAX_THREADS][$];
    longint low_tau[`LVL_MAX_THREADS];
    lvl_st_rec fence_rec[`LVL_MAX_THREADS];

    bit resv_valid[`LVL_MAX_THREADS];
    bit [`LVL_LINE_W-1:0] resv_line[`LVL_MAX_THREADS];
    longint resv_cycle[`LVL_MAX_THREADS];
    longint resv_disp[`LVL_MAX_THREADS];  // dispatch of the LR that set it
    longint lr_kills[`LVL_MAX_THREADS][$];  // flushes that killed an issued LR
    longint lr_kill_cycle[`LVL_MAX_THREADS];  // last flush that killed an LR with a result
    longint lr_kill_result[`LVL_MAX_THREADS];  // that LR's result cycle
    lvl_probe_rec probes[bit [`LVL_LINE_W-1:0]][$];
    longint probes_open[bit [`LVL_LINE_W-1:0]][$];  // sent, not yet acknowledged
    lvl_miss_rec misses[bit [5:0]][$];  // GETS and GETM by set
    longint fill_starts[$];  // first beats of the GRANTs without error, in order
    longint putms[bit [`LVL_LINE_W-1:0]][$];
    longint drops[bit [`LVL_LINE_W-1:0]][$];  // lines the L1D dropped without a message
    longint sc_fail_checked = 0;
    lvl_sc_rec sc_unexplained[$];  // failures that only a later miss of the set can explain
    int sc_fail_causes[string];

    bit st_error_expected[`LVL_MAX_THREADS];
    longint st_error_rises[`LVL_MAX_THREADS][$];  // cycles in which m_st_error rose
    longint st_error_falls[`LVL_MAX_THREADS][$];
    longint grant_errs[bit [`LVL_LINE_W-1:0]][$];  // cycles of the first beat of failed Grants
    bit mmio_open[`LVL_MAX_THREADS];  // an uncached write awaits its response
    bit mmio_failed[`LVL_MAX_THREADS];  // an uncached write failed since the last rise
    loss_t loss[bit [`LVL_PA_W-3:0]][$];  // by half address
    longint lost_faults = 0;  // access faults explained by a lost half
    longint loads_checked = 0;
    longint stores_checked = 0;
    longint atomics_checked = 0;

    function new();
      for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
        low_tau[t] = 0;
        fence_rec[t] = null;
        resv_valid[t] = 0;
        resv_line[t] = 0;
        resv_cycle[t] = 0;
        resv_disp[t] = 0;
        lr_kill_cycle[t] = -1;
        lr_kill_result[t] = -1;
        st_error_expected[t] = 0;
        mmio_open[t] = 0;
        mmio_failed[t] = 0;
      end
      mem_view = this;
    endfunction

    // MEMORY
    function bit [7:0] base_value(bit [`LVL_PA_W-1:0] pa);
      if (base.exists(pa)) return base[pa];
      return mem_byte(pa);
    endfunction

    function bit [7:0] value_now(bit [`LVL_PA_W-1:0] pa);
      if (hist.exists(pa) && hist[pa].size() > 0) return hist[pa][hist[pa].size()-1].value;
      return base_value(pa);
    endfunction

    function bit [7:0] value_at(bit [`LVL_PA_W-1:0] pa, longint tau);
      if (hist.exists(pa))
        for (int i = hist[pa].size() - 1; i >= 0; i--)
        if (hist[pa][i].ev <= tau) return hist[pa][i].value;
      return base_value(pa);
    endfunction

    virtual function bit [7:0] read_byte(bit [`LVL_PA_W-1:0] pa);
      return value_now(pa);
    endfunction

    // A write by the testbench itself, such as a page table built by a test. It changes the L2
    // copy, so the LSU must not hold the line, and no store may have written the byte before.
    virtual function void write_byte(bit [`LVL_PA_W-1:0] pa, bit [7:0] value);
      if (hist.exists(pa))
        tb_error($sformatf("testbench write of byte %h, which the LSU has written", pa));
      if (base.exists(pa)) base[pa] = value;
      mem_write_byte(pa, value);
    endfunction

    // Set the memory before any traffic.
    function void preload(bit [`LVL_PA_W-1:0] pa, bit [7:0] value);
      base[pa] = value;
      mem_write_byte(pa, value);
    endfunction

    // One write event over the given bytes of one 8-byte word.
    function longint write_word(bit [`LVL_PA_W-1:0] addr, bit [7:0] mask, bit [63:0] data,
                                int writer);
      ev_count++;
      written_lines[addr[`LVL_PA_W-1:6]] = 1;
      for (int b = 0; b < 8; b++) begin
        bit [`LVL_PA_W-1:0] pa = {addr[`LVL_PA_W-1:3], b[2:0]};
        if (!mask[b]) continue;
        if (!hist.exists(pa) && !base.exists(pa)) base[pa] = mem_byte(pa);
        hist[pa].push_back('{ev: ev_count, cycle: cycle, value: data[8*b+:8], writer: writer});
      end
      // a write of a whole half encodes it afresh, a partial write keeps its loss
      for (int h = 0; h < 2; h++)
      if (mask[4*h+:4] == 4'hF) set_loss({addr[`LVL_PA_W-1:3], h[0], 2'b0}, LOSS_NONE);
      return ev_count;
    endfunction

    // An external write is reported before the L2 applies it to its own copy.
    function void ext_write(bit [`LVL_LINE_W-1:0] line, bit [63:0] byte_mask, bit [511:0] data);
      ev_count++;
      written_lines[line] = 1;
      for (int b = 0; b < 64; b++) begin
        bit [`LVL_PA_W-1:0] pa = {line, b[5:0]};
        if (!byte_mask[b]) continue;
        if (!hist.exists(pa) && !base.exists(pa)) base[pa] = mem_byte(pa);
        hist[pa].push_back('{ev: ev_count, cycle: cycle, value: data[8*b+:8], writer: EXT_WRITER
                           });
      end
    endfunction

    // Compare a whole line, as the L1D gives it back or the L2 hands it out, with memory now.
    function bit check_line(bit [`LVL_LINE_W-1:0] line, bit [511:0] data, string what);
      for (int b = 0; b < 64; b++) begin
        bit [`LVL_PA_W-1:0] pa = {line, b[5:0]};
        if (l2_poison.exists(line) || loss_now(pa) != LOSS_NONE) continue;
        if (data[8*b+:8] != value_now(pa)) begin
          tb_error($sformatf(
                   "%s: line %h byte %0d is %h, memory holds %h",
                   what,
                   {
                     line, 6'b0
                   },
                   b,
                   data[8*b+:8],
                   value_now(
                       pa
                   )
                   ));
          return 0;
        end
      end
      return 1;
    endfunction

    // Every byte ever written must be in the L2 once the L1D has given back its lines.
    function void final_memory_check();
      int bad = 0;
      foreach (hist[pa]) begin
        if (l2_poison.exists(pa[`LVL_PA_W-1:6]) || loss_now(pa) != LOSS_NONE) continue;
        if (mem_byte(pa) != value_now(pa)) begin
          if (bad < 4)
            tb_error($sformatf(
                     "final memory: byte %h is %h in the L2, %h in the model",
                     pa,
                     mem_byte(
                         pa
                     ),
                     value_now(
                         pa
                     )
                     ));
          bad++;
        end
      end
      if (bad > 0) tb_error($sformatf("final memory: %0d bytes differ", bad));
    endfunction

    // LOST HALVES
    function void set_loss(bit [`LVL_PA_W-1:0] pa, int state);
      bit [`LVL_PA_W-3:0] half = pa[`LVL_PA_W-1:2];
      if (loss_now(pa) == state) return;
      loss[half].push_back('{ev: ev_count, state: state});
    endfunction

    function int loss_at(bit [`LVL_PA_W-1:0] pa, longint tau);
      bit [`LVL_PA_W-3:0] half = pa[`LVL_PA_W-1:2];
      if (loss.exists(half))
        for (int i = loss[half].size() - 1; i >= 0; i--) if (loss[half][i].ev <= tau) return loss[half][i].state;
      return LOSS_NONE;
    endfunction

    function int loss_now(bit [`LVL_PA_W-1:0] pa);
      return loss_at(pa, ev_count);
    endfunction

    // The highest and lowest loss of a half over the events [lo, hi].
    function void loss_range(bit [`LVL_PA_W-1:0] pa, longint lo, longint hi, output int most,
                             output int least);
      bit [`LVL_PA_W-3:0] half = pa[`LVL_PA_W-1:2];
      most  = loss_at(pa, lo);
      least = most;
      if (loss.exists(half))
        foreach (loss[half][i])
        if (loss[half][i].ev > lo && loss[half][i].ev <= hi) begin
          if (loss[half][i].state > most) most = loss[half][i].state;
          if (loss[half][i].state < least) least = loss[half][i].state;
        end
    endfunction

    // An access fault of a load, LR or AMO is legal when one of the given bytes lay in a half
    // that was or may have been lost at some event since the dispatch.
    function bit loss_explains(bit [`LVL_PA_W-1:0] pa[8], bit [7:0] bytes, longint disp_ev);
      int most, least;
      for (int b = 0; b < 8; b++) begin
        if (!bytes[b]) continue;
        loss_range(pa[b], disp_ev, ev_count, most, least);
        if (most != LOSS_NONE) begin
          lost_faults++;
          return 1;
        end
      end
      return 0;
    endfunction

    // A load that returned a value took no byte of a half that was lost over its whole window,
    // unless a store of its own thread that was not yet visible gave it that byte.
    function void check_lost_read(int tid, bit [`LVL_PA_W-1:0] pa[8], int nbytes, longint tau_lo,
                                  longint tau_hi, string what);
      for (int b = 0; b < nbytes; b++) begin
        int most, least;
        loss_range(pa[b], tau_lo, tau_hi, most, least);
        if (least != LOSS_LOST || own_byte(tid, pa[b], tau_lo)) continue;
        tb_error($sformatf("%s: returned byte %h of a lost half instead of an access fault", what,
                           pa[b]));
        return;
      end
    endfunction

    function bit own_byte(int tid, bit [`LVL_PA_W-1:0] pa, longint tau);
      foreach (stores[tid][i]) begin
        lvl_st_rec rec = stores[tid][i];
        for (int p = 0; p < rec.nparts; p++)
        if (rec.addr[p] == {pa[`LVL_PA_W-1:3], 3'b0} && rec.mask[p][pa[2:0]] &&
            !(rec.visible[p] && rec.vis_ev[p] <= tau))
          return 1;
      end
      return 0;
    endfunction

    // A written-back beat with poison holds a lost half, and one without holds none. A lost
    // half is the only one whose bytes the beat may leave undefined.
    function void check_beats(bit [`LVL_LINE_W-1:0] line, bit [511:0] data, bit [1:0] poison,
                              string what);
      for (int beat = 0; beat < 2; beat++) begin
        int lost = 0;
        int maybe = 0;
        int candidate = -1;
        for (int h = 8 * beat; h < 8 * beat + 8; h++) begin
          int state = loss_now({line, h[3:0], 2'b0});
          if (state == LOSS_LOST) lost++;
          if (state == LOSS_MAYBE) begin
            maybe++;
            candidate = h;
          end
        end
        if (poison[beat] && lost + maybe == 0)
          tb_error($sformatf("%s: line %h beat %0d carries poison, but no half of it is lost", what,
                             {line, 6'b0}, beat));
        if (!poison[beat] && lost > 0)
          tb_error($sformatf("%s: line %h beat %0d carries a lost half without poison", what,
                             {line, 6'b0}, beat));
        if (poison[beat] && lost == 0 && maybe == 1) set_loss({line, candidate[3:0], 2'b0}, LOSS_LOST);
      end
    endfunction

    // STORES
    function void commit_store(int tid, lvl_uop u, bit [`LVL_PA_W-1:0] pa0, bit [`LVL_PA_W-1:0] pa1,
                               bit mmio);
      lvl_st_rec rec = new();
      int nbytes = u.bytes();
      int first = 8 - u.va[2:0];
      rec.tid = tid;
      rec.mmio = mmio;
      rec.byte_addr = pa0;
      rec.nbytes = nbytes;
      rec.disp_cycle = u.disp_cycle;
      rec.name = u.name();
      rec.nparts = is_split(u.va, nbytes) ? 2 : 1;
      for (int p = 0; p < 2; p++) begin
        rec.mask[p] = 0;
        rec.data[p] = 0;
        rec.visible[p] = 0;
        rec.vis_ev[p] = 0;
      end
      rec.addr[0] = {pa0[`LVL_PA_W-1:3], 3'b0};
      rec.addr[1] = {pa1[`LVL_PA_W-1:3], 3'b0};
      for (int b = 0; b < nbytes; b++) begin
        if (rec.nparts == 1 || b < first) begin
          rec.mask[0][pa0[2:0]+b] = 1;
          rec.data[0][8*(pa0[2:0]+b)+:8] = u.data[8*b+:8];
        end else begin
          rec.mask[1][b-first] = 1;
          rec.data[1][8*(b-first)+:8] = u.data[8*b+:8];
        end
      end
      stores[tid].push_back(rec);
      stores_checked++;
    endfunction

    function lvl_st_rec head(int tid);
      for (int i = 0; i < stores[tid].size(); i++)
      if (stores[tid][i].done < stores[tid][i].nparts) return stores[tid][i];
      return null;
    endfunction

    function int fifo_depth(int tid);
      int depth = 0;
      for (int i = 0; i < stores[tid].size(); i++)
      if (stores[tid][i].done < stores[tid][i].nparts) depth++;
      return depth;
    endfunction

    function bit fifo_empty(int tid);
      return head(tid) == null;
    endfunction

    function bit part_matches(lvl_st_rec rec, int p, bit [`LVL_PA_W-1:0] addr, bit [7:0] mask,
                              bit [63:0] data);
      bit [63:0] lanes = 0;
      for (int b = 0; b < 8; b++) if (mask[b]) lanes[8*b+:8] = 8'hff;
      return rec.addr[p] == addr && rec.mask[p] == mask && (rec.data[p] & lanes) == (data & lanes);
    endfunction

    // A committed store may be lost only to an ownership error on its line.
    function bit drop_legal(lvl_st_rec rec);
      for (int p = rec.done; p < rec.nparts; p++) begin
        bit [`LVL_LINE_W-1:0] line = rec.addr[p][`LVL_PA_W-1:6];
        if (rec.mmio) return 0;
        if (grant_err_at.exists(line) && grant_err_at[line] >= rec.disp_cycle) return 1;
      end
      return 0;
    endfunction

    // A store lost to a Grant error counts as visible once its thread's ST_ERROR bit is set by that
    // error: at the rise of m_st_error, or after the error itself when the bit was already set.
    // This gives the earliest such cycle for the store's lines, or -1.
    function longint lost_point(lvl_st_rec rec);
      longint best = -1;
      for (int p = rec.done; p < rec.nparts; p++) begin
        bit [`LVL_LINE_W-1:0] line = rec.addr[p][`LVL_PA_W-1:6];
        if (rec.mmio || !grant_errs.exists(line)) continue;
        foreach (grant_errs[line][k]) begin
          longint error = grant_errs[line][k];
          longint point = -1;
          if (error < rec.disp_cycle) continue;
          if (st_error_set(rec.tid, error)) begin
            point = error + 1;
          end else begin
            foreach (st_error_rises[rec.tid][r])
            if (st_error_rises[rec.tid][r] >= error) begin
              point = st_error_rises[rec.tid][r];
              break;
            end
          end
          if (point >= 0 && (best < 0 || point < best)) best = point;
        end
      end
      return best;
    endfunction

    function bit st_error_set(int tid, longint at);
      longint rise = -1;
      foreach (st_error_rises[tid][r]) if (st_error_rises[tid][r] <= at) rise = st_error_rises[tid][r];
      if (rise < 0) return 0;
      foreach (st_error_falls[tid][f])
      if (st_error_falls[tid][f] > rise && st_error_falls[tid][f] <= at) return 0;
      return 1;
    endfunction

    function void grant_error(bit [`LVL_LINE_W-1:0] line);
      grant_err_at[line] = cycle;
      grant_errs[line].push_back(cycle);
      if (fill_starts.size() > 0 && fill_starts[$] == cycle) void'(fill_starts.pop_back());
      if (misses.exists(line[5:0]))
        for (int i = misses[line[5:0]].size() - 1; i >= 0; i--)
        if (misses[line[5:0]][i].line == line && misses[line[5:0]][i].granted == cycle) begin
          misses[line[5:0]][i].err = 1;
          break;
        end
    endfunction

    function void drop(lvl_st_rec rec);
      longint point = lost_point(rec);
      rec.drain_cycle = point >= 0 ? point : cycle;
      for (int p = rec.done; p < rec.nparts; p++) begin
        rec.visible[p] = 1;
        rec.vis_ev[p]  = ev_count;
      end
      rec.done = rec.nparts;
      rec.dropped = 1;
      st_error_expected[rec.tid] = 1;
      tb_info($sformatf(
              "model: thread %0d store %s dropped after an ownership error", rec.tid, rec.name));
    endfunction

    // The rise of the sticky store error is the latest point at which the lost store leaves the
    // FIFO, so the thread's later loads read memory under its bytes. Only the head store is
    // dropped here, because a younger store to the same line can still win its own request.
    function void st_error_fall(int tid);
      st_error_falls[tid].push_back(cycle);
    endfunction

    // A rise needs a lost store: the head store after a Grant error on its line, or an MMIO
    // store whose uncached write failed. An AMO or SC never sets the bit.
    function void st_error_rise(int tid);
      lvl_st_rec rec = head(tid);
      st_error_rises[tid].push_back(cycle);
      if (rec != null && drop_legal(rec)) drop(rec);
      else if (!mmio_failed[tid])
        tb_error($sformatf("thread %0d: m_st_error rose with no store lost to an error", tid));
      mmio_failed[tid] = 0;
    endfunction

    function void vis(int tid, bit [`LVL_PA_W-1:0] addr, bit [7:0] mask, bit [63:0] data);
      lvl_st_rec rec;
      if (mmio_open[tid])
        tb_error($sformatf(
                 "vis: thread %0d wrote %h before the response of its uncached write", tid, addr));
      forever begin
        rec = head(tid);
        if (rec == null) begin
          lvl_atomic_write w = new();
          w.addr = addr;
          w.mask = mask;
          w.data = data;
          w.old  = 0;
          for (int b = 0; b < 8; b++) w.old[8*b+:8] = value_now({addr[`LVL_PA_W-1:3], b[2:0]});
          w.ev = write_word(addr, mask, data, tid);
          w.cycle = cycle;
          stash[tid].push_back(w);
          if (stash[tid].size() > 1)
            tb_error($sformatf(
                     "vis: thread %0d wrote %h with no store in its FIFO and no atomic pending",
                     tid,
                     addr
                     ));
          return;
        end
        if (!rec.mmio && part_matches(rec, rec.done, addr, mask, data)) begin
          rec.vis_ev[rec.done]  = write_word(addr, mask, data, tid);
          rec.visible[rec.done] = 1;
          rec.done++;
          rec.drain_cycle = cycle;
          return;
        end
        if (drop_legal(rec)) begin
          drop(rec);
          continue;
        end
        tb_error($sformatf(
                 "vis: thread %0d record addr %h mask %b data %h is not its oldest store %s part %0d (addr %h mask %b data %h)%s",
                 tid,
                 addr,
                 mask,
                 data,
                 rec.name,
                 rec.done,
                 rec.addr[rec.done],
                 rec.mask[rec.done],
                 rec.data[rec.done],
                 rec.mmio ? " (an MMIO store)" : ""
                 ));
        // Memory takes what was written. A record with the head's address and mask but other
        // data still consumes the head, so that one bad write gives one error.
        if (!rec.mmio && rec.addr[rec.done] == addr && rec.mask[rec.done] == mask) begin
          rec.vis_ev[rec.done]  = write_word(addr, mask, data, tid);
          rec.visible[rec.done] = 1;
          rec.done++;
          rec.drain_cycle = cycle;
        end else begin
          void'(write_word(addr, mask, data, tid));
        end
        return;
      end
    endfunction

    // An uncached write is the visibility of the oldest store of a thread that waits on MMIO.
    // It returns the thread, or -1.
    function int mmio_write(bit [`LVL_PA_W-1:0] addr, bit [7:0] mask, bit [63:0] data, bit failed,
                            int nbytes = 0);
      for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
        lvl_st_rec rec = null;
        lvl_st_rec lost[$];
        // stores lost to an ownership error ahead of it show no visibility record
        foreach (stores[t][i]) begin
          lvl_st_rec next = stores[t][i];
          if (next.done == next.nparts) continue;
          if (next.mmio) begin
            rec = next;
          end else if (drop_legal(next)) begin
            lost.push_back(next);
            continue;
          end
          break;
        end
        if (rec == null) continue;
        if (!part_matches(rec, 0, {addr[`LVL_PA_W-1:3], 3'b0}, mask, data)) continue;
        foreach (lost[i]) drop(lost[i]);
        if (nbytes > 0 && (addr != rec.byte_addr || nbytes != rec.nbytes))
          tb_error($sformatf(
                   "uncached write of %0d bytes at %h for thread %0d store %s of %0d bytes at %h",
                   nbytes,
                   addr,
                   t,
                   rec.name,
                   rec.nbytes,
                   rec.byte_addr
                   ));
        if (mmio_open[t])
          tb_error($sformatf(
                   "uncached write at %h before the response of thread %0d's previous one", addr, t));
        mmio_open[t] = 1;
        if (failed) begin
          drop(rec);
          mmio_failed[t] = 1;
        end else begin
          rec.vis_ev[0] = write_word({addr[`LVL_PA_W-1:3], 3'b0}, mask, data, t);
          rec.visible[0] = 1;
          rec.done = 1;
          rec.drain_cycle = cycle;
        end
        return t;
      end
      tb_error(
          $sformatf(
          "uncached write %h mask %b data %h matches no thread's oldest store", addr, mask, data));
      return -1;
    endfunction

    function void mmio_write_done(int tid);
      if (tid >= 0) mmio_open[tid] = 0;
    endfunction

    // LOADS
    function bit [7:0] byte_at(int tid, bit [`LVL_PA_W-1:0] pa, longint tau);
      for (int i = stores[tid].size() - 1; i >= 0; i--) begin
        lvl_st_rec rec = stores[tid][i];
        for (int p = 0; p < rec.nparts; p++) begin
          if (rec.addr[p] != {pa[`LVL_PA_W-1:3], 3'b0} || !rec.mask[p][pa[2:0]]) continue;
          if (rec.visible[p] && rec.vis_ev[p] <= tau) continue;
          return rec.data[p][8*pa[2:0]+:8];
        end
      end
      return value_at(pa, tau);
    endfunction

    function bit [63:0] compose(int tid, bit [`LVL_PA_W-1:0] pa[8], int nbytes, longint tau);
      bit [63:0] value = 0;
      for (int b = 0; b < nbytes; b++) value[8*b+:8] = byte_at(tid, pa[b], tau);
      return value;
    endfunction

    function longint lower_bound(int tid, longint disp_ev, string what);
      longint lower = low_tau[tid];
      if (disp_ev > lower) lower = disp_ev;
      if (fence_rec[tid] != null) begin
        lvl_st_rec rec = fence_rec[tid];
        // a store lost to an ownership error shows no visibility, so drop it here
        foreach (stores[tid][i]) begin
          if (stores[tid][i].done < stores[tid][i].nparts) begin
            if (!drop_legal(stores[tid][i])) break;
            drop(stores[tid][i]);
          end
          if (stores[tid][i] == rec) break;
        end
        if (rec.done < rec.nparts) begin
          tb_error($sformatf(
                   "%s: committed before the stores older than its fence were visible (%s)",
                   what,
                   rec.name
                   ));
        end else begin
          for (int p = 0; p < rec.nparts; p++)
          if (rec.vis_ev[p] > low_tau[tid]) low_tau[tid] = rec.vis_ev[p];
          fence_rec[tid] = null;
          if (low_tau[tid] > lower) lower = low_tau[tid];
        end
      end
      return lower;
    endfunction

    // Check a committed load. Returns the legal window [tau_lo, tau_hi] of the chosen value.
    function bit check_load(int tid, bit [`LVL_PA_W-1:0] pa[8], int nbytes, bit uns,
                            bit [63:0] value, longint disp_ev, string what, output longint tau_lo,
                            output longint tau_hi);
      longint lower = lower_bound(tid, disp_ev, what);
      longint upper = ev_count;
      longint cands[$];
      int found = -1;
      cands.push_back(lower);
      for (int b = 0; b < nbytes; b++)
      if (hist.exists(pa[b]))
        for (int i = hist[pa[b]].size() - 1; i >= 0 && hist[pa[b]][i].ev > lower; i--)
        if (hist[pa[b]][i].ev <= upper) cands.push_back(hist[pa[b]][i].ev);
      cands.sort();
      cands  = cands.unique();
      tau_lo = lower;
      tau_hi = upper;
      for (int k = 0; k < cands.size(); k++) begin
        if (sign_extend(compose(tid, pa, nbytes, cands[k]), nbytes, uns) == value) begin
          if (found < 0) tau_lo = cands[k];
          found = k;
        end
      end
      loads_checked++;
      if (found < 0) begin
        string legal = "";
        for (int k = 0; k < cands.size() && k < 6; k++)
        legal = {
          legal,
          $sformatf(
              " %h@%0d", sign_extend(compose(tid, pa, nbytes, cands[k]), nbytes, uns), cands[k]
          )
        };
        tb_error($sformatf(
                 "%s: value %h is not legal under TSO; values from event %0d to %0d:%s",
                 what,
                 value,
                 lower,
                 upper,
                 legal
                 ));
        return 0;
      end
      tau_hi = found + 1 < cands.size() ? cands[found+1] - 1 : upper;
      low_tau[tid] = tau_lo;
      prune(tid);
      return 1;
    endfunction

    // Stores that became visible before the thread's lower bound can no longer be overlaid.
    function void prune(int tid);
      while (stores[tid].size() > 0) begin
        lvl_st_rec rec = stores[tid][0];
        bit old = rec.done == rec.nparts;
        for (int p = 0; p < rec.nparts; p++) if (rec.vis_ev[p] > low_tau[tid]) old = 0;
        if (!old || rec == fence_rec[tid]) break;
        void'(stores[tid].pop_front());
      end
    endfunction

    function void commit_fence(int tid);
      if (stores[tid].size() > 0) fence_rec[tid] = stores[tid][stores[tid].size()-1];
    endfunction

    // A flush clears the reservation only when it kills the LR that set it. The youngest killed LR
    // with a result is enough: an SC is judged against the committed LR, so only a kill of an LR
    // that read after it moved the reservation.
    function void flush(int tid, bit killed_lr, longint killed_lr_result, bit killed_lr_issued = 0);
      if (killed_lr && killed_lr_result > lr_kill_result[tid]) begin
        lr_kill_cycle[tid]  = cycle;
        lr_kill_result[tid] = killed_lr_result;
      end
      if (killed_lr || killed_lr_issued) lr_kills[tid].push_back(cycle);
    endfunction

    function void probe_start(bit [`LVL_LINE_W-1:0] line);
      probes_open[line].push_back(cycle);
    endfunction

    function void probe_done(bit [`LVL_LINE_W-1:0] line, longint sent);
      lvl_probe_rec rec = new();
      rec.sent  = sent;
      rec.acked = cycle;
      probes[line].push_back(rec);
      if (probes_open.exists(line))
        for (int i = 0; i < probes_open[line].size(); i++)
        if (probes_open[line][i] == sent) begin
          probes_open[line].delete(i);
          break;
        end
    endfunction

    // Misses of other lines in the set of a reserved line are the only sign of its eviction.
    function void miss_sent(bit [`LVL_LINE_W-1:0] line, bit gets = 0);
      lvl_miss_rec rec = new();
      rec.line = line;
      rec.gets = gets;
      rec.sent = cycle;
      rec.granted = -1;
      rec.err = 0;
      misses[line[5:0]].push_back(rec);
    endfunction

    function void miss_granted(bit [`LVL_LINE_W-1:0] line);
      fill_starts.push_back(cycle);
      if (misses.exists(line[5:0]))
        for (int i = 0; i < misses[line[5:0]].size(); i++)
        if (misses[line[5:0]][i].line == line && misses[line[5:0]][i].granted < 0) begin
          misses[line[5:0]][i].granted = cycle;
          break;
        end
    endfunction

    // FAILED LOAD MISSES
    // A GRANT with error gives every load that waits on the miss an access fault (interface
    // specification, Errors). The ports show that wait for a pass that entered in cycle t only
    // when every line the pass reads had a GETS out since t or earlier whose GRANT starts in
    // t+6 or later. LS1 (t+1) then meets the MSHRs of absent lines well before the end of the
    // GRANT, so the load joins them, and a pair waits on both. A load that meets the MSHR in or
    // after the cycle of the last beat is left open, as is a pass that something else may have
    // held back or replayed: an older store, fence or atomic of the thread, another load beside
    // it on pipe 0, a fill's tag write, a probe of its lines, a tag fault in their sets, or a
    // DTLB miss.
    function lvl_miss_rec gets_over(bit [`LVL_LINE_W-1:0] line, longint t);
      if (misses.exists(line[5:0]))
        foreach (misses[line[5:0]][i]) begin
          lvl_miss_rec rec = misses[line[5:0]][i];
          if (rec.line == line && rec.gets && rec.sent <= t && (rec.granted < 0 || rec.granted >= t + 6))
            return rec;
        end
      return null;
    endfunction

    // A fill writes its tag two cycles after its last beat, and a missing load issued then can
    // replay on the tag hash. This tells whether such a write falls within a cycle of t.
    function bit fill_near(longint t);
      int low = 0;
      int high = fill_starts.size();
      while (low < high) begin
        int middle = (low + high) / 2;
        if (fill_starts[middle] < t - 4) low = middle + 1;
        else high = middle;
      end
      return low < fill_starts.size() && fill_starts[low] <= t - 2;
    endfunction

    function bit probe_near(bit [`LVL_LINE_W-1:0] line, longint t);
      if (probes.exists(line))
        foreach (probes[line][i]) if (probes[line][i].sent <= t + 5 && probes[line][i].acked >= t - 2) return 1;
      if (probes_open.exists(line))
        foreach (probes_open[line][i]) if (probes_open[line][i] <= t + 5) return 1;
      return 0;
    endfunction

    // A walker response of the thread in [from, to] that covers the address.
    function bit walk_filled(int tid, bit [63:0] va, longint from, longint to);
      bit [`LVL_VPN_W-1:0] vpn = va[47:12];
      for (int i = walk_fills.size() - 1; i >= 0 && walk_fills[i].cycle >= from; i--) begin
        walk_fill_t fill = walk_fills[i];
        int low = fill.size == `LVL_PGSZ_4K ? 0 : fill.size == `LVL_PGSZ_2M ? 9 : 18;
        if (fill.tid == tid && fill.cycle <= to && (fill.vpn >> low) == (vpn >> low)) return 1;
      end
      return 0;
    endfunction

    // The failed GETS that a load waited on, as text, or "" when the ports show none. The load's
    // parts read the lines and addresses given, both the same for an aligned load.
    function string failed_wait(int tid, lvl_uop u, bit split, bit [`LVL_LINE_W-1:0] line[2],
                                bit [63:0] va[2], bit translated);
      if (tag_fault_armed) return "";
      for (int k = 0; k < 2; k++) if (tag_fault_sets.exists(int'(line[k][5:0]))) return "";
      foreach (u.passes[i]) begin
        lvl_pass pass = u.passes[i];
        longint t = pass.cycle;
        lvl_miss_rec met[2];
        if (pass.held || pass.result || pass.replayed == 0) continue;
        if (split ? !pass.pair : pass.pipes[1] && pass.beside) continue;
        if (fill_near(t)) continue;
        for (int k = 0; k < 2; k++) met[k] = gets_over(line[k], t);
        if (met[0] == null || met[1] == null) continue;
        for (int k = 0; k < 2; k++) begin
          longint last_beat = met[k].granted + 1;
          if (met[k].granted < 0 || !met[k].err) continue;
          if (i + 1 < u.passes.size() && u.passes[i+1].cycle <= last_beat + 1) continue;
          if (probe_near(line[0], t) || probe_near(line[1], t)) continue;
          if (translated && (walk_filled(tid, va[0], t - 1, u.res_cycle) ||
                             walk_filled(tid, va[1], t - 1, u.res_cycle)))
            continue;
          return $sformatf(
              "part %0d's line %h had its GETS out from cycle %0d when the load entered %s in cycle %0d, and the GRANT that failed started in cycle %0d",
              k, {line[k], 6'b0}, met[k].sent, pass.pair ? "both pipes" : pass.pipes[0] ? "pipe 0" : "pipe 1",
              t, met[k].granted);
        end
      end
      return "";
    endfunction

    function void putm_sent(bit [`LVL_LINE_W-1:0] line);
      putms[line].push_back(cycle);
    endfunction

    // A clean recovery, a lost tag or a retirement drops a line with no message, so only the
    // test knows of it. It reports the drop once it has seen the event, so the drop came at or
    // before this cycle.
    function void line_dropped(bit [`LVL_LINE_W-1:0] line);
      drops[line].push_back(cycle);
    endfunction

    // A miss that allocates before the SC may send its request after the SC's result, so any
    // miss of another line of the set that was still outstanding at or after from counts.
    function string set_miss(bit [`LVL_LINE_W-1:0] line, longint from);
      if (misses.exists(line[5:0]))
        for (int i = 0; i < misses[line[5:0]].size(); i++) begin
          lvl_miss_rec rec = misses[line[5:0]][i];
          if (rec.line != line && (rec.granted < 0 || rec.granted >= from))
            return $sformatf("miss of line %h in the same set sent at %0d", {rec.line, 6'b0}, rec.sent);
        end
      return "";
    endfunction

    function string sc_summary();
      string text = "";
      foreach (sc_fail_causes[cause]) text = {text, $sformatf(" %s..%0d", cause, sc_fail_causes[cause])};
      return text;
    endfunction

    function void judge_unexplained_sc();
      foreach (sc_unexplained[i]) begin
        lvl_sc_rec rec = sc_unexplained[i];
        if (!sc_fail_causes.exists("late")) sc_fail_causes["late"] = 0;
        sc_fail_causes["late"]++;
        if (set_miss(rec.line, rec.from) == "")
          tb_error($sformatf(
                   "%s: failed, but nothing cleared the reservation set by the LR dispatched at %0d",
                   rec.what,
                   rec.from
                   ));
      end
      sc_unexplained.delete();
    endfunction

    function void commit_lr(int tid, bit [`LVL_PA_W-1:0] pa, longint result_cycle,
                            longint disp_cycle = -1);
      resv_valid[tid] = 1;
      resv_line[tid]  = pa[`LVL_PA_W-1:6];
      resv_cycle[tid] = result_cycle;
      resv_disp[tid]  = disp_cycle < 0 ? result_cycle : disp_cycle;
    endfunction

    // The first event between the LR's dispatch and the SC's result that may have cleared the
    // reservation, or an empty string when there is none and the SC must succeed.
    function string sc_fail_reason(int tid, bit [`LVL_LINE_W-1:0] line, longint upto,
                                   longint start);
      longint from = resv_disp[tid];
      if (!resv_valid[tid]) return "no LR reservation since the last SC";
      if (resv_line[tid] != line) return "the SC is outside the reserved line";
      if (probes.exists(line))
        for (int i = 0; i < probes[line].size(); i++)
        if (probes[line][i].sent <= upto && probes[line][i].acked >= from)
          return $sformatf("probe sent at %0d", probes[line][i].sent);
      if (probes_open.exists(line))
        for (int i = 0; i < probes_open[line].size(); i++)
        if (probes_open[line][i] <= upto) return $sformatf("probe sent at %0d", probes_open[line][i]);
      for (int b = 0; b < 64; b++) begin
        bit [`LVL_PA_W-1:0] byte_pa = {line, b[5:0]};
        if (!hist.exists(byte_pa)) continue;
        for (int i = 0; i < hist[byte_pa].size(); i++)
        if (hist[byte_pa][i].writer != tid && hist[byte_pa][i].cycle >= from &&
            hist[byte_pa][i].cycle <= upto)
          return $sformatf("write by agent %0d at %0d", hist[byte_pa][i].writer, hist[byte_pa][i].cycle);
      end
      begin
        string miss = set_miss(line, from);
        if (miss != "") return miss;
      end
      if (putms.exists(line))
        for (int i = 0; i < putms[line].size(); i++)
        if (putms[line][i] >= from && putms[line][i] <= upto)
          return $sformatf("writeback of the line at %0d", putms[line][i]);
      if (drops.exists(line))
        foreach (drops[line][i])
        if (drops[line][i] >= from && drops[line][i] <= upto)
          return $sformatf("line dropped by the L1D by %0d", drops[line][i]);
      // a failed Grant after the start answers the SC's own request, which must fault instead
      if (grant_errs.exists(line))
        foreach (grant_errs[line][k])
        if (grant_errs[line][k] >= from && grant_errs[line][k] < start)
          return $sformatf("Grant error at %0d", grant_errs[line][k]);
      for (int i = 0; i < lr_kills[tid].size(); i++)
      if (lr_kills[tid][i] >= from && lr_kills[tid][i] <= upto)
        return $sformatf("flush of an issued LR at %0d", lr_kills[tid][i]);
      return "";
    endfunction

    // ATOMICS
    // The cycle in which an AMO or SC started, or its result cycle when no start was reported.
    function longint start_of(lvl_uop u);
      if (u.started) return u.start_cycle;
      return u.res_valid ? u.res_cycle : cycle;
    endfunction

    // Every older store of the thread must have drained by the start. A store lost to a Grant
    // error that is still in the FIFO is dropped here when it counted as visible by then.
    function bit check_start(int tid, longint start, string what);
      foreach (stores[tid][i]) begin
        lvl_st_rec rec = stores[tid][i];
        if (rec.done < rec.nparts) begin
          longint point = lost_point(rec);
          if (point < 0 || point > start) begin
            tb_error($sformatf(
                     "%s: started at %0d while the older store %s was not yet visible%s",
                     what,
                     start,
                     rec.name,
                     point < 0 ? "" : $sformatf(" (lost to a Grant error, visible from %0d)", point)
                     ));
            return 0;
          end
          drop(rec);
        end else if (rec.drain_cycle > start) begin
          tb_error($sformatf(
                   "%s: started at %0d, before the older store %s became visible at %0d",
                   what,
                   start,
                   rec.name,
                   rec.drain_cycle
                   ));
          return 0;
        end
      end
      return 1;
    endfunction

    function bit take_atomic(int tid, string what, longint start, output lvl_atomic_write w);
      w = null;
      if (!check_start(tid, start, what)) return 0;
      if (stash[tid].size() == 0) return 0;
      w = stash[tid].pop_front();
      return 1;
    endfunction

    function void expect_no_atomic(int tid, string what);
      if (stash[tid].size() != 0) begin
        tb_error($sformatf(
                 "%s: thread %0d has an L1D write (%h) that belongs to no store or atomic",
                 what,
                 tid,
                 stash[tid][0].addr
                 ));
        stash[tid].delete();
      end
    endfunction

    // An SC that raised an exception is still an SC of the thread.
    function void sc_exception(int tid);
      resv_valid[tid] = 0;
    endfunction

    // An AMO or SC whose exception came after its start, such as an access fault from a Grant
    // error, writes nothing and started behind its older stores like any other.
    function void commit_atomic_fault(int tid, lvl_uop u, string what);
      if (u.started) void'(check_start(tid, u.start_cycle, what));
      expect_no_atomic(tid, what);
      if (u.op == `LVL_OP_SC) sc_exception(tid);
    endfunction

    function bit [7:0] size_mask(bit [`LVL_PA_W-1:0] pa, int nbytes);
      bit [7:0] mask = 0;
      for (int b = 0; b < nbytes; b++) mask[pa[2:0]+b] = 1;
      return mask;
    endfunction

    function void commit_amo(int tid, lvl_uop u, bit [`LVL_PA_W-1:0] pa, bit [63:0] result);
      lvl_atomic_write w;
      int nbytes = u.bytes();
      bit [63:0] old, expected;
      string what = $sformatf("thread %0d %s", tid, u.name());
      atomics_checked++;
      if (!take_atomic(tid, what, start_of(u), w)) begin
        tb_error($sformatf("%s: committed without an L1D write", what));
        return;
      end
      if (w.addr != {pa[`LVL_PA_W-1:3], 3'b0} || w.mask != size_mask(pa, nbytes))
        tb_error($sformatf(
                 "%s: wrote addr %h mask %b, expected %h mask %b",
                 what,
                 w.addr,
                 w.mask,
                 {
                   pa[`LVL_PA_W-1:3], 3'b0
                 },
                 size_mask(
                     pa, nbytes
                 )
                 ));
      for (int b = 0; b < nbytes; b++)
      if (loss_at(pa + b, w.ev - 1) == LOSS_LOST)
        tb_error($sformatf("%s: wrote over byte %h of a lost half instead of an access fault", what,
                           pa + b));
      old = w.old >> (8 * pa[2:0]);
      expected = amo_apply(u.amo, old, u.data, nbytes);
      if (sign_extend(w.data >> (8 * pa[2:0]), nbytes, 1) != sign_extend(expected, nbytes, 1))
        tb_error($sformatf(
                 "%s: wrote %h, expected %h from old value %h and operand %h",
                 what,
                 sign_extend(
                     w.data >> (8 * pa[2:0]), nbytes, 1
                 ),
                 sign_extend(
                     expected, nbytes, 1
                 ),
                 sign_extend(
                     old, nbytes, 1
                 ),
                 u.data
                 ));
      if (result != sign_extend(old, nbytes, 0))
        tb_error($sformatf(
                 "%s: returned %h, memory held %h before its write",
                 what,
                 result,
                 sign_extend(
                     old, nbytes, 0
                 )
                 ));
      if (w.ev > low_tau[tid]) low_tau[tid] = w.ev;
      prune(tid);
    endfunction

    function void commit_sc(int tid, lvl_uop u, bit [`LVL_PA_W-1:0] pa, bit [63:0] result);
      lvl_atomic_write w;
      int nbytes = u.bytes();
      string what = $sformatf("thread %0d %s", tid, u.name());
      bit had = take_atomic(tid, what, start_of(u), w);
      bit [`LVL_LINE_W-1:0] line = pa[`LVL_PA_W-1:6];
      longint judged;
      atomics_checked++;
      if (result == 1) begin
        string reason = sc_fail_reason(tid, line, u.res_valid ? u.res_cycle : cycle, start_of(u));
        stat_sc_fail++;
        sc_fail_checked++;
        if (had) tb_error($sformatf("%s: failed but wrote the L1D", what));
        if (reason == "") begin
          lvl_sc_rec rec = new();
          rec.tid  = tid;
          rec.line = line;
          rec.from = resv_disp[tid];
          rec.what = what;
          sc_unexplained.push_back(rec);
        end else begin
          string cause = reason.substr(0, 6);
          tb_debug($sformatf("%s: failed after %s", what, reason));
          if (!sc_fail_causes.exists(cause)) sc_fail_causes[cause] = 0;
          sc_fail_causes[cause]++;
        end
      end else if (result != 0) begin
        tb_error($sformatf("%s: result %h is neither 0 nor 1", what, result));
      end else if (!had) begin
        tb_error($sformatf("%s: succeeded without an L1D write", what));
      end else begin
        if (w.addr != {pa[`LVL_PA_W-1:3], 3'b0} || w.mask != size_mask(
                pa, nbytes
            ) || sign_extend(
                w.data >> (8 * pa[2:0]), nbytes, 1
            ) != sign_extend(
                u.data, nbytes, 1
            ))
          tb_error($sformatf("%s: wrote addr %h mask %b data %h", what, w.addr, w.mask, w.data));
        // the reservation is judged when the SC starts; a flush or probe after that is too late
        judged = u.started ? u.start_cycle : w.cycle;
        if (!resv_valid[tid] || resv_line[tid] != line)
          tb_error($sformatf("%s: succeeded without a reservation on its line", what));
        else if (lr_kill_result[tid] > resv_cycle[tid] && lr_kill_cycle[tid] < judged)
          tb_error($sformatf(
                   "%s: started at %0d after a flush at cycle %0d killed a younger LR that had reset the reservation",
                   what,
                   judged,
                   lr_kill_cycle[tid]
                   ));
        else begin
          if (probes.exists(line))
            for (int i = 0; i < probes[line].size(); i++)
            if (probes[line][i].sent > resv_cycle[tid] && probes[line][i].acked < judged)
              tb_error($sformatf(
                       "%s: succeeded after a probe (sent %0d, acknowledged %0d) cleared the reservation",
                       what,
                       probes[line][i].sent,
                       probes[line][i].acked
                       ));
          if (drops.exists(line))
            foreach (drops[line][i])
            if (drops[line][i] > resv_cycle[tid] && drops[line][i] < judged)
              tb_error($sformatf("%s: succeeded after the L1D dropped the line by cycle %0d", what,
                                 drops[line][i]));
          for (int b = 0; b < 64; b++) begin
            bit [`LVL_PA_W-1:0] byte_pa = {line, b[5:0]};
            if (!hist.exists(byte_pa)) continue;
            for (int i = 0; i < hist[byte_pa].size(); i++)
            if (hist[byte_pa][i].writer != tid && hist[byte_pa][i].cycle > resv_cycle[tid] &&
                  hist[byte_pa][i].ev < w.ev) begin
              tb_error($sformatf(
                       "%s: succeeded after a write by %0d at cycle %0d cleared the reservation",
                       what,
                       hist[byte_pa][i].writer,
                       hist[byte_pa][i].cycle
                       ));
              b = 64;
              break;
            end
          end
        end
        if (w.ev > low_tau[tid]) low_tau[tid] = w.ev;
      end
      resv_valid[tid] = 0;
      prune(tid);
    endfunction

    // RESET
    // The L1D loses its lines, so memory becomes what the L2 holds.
    function void reset();
      judge_unexplained_sc();
      foreach (hist[pa]) base[pa] = mem_byte(pa);
      hist.delete();
      loss.delete();
      probes.delete();
      probes_open.delete();
      misses.delete();
      fill_starts.delete();
      putms.delete();
      drops.delete();
      for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
        stores[t].delete();
        stash[t].delete();
        low_tau[t] = ev_count;
        fence_rec[t] = null;
        resv_valid[t] = 0;
        lr_kill_cycle[t] = -1;
        lr_kill_result[t] = -1;
        lr_kills[t].delete();
        st_error_expected[t] = 0;
        mmio_open[t] = 0;
        mmio_failed[t] = 0;
        st_error_rises[t].delete();
        st_error_falls[t].delete();
      end
      grant_errs.delete();
    endfunction

    // END OF TEST
    function void end_check();
      judge_unexplained_sc();
      for (int t = 0; t < `LVL_MAX_THREADS; t++) begin
        lvl_st_rec rec = head(t);
        while (rec != null) begin
          if (drop_legal(rec)) begin
            drop(rec);
          end else begin
            tb_error($sformatf("thread %0d store %s never became visible", t, rec.name));
            rec.done = rec.nparts;
          end
          rec = head(t);
        end
        expect_no_atomic(t, "end of test");
        if (st_error_seen[t] && !st_error_expected[t])
          tb_error($sformatf("thread %0d showed the sticky store error but lost no store", t));
        if (st_error_expected[t] && !st_error_seen[t])
          tb_error(
              $sformatf(
              "thread %0d lost a store to an ownership error but never showed the sticky error", t
              ));
      end
    endfunction
  endclass

  lvl_tso_model model;

endpackage
