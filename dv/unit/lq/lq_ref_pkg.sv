// Transaction-level reference model of the load queue, one step per cycle.
`include "lvl_defs.vh"

package lq_ref_pkg;

  localparam int MAX_ENTRIES = 128;
  localparam int MAX_THREADS = 4;

  // Entry phase; a waiting entry keeps its reason, NONE and PAIR being ready
  typedef enum int {
    PH_ISSUE,
    PH_FLIGHT,
    PH_WAIT,
    PH_DONE,
    PH_COMMIT
  } phase_e;

  typedef struct {
    bit rst;
    bit disp_valid[4];
    int disp_tid;
    int disp_op[4];
    int disp_size[4];
    bit disp_unsigned[4];
    int disp_rob[4];
    int disp_pch[4];
    int alloc_id[4];
    int alloc_tail[4];
    bit mdp_valid[4];
    int mdp_id[4];
    bit mdp_pred_valid[4];
    int mdp_pred_pos[4];
    int rd_id[2];
    bit lqw_valid[2];
    int lqw_id[2];
    int lqw_part[2];
    longint lqw_word[2];
    int lqw_mask[2];
    longint lqw_va[2];
    bit lqu_valid[2];
    int lqu_id[2];
    int lqu_wait[2];
    int lqu_wait_id[2];
    bit lqu_fwd_valid[2];
    int lqu_fwd_pos[2];
    bit lqu_fwd_only[2];
    bit lqu_exc[2];
    bit lqu_trained[2];
    bit lqu_watch_valid;  // pipe 0 only
    int lqu_watch_id;
    bit chk_valid;
    int chk_tid;
    int chk_pos;
    longint chk_word;
    int chk_mask;
    int chk_pch;
    bit snp_valid[3];
    longint snp_line[3];
    int snp_tid[3];
    bit snp_all[3];
    bit wk_valid[4];
    int wk_kind[4];
    int wk_id[4];
    bit wk_err[4];
    bit commit_valid;
    int commit_tid;
    bit commit_lq_valid[4];
    int commit_id[4];
    bit flush_valid;
    int flush_tid;
    int flush_rob;
    bit started_valid;
    int started_tid;
    int started_rob;
    bit ares_fire;
    int ares_tid;
    int ares_rob;
    int sq_head[MAX_THREADS];
    int sq_tail[MAX_THREADS];
    bit turn_valid[MAX_THREADS];
    int turn_rob[MAX_THREADS];
    bit mg_valid;
    int mg_id;
    int mg_mshr;
    bit mm_ready;
    bit ras_end[2];  // a maintenance group ended, a tag repair ended
    bit rtr_next;  // a tag repair reads the load copies in the next cycle
  } lq_in_t;

  // Fields carried by the read and replay buses
  typedef struct {
    int tid;
    int rob;
    int op;
    int size;
    bit unsigned_flag;
    int sq_tail;
    bit pred_valid;
    int pred_pos;
    int pch;
    bit split;
    bit err;
    bit trained;
  } lq_rec_t;

  typedef struct {
    bit rp_valid[2];
    int rp_id[2];
    bit rp_pair[2];
    longint rp_va[2];
    lq_rec_t rp_rec[2];
    bit squash_valid[MAX_THREADS];
    int squash_rob[MAX_THREADS];
    bit free_mask[MAX_ENTRIES];
    bit miss_wait[MAX_THREADS];
    bit train_valid;
    int train_tid;
    int train_ld_pch;
    int train_st_pch;
    bit mw_valid;
    int mw_id;
    longint mw_line;
    bit mm_valid;
    int mm_id;
    int mm_tid;
    int mm_rob;
    longint mm_pa;
    longint mm_va;
    int mm_size;
    bit mm_unsigned;
  } lq_out_t;

  typedef struct {
    bit valid;
    longint seq;  // dispatch order
    int tid;
    int rob;
    int op;
    int size;
    bit unsigned_flag;
    int sq_tail;
    bit pred_valid;
    int pred_pos;
    int pch;
    bit is_amo;
    bit split;
    bit err[2];  // failed fill, per part
    bit exc;
    bit trained;  // has trained the prefetcher
    bit started;
    bit result_sent;  // AMO or SC result taken for the core
    phase_e phase;
    int reason;
    int reason_id;
    bit watch_valid[2];  // miss of a pair's part beside the recorded wait
    int watch_mshr[2];
    longint va;
    bit pa_valid[2];
    longint word[2];
    int mask[2];
    bit fwd_valid[2];
    int fwd_pos[2];
  } entry_t;

  function automatic bit rob_younger_eq(int a, int b);
    return ((a - b) & 255) < 128;
  endfunction

  function automatic bit pos_older(int a, int b);
    int wa = (a >> 6) & 1;
    int wb = (b >> 6) & 1;
    int ia = a & 63;
    int ib = b & 63;
    if (wa == wb) return ia < ib;
    return ia >= ib;
  endfunction

  function automatic bit takes_lq(int op);
    return op == `LVL_OP_LOAD || op == `LVL_OP_LR || op == `LVL_OP_SC || op == `LVL_OP_AMO;
  endfunction

  function automatic bit is_waiting(int reason);
    return (reason >= `LVL_WAIT_TLB && reason <= `LVL_WAIT_WB) || reason == `LVL_WAIT_MAINT ||
        reason == `LVL_WAIT_REPAIR;
  endfunction

  function automatic entry_t blank_entry();
    entry_t e;
    e.valid = 0;
    e.seq = 0;
    e.tid = 0;
    e.rob = 0;
    e.op = 0;
    e.size = 0;
    e.unsigned_flag = 0;
    e.sq_tail = 0;
    e.pred_valid = 0;
    e.pred_pos = 0;
    e.pch = 0;
    e.is_amo = 0;
    e.split = 0;
    e.exc = 0;
    e.trained = 0;
    e.started = 0;
    e.result_sent = 0;
    e.phase = PH_ISSUE;
    e.reason = 0;
    e.reason_id = 0;
    e.va = 0;
    for (int p = 0; p < 2; p++) begin
      e.err[p] = 0;
      e.watch_valid[p] = 0;
      e.watch_mshr[p] = 0;
      e.pa_valid[p] = 0;
      e.word[p] = 0;
      e.mask[p] = 0;
      e.fwd_valid[p] = 0;
      e.fwd_pos[p] = 0;
    end
    return e;
  endfunction

  class lq_ref;
    int threads;
    int entries;
    entry_t ent[MAX_ENTRIES];
    longint seq_next;
    bit load_d1[4];
    int head_prev[MAX_THREADS];
    int tail_prev[MAX_THREADS];
    lq_out_t out;  // registered outputs for the coming cycle

    function new(int threads, int entries);
      this.threads = threads;
      this.entries = entries;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < MAX_ENTRIES; i++) ent[i] = blank_entry();
      seq_next = 0;
      for (int s = 0; s < 4; s++) load_d1[s] = 0;
      for (int t = 0; t < MAX_THREADS; t++) begin
        head_prev[t] = 0;
        tail_prev[t] = 0;
      end
      out = '{default: 0};
      for (int p = 0; p < 2; p++) out.rp_rec[p] = '{default: 0};
    endfunction

    // CYCLE-LOCAL QUESTIONS
    function bit started_now(int i, const ref lq_in_t in);
      return in.started_valid && in.started_tid == ent[i].tid && in.started_rob == ent[i].rob;
    endfunction

    function bit flush_kill(int i, const ref lq_in_t in);
      return ent[i].valid && in.flush_valid && in.flush_tid == ent[i].tid &&
          rob_younger_eq(ent[i].rob, in.flush_rob) && !ent[i].started && !started_now(i, in);
    endfunction

    function bit commit_hit(int i, const ref lq_in_t in);
      if (!in.commit_valid || in.commit_tid != ent[i].tid) return 0;
      for (int s = 0; s < 4; s++) if (in.commit_lq_valid[s] && in.commit_id[s] == i) return 1;
      return 0;
    endfunction

    function bit is_ready(int i, const ref lq_in_t in);
      return ent[i].valid && ent[i].phase == PH_WAIT &&
          (ent[i].reason == `LVL_WAIT_NONE || ent[i].reason == `LVL_WAIT_PAIR) &&
          !flush_kill(i, in);
    endfunction

    // A MISS wait ID holds the MSHR and, above it, the part whose miss it is
    function int wait_mshr(int id);
      return id & ((1 << `LVL_MSHR_ID_W) - 1);
    endfunction

    function int wait_part(int id);
      return (id >> `LVL_MSHR_ID_W) & 1;
    endfunction

    function bit is_pair(int i);
      return ent[i].split || (ent[i].phase == PH_WAIT && ent[i].reason == `LVL_WAIT_PAIR);
    endfunction

    // Picks for the next cycle: pick[p] is an entry or -1, pair when one entry takes both
    function void picks(const ref lq_in_t in, output int pick[2], output bit pair);
      int first = -1;
      int second = -1;
      for (int i = 0; i < entries; i++) begin
        if (!is_ready(i, in)) continue;
        if (first < 0 || ent[i].seq < ent[first].seq) begin
          second = first;
          first  = i;
        end else if (second < 0 || ent[i].seq < ent[second].seq) begin
          second = i;
        end
      end
      pick[0] = first;
      pick[1] = -1;
      pair = 0;
      // No replay goes out in the cycle of a tag repair read
      if (in.rtr_next) begin
        pick[0] = -1;
        return;
      end
      if (first >= 0 && is_pair(first)) begin
        pick[1] = first;
        pair = 1;
      end else if (second >= 0 && !is_pair(second)) begin
        pick[1] = second;
      end
    endfunction

    // Record of one pass; a pass of a pair carries its own part's failed fill
    function lq_rec_t rec(int i, int part);
      lq_rec_t r;
      r.tid = ent[i].tid;
      r.rob = ent[i].rob;
      r.op = ent[i].op;
      r.size = ent[i].size;
      r.unsigned_flag = ent[i].unsigned_flag;
      r.sq_tail = ent[i].sq_tail;
      r.pred_valid = ent[i].pred_valid;
      r.pred_pos = ent[i].pred_pos;
      r.pch = ent[i].pch;
      r.split = ent[i].split;
      r.err = ent[i].err[part];
      r.trained = ent[i].trained;
      return r;
    endfunction

    // Entry read for a core issue, with the prediction of this cycle
    function lq_rec_t read(int id, const ref lq_in_t in);
      lq_rec_t r = rec(id, 0);
      for (int s = 0; s < 4; s++) begin
        if (load_d1[s] && in.mdp_valid[s] && in.mdp_id[s] == id) begin
          r.pred_valid = in.mdp_pred_valid[s];
          r.pred_pos   = in.mdp_pred_pos[s];
        end
      end
      return r;
    endfunction

    function bit mm_kill(const ref lq_in_t in);
      return in.flush_valid && in.flush_tid == out.mm_tid &&
          rob_younger_eq(out.mm_rob, in.flush_rob);
    endfunction

    // The MMIO offer as seen at the port in this cycle
    function bit mm_offer(const ref lq_in_t in);
      return out.mm_valid && !mm_kill(in);
    endfunction

    function bit older_unperformed(int i);
      for (int j = 0; j < entries; j++) begin
        if (!ent[j].valid || j == i || ent[j].tid != ent[i].tid || ent[j].seq >= ent[i].seq)
          continue;
        if (ent[j].phase == PH_COMMIT && !ent[j].result_sent) return 1;
        if (ent[j].phase != PH_DONE && ent[j].phase != PH_COMMIT) return 1;
      end
      return 0;
    endfunction

    function bit snoop_hit(int i, const ref lq_in_t in);
      for (int s = 0; s < 3; s++) begin
        if (!in.snp_valid[s]) continue;
        if (!in.snp_all[s] && in.snp_tid[s] == ent[i].tid) continue;
        for (int p = 0; p < 2; p++) begin
          if (ent[i].pa_valid[p] && (ent[i].word[p] >> 3) == in.snp_line[s]) return 1;
        end
      end
      return 0;
    endfunction

    function bit chk_hit(int i, const ref lq_in_t in);
      if (!in.chk_valid || !ent[i].valid || ent[i].is_amo || ent[i].phase != PH_DONE) return 0;
      if (ent[i].exc || ent[i].tid != in.chk_tid) return 0;
      if (!pos_older(in.chk_pos, ent[i].sq_tail)) return 0;
      for (int p = 0; p < 2; p++) begin
        if (ent[i].pa_valid[p] && ent[i].word[p] == in.chk_word &&
            (ent[i].mask[p] & in.chk_mask) != 0 &&
            (!ent[i].fwd_valid[p] || pos_older(
                ent[i].fwd_pos[p], in.chk_pos
            )))
          return 1;
      end
      return 0;
    endfunction

    // A freed MSHR only ends an MSHR_FULL wait that is being recorded in the
    // same cycle; a stored one waits for the grant
    function bit wake_match(bit recording, int reason, int id, const ref lq_in_t in,
                            output bit err);
      bit hit = 0;
      err = 0;
      // Any end of a maintenance group or a tag repair ends those waits
      if (reason == `LVL_WAIT_MAINT && in.ras_end[0]) hit = 1;
      if (reason == `LVL_WAIT_REPAIR && in.ras_end[1]) hit = 1;
      for (int s = 0; s < 4; s++) begin
        if (!in.wk_valid[s]) continue;
        case (reason)
          `LVL_WAIT_TLB: hit |= in.wk_kind[s] == `LVL_WAKE_WALK && in.wk_id[s] == id;
          `LVL_WAIT_TLB_ANY: hit |= in.wk_kind[s] == `LVL_WAKE_WALK;
          `LVL_WAIT_MISS:
          if (in.wk_kind[s] == `LVL_WAKE_FILL && in.wk_id[s] == wait_mshr(id)) begin
            hit = 1;
            err |= in.wk_err[s];
          end
          `LVL_WAIT_MSHR_FULL: hit |= in.wk_kind[s] == `LVL_WAKE_MSHR_FREE && recording;
          `LVL_WAIT_ST_DATA: hit |= in.wk_kind[s] == `LVL_WAKE_ST_DATA && in.wk_id[s] == id;
          `LVL_WAIT_ST_ADDR: hit |= in.wk_kind[s] == `LVL_WAKE_ST_ADDR && in.wk_id[s] == id;
          `LVL_WAIT_WB: hit |= in.wk_kind[s] == `LVL_WAKE_PUT_ACK && in.wk_id[s] == id;
          default: ;
        endcase
      end
      return hit;
    endfunction

    // Fill event of the MSHR named by a miss wait ID
    function bit fill_match(int id, const ref lq_in_t in, output bit err);
      bit hit = 0;
      err = 0;
      for (int s = 0; s < 4; s++) begin
        if (in.wk_valid[s] && in.wk_kind[s] == `LVL_WAKE_FILL && in.wk_id[s] == wait_mshr(id)) begin
          hit = 1;
          err |= in.wk_err[s];
        end
      end
      return hit;
    endfunction

    function bit drain_match(int tid, int reason, int id, const ref lq_in_t in);
      if (reason != `LVL_WAIT_ST_DATA && reason != `LVL_WAIT_ST_DRAIN && reason != `LVL_WAIT_ST_ADDR)
        return 0;
      return pos_older(id & 127, in.sq_head[tid]) || in.sq_head[tid] == in.sq_tail[tid];
    endfunction

    // ONE CLOCK EDGE
    function void step(const ref lq_in_t in);
      int pick[2];
      bit pair;
      bit free[MAX_ENTRIES];
      bit cand[MAX_ENTRIES];
      bit chk[MAX_ENTRIES];
      bit pending[MAX_THREADS];
      bit moved[MAX_THREADS];
      lq_out_t nx;
      int oldest;
      bit mm_fire;

      if (in.rst) begin
        reset();
        return;
      end

      picks(in, pick, pair);
      nx = out;

      // Frees
      for (int i = 0; i < entries; i++)
      free[i] = ent[i].valid && (commit_hit(i, in) || flush_kill(i, in));

      // Pending squash after this cycle's flush
      for (int t = 0; t < threads; t++)
      pending[t] = out.squash_valid[t] &&
          !(in.flush_valid && in.flush_tid == t && rob_younger_eq(out.squash_rob[t], in.flush_rob));

      // Squash candidates
      for (int i = 0; i < entries; i++) begin
        bit snoop_squash;
        chk[i] = chk_hit(i, in);
        snoop_squash = ent[i].valid && !ent[i].is_amo && ent[i].phase == PH_DONE && !ent[i].exc &&
            snoop_hit(i, in) && older_unperformed(i);
        cand[i] = (chk[i] || snoop_squash) && !free[i] &&
            (!pending[ent[i].tid] || !rob_younger_eq(ent[i].rob, out.squash_rob[ent[i].tid]));
      end

      for (int t = 0; t < threads; t++) begin
        oldest = -1;
        for (int i = 0; i < entries; i++)
        if (cand[i] && ent[i].tid == t && (oldest < 0 || ent[i].seq < ent[oldest].seq)) oldest = i;
        nx.squash_valid[t] = pending[t] || oldest >= 0;
        if (oldest >= 0) nx.squash_rob[t] = ent[oldest].rob;
      end

      // Training
      oldest = -1;
      for (int i = 0; i < entries; i++)
      if (chk[i] && (oldest < 0 || ent[i].seq < ent[oldest].seq)) oldest = i;
      nx.train_valid = oldest >= 0;
      if (oldest >= 0) begin
        nx.train_tid = in.chk_tid;
        nx.train_ld_pch = ent[oldest].pch;
        nx.train_st_pch = in.chk_pch;
      end

      // MSHR wait
      oldest = -1;
      for (int i = 0; i < entries; i++) begin
        bit granted = in.mg_valid && in.mg_id == i;
        if (ent[i].valid && ent[i].phase == PH_WAIT && ent[i].reason == `LVL_WAIT_MSHR_FULL &&
            !granted && !free[i] && (oldest < 0 || ent[i].seq < ent[oldest].seq))
          oldest = i;
      end
      nx.mw_valid = oldest >= 0;
      nx.mw_id = oldest >= 0 ? oldest : 0;
      nx.mw_line = oldest >= 0 ? (ent[oldest].word[ent[oldest].reason_id&1] >> 3) : 0;

      // MMIO offer
      mm_fire = out.mm_valid && !mm_kill(in) && in.mm_ready;
      if (out.mm_valid) begin
        if (mm_fire || mm_kill(in)) nx.mm_valid = 0;
      end else begin
        for (int i = entries - 1; i >= 0; i--) begin
          if (ent[i].valid && ent[i].phase == PH_WAIT && ent[i].reason == `LVL_WAIT_TURN &&
              !flush_kill(
                  i, in
              ) && in.turn_valid[ent[i].tid] && in.turn_rob[ent[i].tid] == ent[i].rob &&
                  in.sq_head[ent[i].tid] == ent[i].sq_tail) begin
            nx.mm_valid = 1;
            nx.mm_id = i;
            nx.mm_tid = ent[i].tid;
            nx.mm_rob = ent[i].rob;
            nx.mm_pa = (ent[i].word[0] << 3) | (ent[i].va & 7);
            nx.mm_va = ent[i].va;
            nx.mm_size = ent[i].size;
            nx.mm_unsigned = ent[i].unsigned_flag;
          end
        end
      end

      // Replay bus
      for (int p = 0; p < 2; p++) begin
        nx.rp_valid[p] = pick[p] >= 0;
        nx.rp_pair[p] = pair;
        nx.rp_id[p] = pick[p] >= 0 ? pick[p] : 0;
        nx.rp_va[p] = pick[p] >= 0 ? ent[pick[p]].va : 0;
        nx.rp_rec[p] = pick[p] >= 0 ? rec(pick[p], pair ? p : 0) : '{default: 0};
      end

      // Free mask and miss wait
      for (int i = 0; i < MAX_ENTRIES; i++) nx.free_mask[i] = i < entries && free[i];
      for (int t = 0; t < MAX_THREADS; t++) nx.miss_wait[t] = 0;
      for (int i = 0; i < entries; i++) begin
        if (ent[i].valid && ent[i].phase == PH_WAIT &&
            (ent[i].reason == `LVL_WAIT_MISS || ent[i].reason == `LVL_WAIT_MSHR_FULL))
          nx.miss_wait[ent[i].tid] = 1;
      end

      // Repartitioned threads
      for (int t = 0; t < threads; t++) begin
        moved[t] = head_prev[t] == tail_prev[t] && in.sq_head[t] == in.sq_tail[t] &&
            in.sq_head[t] != head_prev[t];
      end

      // ENTRY UPDATES
      for (int i = 0; i < entries; i++) begin
        int alloc_slot = -1;
        for (int s = 0; s < 4; s++)
        if (in.disp_valid[s] && in.alloc_id[s] == i && takes_lq(in.disp_op[s])) alloc_slot = s;

        if (alloc_slot >= 0) begin
          int s = alloc_slot;
          ent[i] = blank_entry();
          ent[i].valid = 1;
          ent[i].tid = in.disp_tid;
          ent[i].rob = in.disp_rob[s];
          ent[i].op = in.disp_op[s];
          ent[i].size = in.disp_size[s];
          ent[i].unsigned_flag = in.disp_unsigned[s];
          ent[i].sq_tail = in.alloc_tail[s];
          ent[i].pch = in.disp_pch[s];
          ent[i].is_amo = in.disp_op[s] == `LVL_OP_AMO || in.disp_op[s] == `LVL_OP_SC;
          ent[i].phase = ent[i].is_amo ? PH_COMMIT : PH_ISSUE;
          continue;
        end
        if (free[i]) begin
          ent[i].valid   = 0;
          ent[i].started = 0;
          ent[i].watch_valid = '{0, 0};
          continue;
        end
        if (!ent[i].valid) continue;

        begin
          entry_t old = ent[i];
          int lqu_pipe = in.lqu_valid[0] && in.lqu_id[0] == i ? 0 :
              (in.lqu_valid[1] && in.lqu_id[1] == i ? 1 : -1);
          bit err;
          bit waking;

          for (int s = 0; s < 4; s++) begin
            if (load_d1[s] && in.mdp_valid[s] && in.mdp_id[s] == i) begin
              ent[i].pred_valid = in.mdp_pred_valid[s];
              ent[i].pred_pos   = in.mdp_pred_pos[s];
            end
          end

          for (int p = 0; p < 2; p++) begin
            if (in.lqw_valid[p] && in.lqw_id[p] == i) begin
              int part = in.lqw_part[p];
              ent[i].pa_valid[part] = in.lqw_mask[p] != 0;
              ent[i].word[part] = in.lqw_word[p];
              ent[i].mask[part] = in.lqw_mask[p];
              if (part == 0) ent[i].va = in.lqw_va[p];
              if (old.phase == PH_ISSUE) ent[i].phase = PH_FLIGHT;
            end
          end

          if (pick[0] == i || pick[1] == i) ent[i].phase = PH_FLIGHT;

          for (int p = 0; p < 2; p++) begin
            if (in.lqu_valid[p] && in.lqu_id[p] == i && in.lqu_trained[p]) ent[i].trained = 1;
          end

          if (lqu_pipe >= 0) begin
            int w = in.lqu_wait[lqu_pipe];
            ent[i].exc = in.lqu_exc[lqu_pipe];
            ent[i].fwd_valid[0] = in.lqu_fwd_valid[lqu_pipe];
            ent[i].fwd_pos[0] = in.lqu_fwd_pos[lqu_pipe];
            if (w == `LVL_WAIT_PAIR) ent[i].split = 1;
            if (w == `LVL_WAIT_DONE) ent[i].phase = PH_DONE;
            else begin
              ent[i].phase = PH_WAIT;
              ent[i].reason = w;
              ent[i].reason_id = in.lqu_wait_id[lqu_pipe];
            end
          end
          for (int p = 1; p >= 0; p--) begin
            if (in.lqu_fwd_only[p] && in.lqu_id[p] == i) begin
              ent[i].fwd_valid[1] = in.lqu_fwd_valid[p];
              ent[i].fwd_pos[1]   = in.lqu_fwd_pos[p];
              break;
            end
          end

          if (in.mg_valid && in.mg_id == i && old.phase == PH_WAIT &&
              old.reason == `LVL_WAIT_MSHR_FULL) begin
            ent[i].reason = `LVL_WAIT_MISS;
            ent[i].reason_id = in.mg_mshr | ((old.reason_id & 1) << `LVL_MSHR_ID_W);
          end

          if (mm_fire && out.mm_id == i) begin
            ent[i].phase   = PH_COMMIT;
            ent[i].started = 1;
          end
          if (started_now(i, in)) ent[i].started = 1;
          if (old.phase == PH_COMMIT && in.ares_fire && in.ares_tid == ent[i].tid &&
              in.ares_rob == ent[i].rob)
            ent[i].result_sent = 1;

          // Wakes, for a stored wait or the one being recorded now
          if (lqu_pipe >= 0 && in.lqu_wait[lqu_pipe] != `LVL_WAIT_DONE) begin
            waking = wake_match(1, ent[i].reason, ent[i].reason_id, in, err) ||
                drain_match(ent[i].tid, ent[i].reason, ent[i].reason_id, in);
            if (err) ent[i].err[wait_part(ent[i].reason_id)] = 1;
            if (waking) ent[i].reason = `LVL_WAIT_NONE;
          end else if (lqu_pipe < 0 && old.phase == PH_WAIT && is_waiting(
                  old.reason
              ) && old.reason != `LVL_WAIT_TURN) begin
            waking = wake_match(0, old.reason, old.reason_id, in, err) ||
                drain_match(old.tid, old.reason, old.reason_id, in) || snoop_hit(i, in);
            if (err) ent[i].err[wait_part(old.reason_id)] = 1;
            if (waking) ent[i].reason = `LVL_WAIT_NONE;
          end

          // Each part's watch ends on its fill, also in a cycle that writes a new one
          for (int q = 0; q < 2; q++) begin
            if (old.watch_valid[q] && fill_match(old.watch_mshr[q], in, err)) begin
              ent[i].watch_valid[q] = 0;
              if (err) ent[i].err[q] = 1;
            end
          end
          if (lqu_pipe == 0 && in.lqu_watch_valid) begin
            int q = wait_part(in.lqu_watch_id);
            ent[i].watch_mshr[q] = wait_mshr(in.lqu_watch_id);
            ent[i].watch_valid[q] = !fill_match(ent[i].watch_mshr[q], in, err);
            if (err) ent[i].err[q] = 1;
          end

          if (moved[ent[i].tid]) ent[i].sq_tail = in.sq_tail[ent[i].tid];
        end
      end

      // Dispatch order of this cycle's allocations, slot order within the group
      for (int s = 0; s < 4; s++) begin
        if (in.disp_valid[s] && takes_lq(in.disp_op[s]) && in.alloc_id[s] < entries)
          ent[in.alloc_id[s]].seq = seq_next++;
      end

      for (int s = 0; s < 4; s++)
      load_d1[s] = in.disp_valid[s] &&
            (in.disp_op[s] == `LVL_OP_LOAD || in.disp_op[s] == `LVL_OP_LR);
      for (int t = 0; t < MAX_THREADS; t++) begin
        head_prev[t] = in.sq_head[t];
        tail_prev[t] = in.sq_tail[t];
      end
      out = nx;
    endfunction

  endclass

endpackage
