// Selection and counts of the L1D error events of one cycle.
`include "lvl_defs.vh"

module lvl_ras_event (
    input wire clk,
    input wire rst,

    // LOAD PASSES
    input wire [2*`LVL_BANK_HALVES-1:0] s_lde_valid,
    input wire [2*`LVL_BANK_HALVES-1:0] s_lde_uncorrectable,
    input wire [2*`LVL_BANK_HALVES*`LVL_SYND_W-1:0] s_lde_syndrome,
    input wire [2*`LVL_SET_W-1:0] s_lde_set,
    input wire [2*`LVL_WAY_W-1:0] s_lde_way,
    input wire [2*`LVL_BANK_W-1:0] s_lde_bank,

    // DRAIN PASSES
    input wire [`LVL_HALVES-1:0] s_dde_valid,
    input wire [`LVL_HALVES-1:0] s_dde_uncorrectable,
    input wire [`LVL_HALVES-1:0] s_dde_poison,
    input wire [`LVL_HALVES*`LVL_SYND_W-1:0] s_dde_syndrome,
    input wire [`LVL_SET_W-1:0] s_dde_set,
    input wire [`LVL_WAY_W-1:0] s_dde_way,
    input wire [`LVL_READER_W-1:0] s_dde_reader,
    input wire s_dde_retire,
    input wire s_dde_fatal,

    // VICTIM AND PROBE READS
    input wire [`LVL_BEAT_HALVES-1:0] s_mde_valid,
    input wire [`LVL_BEAT_HALVES-1:0] s_mde_uncorrectable,
    input wire [`LVL_BEAT_HALVES*`LVL_SYND_W-1:0] s_mde_syndrome,
    input wire [`LVL_SET_W-1:0] s_mde_set,
    input wire [`LVL_WAY_W-1:0] s_mde_way,
    input wire s_mde_part,
    input wire [`LVL_READER_W-1:0] s_mde_reader,

    // ERROR OF A QUEUE HEAD
    input wire s_qerr_valid,
    input wire [`LVL_KIND_W-1:0] s_qerr_kind,
    input wire [`LVL_READER_W-1:0] s_qerr_reader,
    input wire [`LVL_SET_W-1:0] s_qerr_set,
    input wire [`LVL_WAY_W-1:0] s_qerr_way,
    input wire [`LVL_HALF_IDX_W-1:0] s_qerr_half,
    input wire [`LVL_SYND_W-1:0] s_qerr_syndrome,
    input wire [`LVL_TAG_COPIES-1:0] s_qerr_copies,
    input wire s_qerr_retire,
    input wire s_qerr_fatal,

    // EVENTS TO THE REGISTERS
    output reg m_rev_valid,
    output reg [`LVL_KIND_W-1:0] m_rev_kind,
    output reg [`LVL_READER_W-1:0] m_rev_reader,
    output reg [`LVL_SET_W-1:0] m_rev_set,
    output reg [`LVL_WAY_W-1:0] m_rev_way,
    output reg [`LVL_HALF_IDX_W-1:0] m_rev_half,
    output reg [`LVL_SYND_W-1:0] m_rev_syndrome,
    output reg [`LVL_TAG_COPIES-1:0] m_rev_copies,
    output reg [`LVL_KINDS-1:0] m_rev_kinds,
    output reg m_rev_overflow,
    output reg [`LVL_EVENTS_W-1:0] m_rev_ce_count,
    output reg [`LVL_EVENTS_W-1:0] m_rev_ue_count
);

  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam HALF_W = `LVL_HALF_IDX_W;
  localparam READER_W = `LVL_READER_W;
  localparam KIND_W = `LVL_KIND_W;
  localparam SYND_W = `LVL_SYND_W;
  localparam COPIES_W = `LVL_TAG_COPIES;
  localparam EVENTS_W = `LVL_EVENTS_W;
  localparam LOAD_N = 2 * `LVL_BANK_HALVES;
  localparam DRAIN_N = `LVL_HALVES;
  localparam BEAT_N = `LVL_BEAT_HALVES;
  localparam RANK_W = 3;
  localparam KEY_W = RANK_W + READER_W + HALF_W;
  localparam GROUPS = 4;

  integer i;

  // Place of a kind in the recording order, FATAL first.
  function [RANK_W-1:0] rank;
    input [KIND_W-1:0] kind;
    begin
      case (kind)
        `LVL_KIND_FATAL: rank = 3'd0;
        `LVL_KIND_WAY_RETIRED: rank = 3'd1;
        `LVL_KIND_POISONED: rank = 3'd2;
        `LVL_KIND_REFETCHED: rank = 3'd3;
        `LVL_KIND_TAG_REPAIRED: rank = 3'd4;
        default: rank = 3'd5;
      endcase
    end
  endfunction

  // One-hot kind, so no kind value indexes past the pending bits.
  function [`LVL_KINDS-1:0] kind_bit;
    input [KIND_W-1:0] kind;
    integer k;
    begin
      kind_bit = {`LVL_KINDS{1'b0}};
      for (k = 0; k < `LVL_KINDS; k = k + 1) kind_bit[k] = kind == k[KIND_W-1:0];
    end
  endfunction

  function [EVENTS_W-1:0] ones;
    input [DRAIN_N-1:0] bits;
    integer b;
    begin
      ones = {EVENTS_W{1'b0}};
      for (b = 0; b < DRAIN_N; b = b + 1) ones = ones + {{(EVENTS_W - 1) {1'b0}}, bits[b]};
    end
  endfunction

  // EVENTS OF THE CYCLE
  // The drain pass is one error for the history. When it retires the way or
  // is fatal, its lowest poisoned half carries that kind.
  wire [LOAD_N-1:0] load_corrected = s_lde_valid & ~s_lde_uncorrectable;
  wire [DRAIN_N-1:0] drain_corrected = s_dde_valid & ~s_dde_uncorrectable;
  wire [DRAIN_N-1:0] drain_poisoned = s_dde_valid & s_dde_poison;
  wire [BEAT_N-1:0] beat_corrected = s_mde_valid & ~s_mde_uncorrectable;
  wire [BEAT_N-1:0] beat_poisoned = s_mde_valid & s_mde_uncorrectable;
  wire [DRAIN_N-1:0] drain_first_poison = drain_poisoned & ~(drain_poisoned - 1'b1);
  wire drain_promoted = |drain_poisoned && (s_dde_retire || s_dde_fatal);
  wire [KIND_W-1:0] drain_promoted_kind = s_dde_fatal ? `LVL_KIND_FATAL : `LVL_KIND_WAY_RETIRED;
  wire [DRAIN_N-1:0] drain_plain_poison = drain_promoted ? drain_poisoned & ~drain_first_poison : drain_poisoned;

  reg [KIND_W-1:0] queue_kind;

  always @(*) begin
    if (s_qerr_fatal || s_qerr_kind == `LVL_KIND_FATAL) queue_kind = `LVL_KIND_FATAL;
    else if (s_qerr_retire) queue_kind = `LVL_KIND_WAY_RETIRED;
    else queue_kind = s_qerr_kind;
  end

  wire queue_ce = s_qerr_valid && s_qerr_kind == `LVL_KIND_TAG_REPAIRED;
  wire queue_ue = s_qerr_valid && s_qerr_kind != `LVL_KIND_TAG_REPAIRED;

  // COUNTS
  wire [EVENTS_W-1:0] ce_count = ones(
      {{(DRAIN_N - LOAD_N) {1'b0}}, load_corrected}
  ) + ones(
      drain_corrected
  ) + ones(
      {{(DRAIN_N - BEAT_N) {1'b0}}, beat_corrected}
  ) + {{(EVENTS_W - 1) {1'b0}}, queue_ce};
  wire [EVENTS_W-1:0] ue_count = ones(
      drain_poisoned
  ) + ones(
      {{(DRAIN_N - BEAT_N) {1'b0}}, beat_poisoned}
  ) + {{(EVENTS_W - 1) {1'b0}}, queue_ue};
  wire [EVENTS_W:0] all_count = {1'b0, ce_count} + {1'b0, ue_count};

  reg [`LVL_KINDS-1:0] kinds;

  always @(*) begin
    kinds = (kind_bit(drain_promoted_kind) & {`LVL_KINDS{drain_promoted}}) |
        (kind_bit(queue_kind) & {`LVL_KINDS{s_qerr_valid}});
    kinds[`LVL_KIND_CORRECTED] = kinds[`LVL_KIND_CORRECTED] | (|load_corrected) |
        (|drain_corrected) | (|beat_corrected);
    kinds[`LVL_KIND_POISONED] = kinds[`LVL_KIND_POISONED] | (|drain_plain_poison) | (|beat_poisoned);
  end

  // FIRST EVENT OF EACH SOURCE
  // Every source has one reader, so its first event is its first half of
  // the highest kind. Load pipe 0 is the lower reader of the two pipes.
  reg [GROUPS-1:0] group_valid;
  reg [GROUPS*KIND_W-1:0] group_kind;
  reg [GROUPS*READER_W-1:0] group_reader;
  reg [GROUPS*SET_W-1:0] group_set;
  reg [GROUPS*WAY_W-1:0] group_way;
  reg [GROUPS*HALF_W-1:0] group_half;
  reg [GROUPS*SYND_W-1:0] group_syndrome;
  reg [GROUPS*COPIES_W-1:0] group_copies;

  always @(*) begin
    group_valid = {GROUPS{1'b0}};
    group_kind = {(GROUPS * KIND_W) {1'b0}};
    group_reader = {(GROUPS * READER_W) {1'b0}};
    group_set = {(GROUPS * SET_W) {1'b0}};
    group_way = {(GROUPS * WAY_W) {1'b0}};
    group_half = {(GROUPS * HALF_W) {1'b0}};
    group_syndrome = {(GROUPS * SYND_W) {1'b0}};
    group_copies = {(GROUPS * COPIES_W) {1'b0}};

    // loads
    for (i = LOAD_N - 1; i >= 0; i = i - 1) begin
      if (load_corrected[i]) begin
        group_valid[0] = 1'b1;
        group_kind[0*KIND_W+:KIND_W] = `LVL_KIND_CORRECTED;
        group_reader[0*READER_W+:READER_W] = (i < 2) ? `LVL_READER_LOAD0 : `LVL_READER_LOAD1;
        group_set[0*SET_W+:SET_W] = s_lde_set[(i/2)*SET_W+:SET_W];
        group_way[0*WAY_W+:WAY_W] = s_lde_way[(i/2)*WAY_W+:WAY_W];
        group_half[0*HALF_W+:HALF_W] = {s_lde_bank[(i/2)*`LVL_BANK_W+:`LVL_BANK_W], i[0]};
        group_syndrome[0*SYND_W+:SYND_W] = s_lde_syndrome[i*SYND_W+:SYND_W];
      end
    end

    // drain, poisoned halves ahead of corrected ones
    group_reader[1*READER_W+:READER_W] = s_dde_reader;
    group_set[1*SET_W+:SET_W] = s_dde_set;
    group_way[1*WAY_W+:WAY_W] = s_dde_way;
    for (i = DRAIN_N - 1; i >= 0; i = i - 1) begin
      if (drain_corrected[i] && !(|drain_poisoned)) begin
        group_valid[1] = 1'b1;
        group_kind[1*KIND_W+:KIND_W] = `LVL_KIND_CORRECTED;
        group_half[1*HALF_W+:HALF_W] = i[HALF_W-1:0];
        group_syndrome[1*SYND_W+:SYND_W] = s_dde_syndrome[i*SYND_W+:SYND_W];
      end
      if (drain_poisoned[i]) begin
        group_valid[1] = 1'b1;
        group_kind[1*KIND_W+:KIND_W] = drain_promoted ? drain_promoted_kind : `LVL_KIND_POISONED;
        group_half[1*HALF_W+:HALF_W] = i[HALF_W-1:0];
        group_syndrome[1*SYND_W+:SYND_W] = s_dde_syndrome[i*SYND_W+:SYND_W];
      end
    end

    // victim or probe beat, uncorrectable halves ahead of corrected ones
    group_reader[2*READER_W+:READER_W] = s_mde_reader;
    group_set[2*SET_W+:SET_W] = s_mde_set;
    group_way[2*WAY_W+:WAY_W] = s_mde_way;
    for (i = BEAT_N - 1; i >= 0; i = i - 1) begin
      if (beat_corrected[i] && !(|beat_poisoned)) begin
        group_valid[2] = 1'b1;
        group_kind[2*KIND_W+:KIND_W] = `LVL_KIND_CORRECTED;
        group_half[2*HALF_W+:HALF_W] = {s_mde_part, i[2:0]};
        group_syndrome[2*SYND_W+:SYND_W] = s_mde_syndrome[i*SYND_W+:SYND_W];
      end
      if (beat_poisoned[i]) begin
        group_valid[2] = 1'b1;
        group_kind[2*KIND_W+:KIND_W] = `LVL_KIND_POISONED;
        group_half[2*HALF_W+:HALF_W] = {s_mde_part, i[2:0]};
        group_syndrome[2*SYND_W+:SYND_W] = s_mde_syndrome[i*SYND_W+:SYND_W];
      end
    end

    // queue head
    group_valid[3] = s_qerr_valid;
    group_kind[3*KIND_W+:KIND_W] = queue_kind;
    group_reader[3*READER_W+:READER_W] = s_qerr_reader;
    group_set[3*SET_W+:SET_W] = s_qerr_set;
    group_way[3*WAY_W+:WAY_W] = s_qerr_way;
    group_half[3*HALF_W+:HALF_W] = s_qerr_half;
    group_syndrome[3*SYND_W+:SYND_W] = s_qerr_syndrome;
    group_copies[3*COPIES_W+:COPIES_W] = s_qerr_copies;
  end

  // RECORDED EVENT
  // Lowest key {rank, reader, half} wins, and a tie keeps the earlier source.
  reg best_valid;
  reg [KEY_W-1:0] best_key;
  reg [KEY_W-1:0] key;
  reg [1:0] best;

  always @(*) begin
    best_valid = 1'b0;
    best_key = {KEY_W{1'b1}};
    best = 2'd0;
    for (i = 0; i < GROUPS; i = i + 1) begin
      key = {
        rank(group_kind[i*KIND_W+:KIND_W]),
        group_reader[i*READER_W+:READER_W],
        group_half[i*HALF_W+:HALF_W]
      };
      if (group_valid[i] && (!best_valid || key < best_key)) begin
        best_valid = 1'b1;
        best_key = key;
        best = i[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      m_rev_valid <= 1'b0;
      m_rev_kind <= `LVL_KIND_CORRECTED;
      m_rev_reader <= `LVL_READER_LOAD0;
      m_rev_set <= {SET_W{1'b0}};
      m_rev_way <= {WAY_W{1'b0}};
      m_rev_half <= {HALF_W{1'b0}};
      m_rev_syndrome <= {SYND_W{1'b0}};
      m_rev_copies <= {COPIES_W{1'b0}};
      m_rev_kinds <= {`LVL_KINDS{1'b0}};
      m_rev_overflow <= 1'b0;
      m_rev_ce_count <= {EVENTS_W{1'b0}};
      m_rev_ue_count <= {EVENTS_W{1'b0}};
    end else begin
      m_rev_valid <= best_valid;
      m_rev_kind <= group_kind[best*KIND_W+:KIND_W];
      m_rev_reader <= group_reader[best*READER_W+:READER_W];
      m_rev_set <= group_set[best*SET_W+:SET_W];
      m_rev_way <= group_way[best*WAY_W+:WAY_W];
      m_rev_half <= group_half[best*HALF_W+:HALF_W];
      m_rev_syndrome <= group_syndrome[best*SYND_W+:SYND_W];
      m_rev_copies <= group_copies[best*COPIES_W+:COPIES_W];
      m_rev_kinds <= kinds;
      m_rev_overflow <= all_count > 1;
      m_rev_ce_count <= ce_count;
      m_rev_ue_count <= ue_count;
    end
  end

endmodule
