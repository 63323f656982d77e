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

  // RESET STATE
  // Every output holds its idle value, which is also the value after reset.
  assign m_mnt_valid = 1'b0;
  assign m_mnt_set = {`LVL_SET_W{1'b0}};
  assign m_mnt_way = {`LVL_WAY_W{1'b0}};
  assign m_mnt_half = {`LVL_HALF_IDX_W{1'b0}};
  assign m_mnt_urgent = 1'b0;
  assign m_mnd_ready = 1'b0;

  assign m_rtr_next = 1'b0;
  assign m_rtr_valid = 1'b0;
  assign m_rtr_set = {`LVL_SET_W{1'b0}};
  assign m_rtr_way = {`LVL_WAY_W{1'b0}};
  assign m_rtw_valid = 1'b0;
  assign m_rtw_set = {`LVL_SET_W{1'b0}};
  assign m_rtw_way = {`LVL_WAY_W{1'b0}};
  assign m_rtw_tag = {`LVL_TAG_W{1'b0}};

  assign m_evq_valid = 1'b0;
  assign m_evq_drop = 1'b0;
  assign m_evq_set = {`LVL_SET_W{1'b0}};
  assign m_evq_way = {`LVL_WAY_W{1'b0}};
  assign m_evq_line = {`LVL_LINE_W{1'b0}};

  assign m_keep_valid = {`LVL_KEEP_SLOTS{1'b0}};
  assign m_keep_set = {(`LVL_KEEP_SLOTS * `LVL_SET_W) {1'b0}};
  assign m_keep_way = {(`LVL_KEEP_SLOTS * `LVL_WAY_W) {1'b0}};
  assign m_way_disable = {`LVL_WAY_SLOTS{1'b0}};

  assign m_ras_end = {`LVL_END_W{1'b0}};

  assign m_rev_valid = 1'b0;
  assign m_rev_kind = `LVL_KIND_CORRECTED;
  assign m_rev_reader = `LVL_READER_LOAD0;
  assign m_rev_set = {`LVL_SET_W{1'b0}};
  assign m_rev_way = {`LVL_WAY_W{1'b0}};
  assign m_rev_half = {`LVL_HALF_IDX_W{1'b0}};
  assign m_rev_syndrome = {`LVL_SYND_W{1'b0}};
  assign m_rev_copies = {`LVL_TAG_COPIES{1'b0}};
  assign m_rev_kinds = {`LVL_KINDS{1'b0}};
  assign m_rev_overflow = 1'b0;
  assign m_rev_ce_count = {`LVL_EVENTS_W{1'b0}};
  assign m_rev_ue_count = {`LVL_EVENTS_W{1'b0}};

  // UNUSED INPUTS
  // The reports are read by the queues, history and event logic, which are
  // not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{
    clk,
    rst,
    s_lde_valid,
    s_lde_uncorrectable,
    s_lde_syndrome,
    s_lde_set,
    s_lde_way,
    s_lde_bank,
    s_ltr_valid,
    s_ltr_set,
    s_ltr_ways,
    s_dde_valid,
    s_dde_uncorrectable,
    s_dde_poison,
    s_dde_syndrome,
    s_dde_set,
    s_dde_way,
    s_dde_line,
    s_dde_reader,
    s_dtr_valid,
    s_dtr_set,
    s_dtr_ways,
    s_dtr_reader,
    s_mnd_valid,
    s_mnd_action,
    s_mnd_syndrome,
    s_mnd_line,
    s_mde_valid,
    s_mde_uncorrectable,
    s_mde_syndrome,
    s_mde_set,
    s_mde_way,
    s_mde_part,
    s_mde_reader,
    s_mde_request,
    s_mtr_valid,
    s_mtr_set,
    s_mtr_ways,
    s_mtr_reader,
    s_rtr_gnt,
    s_rtr_words,
    s_rtr_state,
    s_rtw_ready,
    s_rtw_dropped,
    s_evq_ready
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
