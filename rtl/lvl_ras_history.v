// Error history, way retirement and the disable flops of the L1D ways.
`include "lvl_defs.vh"

module lvl_ras_history (
    input wire clk,
    input wire rst,

    // ERROR OF A QUEUE HEAD
    input wire s_qerr_valid,
    input wire [`LVL_SET_W-1:0] s_qerr_set,
    input wire [`LVL_WAY_W-1:0] s_qerr_way,
    input wire [`LVL_LINE_W-1:0] s_qerr_line,
    input wire s_qerr_evicted,
    input wire s_qerr_clean,
    output reg m_qerr_retire,
    output reg m_qerr_fatal,

    // POISON WRITE OF THE DRAIN
    input wire s_derr_valid,
    input wire [`LVL_SET_W-1:0] s_derr_set,
    input wire [`LVL_WAY_W-1:0] s_derr_way,
    input wire [`LVL_LINE_W-1:0] s_derr_line,
    output reg m_derr_retire,
    output reg m_derr_fatal,

    // EVICTIONS OF THE QUEUE HEADS
    input wire s_clean_valid,
    input wire [`LVL_SET_W-1:0] s_clean_set,
    input wire [`LVL_WAY_W-1:0] s_clean_way,
    input wire [`LVL_LINE_W-1:0] s_clean_line,
    output wire m_clean_done,
    input wire s_lost_valid,
    input wire [`LVL_SET_W-1:0] s_lost_set,
    input wire [`LVL_WAY_W-1:0] s_lost_way,
    input wire [`LVL_LINE_W-1:0] s_lost_line,
    output wire m_lost_done,

    // LINE EVICTION
    output wire m_evq_valid,
    output wire m_evq_drop,
    output reg [`LVL_SET_W-1:0] m_evq_set,
    output reg [`LVL_WAY_W-1:0] m_evq_way,
    output reg [`LVL_LINE_W-1:0] m_evq_line,
    input wire s_evq_ready,

    // VICTIM CHOICE
    output wire m_keep_valid,
    output wire [`LVL_SET_W-1:0] m_keep_set,
    output wire [`LVL_WAY_W-1:0] m_keep_way,
    output wire [`LVL_WAY_SLOTS-1:0] m_way_disable
);

  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam WAYS = `LVL_WAYS;
  localparam LINE_W = `LVL_LINE_W;
  localparam PAIR_W = SET_W + WAY_W;
  localparam HIST_N = `LVL_HISTORY_ENTRIES;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] RETIRE_MAX = `LVL_RETIRE_MAX;

  // owner of the eviction port
  localparam [1:0] EV_NONE = 2'd0;
  localparam [1:0] EV_LOST = 2'd1;
  localparam [1:0] EV_CLEAN = 2'd2;
  localparam [1:0] EV_RETIRE = 2'd3;

  integer i;

  reg [HIST_N-1:0] hist_valid_reg;
  reg [HIST_N*PAIR_W-1:0] hist_pair_reg;
  reg [`LVL_WAY_SLOTS-1:0] disable_reg;
  reg retire_valid_reg;
  reg retire_clean_reg;  // the clean recovery's eviction takes the line out
  reg [SET_W-1:0] retire_set_reg;
  reg [WAY_W-1:0] retire_way_reg;
  reg [LINE_W-1:0] retire_line_reg;
  reg [1:0] owner_reg;

  // RETIRED WAYS PER SET
  wire [WAYS-1:0] qerr_disabled = disable_reg[s_qerr_set*WAYS+:WAYS];
  wire [WAYS-1:0] derr_disabled = disable_reg[s_derr_set*WAYS+:WAYS];
  reg [COUNT_W-1:0] qerr_retired;
  reg [COUNT_W-1:0] derr_retired;

  always @(*) begin
    qerr_retired = {COUNT_W{1'b0}};
    derr_retired = {COUNT_W{1'b0}};
    for (i = 0; i < WAYS; i = i + 1) begin
      qerr_retired = qerr_retired + {{(COUNT_W - 1) {1'b0}}, qerr_disabled[i]};
      derr_retired = derr_retired + {{(COUNT_W - 1) {1'b0}}, derr_disabled[i]};
    end
  end

  // HISTORY UPDATE
  // The error of a queue head is applied first and the drain's poison write
  // second, each against the history the one before it left.
  wire [PAIR_W-1:0] qerr_pair = {s_qerr_set, s_qerr_way};
  wire [PAIR_W-1:0] derr_pair = {s_derr_set, s_derr_way};
  reg [HIST_N-1:0] qerr_hit;
  reg [HIST_N-1:0] derr_hit;
  reg [HIST_N-1:0] mid_valid;
  reg [HIST_N*PAIR_W-1:0] mid_pair;
  reg [HIST_N-1:0] hist_valid_next;
  reg [HIST_N*PAIR_W-1:0] hist_pair_next;
  reg [HIST_N:0] removed;

  always @(*) begin
    for (i = 0; i < HIST_N; i = i + 1) begin
      qerr_hit[i] = hist_valid_reg[i] && hist_pair_reg[i*PAIR_W+:PAIR_W] == qerr_pair;
    end
    m_qerr_retire = s_qerr_valid && |qerr_hit && !retire_valid_reg && qerr_retired < RETIRE_MAX;
    m_qerr_fatal = s_qerr_valid && |qerr_hit && !retire_valid_reg && qerr_retired >= RETIRE_MAX;

    mid_valid = hist_valid_reg;
    mid_pair = hist_pair_reg;
    removed = {(HIST_N + 1) {1'b0}};
    if (s_qerr_valid && !(|qerr_hit)) begin
      mid_valid = {hist_valid_reg[HIST_N-2:0], 1'b1};
      mid_pair  = {hist_pair_reg[(HIST_N-1)*PAIR_W-1:0], qerr_pair};
    end else if (m_qerr_retire) begin
      for (i = 0; i < HIST_N; i = i + 1) begin
        removed[i+1] = removed[i] | qerr_hit[i];
        if (removed[i+1]) begin
          mid_valid[i] = (i < HIST_N - 1) ? hist_valid_reg[(i<HIST_N-1)?i+1 : i] : 1'b0;
          mid_pair[i*PAIR_W+:PAIR_W] = hist_pair_reg[((i<HIST_N-1)?i+1 : i)*PAIR_W+:PAIR_W];
        end
      end
    end

    for (i = 0; i < HIST_N; i = i + 1) begin
      derr_hit[i] = mid_valid[i] && mid_pair[i*PAIR_W+:PAIR_W] == derr_pair;
    end
    m_derr_retire = s_derr_valid && |derr_hit && !retire_valid_reg && !m_qerr_retire &&
        derr_retired < RETIRE_MAX;
    m_derr_fatal = s_derr_valid && |derr_hit && !retire_valid_reg && !m_qerr_retire &&
        derr_retired >= RETIRE_MAX;

    hist_valid_next = mid_valid;
    hist_pair_next = mid_pair;
    removed = {(HIST_N + 1) {1'b0}};
    if (s_derr_valid && !(|derr_hit)) begin
      hist_valid_next = {mid_valid[HIST_N-2:0], 1'b1};
      hist_pair_next  = {mid_pair[(HIST_N-1)*PAIR_W-1:0], derr_pair};
    end else if (m_derr_retire) begin
      for (i = 0; i < HIST_N; i = i + 1) begin
        removed[i+1] = removed[i] | derr_hit[i];
        if (removed[i+1]) begin
          hist_valid_next[i] = (i < HIST_N - 1) ? mid_valid[(i<HIST_N-1)?i+1 : i] : 1'b0;
          hist_pair_next[i*PAIR_W+:PAIR_W] = mid_pair[((i<HIST_N-1)?i+1 : i)*PAIR_W+:PAIR_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hist_valid_reg <= {HIST_N{1'b0}};
    end else begin
      hist_valid_reg <= hist_valid_next;
    end
    hist_pair_reg <= hist_pair_next;
  end

  // EVICTION PORT
  // Lost tags go first, then the clean recovery, whose group holds its line
  // lock until the eviction is done, then the retirement.
  wire retire_evict = retire_valid_reg && !retire_clean_reg;
  wire evq_done = owner_reg != EV_NONE && s_evq_ready;

  always @(posedge clk) begin
    if (rst) begin
      owner_reg <= EV_NONE;
    end else if (owner_reg == EV_NONE) begin
      if (s_lost_valid) owner_reg <= EV_LOST;
      else if (s_clean_valid) owner_reg <= EV_CLEAN;
      else if (retire_evict) owner_reg <= EV_RETIRE;
    end else if (s_evq_ready) begin
      owner_reg <= EV_NONE;
    end
  end

  always @(*) begin
    case (owner_reg)
      EV_LOST: begin
        m_evq_set  = s_lost_set;
        m_evq_way  = s_lost_way;
        m_evq_line = s_lost_line;
      end
      EV_CLEAN: begin
        m_evq_set  = s_clean_set;
        m_evq_way  = s_clean_way;
        m_evq_line = s_clean_line;
      end
      default: begin
        m_evq_set  = retire_set_reg;
        m_evq_way  = retire_way_reg;
        m_evq_line = retire_line_reg;
      end
    endcase
  end

  assign m_evq_valid  = owner_reg != EV_NONE;
  assign m_evq_drop   = owner_reg == EV_LOST;
  assign m_lost_done  = evq_done && owner_reg == EV_LOST;
  assign m_clean_done = evq_done && owner_reg == EV_CLEAN;
  wire retire_done = retire_valid_reg &&
      (retire_clean_reg ? m_clean_done : evq_done && owner_reg == EV_RETIRE);

  // RETIREMENT
  // A way whose line has already left (lost tag) is disabled at once. The
  // others stay kept from victim choice until their eviction is done.
  reg disable_now;
  reg [SET_W-1:0] disable_set;
  reg [WAY_W-1:0] disable_way;

  always @(*) begin
    disable_now = 1'b0;
    disable_set = retire_set_reg;
    disable_way = retire_way_reg;
    if (retire_done) begin
      disable_now = 1'b1;
    end else if (m_qerr_retire && s_qerr_evicted) begin
      disable_now = 1'b1;
      disable_set = s_qerr_set;
      disable_way = s_qerr_way;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      retire_valid_reg <= 1'b0;
      disable_reg <= {`LVL_WAY_SLOTS{1'b0}};
    end else begin
      retire_valid_reg <= !retire_done &&
          (retire_valid_reg || (m_qerr_retire && !s_qerr_evicted) || m_derr_retire);
      if (disable_now) disable_reg[{disable_set, disable_way}] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (m_qerr_retire) begin
      retire_clean_reg <= s_qerr_clean;
      retire_set_reg   <= s_qerr_set;
      retire_way_reg   <= s_qerr_way;
      retire_line_reg  <= s_qerr_line;
    end else if (m_derr_retire) begin
      retire_clean_reg <= 1'b0;
      retire_set_reg   <= s_derr_set;
      retire_way_reg   <= s_derr_way;
      retire_line_reg  <= s_derr_line;
    end
  end

  assign m_keep_valid = retire_valid_reg;
  assign m_keep_set = retire_set_reg;
  assign m_keep_way = retire_way_reg;
  assign m_way_disable = disable_reg;

endmodule
