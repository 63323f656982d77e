// Maintenance and tag repair queues of the L1D error handling.
`include "lvl_defs.vh"

module lvl_ras_queue (
    input wire clk,
    input wire rst,

    // MAINTENANCE REQUESTS, REGISTERED REPORTS
    input wire [2*`LVL_BANK_HALVES-1:0] s_lde_request,
    input wire [2*`LVL_SET_W-1:0] s_lde_set,
    input wire [2*`LVL_WAY_W-1:0] s_lde_way,
    input wire [2*`LVL_BANK_W-1:0] s_lde_bank,
    input wire [`LVL_HALVES-1:0] s_dde_request,
    input wire [`LVL_SET_W-1:0] s_dde_set,
    input wire [`LVL_WAY_W-1:0] s_dde_way,
    input wire [`LVL_READER_W-1:0] s_dde_reader,
    input wire [`LVL_BEAT_HALVES-1:0] s_mde_request,
    input wire [`LVL_SET_W-1:0] s_mde_set,
    input wire [`LVL_WAY_W-1:0] s_mde_way,
    input wire s_mde_part,
    input wire [`LVL_READER_W-1:0] s_mde_reader,

    // REPAIR REQUESTS
    input wire [1:0] s_ltr_valid,
    input wire [2*`LVL_SET_W-1:0] s_ltr_set,
    input wire [2*`LVL_WAYS-1:0] s_ltr_ways,
    input wire s_dtr_valid,
    input wire [`LVL_SET_W-1:0] s_dtr_set,
    input wire [`LVL_WAYS-1:0] s_dtr_ways,
    input wire [`LVL_READER_W-1:0] s_dtr_reader,
    input wire s_mtr_valid,
    input wire [`LVL_SET_W-1:0] s_mtr_set,
    input wire [`LVL_WAYS-1:0] s_mtr_ways,
    input wire [`LVL_READER_W-1:0] s_mtr_reader,

    // MAINTENANCE GROUPS
    output wire m_mnt_valid,
    output wire [`LVL_SET_W-1:0] m_mnt_set,
    output wire [`LVL_WAY_W-1:0] m_mnt_way,
    output wire [`LVL_HALF_IDX_W-1:0] m_mnt_half,
    output wire m_mnt_urgent,
    input wire s_mnd_valid,
    input wire [`LVL_MAINT_W-1:0] s_mnd_action,
    input wire [`LVL_SYND_W-1:0] s_mnd_syndrome,
    input wire [`LVL_LINE_W-1:0] s_mnd_line,
    output wire m_mnd_ready,

    // TAG REPAIR READ AND WRITE
    output wire m_rtr_next,
    output wire m_rtr_valid,
    output wire [`LVL_SET_W-1:0] m_rtr_set,
    output wire [`LVL_WAY_W-1:0] m_rtr_way,
    input wire s_rtr_gnt,
    input wire [`LVL_TAG_COPIES*`LVL_TAG_WORD_W-1:0] s_rtr_words,
    input wire [`LVL_MESI_W-1:0] s_rtr_state,
    output wire m_rtw_valid,
    output wire [`LVL_SET_W-1:0] m_rtw_set,
    output wire [`LVL_WAY_W-1:0] m_rtw_way,
    output wire [`LVL_TAG_W-1:0] m_rtw_tag,
    input wire s_rtw_ready,
    input wire s_rtw_dropped,

    // EVICTIONS OF THE QUEUE HEADS
    output wire m_clean_valid,
    output wire [`LVL_SET_W-1:0] m_clean_set,
    output wire [`LVL_WAY_W-1:0] m_clean_way,
    output wire [`LVL_LINE_W-1:0] m_clean_line,
    input wire s_clean_done,
    output wire m_lost_valid,
    output wire [`LVL_SET_W-1:0] m_lost_set,
    output wire [`LVL_WAY_W-1:0] m_lost_way,
    output wire [`LVL_LINE_W-1:0] m_lost_line,
    input wire s_lost_done,

    // ERROR OF A QUEUE HEAD, FOR THE HISTORY AND THE EVENTS
    output wire m_err_valid,
    output wire [`LVL_KIND_W-1:0] m_err_kind,
    output wire [`LVL_READER_W-1:0] m_err_reader,
    output wire [`LVL_SET_W-1:0] m_err_set,
    output wire [`LVL_WAY_W-1:0] m_err_way,
    output wire [`LVL_HALF_IDX_W-1:0] m_err_half,
    output wire [`LVL_SYND_W-1:0] m_err_syndrome,
    output wire [`LVL_TAG_COPIES-1:0] m_err_copies,
    output wire [`LVL_LINE_W-1:0] m_err_line,
    output wire m_err_evicted,  // the line has already left the way
    output wire m_err_clean,  // the clean recovery's own eviction follows

    // VICTIM CHOICE
    output wire [`LVL_REPAIR_ENTRIES-1:0] m_keep_valid,
    output wire [`LVL_REPAIR_ENTRIES*`LVL_SET_W-1:0] m_keep_set,
    output wire [`LVL_REPAIR_ENTRIES*`LVL_WAY_W-1:0] m_keep_way,

    // END EVENTS
    output wire [`LVL_END_W-1:0] m_ras_end
);

  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam WAYS = `LVL_WAYS;
  localparam HALF_W = `LVL_HALF_IDX_W;
  localparam READER_W = `LVL_READER_W;
  localparam WORD_W = `LVL_TAG_WORD_W;
  localparam TAG_W = `LVL_TAG_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam SYND_W = `LVL_SYND_W;
  localparam MQ_N = `LVL_MAINT_ENTRIES;
  localparam RQ_N = `LVL_REPAIR_ENTRIES;
  localparam LOAD_REQ = 2 * `LVL_BANK_HALVES;
  localparam DRAIN_REQ = `LVL_HALVES;
  localparam BEAT_REQ = `LVL_BEAT_HALVES;
  localparam MREQ_N = LOAD_REQ + DRAIN_REQ + BEAT_REQ;
  localparam RSRC_N = 5;
  localparam URGENT_W = 7;
  localparam [URGENT_W-1:0] URGENT_AFTER = `LVL_MAINT_URGENT;

  // head of the maintenance queue
  localparam [1:0] M_RUN = 2'd0;  // offered to the drain pipe
  localparam [1:0] M_REPORT = 2'd1;  // recovery decided, error offered
  localparam [1:0] M_EVICT = 2'd2;  // clean recovery waits for its eviction
  localparam [1:0] M_READY = 2'd3;  // group end taken

  // head of the repair queue
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_NEXT = 3'd1;  // issue hold-off
  localparam [2:0] R_READ = 3'd2;  // three-copy read
  localparam [2:0] R_DECIDE = 3'd3;  // words arrive
  localparam [2:0] R_WRITE = 3'd4;  // repaired tag written by the fill pipe
  localparam [2:0] R_LOST = 3'd5;  // line dropped by the miss unit
  localparam [2:0] R_REPORT = 3'd6;  // error offered

  integer i;

  // MAINTENANCE REQUEST
  // Candidates in the order of the queue: load pipe 0, load pipe 1, the
  // drain and the probe, lowest half first.
  wire [MREQ_N-1:0] mreq_cand = {s_mde_request, s_dde_request, s_lde_request};
  reg mreq_any;
  reg [SET_W-1:0] mreq_set;
  reg [WAY_W-1:0] mreq_way;
  reg [HALF_W-1:0] mreq_half;
  reg [READER_W-1:0] mreq_reader;

  always @(*) begin
    mreq_any = |mreq_cand;
    mreq_set = {SET_W{1'b0}};
    mreq_way = {WAY_W{1'b0}};
    mreq_half = {HALF_W{1'b0}};
    mreq_reader = {READER_W{1'b0}};
    for (i = BEAT_REQ - 1; i >= 0; i = i - 1) begin
      if (s_mde_request[i]) begin
        mreq_set = s_mde_set;
        mreq_way = s_mde_way;
        mreq_half = {s_mde_part, i[2:0]};
        mreq_reader = s_mde_reader;
      end
    end
    for (i = DRAIN_REQ - 1; i >= 0; i = i - 1) begin
      if (s_dde_request[i]) begin
        mreq_set = s_dde_set;
        mreq_way = s_dde_way;
        mreq_half = i[HALF_W-1:0];
        mreq_reader = s_dde_reader;
      end
    end
    for (i = LOAD_REQ - 1; i >= 0; i = i - 1) begin
      if (s_lde_request[i]) begin
        mreq_set = s_lde_set[(i/2)*SET_W+:SET_W];
        mreq_way = s_lde_way[(i/2)*WAY_W+:WAY_W];
        mreq_half = {s_lde_bank[(i/2)*`LVL_BANK_W+:`LVL_BANK_W], i[0]};
        mreq_reader = (i < 2) ? `LVL_READER_LOAD0 : `LVL_READER_LOAD1;
      end
    end
  end

  // MAINTENANCE QUEUE
  reg [MQ_N-1:0] mq_valid_reg;
  reg [MQ_N*SET_W-1:0] mq_set_reg;
  reg [MQ_N*WAY_W-1:0] mq_way_reg;
  reg [MQ_N*HALF_W-1:0] mq_half_reg;
  reg [MQ_N*READER_W-1:0] mq_reader_reg;
  reg [1:0] mphase_reg;
  reg [`LVL_MAINT_W-1:0] mnd_action_reg;
  reg [SYND_W-1:0] mnd_syndrome_reg;
  reg [LINE_W-1:0] mnd_line_reg;
  reg [URGENT_W-1:0] urgent_count_reg;

  reg mq_dup;
  reg mq_push;
  wire mq_pop = s_mnd_valid && mphase_reg == M_READY;
  wire mq_full = &mq_valid_reg;

  // A request is compared with every entry, also the head that is running,
  // and the queue counts as full until the cycle after a pop.
  always @(*) begin
    mq_dup = 1'b0;
    for (i = 0; i < MQ_N; i = i + 1) begin
      if (mq_valid_reg[i] && mq_set_reg[i*SET_W+:SET_W] == mreq_set &&
          mq_way_reg[i*WAY_W+:WAY_W] == mreq_way && mq_half_reg[i*HALF_W+:HALF_W] == mreq_half)
        mq_dup = 1'b1;
    end
    mq_push = mreq_any && !mq_full && !mq_dup;
  end

  reg [MQ_N-1:0] mq_valid_next;
  reg [MQ_N*SET_W-1:0] mq_set_next;
  reg [MQ_N*WAY_W-1:0] mq_way_next;
  reg [MQ_N*HALF_W-1:0] mq_half_next;
  reg [MQ_N*READER_W-1:0] mq_reader_next;

  always @(*) begin
    mq_valid_next = mq_valid_reg;
    mq_set_next = mq_set_reg;
    mq_way_next = mq_way_reg;
    mq_half_next = mq_half_reg;
    mq_reader_next = mq_reader_reg;
    if (mq_pop) begin
      mq_valid_next = mq_valid_reg >> 1;
      mq_set_next = mq_set_reg >> SET_W;
      mq_way_next = mq_way_reg >> WAY_W;
      mq_half_next = mq_half_reg >> HALF_W;
      mq_reader_next = mq_reader_reg >> READER_W;
    end
    for (i = MQ_N - 1; i >= 0; i = i - 1) begin
      if (mq_push && !mq_valid_next[i] && (i == 0 || mq_valid_next[(i>0)?i-1 : 0])) begin
        mq_valid_next[i] = 1'b1;
        mq_set_next[i*SET_W+:SET_W] = mreq_set;
        mq_way_next[i*WAY_W+:WAY_W] = mreq_way;
        mq_half_next[i*HALF_W+:HALF_W] = mreq_half;
        mq_reader_next[i*READER_W+:READER_W] = mreq_reader;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mq_valid_reg <= {MQ_N{1'b0}};
    end else begin
      mq_valid_reg <= mq_valid_next;
    end
    mq_set_reg <= mq_set_next;
    mq_way_reg <= mq_way_next;
    mq_half_reg <= mq_half_next;
    mq_reader_reg <= mq_reader_next;
  end

  // URGENCY
  always @(posedge clk) begin
    if (rst || mq_pop) begin
      urgent_count_reg <= {URGENT_W{1'b0}};
    end else if (mq_valid_reg[0] && urgent_count_reg != URGENT_AFTER) begin
      urgent_count_reg <= urgent_count_reg + 1'b1;
    end
  end

  assign m_mnt_valid = mq_valid_reg[0];
  assign m_mnt_set = mq_set_reg[SET_W-1:0];
  assign m_mnt_way = mq_way_reg[WAY_W-1:0];
  assign m_mnt_half = mq_half_reg[HALF_W-1:0];
  assign m_mnt_urgent = mq_valid_reg[0] && urgent_count_reg == URGENT_AFTER;

  // GROUP END
  // The decision is registered first. A recovery is then offered to the
  // history, and a clean recovery holds the group until its line has left.
  wire maint_recovery = s_mnd_action == `LVL_MAINT_CLEAN || s_mnd_action == `LVL_MAINT_DIRTY;
  wire maint_clean = mnd_action_reg == `LVL_MAINT_CLEAN;
  wire maint_report = mphase_reg == M_REPORT;
  wire repair_report;
  wire maint_taken = maint_report && !repair_report;

  always @(posedge clk) begin
    if (rst) begin
      mphase_reg <= M_RUN;
    end else begin
      case (mphase_reg)
        M_RUN: if (s_mnd_valid) mphase_reg <= maint_recovery ? M_REPORT : M_READY;
        M_REPORT: if (maint_taken) mphase_reg <= maint_clean ? M_EVICT : M_READY;
        M_EVICT: if (s_clean_done) mphase_reg <= M_READY;
        default: if (mq_pop) mphase_reg <= M_RUN;
      endcase
    end
  end

  always @(posedge clk) begin
    if (mphase_reg == M_RUN && s_mnd_valid) begin
      mnd_action_reg <= s_mnd_action;
      mnd_syndrome_reg <= s_mnd_syndrome;
      mnd_line_reg <= s_mnd_line;
    end
  end

  assign m_mnd_ready   = mphase_reg == M_READY;
  assign m_clean_valid = mphase_reg == M_EVICT;
  assign m_clean_set   = m_mnt_set;
  assign m_clean_way   = m_mnt_way;
  assign m_clean_line  = mnd_line_reg;

  // REPAIR REQUEST
  // Sources in the order of the queue: load pipe 0, load pipe 1, the probe
  // pipe, the drain pipe and the miss pipe, lowest way first.
  wire mtr_probe = s_mtr_reader == `LVL_READER_PROBE;
  wire [RSRC_N-1:0] rsrc_valid = {
    s_mtr_valid && !mtr_probe, s_dtr_valid, s_mtr_valid && mtr_probe, s_ltr_valid[1], s_ltr_valid[0]
  };
  wire [RSRC_N*SET_W-1:0] rsrc_set = {s_mtr_set, s_dtr_set, s_mtr_set, s_ltr_set};
  wire [RSRC_N*WAYS-1:0] rsrc_ways = {s_mtr_ways, s_dtr_ways, s_mtr_ways, s_ltr_ways};
  wire [RSRC_N*READER_W-1:0] rsrc_reader = {
    s_mtr_reader, s_dtr_reader, s_mtr_reader, `LVL_READER_LOAD1, `LVL_READER_LOAD0
  };

  reg rreq_any;
  reg [SET_W-1:0] rreq_set;
  reg [WAYS-1:0] rreq_ways;
  reg [WAY_W-1:0] rreq_way;
  reg [READER_W-1:0] rreq_reader;

  always @(*) begin
    rreq_any = 1'b0;
    rreq_set = {SET_W{1'b0}};
    rreq_ways = {WAYS{1'b0}};
    rreq_reader = {READER_W{1'b0}};
    for (i = RSRC_N - 1; i >= 0; i = i - 1) begin
      if (rsrc_valid[i] && |rsrc_ways[i*WAYS+:WAYS]) begin
        rreq_any = 1'b1;
        rreq_set = rsrc_set[i*SET_W+:SET_W];
        rreq_ways = rsrc_ways[i*WAYS+:WAYS];
        rreq_reader = rsrc_reader[i*READER_W+:READER_W];
      end
    end
    rreq_way = {WAY_W{1'b0}};
    for (i = WAYS - 1; i >= 0; i = i - 1) begin
      if (rreq_ways[i]) rreq_way = i[WAY_W-1:0];
    end
  end

  // REPAIR QUEUE
  reg [RQ_N-1:0] rq_valid_reg;
  reg [RQ_N*SET_W-1:0] rq_set_reg;
  reg [RQ_N*WAY_W-1:0] rq_way_reg;
  reg [RQ_N*READER_W-1:0] rq_reader_reg;
  reg [2:0] rphase_reg;
  reg [TAG_W-1:0] rep_tag_reg;
  reg [`LVL_TAG_COPIES-1:0] rep_copies_reg;
  reg rep_dirty_reg;
  reg rep_lost_reg;

  reg rq_dup;
  reg rq_push;
  reg rq_pop;
  wire rq_full = &rq_valid_reg;

  always @(*) begin
    rq_dup = 1'b0;
    for (i = 0; i < RQ_N; i = i + 1) begin
      if (rq_valid_reg[i] && rq_set_reg[i*SET_W+:SET_W] == rreq_set && rq_way_reg[i*WAY_W+:WAY_W] == rreq_way)
        rq_dup = 1'b1;
    end
    rq_push = rreq_any && !rq_full && !rq_dup;
  end

  reg [RQ_N-1:0] rq_valid_next;
  reg [RQ_N*SET_W-1:0] rq_set_next;
  reg [RQ_N*WAY_W-1:0] rq_way_next;
  reg [RQ_N*READER_W-1:0] rq_reader_next;

  always @(*) begin
    rq_valid_next = rq_valid_reg;
    rq_set_next = rq_set_reg;
    rq_way_next = rq_way_reg;
    rq_reader_next = rq_reader_reg;
    if (rq_pop) begin
      rq_valid_next = rq_valid_reg >> 1;
      rq_set_next = rq_set_reg >> SET_W;
      rq_way_next = rq_way_reg >> WAY_W;
      rq_reader_next = rq_reader_reg >> READER_W;
    end
    for (i = RQ_N - 1; i >= 0; i = i - 1) begin
      if (rq_push && !rq_valid_next[i] && (i == 0 || rq_valid_next[(i>0)?i-1 : 0])) begin
        rq_valid_next[i] = 1'b1;
        rq_set_next[i*SET_W+:SET_W] = rreq_set;
        rq_way_next[i*WAY_W+:WAY_W] = rreq_way;
        rq_reader_next[i*READER_W+:READER_W] = rreq_reader;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rq_valid_reg <= {RQ_N{1'b0}};
    end else begin
      rq_valid_reg <= rq_valid_next;
    end
    rq_set_reg <= rq_set_next;
    rq_way_reg <= rq_way_next;
    rq_reader_reg <= rq_reader_next;
  end

  assign m_keep_valid = rq_valid_reg;
  assign m_keep_set   = rq_set_reg;
  assign m_keep_way   = rq_way_reg;

  // THREE-COPY CHOICE
  // The majority is preferred when its parity is good, so a double flip in
  // one copy is outvoted. Otherwise the first good copy is taken.
  wire [WORD_W-1:0] word0 = s_rtr_words[0*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word1 = s_rtr_words[1*WORD_W+:WORD_W];
  wire [WORD_W-1:0] word2 = s_rtr_words[2*WORD_W+:WORD_W];
  wire [WORD_W-1:0] majority = (word0 & word1) | (word0 & word2) | (word1 & word2);
  wire [`LVL_TAG_COPIES-1:0] copy_bad = {^word2, ^word1, ^word0};
  wire majority_bad = ^majority;
  wire read_lost = majority_bad && &copy_bad;
  wire read_idle = s_rtr_state == `LVL_MESI_I || copy_bad == {`LVL_TAG_COPIES{1'b0}};
  reg [TAG_W-1:0] read_tag;

  always @(*) begin
    if (!majority_bad) read_tag = majority[TAG_W-1:0];
    else if (!copy_bad[`LVL_COPY_LOAD0]) read_tag = word0[TAG_W-1:0];
    else if (!copy_bad[`LVL_COPY_LOAD1]) read_tag = word1[TAG_W-1:0];
    else read_tag = word2[TAG_W-1:0];
  end

  // REPAIR SEQUENCE
  assign repair_report = rphase_reg == R_REPORT;

  always @(*) begin
    case (rphase_reg)
      R_DECIDE: rq_pop = read_idle;
      R_WRITE:  rq_pop = s_rtw_ready && s_rtw_dropped;
      R_REPORT: rq_pop = 1'b1;
      default:  rq_pop = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      rphase_reg <= R_IDLE;
    end else begin
      case (rphase_reg)
        R_IDLE:   if (rq_valid_reg[0]) rphase_reg <= R_NEXT;
        R_NEXT:   rphase_reg <= R_READ;
        R_READ:   rphase_reg <= s_rtr_gnt ? R_DECIDE : R_NEXT;
        R_DECIDE: rphase_reg <= read_idle ? R_IDLE : (read_lost ? R_LOST : R_WRITE);
        R_WRITE:  if (s_rtw_ready) rphase_reg <= s_rtw_dropped ? R_IDLE : R_REPORT;
        R_LOST:   if (s_lost_done) rphase_reg <= R_REPORT;
        default:  rphase_reg <= R_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rphase_reg == R_DECIDE) begin
      rep_tag_reg <= read_lost ? majority[TAG_W-1:0] : read_tag;
      rep_copies_reg <= copy_bad;
      rep_dirty_reg <= s_rtr_state == `LVL_MESI_M;
      rep_lost_reg <= read_lost;
    end
  end

  wire [ SET_W-1:0] rq_head_set = rq_set_reg[SET_W-1:0];
  wire [ WAY_W-1:0] rq_head_way = rq_way_reg[WAY_W-1:0];
  wire [LINE_W-1:0] rep_line = {rep_tag_reg, rq_head_set};

  assign m_rtr_next = rphase_reg == R_NEXT;
  assign m_rtr_valid = rphase_reg == R_READ;
  assign m_rtr_set = rq_head_set;
  assign m_rtr_way = rq_head_way;
  assign m_rtw_valid = rphase_reg == R_WRITE;
  assign m_rtw_set = rq_head_set;
  assign m_rtw_way = rq_head_way;
  assign m_rtw_tag = rep_tag_reg;
  assign m_lost_valid = rphase_reg == R_LOST;
  assign m_lost_set = rq_head_set;
  assign m_lost_way = rq_head_way;
  assign m_lost_line = rep_line;

  // ERROR OFFER
  // One error a cycle goes to the history, the repair ahead of the group.
  reg [`LVL_KIND_W-1:0] err_kind;

  always @(*) begin
    if (repair_report) begin
      if (!rep_lost_reg) err_kind = `LVL_KIND_TAG_REPAIRED;
      else if (rep_dirty_reg) err_kind = `LVL_KIND_FATAL;
      else err_kind = `LVL_KIND_REFETCHED;
    end else begin
      err_kind = maint_clean ? `LVL_KIND_REFETCHED : `LVL_KIND_POISONED;
    end
  end

  assign m_err_valid = repair_report || maint_report;
  assign m_err_kind = err_kind;
  assign m_err_reader = repair_report ? rq_reader_reg[READER_W-1:0] : mq_reader_reg[READER_W-1:0];
  assign m_err_set = repair_report ? rq_head_set : m_mnt_set;
  assign m_err_way = repair_report ? rq_head_way : m_mnt_way;
  assign m_err_half = repair_report ? {HALF_W{1'b0}} : m_mnt_half;
  assign m_err_syndrome = repair_report ? {SYND_W{1'b0}} : mnd_syndrome_reg;
  assign m_err_copies = repair_report ? rep_copies_reg : {`LVL_TAG_COPIES{1'b0}};
  assign m_err_line = repair_report ? rep_line : mnd_line_reg;
  assign m_err_evicted = repair_report && rep_lost_reg;
  assign m_err_clean = !repair_report && maint_clean;

  // END EVENTS
  reg [`LVL_END_W-1:0] end_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_reg <= {`LVL_END_W{1'b0}};
    end else begin
      end_reg[`LVL_END_MAINT]  <= mq_pop;
      end_reg[`LVL_END_REPAIR] <= rq_pop;
    end
  end

  assign m_ras_end = end_reg;

endmodule
