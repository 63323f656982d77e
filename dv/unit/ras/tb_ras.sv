// Unit testbench of the L1D error unit and its registers against a model of the specification.
// Run: the simulator with -f dv/unit/ras/files.f --top tb_ras --seed N [+cycles=N].
`include "lvl_defs.vh"

module tb_ras;

  localparam int SET_W = `LVL_SET_W;
  localparam int WAY_W = `LVL_WAY_W;
  localparam int WAYS = `LVL_WAYS;
  localparam int SETS = 64;
  localparam int TAG_W = `LVL_TAG_W;
  localparam int WORD_W = `LVL_TAG_WORD_W;
  localparam int LINE_W = `LVL_LINE_W;
  localparam int SYND_W = `LVL_SYND_W;
  localparam int LOAD_N = 4;
  localparam int DRAIN_N = 16;
  localparam int BEAT_N = 8;
  localparam int COUNT_MAX = 'hFFFF;

  localparam int K_CORRECTED = 0;
  localparam int K_REFETCHED = 1;
  localparam int K_POISONED = 2;
  localparam int K_TAG_REPAIRED = 3;
  localparam int K_WAY_RETIRED = 4;
  localparam int K_FATAL = 5;

  localparam int R_LOAD0 = 0;
  localparam int R_LOAD1 = 1;
  localparam int R_DRAIN = 2;
  localparam int R_AMO = 3;
  localparam int R_VICTIM = 4;
  localparam int R_PROBE = 5;
  localparam int R_MISS = 6;
  localparam int R_MAINT = 7;

  localparam int A_NONE = 0;
  localparam int A_SCRUB = 1;
  localparam int A_CLEAN = 2;
  localparam int A_DIRTY = 3;

  localparam logic [7:0] REG_STATUS = 8'h60;
  localparam logic [7:0] REG_CTRL = 8'h68;
  localparam logic [7:0] REG_INJECT = 8'h70;
  localparam logic [7:0] REG_CE = 8'hC0;
  localparam logic [7:0] REG_UE = 8'hC8;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;
  always #5 clk = !clk;

  // STIMULUS SIGNALS
  logic [LOAD_N-1:0] lde_valid = '0;
  logic [LOAD_N-1:0] lde_unc = '0;
  logic [LOAD_N*SYND_W-1:0] lde_synd = '0;
  logic [2*SET_W-1:0] lde_set = '0;
  logic [2*WAY_W-1:0] lde_way = '0;
  logic [5:0] lde_bank = '0;
  logic [1:0] ltr_valid = '0;
  logic [2*SET_W-1:0] ltr_set = '0;
  logic [2*WAYS-1:0] ltr_ways = '0;
  logic [DRAIN_N-1:0] dde_valid = '0;
  logic [DRAIN_N-1:0] dde_unc = '0;
  logic [DRAIN_N-1:0] dde_poison = '0;
  logic [DRAIN_N*SYND_W-1:0] dde_synd = '0;
  logic [SET_W-1:0] dde_set = '0;
  logic [WAY_W-1:0] dde_way = '0;
  logic [LINE_W-1:0] dde_line = '0;
  logic [2:0] dde_reader = '0;
  logic dtr_valid = 1'b0;
  logic [SET_W-1:0] dtr_set = '0;
  logic [WAYS-1:0] dtr_ways = '0;
  logic [2:0] dtr_reader = '0;
  logic [BEAT_N-1:0] mde_valid = '0;
  logic [BEAT_N-1:0] mde_unc = '0;
  logic [BEAT_N*SYND_W-1:0] mde_synd = '0;
  logic [SET_W-1:0] mde_set = '0;
  logic [WAY_W-1:0] mde_way = '0;
  logic mde_part = 1'b0;
  logic [2:0] mde_reader = '0;
  logic mde_request = 1'b0;
  logic mtr_valid = 1'b0;
  logic [SET_W-1:0] mtr_set = '0;
  logic [WAYS-1:0] mtr_ways = '0;
  logic [2:0] mtr_reader = '0;
  logic csr_valid = 1'b0;
  logic csr_write = 1'b0;
  logic [7:0] csr_addr = '0;
  logic [63:0] csr_wdata = '0;

  // RESPONDER SIGNALS
  logic mnd_valid;
  logic [1:0] mnd_action;
  logic [SYND_W-1:0] mnd_synd;
  logic [LINE_W-1:0] mnd_line;
  logic rtr_gnt;
  logic [3*WORD_W-1:0] rtr_words;
  logic [1:0] rtr_state;
  logic rtw_ready;
  logic rtw_dropped;
  logic evq_ready;
  logic inj_taken;

  // OUTPUTS
  wire mnt_valid;
  wire [SET_W-1:0] mnt_set;
  wire [WAY_W-1:0] mnt_way;
  wire [3:0] mnt_half;
  wire mnt_urgent;
  wire mnd_ready;
  wire rtr_next;
  wire rtr_valid;
  wire [SET_W-1:0] rtr_set;
  wire [WAY_W-1:0] rtr_way;
  wire rtw_valid;
  wire [SET_W-1:0] rtw_set;
  wire [WAY_W-1:0] rtw_way;
  wire [TAG_W-1:0] rtw_tag;
  wire evq_valid;
  wire evq_drop;
  wire [SET_W-1:0] evq_set;
  wire [WAY_W-1:0] evq_way;
  wire [LINE_W-1:0] evq_line;
  wire [2:0] keep_valid;
  wire [3*SET_W-1:0] keep_set;
  wire [3*WAY_W-1:0] keep_way;
  wire [`LVL_WAY_SLOTS-1:0] way_disable;
  wire [1:0] ras_end;
  wire rev_valid;
  wire [2:0] rev_kind;
  wire [2:0] rev_reader;
  wire [SET_W-1:0] rev_set;
  wire [WAY_W-1:0] rev_way;
  wire [3:0] rev_half;
  wire [SYND_W-1:0] rev_synd;
  wire [2:0] rev_copies;
  wire [5:0] rev_kinds;
  wire rev_overflow;
  wire [4:0] rev_ce;
  wire [4:0] rev_ue;
  wire csr_ready;
  wire csr_rvalid;
  wire [63:0] csr_rdata;
  wire [1:0] ras_irq;
  wire inj_armed;
  wire inj_tag;
  wire [3:0] inj_half;
  wire [1:0] inj_copy;
  wire [WORD_W-1:0] inj_mask;

  // DESIGN
  lvl_ras u_ras (
      .clk(clk),
      .rst(rst),
      .s_lde_valid(lde_valid),
      .s_lde_uncorrectable(lde_unc),
      .s_lde_syndrome(lde_synd),
      .s_lde_set(lde_set),
      .s_lde_way(lde_way),
      .s_lde_bank(lde_bank),
      .s_ltr_valid(ltr_valid),
      .s_ltr_set(ltr_set),
      .s_ltr_ways(ltr_ways),
      .s_dde_valid(dde_valid),
      .s_dde_uncorrectable(dde_unc),
      .s_dde_poison(dde_poison),
      .s_dde_syndrome(dde_synd),
      .s_dde_set(dde_set),
      .s_dde_way(dde_way),
      .s_dde_line(dde_line),
      .s_dde_reader(dde_reader),
      .s_dtr_valid(dtr_valid),
      .s_dtr_set(dtr_set),
      .s_dtr_ways(dtr_ways),
      .s_dtr_reader(dtr_reader),
      .m_mnt_valid(mnt_valid),
      .m_mnt_set(mnt_set),
      .m_mnt_way(mnt_way),
      .m_mnt_half(mnt_half),
      .m_mnt_urgent(mnt_urgent),
      .s_mnd_valid(mnd_valid),
      .s_mnd_action(mnd_action),
      .s_mnd_syndrome(mnd_synd),
      .s_mnd_line(mnd_line),
      .m_mnd_ready(mnd_ready),
      .s_mde_valid(mde_valid),
      .s_mde_uncorrectable(mde_unc),
      .s_mde_syndrome(mde_synd),
      .s_mde_set(mde_set),
      .s_mde_way(mde_way),
      .s_mde_part(mde_part),
      .s_mde_reader(mde_reader),
      .s_mde_request(mde_request),
      .s_mtr_valid(mtr_valid),
      .s_mtr_set(mtr_set),
      .s_mtr_ways(mtr_ways),
      .s_mtr_reader(mtr_reader),
      .m_rtr_next(rtr_next),
      .m_rtr_valid(rtr_valid),
      .m_rtr_set(rtr_set),
      .m_rtr_way(rtr_way),
      .s_rtr_gnt(rtr_gnt),
      .s_rtr_words(rtr_words),
      .s_rtr_state(rtr_state),
      .m_rtw_valid(rtw_valid),
      .m_rtw_set(rtw_set),
      .m_rtw_way(rtw_way),
      .m_rtw_tag(rtw_tag),
      .s_rtw_ready(rtw_ready),
      .s_rtw_dropped(rtw_dropped),
      .m_evq_valid(evq_valid),
      .m_evq_drop(evq_drop),
      .m_evq_set(evq_set),
      .m_evq_way(evq_way),
      .m_evq_line(evq_line),
      .s_evq_ready(evq_ready),
      .m_keep_valid(keep_valid),
      .m_keep_set(keep_set),
      .m_keep_way(keep_way),
      .m_way_disable(way_disable),
      .m_ras_end(ras_end),
      .m_rev_valid(rev_valid),
      .m_rev_kind(rev_kind),
      .m_rev_reader(rev_reader),
      .m_rev_set(rev_set),
      .m_rev_way(rev_way),
      .m_rev_half(rev_half),
      .m_rev_syndrome(rev_synd),
      .m_rev_copies(rev_copies),
      .m_rev_kinds(rev_kinds),
      .m_rev_overflow(rev_overflow),
      .m_rev_ce_count(rev_ce),
      .m_rev_ue_count(rev_ue)
  );

  wire [2*`LVL_PA_W-1:0] unused_mmio_base;
  wire [2*`LVL_PA_W-1:0] unused_mmio_mask;
  wire [1:0] unused_mmio_en;
  wire [15:0] unused_share;
  wire [31:0] unused_mdp;
  wire unused_mmio_write;
  wire [4*`LVL_PF_CTRL_W-1:0] unused_pf_ctrl;
  wire [3:0] unused_pf_clear;
  wire [`LVL_PF_RSV_W-1:0] unused_pf_reserve;
  wire [3:0] unused_st_error;

  lvl_csr #(
      .THREADS(4),
      .MSHR_ENTRIES(16)
  ) u_csr (
      .clk(clk),
      .rst(rst),
      .s_csr_valid(csr_valid),
      .s_csr_write(csr_write),
      .s_csr_addr(csr_addr),
      .s_csr_wdata(csr_wdata),
      .m_csr_ready(csr_ready),
      .m_csr_rvalid(csr_rvalid),
      .m_csr_rdata(csr_rdata),
      .m_csr_mmio_base(unused_mmio_base),
      .m_csr_mmio_mask(unused_mmio_mask),
      .m_csr_mmio_en(unused_mmio_en),
      .m_csr_share_thresh(unused_share),
      .m_csr_mdp_interval(unused_mdp),
      .m_csr_mmio_write(unused_mmio_write),
      .m_csr_pf_ctrl(unused_pf_ctrl),
      .m_csr_pf_clear(unused_pf_clear),
      .m_csr_pf_reserve(unused_pf_reserve),
      .s_active(4'hF),
      .s_alloc_sq_parts(3'd4),
      .s_share_cap(32'd0),
      .s_alloc_lq_count(32'd0),
      .s_st_err_set(4'd0),
      .m_st_error(unused_st_error),
      .s_perf_loads(2'd0),
      .s_perf_stores(2'd0),
      .s_perf_replays(2'd0),
      .s_perf_squashes(4'd0),
      .s_perf_fills(1'b0),
      .s_perf_probes(1'b0),
      .s_perf_pf_gets(1'b0),
      .s_perf_pf_useful(3'd0),
      .s_rev_valid(rev_valid),
      .s_rev_kind(rev_kind),
      .s_rev_reader(rev_reader),
      .s_rev_set(rev_set),
      .s_rev_way(rev_way),
      .s_rev_half(rev_half),
      .s_rev_syndrome(rev_synd),
      .s_rev_copies(rev_copies),
      .s_rev_kinds(rev_kinds),
      .s_rev_overflow(rev_overflow),
      .s_rev_ce_count(rev_ce),
      .s_rev_ue_count(rev_ue),
      .m_ras_irq(ras_irq),
      .m_inj_armed(inj_armed),
      .m_inj_tag(inj_tag),
      .m_inj_half(inj_half),
      .m_inj_copy(inj_copy),
      .m_inj_mask(inj_mask),
      .s_inj_taken(inj_taken)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // MODEL: EVENTS AND REGISTERS
  typedef struct {
    int kind;
    int reader;
    int set;
    int way;
    int half;
    int synd;
    int copies;
    bit ue;
  } event_t;

  function automatic int rank(input int kind);
    case (kind)
      K_FATAL: return 0;
      K_WAY_RETIRED: return 1;
      K_POISONED: return 2;
      K_REFETCHED: return 3;
      K_TAG_REPAIRED: return 4;
      default: return 5;
    endcase
  endfunction

  function automatic bit comes_first(input event_t a, input event_t b);
    if (rank(a.kind) != rank(b.kind)) return rank(a.kind) < rank(b.kind);
    if (a.reader != b.reader) return a.reader < b.reader;
    return a.half < b.half;
  endfunction

  bit m_valid;
  bit m_overflow;
  bit [5:0] m_pending;
  event_t m_record;
  int m_ce;
  int m_ue;
  bit [4:0] m_enable;
  bit [1:0] m_irq;
  bit m_arm;
  bit m_tag;
  int m_half;
  int m_copy;
  int m_bit0;
  int m_bit1;
  bit m_two;
  bit irq_exact = 1'b1;

  // Events applied at the end of the cycle of their slot.
  event_t due[4][$];

  function automatic void apply_events(input event_t evs[$]);
    event_t first;
    int n = evs.size();
    int ce = 0;
    int ue = 0;
    if (n == 0) return;
    first = evs[0];
    foreach (evs[i]) begin
      if (comes_first(evs[i], first)) first = evs[i];
      m_pending[evs[i].kind] = 1'b1;
      if (evs[i].ue) ue++;
      else ce++;
    end
    if (!m_valid) begin
      m_valid = 1'b1;
      m_record = first;
      if (n > 1) m_overflow = 1'b1;
    end else begin
      m_overflow = 1'b1;
    end
    m_ce = (m_ce + ce > COUNT_MAX) ? COUNT_MAX : m_ce + ce;
    m_ue = (m_ue + ue > COUNT_MAX) ? COUNT_MAX : m_ue + ue;
  endfunction

  function automatic logic [63:0] reg_value(input logic [7:0] addr);
    logic [63:0] v = '0;
    case (addr)
      REG_STATUS: begin
        v[0] = m_valid;
        v[1] = m_overflow;
        v[13:8] = m_pending;
        v[18:16] = m_record.kind[2:0];
        v[23:20] = m_record.reader[3:0];
        v[29:24] = m_record.set[5:0];
        v[34:32] = m_record.way[2:0];
        v[39:36] = m_record.half[3:0];
        v[46:40] = m_record.synd[6:0];
        v[50:48] = m_record.copies[2:0];
      end
      REG_CTRL: v[5:0] = {1'b1, m_enable};
      REG_INJECT: begin
        v[0] = m_arm;
        v[1] = m_tag;
        v[5:2] = m_half[3:0];
        v[7:6] = m_copy[1:0];
        v[13:8] = m_bit0[5:0];
        v[21:16] = m_bit1[5:0];
        v[24] = m_two;
      end
      REG_CE: v[15:0] = m_ce[15:0];
      REG_UE: v[15:0] = m_ue[15:0];
      default: v = '0;
    endcase
    return v;
  endfunction

  function automatic logic [WORD_W-1:0] expected_mask();
    logic [WORD_W-1:0] mask = '0;
    int width = m_tag ? WORD_W : 39;
    if (m_bit0 < width) mask[m_bit0] = 1'b1;
    if (m_two && m_bit1 < width) mask[m_bit1] = 1'b1;
    return mask;
  endfunction

  // MODEL: HISTORY AND RETIREMENT
  int hist_set[$];
  int hist_way[$];
  bit retire_busy;
  int retire_set;
  int retire_way;
  bit disabled[SETS][WAYS];
  int disable_due_set[$];
  int disable_due_way[$];
  longint disable_due_cycle[$];
  int retired_total;
  int fatal_limit_total;

  typedef struct {
    int set;
    int way;
    logic [LINE_W-1:0] line;
    bit drop;
    int owner;  // 0 retirement, 1 clean recovery, 2 lost tag
    bit retire;  // the eviction also ends the retirement
  } evict_t;
  evict_t evict_expect[$];

  function automatic int count_disabled(input int set);
    int n = 0;
    for (int w = 0; w < WAYS; w++) n += disabled[set][w];
    foreach (disable_due_set[i]) if (disable_due_set[i] == set) n++;
    return n;
  endfunction

  // One error on a pair: 0 added or no change, 1 retires, 2 fatal by the limit.
  function automatic int history_error(input int set, input int way);
    int hit = -1;
    foreach (hist_set[i]) if (hist_set[i] == set && hist_way[i] == way) hit = i;
    if (hit < 0) begin
      hist_set.push_front(set);
      hist_way.push_front(way);
      if (hist_set.size() > `LVL_HISTORY_ENTRIES) begin
        void'(hist_set.pop_back());
        void'(hist_way.pop_back());
      end
      return 0;
    end
    if (retire_busy) return 0;
    if (count_disabled(set) >= `LVL_RETIRE_MAX) begin
      fatal_limit_total++;
      return 2;
    end
    hist_set.delete(hit);
    hist_way.delete(hit);
    retired_total++;
    return 1;
  endfunction

  function automatic void disable_soon(input int set, input int way, input int window);
    disable_due_set.push_back(set);
    disable_due_way.push_back(way);
    disable_due_cycle.push_back(cycle + window);
  endfunction

  // Kind of an error after the history has seen it.
  function automatic int promoted(input int kind, input int outcome);
    if (outcome == 2 || kind == K_FATAL) return K_FATAL;
    if (outcome == 1) return K_WAY_RETIRED;
    return kind;
  endfunction

  // MODEL: QUEUES
  typedef struct {
    int set;
    int way;
    int half;
    int reader;
  } maint_t;
  maint_t mq[$];
  bit mq_push_pending;
  maint_t mq_push_entry;
  bit last_handshake = 1'b0;
  int head_age;
  int mq_drops;
  int mq_pushes;

  typedef struct {
    int set;
    int way;
    int reader;
  } repair_t;
  repair_t rq[$];
  int rq_drops;
  int rq_pushes;

  // state of the repair head, from what the ports showed
  localparam int H_WAIT = 0;
  localparam int H_READ = 1;  // granted, words next cycle
  localparam int H_WRITE = 2;  // write expected
  localparam int H_LOST = 3;  // drop expected
  localparam int H_DONE = 4;  // may leave
  int head_state;
  logic [TAG_W-1:0] head_tag;
  int head_copies;
  bit head_dirty;
  longint head_done_cycle;

  // three copies and state of each way, as the tag arrays would return them
  logic [WORD_W-1:0] word_store[SETS][WAYS][3];
  logic [1:0] state_store[SETS][WAYS];
  bit drop_write[SETS][WAYS];

  function automatic logic [WORD_W-1:0] with_parity(input logic [TAG_W-1:0] tag);
    return {^tag, tag};
  endfunction

  // REPORTS OF THE PREVIOUS CYCLE
  logic [LOAD_N-1:0] p_lde_valid;
  logic [LOAD_N-1:0] p_lde_unc;
  logic [LOAD_N*SYND_W-1:0] p_lde_synd;
  logic [2*SET_W-1:0] p_lde_set;
  logic [2*WAY_W-1:0] p_lde_way;
  logic [5:0] p_lde_bank;
  logic [DRAIN_N-1:0] p_dde_valid;
  logic [DRAIN_N-1:0] p_dde_unc;
  logic [DRAIN_N-1:0] p_dde_poison;
  logic [DRAIN_N*SYND_W-1:0] p_dde_synd;
  logic [SET_W-1:0] p_dde_set;
  logic [WAY_W-1:0] p_dde_way;
  logic [LINE_W-1:0] p_dde_line;
  logic [2:0] p_dde_reader;
  logic [BEAT_N-1:0] p_mde_valid;
  logic [BEAT_N-1:0] p_mde_unc;
  logic [BEAT_N*SYND_W-1:0] p_mde_synd;
  logic [SET_W-1:0] p_mde_set;
  logic [WAY_W-1:0] p_mde_way;
  logic p_mde_part;
  logic [2:0] p_mde_reader;
  logic p_mde_request;

  // Events and maintenance request of the reports registered last cycle.
  task automatic take_reports(output event_t evs[$]);
    maint_t req;
    bit have_req = 1'b0;
    int first_poison = -1;
    int outcome = 0;
    evs = {};

    for (int i = 0; i < LOAD_N; i++) begin
      if (p_lde_valid[i]) begin
        event_t e;
        int p = i / 2;
        e.reader = p;
        e.set = p_lde_set[p*SET_W+:SET_W];
        e.way = p_lde_way[p*WAY_W+:WAY_W];
        e.half = {p_lde_bank[p*3+:3], i[0]};
        e.synd = p_lde_synd[i*SYND_W+:SYND_W];
        e.copies = 0;
        if (!p_lde_unc[i]) begin
          e.kind = K_CORRECTED;
          e.ue = 1'b0;
          evs.push_back(e);
        end
        if (!have_req) begin
          have_req = 1'b1;
          req = '{e.set, e.way, e.half, e.reader};
        end
      end
    end

    for (int h = 0; h < DRAIN_N; h++) begin
      if (p_dde_valid[h] && p_dde_poison[h] && first_poison < 0) first_poison = h;
    end
    if (first_poison >= 0) outcome = history_error(p_dde_set, p_dde_way);
    if (outcome == 1) begin
      retire_busy = 1'b1;
      retire_set = p_dde_set;
      retire_way = p_dde_way;
      evict_expect.push_back('{p_dde_set, p_dde_way, p_dde_line, 1'b0, 0, 1'b1});
    end
    for (int h = 0; h < DRAIN_N; h++) begin
      if (p_dde_valid[h]) begin
        event_t e;
        e.reader = p_dde_reader;
        e.set = p_dde_set;
        e.way = p_dde_way;
        e.half = h;
        e.synd = p_dde_synd[h*SYND_W+:SYND_W];
        e.copies = 0;
        if (!p_dde_unc[h]) begin
          e.kind = K_CORRECTED;
          e.ue = 1'b0;
          evs.push_back(e);
        end else if (p_dde_poison[h]) begin
          e.kind = (h == first_poison) ? promoted(K_POISONED, outcome) : K_POISONED;
          e.ue = 1'b1;
          evs.push_back(e);
        end else if (!have_req) begin
          have_req = 1'b1;
          req = '{e.set, e.way, e.half, e.reader};
        end
      end
    end

    for (int i = 0; i < BEAT_N; i++) begin
      if (p_mde_valid[i]) begin
        event_t e;
        e.reader = p_mde_reader;
        e.set = p_mde_set;
        e.way = p_mde_way;
        e.half = {p_mde_part, i[2:0]};
        e.synd = p_mde_synd[i*SYND_W+:SYND_W];
        e.copies = 0;
        e.kind = p_mde_unc[i] ? K_POISONED : K_CORRECTED;
        e.ue = p_mde_unc[i];
        evs.push_back(e);
        if (p_mde_request && !have_req) begin
          have_req = 1'b1;
          req = '{e.set, e.way, e.half, e.reader};
        end
      end
    end

    // the queue as it stood at the start of the cycle decides the drop
    if (have_req) begin
      bit dup = 1'b0;
      foreach (mq[i]) if (mq[i].set == req.set && mq[i].way == req.way && mq[i].half == req.half) dup = 1'b1;
      if (dup || mq.size() >= `LVL_MAINT_ENTRIES) begin
        mq_drops++;
        req.set = -1;
      end
    end
    if (have_req && req.set >= 0) begin
      mq_push_pending = 1'b1;
      mq_push_entry = req;
    end
  endtask

  // Repair request of this cycle, in the queue's source order.
  task automatic take_repair_requests();
    repair_t req;
    bit have = 1'b0;
    bit dup = 1'b0;
    for (int s = 0; s < 5 && !have; s++) begin
      bit v;
      int set;
      logic [WAYS-1:0] ways;
      int reader;
      case (s)
        0: begin
          v = ltr_valid[0];
          set = ltr_set[0+:SET_W];
          ways = ltr_ways[0+:WAYS];
          reader = R_LOAD0;
        end
        1: begin
          v = ltr_valid[1];
          set = ltr_set[SET_W+:SET_W];
          ways = ltr_ways[WAYS+:WAYS];
          reader = R_LOAD1;
        end
        2: begin
          v = mtr_valid && mtr_reader == R_PROBE;
          set = mtr_set;
          ways = mtr_ways;
          reader = mtr_reader;
        end
        3: begin
          v = dtr_valid;
          set = dtr_set;
          ways = dtr_ways;
          reader = dtr_reader;
        end
        default: begin
          v = mtr_valid && mtr_reader != R_PROBE;
          set = mtr_set;
          ways = mtr_ways;
          reader = mtr_reader;
        end
      endcase
      if (v && ways != 0) begin
        have = 1'b1;
        req.set = set;
        req.reader = reader;
        req.way = 0;
        for (int w = WAYS - 1; w >= 0; w--) if (ways[w]) req.way = w;
      end
    end
    if (!have) return;
    foreach (rq[i]) if (rq[i].set == req.set && rq[i].way == req.way) dup = 1'b1;
    if (dup || rq.size() >= `LVL_REPAIR_ENTRIES) rq_drops++;
    else begin
      rq.push_back(req);
      rq_pushes++;
    end
  endtask

  // RESPONDERS
  int sq_delay_max = 8;
  int sq_long_pct = 0;
  int sq_action_mode = 0;  // 0 none or scrub, 1 the next action below
  int sq_next_action = A_NONE;
  bit sq_enable = 1'b1;
  int gnt_pct = 90;
  int evq_delay_max = 6;
  bit evq_hold = 1'b0;
  int inj_taken_pct = 0;
  bit rtw_hold = 1'b0;

  int sq_wait;
  bit sq_busy;
  int evq_wait;
  int rtw_wait;
  longint clean_done_cycle;
  bit clean_pending;
  int maint_errors;

  // CHECKS AND MODEL STEP
  logic [63:0] read_expect;
  bit read_pending;
  event_t evs_now[$];
  bit saw_evq;
  evict_t evq_cur;
  longint last_rtr_next = -10;

  always @(posedge clk) begin
    cycle++;
    if (rst) begin
      m_valid = 1'b0;
      m_overflow = 1'b0;
      m_pending = '0;
      m_record = '{default: 0};
      m_ce = 0;
      m_ue = 0;
      m_enable = 5'b11100;
      m_irq = 2'b00;
      m_arm = 1'b0;
      m_tag = 1'b0;
      m_half = 0;
      m_copy = 0;
      m_bit0 = 0;
      m_bit1 = 0;
      m_two = 1'b0;
      for (int s = 0; s < 4; s++) due[s] = {};
      hist_set = {};
      hist_way = {};
      retire_busy = 1'b0;
      for (int s = 0; s < SETS; s++) for (int w = 0; w < WAYS; w++) disabled[s][w] = 1'b0;
      disable_due_set = {};
      disable_due_way = {};
      disable_due_cycle = {};
      evict_expect = {};
      mq = {};
      rq = {};
      head_age = 0;
      head_state = H_WAIT;
      read_pending = 1'b0;
      saw_evq = 1'b0;
      mq_push_pending = 1'b0;
      p_lde_valid = '0;
      p_dde_valid = '0;
      p_mde_valid = '0;
      mnd_valid <= 1'b0;
      mnd_action <= '0;
      mnd_synd <= '0;
      mnd_line <= '0;
      rtr_gnt <= 1'b0;
      rtr_words <= '0;
      rtr_state <= '0;
      rtw_ready <= 1'b0;
      rtw_dropped <= 1'b0;
      evq_ready <= 1'b0;
      inj_taken <= 1'b0;
      sq_busy = 1'b0;
      sq_wait = 0;
      evq_wait = 0;
      rtw_wait = 0;
      clean_pending = 1'b0;
    end else begin
      step();
    end
  end

  task automatic step();
    int slot = int'(cycle % 4);

    // REGISTER OUTPUTS
    if (read_pending) begin
      if (!csr_rvalid) fail("register read without rvalid");
      else if (csr_rdata !== read_expect)
        fail($sformatf("register read %h, expected %h", csr_rdata, read_expect));
      read_pending = 1'b0;
    end
    if (irq_exact && ras_irq !== m_irq) fail($sformatf("m_ras_irq %b, expected %b", ras_irq, m_irq));
    if (inj_armed !== m_arm) fail($sformatf("inj_armed %b, expected %b", inj_armed, m_arm));
    if (m_arm && (inj_tag !== m_tag || inj_half !== m_half[3:0] || inj_copy !== m_copy[1:0] ||
                  inj_mask !== expected_mask()))
      fail("injection fields differ from RAS_INJECT");
    if (!csr_ready) fail("register port not ready");

    // QUEUE OUTPUTS
    if (mnt_valid !== (mq.size() > 0)) fail($sformatf("mnt_valid %b, model holds %0d", mnt_valid, mq.size()));
    else if (mq.size() > 0) begin
      if (mnt_set !== mq[0].set[SET_W-1:0] || mnt_way !== mq[0].way[WAY_W-1:0] || mnt_half !== mq[0].half[3:0])
        fail($sformatf("maintenance head %0d/%0d/%0d, expected %0d/%0d/%0d", mnt_set, mnt_way, mnt_half,
                       mq[0].set, mq[0].way, mq[0].half));
      if (mnt_urgent !== (head_age >= `LVL_MAINT_URGENT))
        fail($sformatf("mnt_urgent %b after %0d cycles at the head", mnt_urgent, head_age));
    end

    if (ras_end[1]) begin
      if (rq.size() == 0) fail("repair end with no entry");
      else begin
        if (head_state != H_DONE) fail("repair entry left before its repair was done");
        else if (cycle > head_done_cycle + 3) fail("repair entry left late");
        void'(rq.pop_front());
        head_state = H_WAIT;
      end
    end
    for (int i = 0; i < `LVL_REPAIR_ENTRIES; i++) begin
      bit v = i < rq.size();
      if (keep_valid[i] !== v) fail($sformatf("keep slot %0d valid %b, expected %b", i, keep_valid[i], v));
      else if (v && (keep_set[i*SET_W+:SET_W] !== rq[i].set[SET_W-1:0] || keep_way[i*WAY_W+:WAY_W] !== rq[i].way[WAY_W-1:0]))
        fail($sformatf("keep slot %0d holds another way", i));
    end
    // The model learns of a retirement when the ports show its error, which
    // can be a cycle or two before the unit decides it.
    if (keep_valid[2] && !retire_busy) fail("retirement keep with no retirement");
    else if (keep_valid[2] && (keep_set[2*SET_W+:SET_W] !== retire_set[SET_W-1:0] || keep_way[2*WAY_W+:WAY_W] !== retire_way[WAY_W-1:0]))
      fail("retirement keep holds another way");

    // DISABLE FLOPS
    for (int i = disable_due_set.size() - 1; i >= 0; i--) begin
      if (way_disable[disable_due_set[i]*WAYS+disable_due_way[i]]) begin
        disabled[disable_due_set[i]][disable_due_way[i]] = 1'b1;
        disable_due_set.delete(i);
        disable_due_way.delete(i);
        disable_due_cycle.delete(i);
      end else if (cycle > disable_due_cycle[i]) begin
        fail($sformatf("way %0d of set %0d not disabled after its retirement", disable_due_way[i], disable_due_set[i]));
        disable_due_set.delete(i);
        disable_due_way.delete(i);
        disable_due_cycle.delete(i);
      end
    end
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        bit due_now = 1'b0;
        foreach (disable_due_set[i]) if (disable_due_set[i] == s && disable_due_way[i] == w) due_now = 1'b1;
        if (way_disable[s*WAYS+w] !== disabled[s][w] && !due_now)
          fail($sformatf("disable flop of set %0d way %0d is %b", s, w, way_disable[s*WAYS+w]));
      end
    end

    // REPAIR READ AND WRITE
    if (rtr_next) last_rtr_next = cycle;
    if (rtr_valid) begin
      if (last_rtr_next != cycle - 1) fail("repair read without the hold-off in the cycle before");
      if (rq.size() == 0 || rtr_set !== rq[0].set[SET_W-1:0] || rtr_way !== rq[0].way[WAY_W-1:0])
        fail("repair read of a way that is not the head");
      if (head_state != H_WAIT) fail("repair read while the head is not waiting");
      if (rtr_gnt) head_state = H_READ;
    end else if (head_state == H_READ) begin
      decide_repair();
    end
    if (rtw_valid) begin
      if (head_state != H_WRITE) fail("repair write not expected");
      else if (rtw_set !== rq[0].set[SET_W-1:0] || rtw_way !== rq[0].way[WAY_W-1:0] || rtw_tag !== head_tag)
        fail($sformatf("repair write %h, expected %h", rtw_tag, head_tag));
      if (rtw_ready) begin
        if (rtw_dropped) begin
          head_state = H_DONE;
          head_done_cycle = cycle;
        end else begin
          void'(queue_error(K_TAG_REPAIRED, rq[0].reader, rq[0].set, rq[0].way, 0, 0, head_copies,
                      {head_tag, rq[0].set[SET_W-1:0]}, 0));
          head_state = H_DONE;
          head_done_cycle = cycle;
        end
      end
    end

    // EVENTS OF THE REPORTS REGISTERED LAST CYCLE
    // The history sees them before this cycle's eviction ends a retirement.
    take_reports(evs_now);
    foreach (evs_now[i]) due[(slot+1)%4].push_back(evs_now[i]);

    // EVICTIONS
    if (evq_valid && !saw_evq) begin
      int found = -1;
      foreach (evict_expect[i]) if (found < 0 && evict_expect[i].set == evq_set && evict_expect[i].way == evq_way && evict_expect[i].drop == evq_drop) found = i;
      if (found < 0) fail($sformatf("eviction of set %0d way %0d drop %b not expected", evq_set, evq_way, evq_drop));
      else begin
        evq_cur = evict_expect[found];
        evict_expect.delete(found);
        if (evq_line !== evq_cur.line) fail($sformatf("eviction line %h, expected %h", evq_line, evq_cur.line));
      end
      saw_evq = 1'b1;
    end
    if (evq_valid && evq_ready) begin
      saw_evq = 1'b0;
      if (evq_cur.owner == 1) begin
        clean_pending = 1'b0;
        clean_done_cycle = cycle;
      end
      if (evq_cur.owner == 2) begin
        void'(queue_error(head_dirty ? K_FATAL : K_REFETCHED, rq[0].reader, rq[0].set, rq[0].way, 0, 0, head_copies,
                    {head_tag, rq[0].set[SET_W-1:0]}, 1));
        head_state = H_DONE;
        head_done_cycle = cycle;
      end
      if (evq_cur.retire) begin
        if (!keep_valid[2]) fail("retirement eviction without its keep slot");
        retire_busy = 1'b0;
        disable_soon(evq_cur.set, evq_cur.way, 2);
      end
    end

    // MAINTENANCE GROUP END
    if (mnd_valid && mnd_ready) begin
      if (clean_pending) fail("clean recovery ended before its line left");
    end
    if (ras_end[0] !== last_handshake) fail("maintenance end broadcast out of step");
    last_handshake = mnd_valid && mnd_ready;

    // MAINTENANCE QUEUE
    if (mnd_valid && mnd_ready) begin
      if (mq.size() == 0) fail("group end with an empty queue");
      else void'(mq.pop_front());
      head_age = 0;
    end else if (mq.size() > 0) begin
      head_age++;
    end
    if (mq_push_pending) begin
      mq.push_back(mq_push_entry);
      mq_pushes++;
      mq_push_pending = 1'b0;
    end

    // REPAIR QUEUE
    take_repair_requests();

    // REGISTERS AT THE END OF THE CYCLE
    if (csr_valid && !csr_write) begin
      read_expect = reg_value(csr_addr);
      read_pending = 1'b1;
    end
    if (csr_valid && csr_write) begin
      case (csr_addr)
        REG_STATUS: begin
          if (csr_wdata[0]) m_valid = 1'b0;
          if (csr_wdata[1]) m_overflow = 1'b0;
          m_pending = m_pending & ~csr_wdata[13:8];
        end
        REG_CE: m_ce = 0;
        REG_UE: m_ue = 0;
        REG_INJECT: begin
          m_arm = csr_wdata[0];
          m_tag = csr_wdata[1];
          m_half = csr_wdata[5:2];
          m_copy = csr_wdata[7:6];
          m_bit0 = csr_wdata[13:8];
          m_bit1 = csr_wdata[21:16];
          m_two = csr_wdata[24];
        end
        default: ;
      endcase
    end
    if (inj_taken && !(csr_valid && csr_write && csr_addr == REG_INJECT)) m_arm = 1'b0;
    apply_events(due[slot]);
    due[slot] = {};
    m_irq[0] = |(m_pending & {1'b1, m_enable});
    m_irq[1] = m_pending[K_FATAL];
    if (csr_valid && csr_write && csr_addr == REG_CTRL) m_enable = csr_wdata[4:0];

    // reports of this cycle, registered for the next
    p_lde_valid = lde_valid;
    p_lde_unc = lde_unc;
    p_lde_synd = lde_synd;
    p_lde_set = lde_set;
    p_lde_way = lde_way;
    p_lde_bank = lde_bank;
    p_dde_valid = dde_valid;
    p_dde_unc = dde_unc;
    p_dde_poison = dde_poison;
    p_dde_synd = dde_synd;
    p_dde_set = dde_set;
    p_dde_way = dde_way;
    p_dde_line = dde_line;
    p_dde_reader = dde_reader;
    p_mde_valid = mde_valid;
    p_mde_unc = mde_unc;
    p_mde_synd = mde_synd;
    p_mde_set = mde_set;
    p_mde_way = mde_way;
    p_mde_part = mde_part;
    p_mde_reader = mde_reader;
    p_mde_request = mde_request;

    respond();
  endtask

  // Error of a queue head, applied when the ports show it happened.
  function automatic int queue_error(input int kind, input int reader, input int set, input int way, input int half,
                                      input int synd, input int copies, input logic [LINE_W-1:0] line,
                                      input int evicted);
    event_t e;
    int outcome = history_error(set, way);
    e.kind = promoted(kind, outcome);
    e.reader = reader;
    e.set = set;
    e.way = way;
    e.half = half;
    e.synd = synd;
    e.copies = copies;
    e.ue = kind != K_TAG_REPAIRED;
    due[int'((cycle + 2) % 4)].push_back(e);
    maint_errors++;
    if (outcome == 1) begin
      if (evicted == 1) begin
        disable_soon(set, way, 3);
      end else if (evicted == 2) begin
        retire_busy = 1'b1;
        retire_set = set;
        retire_way = way;
      end else begin
        retire_busy = 1'b1;
        retire_set = set;
        retire_way = way;
        evict_expect.push_back('{set, way, line, 1'b0, 0, 1'b1});
      end
    end
    return outcome;
  endfunction

  // The choice of a repair from the three words, as the specification gives it.
  task automatic decide_repair();
    int set = rq[0].set;
    int way = rq[0].way;
    logic [WORD_W-1:0] w0 = word_store[set][way][0];
    logic [WORD_W-1:0] w1 = word_store[set][way][1];
    logic [WORD_W-1:0] w2 = word_store[set][way][2];
    logic [WORD_W-1:0] maj = (w0 & w1) | (w0 & w2) | (w1 & w2);
    bit [2:0] bad = {^w2, ^w1, ^w0};
    head_copies = bad;
    head_dirty = state_store[set][way] == `LVL_MESI_M;
    if (state_store[set][way] == `LVL_MESI_I || bad == 0) begin
      head_state = H_DONE;
      head_done_cycle = cycle;
    end else if (!(^maj)) begin
      head_tag = maj[TAG_W-1:0];
      head_state = H_WRITE;
    end else if (!bad[0]) begin
      head_tag = w0[TAG_W-1:0];
      head_state = H_WRITE;
    end else if (!bad[1]) begin
      head_tag = w1[TAG_W-1:0];
      head_state = H_WRITE;
    end else if (!bad[2]) begin
      head_tag = w2[TAG_W-1:0];
      head_state = H_WRITE;
    end else begin
      head_tag = maj[TAG_W-1:0];
      head_state = H_LOST;
      evict_expect.push_back('{set, way, {maj[TAG_W-1:0], set[SET_W-1:0]}, 1'b1, 2, 1'b0});
    end
  endtask

  // Next inputs of the sq, tag array and miss unit.
  task automatic respond();
    // maintenance groups
    if (mnd_valid && mnd_ready) begin
      mnd_valid <= 1'b0;
      sq_busy = 1'b0;
    end else if (!sq_busy && mq.size() > 0 && sq_enable) begin
      sq_busy = 1'b1;
      sq_wait = ($urandom_range(99) < sq_long_pct) ? 70 + $urandom_range(30) : $urandom_range(sq_delay_max);
    end else if (sq_busy && !mnd_valid) begin
      if (sq_wait > 0) sq_wait--;
      else begin
        int action = sq_action_mode == 0 ? $urandom_range(1) : sq_next_action;
        logic [LINE_W-1:0] line = {$urandom, $urandom};
        line[SET_W-1:0] = mq[0].set[SET_W-1:0];
        mnd_valid <= 1'b1;
        mnd_action <= action[1:0];
        mnd_synd <= $urandom;
        mnd_line <= line;
        if (action == A_CLEAN || action == A_DIRTY) begin
          int kind = action == A_CLEAN ? K_REFETCHED : K_POISONED;
          logic [SYND_W-1:0] synd = $urandom;
          int outcome;
          mnd_synd <= synd;
          outcome = queue_error(kind, mq[0].reader, mq[0].set, mq[0].way, mq[0].half, synd, 0, line,
                                action == A_CLEAN ? 2 : 0);
          if (action == A_CLEAN) begin
            clean_pending = 1'b1;
            evict_expect.push_back('{mq[0].set, mq[0].way, line, 1'b0, 1, outcome == 1});
          end
        end
      end
    end

    // tag array
    rtr_gnt <= 1'b0;
    if (rtr_next) rtr_gnt <= $urandom_range(99) < gnt_pct;
    if (rtr_valid && rtr_gnt) begin
      rtr_words <= {word_store[rtr_set][rtr_way][2], word_store[rtr_set][rtr_way][1], word_store[rtr_set][rtr_way][0]};
      rtr_state <= state_store[rtr_set][rtr_way];
    end else begin
      rtr_words <= {$urandom, $urandom, $urandom, $urandom, $urandom};
      rtr_state <= $urandom;
    end

    // repair writes
    rtw_ready <= 1'b0;
    rtw_dropped <= 1'b0;
    if (rtw_valid && !rtw_ready && !rtw_hold) begin
      if (rtw_wait > 0) rtw_wait--;
      else begin
        rtw_ready <= 1'b1;
        rtw_dropped <= drop_write[rtw_set][rtw_way];
        rtw_wait = $urandom_range(3);
      end
    end

    // evictions
    evq_ready <= 1'b0;
    if (evq_valid && !evq_ready && !evq_hold) begin
      if (evq_wait > 0) evq_wait--;
      else begin
        evq_ready <= 1'b1;
        evq_wait = $urandom_range(evq_delay_max);
      end
    end

    // fills that take an armed flip
    // a fill takes the flip only while it is armed, never beside a write of RAS_INJECT
    inj_taken <= inj_armed && !inj_taken && !(csr_valid && csr_write && csr_addr == REG_INJECT) &&
        $urandom_range(99) < inj_taken_pct;
  endtask

  // STIMULUS HELPERS
  task automatic idle_reports();
    lde_valid = '0;
    dde_valid = '0;
    dde_poison = '0;
    mde_valid = '0;
    ltr_valid = '0;
    dtr_valid = 1'b0;
    mtr_valid = 1'b0;
    csr_valid = 1'b0;
    csr_write = 1'b0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
    idle_reports();
  endtask

  task automatic csr_write_reg(input logic [7:0] addr, input logic [63:0] data);
    csr_valid = 1'b1;
    csr_write = 1'b1;
    csr_addr = addr;
    csr_wdata = data;
    next_cycle();
  endtask

  task automatic csr_read_reg(input logic [7:0] addr);
    csr_valid = 1'b1;
    csr_write = 1'b0;
    csr_addr = addr;
    next_cycle();
  endtask

  task automatic check_all_registers();
    csr_read_reg(REG_STATUS);
    csr_read_reg(REG_CTRL);
    csr_read_reg(REG_INJECT);
    csr_read_reg(REG_CE);
    csr_read_reg(REG_UE);
    next_cycle();
  endtask

  function automatic int free_way(input int set);
    int w;
    for (int tries = 0; tries < 32; tries++) begin
      w = $urandom_range(WAYS - 1);
      if (!disabled[set][w] && !(retire_busy && retire_set == set && retire_way == w)) return w;
    end
    for (w = 0; w < WAYS; w++) if (!disabled[set][w] && !(retire_busy && retire_set == set && retire_way == w)) return w;
    return -1;
  endfunction

  // Waits until both queues, the retirement and every eviction are done.
  task automatic settle();
    int guard = 0;
    do begin
      next_cycle();
      guard++;
    end while ((mq.size() > 0 || rq.size() > 0 || retire_busy || evict_expect.size() > 0 || evq_valid ||
                disable_due_set.size() > 0 || mnd_valid || sq_busy) && guard < 2000);
    if (guard >= 2000) fail("queues did not drain");
    repeat (4) next_cycle();
  endtask

  // RANDOM REPORTS
  int rnd_sets = 4;

  task automatic random_reports(input int load_pct, input int drain_pct, input int beat_pct, input int poison_pct);
    if ($urandom_range(99) < load_pct) begin
      for (int p = 0; p < 2; p++) begin
        int set = $urandom_range(rnd_sets - 1);
        int way = free_way(set);
        if (way < 0) continue;
        lde_set[p*SET_W+:SET_W] = set;
        lde_way[p*WAY_W+:WAY_W] = way;
        lde_bank[p*3+:3] = $urandom;
        for (int i = 0; i < 2; i++) begin
          lde_valid[p*2+i] = $urandom_range(2) == 0;
          lde_unc[p*2+i] = $urandom_range(3) == 0;
        end
      end
      lde_synd = {$urandom, $urandom};
    end
    if ($urandom_range(99) < drain_pct) begin
      int set = $urandom_range(rnd_sets - 1);
      int way = free_way(set);
      if (way >= 0) begin
        dde_set = set;
        dde_way = way;
        dde_line = {$urandom, $urandom};
        dde_line[SET_W-1:0] = set;
        dde_reader = $urandom_range(1) ? R_DRAIN : R_AMO;
        dde_valid = $urandom & $urandom;
        dde_unc = $urandom;
        dde_poison = (dde_reader == R_DRAIN && $urandom_range(99) < poison_pct) ? dde_valid & dde_unc & $urandom : '0;
        dde_synd = {$urandom, $urandom, $urandom, $urandom};
      end
    end
    if ($urandom_range(99) < beat_pct) begin
      int set = $urandom_range(rnd_sets - 1);
      int way = free_way(set);
      if (way >= 0) begin
        mde_set = set;
        mde_way = way;
        mde_part = $urandom;
        mde_reader = $urandom_range(1) ? R_VICTIM : R_PROBE;
        mde_request = mde_reader == R_PROBE && $urandom_range(1);
        mde_valid = $urandom & $urandom & $urandom;
        mde_unc = $urandom;
        mde_synd = {$urandom, $urandom};
      end
    end
  endtask

  task automatic random_register_access();
    int pick = $urandom_range(99);
    if (pick < 8) begin
      csr_valid = 1'b1;
      csr_write = 1'b0;
      case ($urandom_range(4))
        0: csr_addr = REG_STATUS;
        1: csr_addr = REG_CTRL;
        2: csr_addr = REG_INJECT;
        3: csr_addr = REG_CE;
        default: csr_addr = REG_UE;
      endcase
    end else if (pick < 10) begin
      csr_valid = 1'b1;
      csr_write = 1'b1;
      csr_wdata = {$urandom, $urandom};
      case ($urandom_range(5))
        0, 1: csr_addr = REG_STATUS;
        2: csr_addr = REG_CTRL;
        3: csr_addr = REG_INJECT;
        4: csr_addr = REG_CE;
        default: csr_addr = REG_UE;
      endcase
    end
  endtask

  // DIRECTED REPAIRS
  // Sets up the three copies of a way, requests its repair and waits for the result.
  task automatic repair_case(input int set, input int way, input logic [2:0] flip_copies, input int flips,
                             input logic [1:0] state, input bit dropped, input int source,
                             input bit wait_retire = 1'b1);
    logic [TAG_W-1:0] tag = {$urandom, $urandom};
    int same = $urandom_range(WORD_W - 1);
    for (int c = 0; c < 3; c++) begin
      logic [WORD_W-1:0] word = with_parity(tag);
      if (flip_copies[c] && flips == 0) begin
        word[same] = !word[same];
      end else if (flip_copies[c]) begin
        int b0 = $urandom_range(WORD_W - 1);
        word[b0] = !word[b0];
        if (flips > 1) word[(b0+1+c)%WORD_W] = !word[(b0+1+c)%WORD_W];
        if (flips > 2) word[(b0+9+c)%WORD_W] = !word[(b0+9+c)%WORD_W];
      end
      word_store[set][way][c] = word;
    end
    state_store[set][way] = state;
    drop_write[set][way] = dropped;
    request_repair(set, way, source);
    if (wait_retire) settle();
    else begin
      do next_cycle(); while (rq.size() > 0 || evict_expect.size() > 1);
    end
  endtask

  task automatic request_repair(input int set, input int way, input int source);
    logic [WAYS-1:0] ways = '0;
    ways[way] = 1'b1;
    case (source)
      0: begin
        ltr_valid[0] = 1'b1;
        ltr_set[0+:SET_W] = set;
        ltr_ways[0+:WAYS] = ways;
      end
      1: begin
        ltr_valid[1] = 1'b1;
        ltr_set[SET_W+:SET_W] = set;
        ltr_ways[WAYS+:WAYS] = ways;
      end
      2: begin
        mtr_valid = 1'b1;
        mtr_set = set;
        mtr_ways = ways;
        mtr_reader = R_PROBE;
      end
      3: begin
        dtr_valid = 1'b1;
        dtr_set = set;
        dtr_ways = ways;
        dtr_reader = $urandom_range(1) ? R_DRAIN : R_MAINT;
      end
      default: begin
        mtr_valid = 1'b1;
        mtr_set = set;
        mtr_ways = ways;
        mtr_reader = R_MISS;
      end
    endcase
    next_cycle();
  endtask

  // A maintenance group with a given outcome on one half.
  task automatic maintenance_case(input int set, input int way, input int half, input int action);
    sq_action_mode = 1;
    sq_next_action = action;
    lde_valid[0] = 1'b1;
    lde_unc[0] = 1'b1;
    lde_set[0+:SET_W] = set;
    lde_way[0+:WAY_W] = way;
    lde_bank[0+:3] = half[3:1];
    next_cycle();
    settle();
    sq_action_mode = 0;
  endtask

  // MAIN SEQUENCE
  int cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    idle_reports();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        state_store[s][w] = `LVL_MESI_S;
        drop_write[s][w] = 1'b0;
        for (int c = 0; c < 3; c++) word_store[s][w][c] = '0;
      end
    end
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;

    // reset values, read in the first cycle out of reset
    check_all_registers();

    // random reports with register traffic, groups ending with no error
    sq_long_pct = 5;
    inj_taken_pct = 10;
    for (int c = 0; c < cycles; c++) begin
      random_reports(40, 30, 20, 30);
      random_register_access();
      next_cycle();
    end
    inj_taken_pct = 0;
    sq_long_pct = 0;
    settle();
    check_all_registers();
    $display("random phase: %0d maintenance pushes, %0d drops, %0d retirements, %0d limit errors", mq_pushes,
             mq_drops, retired_total, fatal_limit_total);

    // the rest runs with each error alone, so the interrupt is compared when quiet
    irq_exact = 1'b0;
    csr_write_reg(REG_STATUS, 64'h3F03);
    csr_write_reg(REG_CTRL, 64'h3F);

    // maintenance outcomes
    maintenance_case(10, 1, 5, A_NONE);
    maintenance_case(10, 1, 5, A_SCRUB);
    maintenance_case(10, 2, 6, A_CLEAN);
    check_all_registers();
    maintenance_case(10, 3, 7, A_DIRTY);
    check_all_registers();
    maintenance_case(10, 3, 8, A_DIRTY);  // second error on the pair retires the way
    check_all_registers();
    maintenance_case(11, 4, 2, A_CLEAN);
    maintenance_case(11, 4, 2, A_CLEAN);  // retired by a clean recovery
    check_all_registers();

    // repair choices, one source each
    repair_case(20, 0, 3'b001, 1, `LVL_MESI_E, 1'b0, 0);  // majority
    repair_case(20, 1, 3'b011, 1, `LVL_MESI_S, 1'b0, 1);  // majority or a good copy
    repair_case(20, 2, 3'b110, 2, `LVL_MESI_M, 1'b0, 2);
    repair_case(20, 3, 3'b000, 1, `LVL_MESI_E, 1'b0, 3);  // nothing to repair
    repair_case(20, 4, 3'b001, 1, `LVL_MESI_I, 1'b0, 4);  // invalid way
    repair_case(20, 5, 3'b100, 1, `LVL_MESI_E, 1'b1, 0);  // write dropped
    // one bit flipped in two copies makes the majority bad
    repair_case(20, 6, 3'b110, 0, `LVL_MESI_E, 1'b0, 0);  // load copy 0
    repair_case(20, 7, 3'b101, 0, `LVL_MESI_M, 1'b0, 1);  // load copy 1
    repair_case(26, 0, 3'b011, 0, `LVL_MESI_S, 1'b0, 2);  // third copy
    repair_case(26, 1, 3'b111, 0, `LVL_MESI_S, 1'b0, 3);  // all three
    check_all_registers();
    for (int i = 0; i < 60; i++) begin
      automatic int set = 21 + (i % 4);
      automatic int way = free_way(set);
      if (way >= 0)
        repair_case(set, way, $urandom_range(1, 7), $urandom_range(1, 3), $urandom_range(1, 3),
                    $urandom_range(9) == 0, $urandom_range(4));
    end
    check_all_registers();

    // a retirement in progress holds back a second one
    repair_case(30, 0, 3'b001, 1, `LVL_MESI_E, 1'b0, 0);
    repair_case(30, 1, 3'b001, 1, `LVL_MESI_E, 1'b0, 0);
    evq_hold = 1'b1;
    repair_case(30, 0, 3'b010, 1, `LVL_MESI_M, 1'b0, 1, 1'b0);
    repair_case(30, 1, 3'b010, 1, `LVL_MESI_S, 1'b0, 1, 1'b0);
    if (!retire_busy) fail("retirement not in progress");
    repeat (20) next_cycle();
    evq_hold = 1'b0;
    settle();
    repair_case(30, 1, 3'b100, 1, `LVL_MESI_S, 1'b0, 3);
    check_all_registers();

    // the limit of retired ways in one set
    for (int w = 0; w < WAYS; w++) begin
      repair_case(40, w, 3'b001, 1, `LVL_MESI_S, 1'b0, 0);
      repair_case(40, w, 3'b100, 1, `LVL_MESI_S, 1'b0, 3);
    end
    check_all_registers();

    // lost tags on a clean and a dirty line
    repair_case(50, 1, 3'b111, 1, `LVL_MESI_E, 1'b0, 4);
    repair_case(50, 2, 3'b111, 1, `LVL_MESI_M, 1'b0, 2);
    check_all_registers();
    if (ras_irq[1] !== 1'b1) fail("fatal error did not raise m_ras_irq[1]");

    // repair queue drops: the read is held off while requests arrive
    gnt_pct = 0;
    for (int i = 0; i < 3; i++) word_store[60][i] = '{default: with_parity(44'h123)};
    ltr_valid = 2'b11;
    ltr_set = {6'd60, 6'd60};
    ltr_ways = {8'b0000_0110, 8'b0000_0011};
    next_cycle();
    ltr_valid = 2'b01;
    ltr_set = {6'd60, 6'd60};
    ltr_ways = {8'b0000_0000, 8'b0000_0001};
    mtr_valid = 1'b1;
    mtr_set = 60;
    mtr_ways = 8'b0000_0100;
    mtr_reader = R_PROBE;
    next_cycle();
    mtr_valid = 1'b1;
    mtr_set = 60;
    mtr_ways = 8'b1000_0000;
    mtr_reader = R_MISS;
    next_cycle();
    dtr_valid = 1'b1;
    dtr_set = 60;
    dtr_ways = 8'b0000_1000;
    dtr_reader = R_DRAIN;
    next_cycle();
    repeat (10) next_cycle();
    gnt_pct = 90;
    settle();

    // maintenance queue drops with the group held back
    sq_enable = 1'b0;
    for (int i = 0; i < 6; i++) begin
      lde_valid = 4'b0011;
      lde_unc = 4'b0000;
      lde_set = {6'd12, 6'd12};
      lde_way = {3'd0, 3'(i % 3)};
      lde_bank = 6'd0;
      next_cycle();
    end
    repeat (80) next_cycle();
    sq_enable = 1'b1;
    settle();

    // counters stop at 0xFFFF and any write clears them
    irq_exact = 1'b1;
    csr_write_reg(REG_STATUS, 64'h3F03);
    for (int i = 0; i < 4200; i++) begin
      dde_valid = 16'hFFFF;
      dde_unc = 16'h0000;
      dde_set = 13;
      dde_way = 1;
      dde_reader = R_DRAIN;
      mde_valid = 8'hFF;
      mde_unc = 8'hFF;
      mde_set = 13;
      mde_way = 2;
      mde_reader = R_VICTIM;
      mde_request = 1'b0;
      if (i == 2000) begin
        csr_valid = 1'b1;
        csr_write = 1'b1;
        csr_addr = REG_UE;
        csr_wdata = 64'h5;
      end
      next_cycle();
    end
    repeat (4) next_cycle();
    check_all_registers();
    csr_write_reg(REG_CE, 64'h0);
    check_all_registers();

    // injection fields, one-shot and disarm
    inj_taken_pct = 0;
    csr_write_reg(REG_INJECT, 64'h0100_0A3D);
    check_all_registers();
    csr_write_reg(REG_INJECT, 64'h0126_26C3);
    csr_write_reg(REG_INJECT, 64'h0000_2643);
    csr_write_reg(REG_INJECT, 64'h0000_2683);
    csr_write_reg(REG_INJECT, 64'h0127_2B03);
    check_all_registers();
    csr_write_reg(REG_INJECT, 64'h0000_0000);
    check_all_registers();
    csr_write_reg(REG_INJECT, 64'h0000_0501);
    inj_taken_pct = 100;
    repeat (4) next_cycle();
    check_all_registers();
    inj_taken_pct = 0;

    settle();
    $display("directed phase: %0d repair pushes, %0d repair drops, %0d maintenance drops, %0d retirements, %0d limit errors",
             rq_pushes, rq_drops, mq_drops, retired_total, fatal_limit_total);
    if (errors == 0) $display("PASS tb_ras");
    else $error("FAIL tb_ras: %0d errors", errors);
    $finish;
  end

endmodule
