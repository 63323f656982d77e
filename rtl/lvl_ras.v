// L1D error handling: maintenance and repair queues, error history, way retirement and events.
`include "lvl_defs.vh"

module lvl_ras (
    input wire clk,
    input wire rst,

    // LOAD PIPE REPORTS, LS3
    input wire [2*`LVL_BANK_HALVES-1:0] s_lde_valid,
    input wire [2*`LVL_BANK_HALVES-1:0] s_lde_uncorrectable,
    input wire [2*`LVL_BANK_HALVES*`LVL_SYND_W-1:0] s_lde_syndrome,
    input wire [2*`LVL_SET_W-1:0] s_lde_set,
    input wire [2*`LVL_WAY_W-1:0] s_lde_way,
    input wire [2*`LVL_BANK_W-1:0] s_lde_bank,
    input wire [1:0] s_ltr_valid,
    input wire [2*`LVL_SET_W-1:0] s_ltr_set,
    input wire [2*`LVL_WAYS-1:0] s_ltr_ways,

    // DRAIN REPORTS, D3 AND D1
    input wire [`LVL_HALVES-1:0] s_dde_valid,
    input wire [`LVL_HALVES-1:0] s_dde_uncorrectable,
    input wire [`LVL_HALVES-1:0] s_dde_poison,
    input wire [`LVL_HALVES*`LVL_SYND_W-1:0] s_dde_syndrome,
    input wire [`LVL_SET_W-1:0] s_dde_set,
    input wire [`LVL_WAY_W-1:0] s_dde_way,
    input wire [`LVL_LINE_W-1:0] s_dde_line,
    input wire [`LVL_READER_W-1:0] s_dde_reader,
    input wire s_dtr_valid,
    input wire [`LVL_SET_W-1:0] s_dtr_set,
    input wire [`LVL_WAYS-1:0] s_dtr_ways,
    input wire [`LVL_READER_W-1:0] s_dtr_reader,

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

    // VICTIM AND PROBE READ REPORTS
    input wire [`LVL_BEAT_HALVES-1:0] s_mde_valid,
    input wire [`LVL_BEAT_HALVES-1:0] s_mde_uncorrectable,
    input wire [`LVL_BEAT_HALVES*`LVL_SYND_W-1:0] s_mde_syndrome,
    input wire [`LVL_SET_W-1:0] s_mde_set,
    input wire [`LVL_WAY_W-1:0] s_mde_way,
    input wire s_mde_part,
    input wire [`LVL_READER_W-1:0] s_mde_reader,
    input wire s_mde_request,
    input wire s_mtr_valid,
    input wire [`LVL_SET_W-1:0] s_mtr_set,
    input wire [`LVL_WAYS-1:0] s_mtr_ways,
    input wire [`LVL_READER_W-1:0] s_mtr_reader,

    // TAG REPAIR READ
    output wire m_rtr_next,
    output wire m_rtr_valid,
    output wire [`LVL_SET_W-1:0] m_rtr_set,
    output wire [`LVL_WAY_W-1:0] m_rtr_way,
    input wire s_rtr_gnt,
    input wire [`LVL_TAG_COPIES*`LVL_TAG_WORD_W-1:0] s_rtr_words,
    input wire [`LVL_MESI_W-1:0] s_rtr_state,

    // TAG REPAIR WRITE
    output wire m_rtw_valid,
    output wire [`LVL_SET_W-1:0] m_rtw_set,
    output wire [`LVL_WAY_W-1:0] m_rtw_way,
    output wire [`LVL_TAG_W-1:0] m_rtw_tag,
    input wire s_rtw_ready,
    input wire s_rtw_dropped,

    // LINE EVICTION
    output wire m_evq_valid,
    output wire m_evq_drop,
    output wire [`LVL_SET_W-1:0] m_evq_set,
    output wire [`LVL_WAY_W-1:0] m_evq_way,
    output wire [`LVL_LINE_W-1:0] m_evq_line,
    input wire s_evq_ready,

    // VICTIM CHOICE
    output wire [`LVL_KEEP_SLOTS-1:0] m_keep_valid,
    output wire [`LVL_KEEP_SLOTS*`LVL_SET_W-1:0] m_keep_set,
    output wire [`LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] m_keep_way,
    output wire [`LVL_WAY_SLOTS-1:0] m_way_disable,

    // END EVENTS
    output wire [`LVL_END_W-1:0] m_ras_end,

    // EVENTS TO THE REGISTERS
    output wire m_rev_valid,
    output wire [`LVL_KIND_W-1:0] m_rev_kind,
    output wire [`LVL_READER_W-1:0] m_rev_reader,
    output wire [`LVL_SET_W-1:0] m_rev_set,
    output wire [`LVL_WAY_W-1:0] m_rev_way,
    output wire [`LVL_HALF_IDX_W-1:0] m_rev_half,
    output wire [`LVL_SYND_W-1:0] m_rev_syndrome,
    output wire [`LVL_TAG_COPIES-1:0] m_rev_copies,
    output wire [`LVL_KINDS-1:0] m_rev_kinds,
    output wire m_rev_overflow,
    output wire [`LVL_EVENTS_W-1:0] m_rev_ce_count,
    output wire [`LVL_EVENTS_W-1:0] m_rev_ue_count
);

  localparam LOAD_N = 2 * `LVL_BANK_HALVES;
  localparam DRAIN_N = `LVL_HALVES;
  localparam BEAT_N = `LVL_BEAT_HALVES;
  localparam SYND_W = `LVL_SYND_W;
  localparam RQ_N = `LVL_REPAIR_ENTRIES;

  // REPORT REGISTERS
  // The reports are registered before the queues and the event selection
  // see them. Fields are kept only with a valid half.
  reg [LOAD_N-1:0] lde_valid_reg;
  reg [LOAD_N-1:0] lde_uncorrectable_reg;
  reg [LOAD_N*SYND_W-1:0] lde_syndrome_reg;
  reg [2*`LVL_SET_W-1:0] lde_set_reg;
  reg [2*`LVL_WAY_W-1:0] lde_way_reg;
  reg [2*`LVL_BANK_W-1:0] lde_bank_reg;
  reg [DRAIN_N-1:0] dde_valid_reg;
  reg [DRAIN_N-1:0] dde_uncorrectable_reg;
  reg [DRAIN_N-1:0] dde_poison_reg;
  reg [DRAIN_N*SYND_W-1:0] dde_syndrome_reg;
  reg [`LVL_SET_W-1:0] dde_set_reg;
  reg [`LVL_WAY_W-1:0] dde_way_reg;
  reg [`LVL_LINE_W-1:0] dde_line_reg;
  reg [`LVL_READER_W-1:0] dde_reader_reg;
  reg [BEAT_N-1:0] mde_valid_reg;
  reg [BEAT_N-1:0] mde_uncorrectable_reg;
  reg [BEAT_N*SYND_W-1:0] mde_syndrome_reg;
  reg [`LVL_SET_W-1:0] mde_set_reg;
  reg [`LVL_WAY_W-1:0] mde_way_reg;
  reg mde_part_reg;
  reg [`LVL_READER_W-1:0] mde_reader_reg;
  reg mde_request_reg;

  always @(posedge clk) begin
    if (rst) begin
      lde_valid_reg <= {LOAD_N{1'b0}};
      dde_valid_reg <= {DRAIN_N{1'b0}};
      mde_valid_reg <= {BEAT_N{1'b0}};
    end else begin
      lde_valid_reg <= s_lde_valid;
      dde_valid_reg <= s_dde_valid;
      mde_valid_reg <= s_mde_valid;
    end
  end

  always @(posedge clk) begin
    if (|s_lde_valid) begin
      lde_uncorrectable_reg <= s_lde_uncorrectable;
      lde_syndrome_reg <= s_lde_syndrome;
      lde_set_reg <= s_lde_set;
      lde_way_reg <= s_lde_way;
      lde_bank_reg <= s_lde_bank;
    end
    if (|s_dde_valid) begin
      dde_uncorrectable_reg <= s_dde_uncorrectable;
      dde_poison_reg <= s_dde_poison;
      dde_syndrome_reg <= s_dde_syndrome;
      dde_set_reg <= s_dde_set;
      dde_way_reg <= s_dde_way;
      dde_line_reg <= s_dde_line;
      dde_reader_reg <= s_dde_reader;
    end
    if (|s_mde_valid) begin
      mde_uncorrectable_reg <= s_mde_uncorrectable;
      mde_syndrome_reg <= s_mde_syndrome;
      mde_set_reg <= s_mde_set;
      mde_way_reg <= s_mde_way;
      mde_part_reg <= s_mde_part;
      mde_reader_reg <= s_mde_reader;
      mde_request_reg <= s_mde_request;
    end
  end

  // MAINTENANCE REQUESTS
  // Every load report asks for a scrub or a recovery. The drain asks only
  // for a recovery it did not write poisoned, and a probe only for
  // PROBE_TO_S.
  wire [LOAD_N-1:0] lde_request = lde_valid_reg;
  wire [DRAIN_N-1:0] dde_request = dde_valid_reg & dde_uncorrectable_reg & ~dde_poison_reg;
  wire [BEAT_N-1:0] mde_request = mde_valid_reg & {BEAT_N{mde_request_reg}};
  wire derr_valid = |(dde_valid_reg & dde_poison_reg);

  // QUEUES
  wire clean_valid;
  wire [`LVL_SET_W-1:0] clean_set;
  wire [`LVL_WAY_W-1:0] clean_way;
  wire [`LVL_LINE_W-1:0] clean_line;
  wire clean_done;
  wire lost_valid;
  wire [`LVL_SET_W-1:0] lost_set;
  wire [`LVL_WAY_W-1:0] lost_way;
  wire [`LVL_LINE_W-1:0] lost_line;
  wire lost_done;
  wire qerr_valid;
  wire [`LVL_KIND_W-1:0] qerr_kind;
  wire [`LVL_READER_W-1:0] qerr_reader;
  wire [`LVL_SET_W-1:0] qerr_set;
  wire [`LVL_WAY_W-1:0] qerr_way;
  wire [`LVL_HALF_IDX_W-1:0] qerr_half;
  wire [SYND_W-1:0] qerr_syndrome;
  wire [`LVL_TAG_COPIES-1:0] qerr_copies;
  wire [`LVL_LINE_W-1:0] qerr_line;
  wire qerr_evicted;
  wire qerr_clean;
  wire qerr_retire;
  wire qerr_fatal;
  wire derr_retire;
  wire derr_fatal;
  wire [RQ_N-1:0] repair_keep_valid;
  wire [RQ_N*`LVL_SET_W-1:0] repair_keep_set;
  wire [RQ_N*`LVL_WAY_W-1:0] repair_keep_way;
  wire retire_keep_valid;
  wire [`LVL_SET_W-1:0] retire_keep_set;
  wire [`LVL_WAY_W-1:0] retire_keep_way;

  lvl_ras_queue u_queue (
      .clk(clk),
      .rst(rst),
      .s_lde_request(lde_request),
      .s_lde_set(lde_set_reg),
      .s_lde_way(lde_way_reg),
      .s_lde_bank(lde_bank_reg),
      .s_dde_request(dde_request),
      .s_dde_set(dde_set_reg),
      .s_dde_way(dde_way_reg),
      .s_dde_reader(dde_reader_reg),
      .s_mde_request(mde_request),
      .s_mde_set(mde_set_reg),
      .s_mde_way(mde_way_reg),
      .s_mde_part(mde_part_reg),
      .s_mde_reader(mde_reader_reg),
      .s_ltr_valid(s_ltr_valid),
      .s_ltr_set(s_ltr_set),
      .s_ltr_ways(s_ltr_ways),
      .s_dtr_valid(s_dtr_valid),
      .s_dtr_set(s_dtr_set),
      .s_dtr_ways(s_dtr_ways),
      .s_dtr_reader(s_dtr_reader),
      .s_mtr_valid(s_mtr_valid),
      .s_mtr_set(s_mtr_set),
      .s_mtr_ways(s_mtr_ways),
      .s_mtr_reader(s_mtr_reader),
      .m_mnt_valid(m_mnt_valid),
      .m_mnt_set(m_mnt_set),
      .m_mnt_way(m_mnt_way),
      .m_mnt_half(m_mnt_half),
      .m_mnt_urgent(m_mnt_urgent),
      .s_mnd_valid(s_mnd_valid),
      .s_mnd_action(s_mnd_action),
      .s_mnd_syndrome(s_mnd_syndrome),
      .s_mnd_line(s_mnd_line),
      .m_mnd_ready(m_mnd_ready),
      .m_rtr_next(m_rtr_next),
      .m_rtr_valid(m_rtr_valid),
      .m_rtr_set(m_rtr_set),
      .m_rtr_way(m_rtr_way),
      .s_rtr_gnt(s_rtr_gnt),
      .s_rtr_words(s_rtr_words),
      .s_rtr_state(s_rtr_state),
      .m_rtw_valid(m_rtw_valid),
      .m_rtw_set(m_rtw_set),
      .m_rtw_way(m_rtw_way),
      .m_rtw_tag(m_rtw_tag),
      .s_rtw_ready(s_rtw_ready),
      .s_rtw_dropped(s_rtw_dropped),
      .m_clean_valid(clean_valid),
      .m_clean_set(clean_set),
      .m_clean_way(clean_way),
      .m_clean_line(clean_line),
      .s_clean_done(clean_done),
      .m_lost_valid(lost_valid),
      .m_lost_set(lost_set),
      .m_lost_way(lost_way),
      .m_lost_line(lost_line),
      .s_lost_done(lost_done),
      .m_err_valid(qerr_valid),
      .m_err_kind(qerr_kind),
      .m_err_reader(qerr_reader),
      .m_err_set(qerr_set),
      .m_err_way(qerr_way),
      .m_err_half(qerr_half),
      .m_err_syndrome(qerr_syndrome),
      .m_err_copies(qerr_copies),
      .m_err_line(qerr_line),
      .m_err_evicted(qerr_evicted),
      .m_err_clean(qerr_clean),
      .m_keep_valid(repair_keep_valid),
      .m_keep_set(repair_keep_set),
      .m_keep_way(repair_keep_way),
      .m_ras_end(m_ras_end)
  );

  // HISTORY AND RETIREMENT
  lvl_ras_history u_history (
      .clk(clk),
      .rst(rst),
      .s_qerr_valid(qerr_valid),
      .s_qerr_set(qerr_set),
      .s_qerr_way(qerr_way),
      .s_qerr_line(qerr_line),
      .s_qerr_evicted(qerr_evicted),
      .s_qerr_clean(qerr_clean),
      .m_qerr_retire(qerr_retire),
      .m_qerr_fatal(qerr_fatal),
      .s_derr_valid(derr_valid),
      .s_derr_set(dde_set_reg),
      .s_derr_way(dde_way_reg),
      .s_derr_line(dde_line_reg),
      .m_derr_retire(derr_retire),
      .m_derr_fatal(derr_fatal),
      .s_clean_valid(clean_valid),
      .s_clean_set(clean_set),
      .s_clean_way(clean_way),
      .s_clean_line(clean_line),
      .m_clean_done(clean_done),
      .s_lost_valid(lost_valid),
      .s_lost_set(lost_set),
      .s_lost_way(lost_way),
      .s_lost_line(lost_line),
      .m_lost_done(lost_done),
      .m_evq_valid(m_evq_valid),
      .m_evq_drop(m_evq_drop),
      .m_evq_set(m_evq_set),
      .m_evq_way(m_evq_way),
      .m_evq_line(m_evq_line),
      .s_evq_ready(s_evq_ready),
      .m_keep_valid(retire_keep_valid),
      .m_keep_set(retire_keep_set),
      .m_keep_way(retire_keep_way),
      .m_way_disable(m_way_disable)
  );

  // Repair entries take the low keep slots and the retirement the last.
  assign m_keep_valid = {retire_keep_valid, repair_keep_valid};
  assign m_keep_set   = {retire_keep_set, repair_keep_set};
  assign m_keep_way   = {retire_keep_way, repair_keep_way};

  // EVENTS
  lvl_ras_event u_event (
      .clk(clk),
      .rst(rst),
      .s_lde_valid(lde_valid_reg),
      .s_lde_uncorrectable(lde_uncorrectable_reg),
      .s_lde_syndrome(lde_syndrome_reg),
      .s_lde_set(lde_set_reg),
      .s_lde_way(lde_way_reg),
      .s_lde_bank(lde_bank_reg),
      .s_dde_valid(dde_valid_reg),
      .s_dde_uncorrectable(dde_uncorrectable_reg),
      .s_dde_poison(dde_poison_reg),
      .s_dde_syndrome(dde_syndrome_reg),
      .s_dde_set(dde_set_reg),
      .s_dde_way(dde_way_reg),
      .s_dde_reader(dde_reader_reg),
      .s_dde_retire(derr_retire),
      .s_dde_fatal(derr_fatal),
      .s_mde_valid(mde_valid_reg),
      .s_mde_uncorrectable(mde_uncorrectable_reg),
      .s_mde_syndrome(mde_syndrome_reg),
      .s_mde_set(mde_set_reg),
      .s_mde_way(mde_way_reg),
      .s_mde_part(mde_part_reg),
      .s_mde_reader(mde_reader_reg),
      .s_qerr_valid(qerr_valid),
      .s_qerr_kind(qerr_kind),
      .s_qerr_reader(qerr_reader),
      .s_qerr_set(qerr_set),
      .s_qerr_way(qerr_way),
      .s_qerr_half(qerr_half),
      .s_qerr_syndrome(qerr_syndrome),
      .s_qerr_copies(qerr_copies),
      .s_qerr_retire(qerr_retire),
      .s_qerr_fatal(qerr_fatal),
      .m_rev_valid(m_rev_valid),
      .m_rev_kind(m_rev_kind),
      .m_rev_reader(m_rev_reader),
      .m_rev_set(m_rev_set),
      .m_rev_way(m_rev_way),
      .m_rev_half(m_rev_half),
      .m_rev_syndrome(m_rev_syndrome),
      .m_rev_copies(m_rev_copies),
      .m_rev_kinds(m_rev_kinds),
      .m_rev_overflow(m_rev_overflow),
      .m_rev_ce_count(m_rev_ce_count),
      .m_rev_ue_count(m_rev_ue_count)
  );

endmodule
