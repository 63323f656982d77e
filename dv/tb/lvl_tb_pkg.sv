`timescale 1ps / 1ps
`include "lvl_defs.vh"

package lvl_tb_pkg;

  // CORE OFFERS
  // What one core BFM asks for in a cycle; the arbiter grants one thread per port.
  typedef struct packed {
    logic [`LVL_DISP_W-1:0]             valid;
    logic [`LVL_DISP_W*`LVL_OP_W-1:0]   op;
    logic [`LVL_DISP_W*`LVL_SIZE_W-1:0] size;
    logic [`LVL_DISP_W-1:0]             uns;
    logic [`LVL_DISP_W*`LVL_AMO_W-1:0]  amo;
    logic [`LVL_DISP_W*`LVL_ROB_W-1:0]  rob;
    logic [`LVL_DISP_W*`LVL_PCH_W-1:0]  pch;
  } disp_offer_t;

  typedef struct packed {
    logic [`LVL_LQ_ID_W-1:0] lq_id;
    logic [`LVL_XLEN-1:0]    base;
    logic [`LVL_OFF_W-1:0]   offset;
  } ld_offer_t;

  typedef struct packed {
    logic [`LVL_SQ_ID_W-1:0] sq_id;
    logic [`LVL_XLEN-1:0]    base;
    logic [`LVL_OFF_W-1:0]   offset;
  } sta_offer_t;

  typedef struct packed {
    logic [`LVL_SQ_ID_W-1:0] sq_id;
    logic [`LVL_XLEN-1:0]    data;
  } std_offer_t;

  typedef struct packed {
    logic [`LVL_DISP_W-1:0]              lq_valid;
    logic [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] lq_id;
    logic [`LVL_DISP_CNT_W-1:0]          sq_count;
  } commit_offer_t;

  // The core's SFENCE.VMA, which never reaches the dispatch port
  localparam bit [`LVL_OP_W-1:0] OP_SFENCE = 3'd7;

  // Forwarding classes of a load at its issue
  localparam int FWD_NONE = 0;  // no older undrained store of the thread overlaps it
  localparam int FWD_FULL = 1;  // the youngest overlapping store covers every byte
  localparam int FWD_PARTIAL = 2;  // it covers some, and no other one overlaps the rest
  localparam int FWD_WAIT = 3;  // the load waits until that store drains
  localparam int FWD_OPEN = 4;  // not settled at issue, or an access the model leaves alone

  // LOAD PASS
  // One entry of a load into the pipes in cycle t, taken from its wakeups at t+2 and its result
  // or replays at t+4.
  class lvl_pass;
    longint cycle;
    bit [1:0] pipes;  // ports that woke for the load
    bit [1:0] replayed;  // ports that replayed it
    bit result;
    bit pair;  // a replay of a misaligned load, with both readies low in cycle t
    bit beside;  // another load took the other pipe in the same cycle
    bit held;  // an older store, fence or atomic of the thread could hold the load back
  endclass

  // MICRO-OP
  class lvl_uop;
    int unsigned seq;  // program order within the thread
    bit [`LVL_OP_W-1:0] op;
    bit [`LVL_SIZE_W-1:0] size;
    bit uns;
    bit [`LVL_AMO_W-1:0] amo;
    bit [63:0] va;
    bit [63:0] base;
    bit [11:0] offset;
    bit [63:0] data;  // store data or AMO operand
    bit [`LVL_PCH_W-1:0] pch;
    bit has_expect;  // trace value
    bit [63:0] expect_value;
    bit expect_hit;  // load-to-use check
    int ld_delay = -1;  // fixed issue delays of directed tests
    int sta_delay = -1;
    int std_delay = -1;
    bit ld_hold;  // a directed test holds the port until it clears the bit
    bit sta_hold;
    bit std_hold;
    bit chase;  // the address is the result of the thread's previous load
    bit fence_all_addr;  // SFENCE.VMA with rs1 = x0
    bit check_fwd;  // the forwarding model classes the load at issue
    bit resident;  // the test keeps the load's line in the L1D
    bit fence_all_asid;  // SFENCE.VMA with rs2 = x0
    int ld_pipe_only = -1;  // a directed test issues the load on this pipe only

    // execution state, cleared on every dispatch
    bit [`LVL_ROB_W-1:0] rob;
    bit [`LVL_LQ_ID_W-1:0] lq_id;
    bit [`LVL_SQ_ID_W-1:0] sq_id;
    longint disp_cycle;
    longint disp_ev;
    longint ld_at;
    longint sta_at;
    longint std_at;
    bit ld_issued;
    bit sta_issued;
    bit std_issued;
    longint sta_cycle;
    longint std_cycle;
    int fwd_class = -1;
    bit fwd_hit;  // the class gives a result at t+4
    lvl_uop fwd_stores[$];  // uncommitted stores that make the load wait
    int ld_pipe;
    longint issue_cycle;
    bit res_valid;
    longint res_cycle;
    bit [63:0] res_data;
    bit res_exc;
    bit [`LVL_EXC_W-1:0] res_cause;
    bit [63:0] res_tval;
    bit stdone;
    bit started;
    longint start_cycle;
    bit turn_given;
    int uc_reads;  // uncached reads of an MMIO load
    longint uc_cycle;
    lvl_pass passes[$];

    function lvl_uop copy();
      lvl_uop u = new();
      u.seq = seq;
      u.op = op;
      u.size = size;
      u.uns = uns;
      u.amo = amo;
      u.va = va;
      u.base = base;
      u.offset = offset;
      u.data = data;
      u.pch = pch;
      u.has_expect = has_expect;
      u.expect_value = expect_value;
      u.expect_hit = expect_hit;
      u.ld_delay = ld_delay;
      u.sta_delay = sta_delay;
      u.std_delay = std_delay;
      u.chase = chase;
      u.fence_all_addr = fence_all_addr;
      u.fence_all_asid = fence_all_asid;
      u.check_fwd = check_fwd;
      u.resident = resident;
      u.ld_pipe_only = ld_pipe_only;
      return u;
    endfunction

    function bit takes_lq();
      return op == `LVL_OP_LOAD || op == `LVL_OP_LR || op == `LVL_OP_SC || op == `LVL_OP_AMO;
    endfunction

    function bit takes_sq();
      return op == `LVL_OP_STORE || op == `LVL_OP_SC || op == `LVL_OP_AMO || op == `LVL_OP_FENCE;
    endfunction

    function bit uses_ld_port();
      return op == `LVL_OP_LOAD || op == `LVL_OP_LR;
    endfunction

    function bit uses_st_ports();
      return op == `LVL_OP_STORE || op == `LVL_OP_SC || op == `LVL_OP_AMO;
    endfunction

    function int bytes();
      return 1 << size;
    endfunction

    function string name();
      string ops[8] = '{"LOAD", "STORE", "LR", "SC", "AMO", "FENCE", "?", "SFENCE"};
      return $sformatf("%s.%0d va=%h rob=%0d seq=%0d", ops[op], 1 << size, va, rob, seq);
    endfunction
  endclass

  // L1D DATA CODE
  // The (39,32) Hsiao code of a data half: check bit j is the XOR of the data bits under
  // mask j, and a poisoned half stores its code with every check bit inverted.
  localparam bit [31:0] ECC_MASK[7] = '{
      32'h0894965B,
      32'h11292AAD,
      32'h224E4D36,
      32'h447071C7,
      32'h878381F8,
      32'hF803FE00,
      32'hFFFC0000
  };
  localparam bit [6:0] ECC_POISON = 7'h7F;

  typedef enum int {
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_POISONED,
    ECC_UNCORRECTABLE
  } ecc_class_e;

  function automatic bit [6:0] ecc_check(bit [31:0] data);
    bit [6:0] check;
    for (int j = 0; j < 7; j++) check[j] = ^(data & ECC_MASK[j]);
    return check;
  endfunction

  function automatic bit [38:0] ecc_encode(bit [31:0] data);
    return {ecc_check(data), data};
  endfunction

  function automatic bit [38:0] ecc_poison(bit [31:0] data);
    return {ecc_check(data) ^ ECC_POISON, data};
  endfunction

  // Column of word bit i: a data bit's column is read out of the masks.
  function automatic bit [6:0] ecc_column(int i);
    bit [6:0] column = 0;
    if (i >= 32) return 7'(1 << (i - 32));
    for (int j = 0; j < 7; j++) column[j] = ECC_MASK[j][i];
    return column;
  endfunction

  function automatic bit [6:0] ecc_syndrome(bit [38:0] word);
    return word[38:32] ^ ecc_check(word[31:0]);
  endfunction

  // Class of a stored word and the data a reader uses; flipped is the corrected bit or -1.
  function automatic ecc_class_e ecc_decode(bit [38:0] word, output bit [31:0] data,
                                            output int flipped);
    bit [6:0] syndrome = ecc_syndrome(word);
    data = word[31:0];
    flipped = -1;
    if (syndrome == 0) return ECC_CLEAN;
    if (syndrome == ECC_POISON) return ECC_POISONED;
    for (int i = 0; i < 39; i++)
    if (ecc_column(i) == syndrome) begin
      flipped = i;
      if (i < 32) data[i] = ~data[i];
      return ECC_CORRECTED;
    end
    return ECC_UNCORRECTABLE;
  endfunction

  function automatic bit tag_parity(bit [43:0] tag);
    return ^tag;
  endfunction

  function automatic bit [44:0] tag_word(bit [43:0] tag);
    return {tag_parity(tag), tag};
  endfunction

  // L1D ERROR REGISTERS
  localparam bit [7:0] REG_RAS_STATUS = 8'h60;
  localparam bit [7:0] REG_RAS_CTRL = 8'h68;
  localparam bit [7:0] REG_RAS_INJECT = 8'h70;
  localparam bit [7:0] REG_RAS_CE_COUNT = 8'hC0;
  localparam bit [7:0] REG_RAS_UE_COUNT = 8'hC8;
  localparam bit [5:0] RAS_CTRL_RESET = 6'h3C;

  localparam int RAS_CORRECTED = 0;
  localparam int RAS_REFETCHED = 1;
  localparam int RAS_POISONED = 2;
  localparam int RAS_TAG_REPAIRED = 3;
  localparam int RAS_WAY_RETIRED = 4;
  localparam int RAS_FATAL = 5;

  localparam int READER_LOAD0 = 0;
  localparam int READER_LOAD1 = 1;
  localparam int READER_DRAIN = 2;
  localparam int READER_AMO = 3;
  localparam int READER_VICTIM = 4;
  localparam int READER_PROBE = 5;
  localparam int READER_MISS = 6;
  localparam int READER_MAINT = 7;

  localparam int COPY_LOAD0 = 0;
  localparam int COPY_LOAD1 = 1;
  localparam int COPY_THIRD = 2;

  typedef struct packed {
    bit [2:0] copies;
    bit [6:0] syndrome;
    bit [3:0] half;
    bit [2:0] way;
    bit [5:0] set;
    bit [3:0] reader;
    bit [2:0] kind;
  } ras_record_t;

  function automatic bit [63:0] ras_status_word(bit valid, bit overflow, bit [5:0] pending,
                                                ras_record_t rec);
    bit [63:0] value = 0;
    value[0] = valid;
    value[1] = overflow;
    value[13:8] = pending;
    value[18:16] = rec.kind;
    value[23:20] = rec.reader;
    value[29:24] = rec.set;
    value[34:32] = rec.way;
    value[39:36] = rec.half;
    value[46:40] = rec.syndrome;
    value[50:48] = rec.copies;
    return value;
  endfunction

  function automatic ras_record_t ras_status_record(bit [63:0] value);
    ras_record_t rec;
    rec.kind = value[18:16];
    rec.reader = value[23:20];
    rec.set = value[29:24];
    rec.way = value[34:32];
    rec.half = value[39:36];
    rec.syndrome = value[46:40];
    rec.copies = value[50:48];
    return rec;
  endfunction

  function automatic bit [63:0] ras_inject_word(bit tag, int half, int copy, int bit0, int bit1,
                                                bit two);
    bit [63:0] value = 0;
    value[0] = 1;
    value[1] = tag;
    value[5:2] = half[3:0];
    value[7:6] = copy[1:0];
    value[13:8] = bit0[5:0];
    value[21:16] = bit1[5:0];
    value[24] = two;
    return value;
  endfunction

  // L1D RAM FAULTS
  // Requests to the RAM fault module, which applies them on the next falling edge. A data
  // target is half h of the line at bank word {way, set}; a tag target is one copy of a way.
  typedef enum int {
    RAM_FLIP,
    RAM_STUCK,
    RAM_FREE,
    RAM_PEEK,
    RAM_POKE
  } ram_op_e;

  typedef struct {
    ram_op_e op;
    int way;
    int set;
    int index;  // bit of the word
    bit value;  // stuck value
    bit [44:0] word;  // poke value
  } ram_req_t;

  ram_req_t ram_data_reqs[16][$];
  longint ram_write_at[int][$];  // cycles of the writes seen on watched words
  ram_req_t ram_tag_reqs[3][8][$];
  bit [44:0] ram_peeked[int];  // by ram_key
  int ram_writes[int];  // writes seen on watched words
  bit ram_watch[int];
  int ram_served = 0;
  bit ram_faults_built = 0;  // the fault module is compiled in

  function automatic int ram_data_key(int half, int way, int set);
    return (half << 9) | (way << 6) | set;
  endfunction

  function automatic int ram_tag_key(int copy, int way, int set);
    return 32'h1_0000 | (copy << 9) | (way << 6) | set;
  endfunction

  // RANDOM NUMBERS
  // A private generator, so that a seed gives the same stimulus in every simulator.
  longint unsigned rng_state = 64'h243f6a8885a308d3;

  function automatic longint unsigned mix64(longint unsigned value);
    /*verilator no_inline_task*/
    longint unsigned z = value;
    z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
    z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
    return z ^ (z >> 31);
  endfunction

  // Hash the seed, because seeds n and n+1 would otherwise start one step apart in one sequence.
  function automatic void rng_seed(longint unsigned seed);
    rng_state = mix64(seed ^ 64'h243f6a8885a308d3) ^ mix64(~seed);
  endfunction

  function automatic longint unsigned rnd64();
    rng_state = rng_state + 64'h9e3779b97f4a7c15;
    return mix64(rng_state);
  endfunction

  function automatic int unsigned rnd(int unsigned range);
    if (range == 0) return 0;
    return int'(rnd64() % longint'(range));
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd(high - low + 1));
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return rnd(1000) < per_mille;
  endfunction

  // CONFIGURATION
  // Core
  int cfg_issue_delay_max = 2;
  int cfg_disp_hold_pct = 10;
  int cfg_group_max = 4;
  bit cfg_group_random = 1;
  int cfg_window = 48;
  int cfg_commit_hold_pct = 5;
  int cfg_flush_per_mille = 0;
  int cfg_squash_delay_max = 3;
  int cfg_turn_delay_max = 0;
  int cfg_result_to_commit = 1;
  // L2
  int cfg_l2_latency = 40;
  int cfg_l2_jitter = 0;
  int cfg_req_credits = 16;
  int cfg_ack_credits = 4;
  int cfg_credit_hold_pct = 0;
  int cfg_credit_delay_max = 2;
  int cfg_grant_err_per_mille = 0;
  int cfg_uc_err_per_mille = 0;
  int cfg_exclusive_pct = 50;
  int cfg_ext_per_mille = 0;
  int cfg_ext_read_pct = 30;
  int cfg_put_ack_delay = 8;
  // Walker
  int cfg_walk_latency = 20;
  int cfg_walk_jitter = 10;
  int cfg_walk_ready_pct = 100;
  int cfg_walk_err_per_mille = 0;
  // Checks
  int cfg_watchdog = 4000;
  bit cfg_keep_retired = 0;
  bit cfg_trace_mode = 0;
  bit cfg_allow_st_error = 0;

  // Translation context per thread
  bit [`LVL_SATP_MODE_W-1:0] ctx_mode[`LVL_MAX_THREADS] = '{default: `LVL_SATP_BARE};
  bit [`LVL_ASID_W-1:0] ctx_asid[`LVL_MAX_THREADS] = '{default: 0};
  bit [`LVL_PPN_W-1:0] ctx_root[`LVL_MAX_THREADS] = '{default: 0};
  bit [`LVL_PRIV_W-1:0] ctx_priv[`LVL_MAX_THREADS] = '{default: `LVL_PRIV_M};
  bit ctx_sum[`LVL_MAX_THREADS] = '{default: 0};
  bit ctx_mxr[`LVL_MAX_THREADS] = '{default: 0};

  // MMIO regions as written to the registers
  bit [63:0] mmio_base[2] = '{default: 0};
  bit [63:0] mmio_mask[2] = '{default: 0};

  // SHARED STATE
  longint cycle = 0;
  int errors = 0;
  int error_limit = 20;

  // Thread control from the tests
  bit thread_on[`LVL_MAX_THREADS] = '{default: 0};
  bit park_req[`LVL_MAX_THREADS] = '{default: 0};
  bit parked[`LVL_MAX_THREADS] = '{default: 0};
  int inflight[`LVL_MAX_THREADS] = '{default: 0};
  int sq_held[`LVL_MAX_THREADS] = '{default: 0};  // dispatched, uncommitted micro-ops with an SQ entry
  int lq_held[`LVL_MAX_THREADS] = '{default: 0};
  int flush_at_seq[`LVL_MAX_THREADS] = '{default: -1};  // directed flush at this micro-op
  lvl_uop retired[`LVL_MAX_THREADS][$];  // committed micro-ops, kept with cfg_keep_retired
  lvl_uop turn_head[`LVL_MAX_THREADS] = '{default: null};  // oldest micro-op once given the turn
  bit core_hold = 0;  // the core BFMs dispatch nothing, for a reset under traffic

  // Micro-op streams, filled by the tests and drained by the core BFMs
  lvl_uop stream[`LVL_MAX_THREADS][$];
  int unsigned next_seq[`LVL_MAX_THREADS] = '{default: 0};

  // Statistics
  longint stat_loads_committed[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_stores_committed[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_commits[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_flushes[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_squashes[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_exceptions[`LVL_MAX_THREADS] = '{default: 0};
  longint stat_sc_fail = 0;
  longint stat_grants = 0;
  longint stat_vis = 0;
  longint stat_probes = 0;
  longint stat_ext_writes = 0;
  longint stat_putm = 0;
  longint stat_uc_reads = 0;
  longint stat_mmio_started = 0;  // started MMIO loads that expect no exception
  longint stat_walks = 0;
  longint stat_replays = 0;
  longint stat_hit_latency_checked = 0;
  longint last_commit_cycle = 0;
  // Cycles in which the core was held back, for the rate measurements
  longint stat_disp_blocked = 0;  // a group waited for m_disp_ready
  longint stat_window_full = 0;  // a group waited for room in the window
  longint stat_ld_blocked[2] = '{0, 0};  // a load waited for m_ld_ready
  longint stat_sta_blocked = 0;
  longint stat_gets_outstanding = 0;  // sum over cycles of misses awaiting their Grant
  longint stat_committed_stores = 0;  // sum over cycles of committed stores not yet visible
  longint stat_disp_wait_max[`LVL_MAX_THREADS] = '{default: 0};  // longest wait for dispatch ready
  longint stat_fwd_class[5] = '{default: 0};  // loads classed by the forwarding model
  longint stat_sfences = 0;  // SFENCE.VMA given by the core BFMs
  longint stat_sfence_waits = 0;  // of those, fences that found stores of their thread undrained
  longint sfence_claimed = -1;  // cycle of the last SFENCE.VMA of a core BFM

  // L2 control and status
  bit [`LVL_LINE_W-1:0] ext_lines[$];  // lines that other cores access
  bit l2_drain = 0;  // recall every line held by the L1D
  typedef struct {
    bit [`LVL_LINE_W-1:0] line;
    bit [63:0] mask;
    bit [511:0] data;
    bit read;
  } ext_req_t;
  ext_req_t ext_reqs[$];  // directed accesses of other cores, in order
  int ext_done = 0;  // directed accesses completed
  int l2_line_latency[bit [`LVL_LINE_W-1:0]];  // latency of single lines, over cfg_l2_latency
  bit l2_line_hold[bit [`LVL_LINE_W-1:0]];  // misses of these lines wait unserved
  bit l2_req_credit_hold = 0;  // request-class credits are kept back
  bit l2_put_ack_hold = 0;  // PutAcks wait unsent
  bit l2_grant_error[bit [`LVL_LINE_W-1:0]];  // Grants of these lines carry an error
  bit l2_grant_error_next[bit [`LVL_LINE_W-1:0]];  // the next Grant of each of these lines carries an error
  bit l2_uc_error_next = 0;  // the next uncached response carries an error
  bit l2_poison[bit [`LVL_LINE_W-1:0]];  // lines written back with a lost half
  bit [`LVL_LINE_W-1:0] l2_last_grant = 0;
  bit l2_idle = 0;
  bit l2_drained = 0;
  bit l2_credits_home = 0;  // no credit return pending or in flight
  bit walker_idle = 0;

  // Misses on the request channel in order, kept while l2_get_logging is set
  typedef struct {
    longint cycle;
    int op;  // GETS or GETM
    int id;
    bit [`LVL_LINE_W-1:0] line;
    int granted;  // -1 until the Grant, then 1 for unique and 0 for shared
  } l2_get_t;
  l2_get_t l2_get_log[$];
  bit l2_get_logging = 0;
  int l2_gets_open = 0;  // misses sent and not yet granted

  // Loads taken on the load ports from the core, kept while ld_issue_logging is set
  typedef struct {
    longint cycle;
    int pipe;
    int tid;
    lvl_uop uop;
  } ld_issue_t;
  ld_issue_t ld_issue_log[$];
  bit ld_issue_logging = 0;

  // Every pass of a load through a pipe, from its wakeup, with its outcome
  localparam int PASS_OPEN = 0;
  localparam int PASS_RESULT = 1;
  localparam int PASS_EXCEPTION = 2;
  localparam int PASS_REPLAY = 3;
  typedef struct {
    longint cycle;  // the cycle the pass entered its pipe
    int pipe;
    int tid;
    bit [`LVL_ROB_W-1:0] rob;
    int outcome;
  } ld_pass_t;
  ld_pass_t ld_pass_log[$];

  // Load results that read the L1D, with the halves they took no byte of from a store of
  // their thread, kept while ld_result_logging is set
  typedef struct {
    longint cycle;
    bit [`LVL_PA_W-3:0] halves[$];
  } ld_result_t;
  ld_result_t ld_results[$];
  bit ld_result_logging = 0;

  function automatic bit ld_result_reads(ld_result_t entry, bit [`LVL_PA_W-3:0] half);
    foreach (entry.halves[i]) if (entry.halves[i] == half) return 1;
    return 0;
  endfunction
  longint l2_fill_at[bit [`LVL_LINE_W-1:0]];  // cycle in which the last Grant's tag is written

  // Walker responses in order, for the DTLB fills that a load may have waited for
  typedef struct {
    longint cycle;
    int tid;
    bit [`LVL_VPN_W-1:0] vpn;
    bit [`LVL_PGSZ_W-1:0] size;
  } walk_fill_t;
  walk_fill_t walk_fills[$];

  // Sets whose tags had a fault put in, and a RAS_INJECT tag flip armed since the start
  bit tag_fault_sets[int];
  bit tag_fault_armed = 0;

  // Loads whose pass the ports show waiting on a GETS whose GRANT failed
  longint stat_grant_fault_due = 0;
  longint stat_grant_fault_due_pair = 0;  // misaligned loads among them
  longint stat_grant_fault_missed = 0;  // loads among them that returned data

  // Error records that make an exception or a dropped store legal
  longint grant_err_at[bit [`LVL_LINE_W-1:0]];
  longint uc_err_at[bit [`LVL_PA_W-1:0]];
  longint walk_err_at[bit [`LVL_VPN_W+1:0]];
  bit st_error_seen[`LVL_MAX_THREADS] = '{default: 0};

  bit error_capture = 0;  // the reference model's own test expects some errors
  int captured = 0;

  function automatic void tb_error(string msg);
    if (error_capture) begin
      captured++;
      $display("[%0d] expected error: %s", cycle, msg);
      return;
    end
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= error_limit) $fatal(1, "too many errors");
  endfunction

  bit debug = 0;  // +debug prints every transfer

  function automatic void tb_debug(string msg);
    if (debug) $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // MEMORY
  // The L2 memory holds whole lines. A line never written reads as a hash of its address,
  // so that every byte differs from its neighbours.
  bit [511:0] l2_mem[bit [`LVL_LINE_W-1:0]];

  function automatic bit [511:0] init_line(bit [`LVL_LINE_W-1:0] line);
    /*verilator no_inline_task*/
    bit [511:0] value;
    for (int word = 0; word < 8; word++)
    value[64*word+:64] = mix64({line, word[2:0]} ^ 64'h5bd1e995);
    return value;
  endfunction

  function automatic bit [511:0] mem_line(bit [`LVL_LINE_W-1:0] line);
    /*verilator no_inline_task*/
    if (l2_mem.exists(line)) return l2_mem[line];
    return init_line(line);
  endfunction

  function automatic bit [7:0] mem_byte(bit [`LVL_PA_W-1:0] pa);
    /*verilator no_inline_task*/
    bit [511:0] line_data = mem_line(pa[`LVL_PA_W-1:6]);
    return line_data[8*pa[5:0]+:8];
  endfunction

  function automatic void mem_write_byte(bit [`LVL_PA_W-1:0] pa, bit [7:0] value);
    /*verilator no_inline_task*/
    bit [511:0] line_data = mem_line(pa[`LVL_PA_W-1:6]);
    line_data[8*pa[5:0]+:8]   = value;
    l2_mem[pa[`LVL_PA_W-1:6]] = line_data;
  endfunction

  function automatic bit is_mmio(bit [`LVL_PA_W-1:0] pa);
    for (int region = 0; region < 2; region++)
    if (mmio_mask[region] != 0 && ((64'(pa) & mmio_mask[region]) == (mmio_base[region] & mmio_mask[region])))
      return 1;
    return 0;
  endfunction

  // MMIO regions as the LSU's registers hold them. The bench follows every
  // write on the register port, so this copy never waits for the test's own
  // view above. A message on the request channel leaves a flop, so it is
  // judged by the registers of the cycle before it (mmio_reg_prev).
  bit [63:0] mmio_reg_base[2] = '{default: 0};
  bit [63:0] mmio_reg_mask[2] = '{default: 0};
  bit [63:0] mmio_reg_prev_base[2] = '{default: 0};
  bit [63:0] mmio_reg_prev_mask[2] = '{default: 0};

  function automatic bit in_region(bit [`LVL_PA_W-1:0] pa, bit [63:0] base, bit [63:0] mask);
    /*verilator no_inline_task*/
    return mask != 0 && ((64'(pa) & mask) == (base & mask));
  endfunction

  function automatic bit is_mmio_reg(bit [`LVL_PA_W-1:0] pa);
    /*verilator no_inline_task*/
    for (int region = 0; region < 2; region++)
    if (in_region(pa, mmio_reg_base[region], mmio_reg_mask[region])) return 1;
    return 0;
  endfunction

  // Some byte of the line is MMIO, which drops a prefetch of the line.
  function automatic bit is_mmio_reg_line(bit [`LVL_LINE_W-1:0] line);
    bit [63:0] pa = 64'({line, 6'b0});
    for (int region = 0; region < 2; region++)
    if (mmio_reg_mask[region] != 0 &&
        (pa & mmio_reg_mask[region] & ~64'h3f) == (mmio_reg_base[region] & mmio_reg_mask[region] & ~64'h3f))
      return 1;
    return 0;
  endfunction

  function automatic bit is_mmio_reg_prev(bit [`LVL_PA_W-1:0] pa);
    for (int region = 0; region < 2; region++)
    if (in_region(pa, mmio_reg_prev_base[region], mmio_reg_prev_mask[region])) return 1;
    return 0;
  endfunction

  // MEMORY AS EVERY AGENT SEES IT
  // The L2 copy with the stores already visible in the L1D on top, which is what a probe
  // would bring back. The reference model installs itself here once it is built.
  virtual class lvl_mem_view;
    pure virtual function bit [7:0] read_byte(bit [`LVL_PA_W-1:0] pa);
    pure virtual function void write_byte(bit [`LVL_PA_W-1:0] pa, bit [7:0] value);
  endclass

  lvl_mem_view mem_view = null;

  // PAGE TABLES
  // Tables live in data memory, so the walker sees the PTEs that stores write. Tests build
  // them directly only in lines that the LSU has not accessed since the last reset.
  bit [`LVL_PPN_W-1:0] pt_next = 44'h100000;

  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  function automatic bit [63:0] pt_read(bit [`LVL_PA_W-1:0] addr);
    /*verilator no_inline_task*/
    bit [63:0] pte;
    for (int b = 0; b < 8; b++)
    pte[8*b+:8] = mem_view != null ? mem_view.read_byte(addr + b) : mem_byte(addr + b);
    return pte;
  endfunction

  function automatic void pt_write(bit [`LVL_PA_W-1:0] addr, bit [63:0] pte);
    for (int b = 0; b < 8; b++)
    if (mem_view != null) mem_view.write_byte(addr + b, pte[8*b+:8]);
    else mem_write_byte(addr + b, pte[8*b+:8]);
  endfunction

  // A new table is cleared, because untouched memory reads as a hash and not as invalid PTEs.
  function automatic bit [`LVL_PPN_W-1:0] pt_new_table();
    for (int entry = 0; entry < 512; entry++) pt_write({pt_next, 12'b0} + 8 * entry, 0);
    pt_next++;
    return pt_next - 1;
  endfunction

  function automatic int pt_levels(bit [`LVL_SATP_MODE_W-1:0] mode);
    return mode == `LVL_SATP_SV48 ? 4 : 3;
  endfunction

  // Map the page of the given level (0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB) at va to pa.
  // flags holds PTE bits [7:0]; V is set here.
  function automatic void pt_map(bit [`LVL_PPN_W-1:0] root, bit [`LVL_SATP_MODE_W-1:0] mode,
                                 bit [63:0] va, bit [`LVL_PA_W-1:0] pa, int level, bit [7:0] flags);
    bit [`LVL_PPN_W-1:0] table_ppn = root;
    bit [`LVL_PA_W-1:0] addr;
    bit [63:0] pte;
    for (int lvl = pt_levels(mode) - 1; lvl > level; lvl--) begin
      addr = {table_ppn, 12'b0} + 8 * va[12+9*lvl+:9];
      pte  = pt_read(addr);
      if (!pte[PTE_V] || pte[PTE_R] || pte[PTE_X]) begin
        pte = 0;
        pte[53:10] = pt_new_table();
        pte[PTE_V] = 1;
        pt_write(addr, pte);
      end
      table_ppn = pte[53:10];
    end
    addr = {table_ppn, 12'b0} + 8 * va[12+9*level+:9];
    pte = 0;
    pte[53:10] = pa[`LVL_PA_W-1:12];
    pte[7:0] = flags | 8'h01;
    pt_write(addr, pte);
  endfunction

  // Make the PTE that maps va invalid.
  function automatic void pt_unmap(bit [`LVL_PPN_W-1:0] root, bit [`LVL_SATP_MODE_W-1:0] mode,
                                   bit [63:0] va);
    bit [`LVL_PPN_W-1:0] table_ppn = root;
    bit [`LVL_PA_W-1:0] addr;
    bit [63:0] pte;
    for (int lvl = pt_levels(mode) - 1; lvl >= 0; lvl--) begin
      addr = {table_ppn, 12'b0} + 8 * va[12+9*lvl+:9];
      pte  = pt_read(addr);
      if (!pte[PTE_V]) return;
      if (pte[PTE_R] || pte[PTE_X] || lvl == 0) begin
        pt_write(addr, 0);
        return;
      end
      table_ppn = pte[53:10];
    end
  endfunction

  // Walk the tables. level is the level of the leaf; fault covers an invalid or reserved PTE,
  // a misaligned superpage and a missing leaf.
  function automatic void pt_walk(bit [`LVL_PPN_W-1:0] root, bit [`LVL_SATP_MODE_W-1:0] mode,
                                  bit [`LVL_VPN_W-1:0] vpn, output bit fault,
                                  output bit [63:0] leaf, output int level);
    /*verilator no_inline_task*/
    bit [`LVL_PPN_W-1:0] table_ppn = root;
    bit [63:0] pte;
    fault = 1;
    leaf  = 0;
    level = 0;
    for (int lvl = pt_levels(mode) - 1; lvl >= 0; lvl--) begin
      pte = pt_read({table_ppn, 12'b0} + 8 * vpn[9*lvl+:9]);
      if (!pte[PTE_V] || (!pte[PTE_R] && pte[PTE_W]) || pte[63:54] != 0) return;
      if (pte[PTE_R] || pte[PTE_X]) begin
        if (lvl > 0 && (pte[10+:27] & ((1 << (9 * lvl)) - 1)) != 0) return;
        fault = 0;
        leaf  = pte;
        level = lvl;
        return;
      end
      table_ppn = pte[53:10];
    end
  endfunction

  // Translate as the specification says. store covers STORE, SC and AMO.
  function automatic void translate(int tid, bit [63:0] va, bit store, output bit exc,
                                    output bit [`LVL_EXC_W-1:0] cause,
                                    output bit [`LVL_PA_W-1:0] pa);
    /*verilator no_inline_task*/
    bit fault;
    bit [63:0] leaf;
    int level;
    bit [`LVL_SATP_MODE_W-1:0] mode = ctx_mode[tid];
    bit [`LVL_PRIV_W-1:0] priv = ctx_priv[tid];
    bit [`LVL_PPN_W-1:0] ppn;
    exc = 0;
    cause = 0;
    pa = va[`LVL_PA_W-1:0];
    if (priv == `LVL_PRIV_M || mode == `LVL_SATP_BARE) begin
      if (va[63:`LVL_PA_W] != 0) begin
        exc   = 1;
        cause = store ? `LVL_EXC_ST_ACCESS : `LVL_EXC_LD_ACCESS;
      end
      return;
    end
    if ((mode == `LVL_SATP_SV39 && va[63:38] != {26{va[38]}}) ||
        (mode == `LVL_SATP_SV48 && va[63:47] != {17{va[47]}})) begin
      exc   = 1;
      cause = store ? `LVL_EXC_ST_PAGE : `LVL_EXC_LD_PAGE;
      return;
    end
    pt_walk(ctx_root[tid], mode, va[47:12], fault, leaf, level);
    if (!fault) begin
      if (store ? !leaf[PTE_W] : !(leaf[PTE_R] || (leaf[PTE_X] && ctx_mxr[tid]))) fault = 1;
      if (priv == `LVL_PRIV_S && leaf[PTE_U] && !ctx_sum[tid]) fault = 1;
      if (priv == `LVL_PRIV_U && !leaf[PTE_U]) fault = 1;
      if (!leaf[PTE_A] || (store && !leaf[PTE_D])) fault = 1;
    end
    if (fault) begin
      exc   = 1;
      cause = store ? `LVL_EXC_ST_PAGE : `LVL_EXC_LD_PAGE;
      return;
    end
    ppn = leaf[53:10];
    case (level)
      0: pa = {ppn, va[11:0]};
      1: pa = {ppn[43:9], va[20:0]};
      2: pa = {ppn[43:18], va[29:0]};
      default: pa = {ppn[43:27], va[38:0]};
    endcase
  endfunction

  // ACCESS LAYOUT
  // A misaligned access is split at the 8-byte boundary; part 1 starts at the boundary.
  function automatic bit is_split(bit [63:0] va, int nbytes);
    return (va[2:0] + nbytes) > 8;
  endfunction

  function automatic bit [63:0] part1_va(bit [63:0] va);
    return {va[63:3] + 61'd1, 3'b0};
  endfunction

  function automatic bit [63:0] sign_extend(bit [63:0] value, int nbytes, bit uns);
    bit [63:0] mask = nbytes == 8 ? '1 : ((64'd1 << (8 * nbytes)) - 1);
    bit sign = value[8*nbytes-1];
    value &= mask;
    if (!uns && sign) value |= ~mask;
    return value;
  endfunction

  function automatic bit [63:0] amo_apply(bit [`LVL_AMO_W-1:0] func, bit [63:0] old,
                                          bit [63:0] operand, int nbytes);
    bit [63:0] a = sign_extend(old, nbytes, 0);
    bit [63:0] b = sign_extend(operand, nbytes, 0);
    bit [63:0] ua = sign_extend(old, nbytes, 1);
    bit [63:0] ub = sign_extend(operand, nbytes, 1);
    case (func)
      `LVL_AMO_SWAP: return operand;
      `LVL_AMO_ADD: return old + operand;
      `LVL_AMO_XOR: return old ^ operand;
      `LVL_AMO_AND: return old & operand;
      `LVL_AMO_OR: return old | operand;
      `LVL_AMO_MIN: return $signed(a) < $signed(b) ? old : operand;
      `LVL_AMO_MAX: return $signed(a) > $signed(b) ? old : operand;
      `LVL_AMO_MINU: return ua < ub ? old : operand;
      `LVL_AMO_MAXU: return ua > ub ? old : operand;
      default: return old;
    endcase
  endfunction

endpackage
