// Fill pipeline: Grant beats to the data banks, then the tag and state install.
`include "lvl_defs.vh"

module lvl_miss_fill #(
    parameter MSHR_ENTRIES = 16,
    parameter PROTECT = 8
) (
    input clk,
    input rst,

    // GRANT BEATS
    input                      rsp_grant,
    input [`LVL_MSHR_ID_W-1:0] rsp_id,
    input                      rsp_state,
    input [   `LVL_BEAT_W-1:0] rsp_data,
    input                      rsp_beat,
    input                      rsp_error,

    // MSHR CONTENTS
    input  [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input  [ MSHR_ENTRIES*`LVL_WAY_W-1:0] mshr_way,
    input  [            MSHR_ENTRIES-1:0] mshr_upgrade,
    input  [            MSHR_ENTRIES-1:0] mshr_pf,
    output                                fill_free_valid,
    output [          `LVL_MSHR_ID_W-1:0] fill_free_id,

    // LINE CAM AND RESERVED WAYS UNTIL THE INSTALL
    output [                 1:0] fcam_valid,
    output [   2*`LVL_LINE_W-1:0] fcam_line,
    output [2*`LVL_MSHR_ID_W-1:0] fcam_id,
    output [    2*`LVL_WAY_W-1:0] fcam_way,

    // RECENT INSTALLS
    output [           PROTECT-1:0] prot_valid,
    output [PROTECT*`LVL_SET_W-1:0] prot_set,
    output [PROTECT*`LVL_WAY_W-1:0] prot_way,

    // BANK WRITES
    output                   fbw_valid,
    output                   fbw_part,
    output [ `LVL_SET_W-1:0] fbw_set,
    output [ `LVL_WAY_W-1:0] fbw_way,
    output [`LVL_BEAT_W-1:0] fbw_data,

    // TAG AND STATE INSTALL
    output                   fil_valid,
    output                   fil_tag_we,
    output [ `LVL_SET_W-1:0] fil_set,
    output [ `LVL_WAY_W-1:0] fil_way,
    output [ `LVL_TAG_W-1:0] fil_tag,
    output [`LVL_MESI_W-1:0] fil_state,
    output                   fil_pf,

    // EVENTS
    output                      fillw_valid,
    output [`LVL_MSHR_ID_W-1:0] fillw_id,
    output                      fillw_err,
    output                      gack_valid,
    output [`LVL_MSHR_ID_W-1:0] gack_id,
    output [   `LVL_LINE_W-1:0] gack_line,
    output                      drop_valid,
    output [   `LVL_LINE_W-1:0] drop_line
);

  localparam ID_W = `LVL_MSHR_ID_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;

  localparam N = MSHR_ENTRIES;

  `include "lvl_entry_bit.vh"

  // BEAT 0 ERROR
  reg beat0_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat0_err_reg <= 1'b0;
    end else if (rsp_grant && !rsp_beat) begin
      beat0_err_reg <= rsp_error;
    end
  end

  wire                   err_any = rsp_error || (rsp_beat && beat0_err_reg);

  // PREFETCH MARK
  // An error on a marked MSHR is reported as a plain fill, which installs
  // nothing. A load that joins in the cycle of the last beat is not seen
  // here, so it is woken without the fault, replays and takes its own miss.
  // The mark is read again in F1 for the prefetched bit, so such a load
  // keeps the line from counting as prefetched a second time.
  wire                   grant_pf = |(mshr_pf & entry_bit(rsp_id));
  wire                   err_report = err_any && !grant_pf;

  // STAGE F1
  reg                    f1_valid_reg;
  reg                    f1_last_reg;
  reg                    f1_err_reg;
  reg                    f1_err_any_reg;
  reg                    f1_unique_reg;
  reg                    f1_upgrade_reg;
  reg  [       ID_W-1:0] f1_id_reg;
  reg  [     LINE_W-1:0] f1_line_reg;
  reg  [      WAY_W-1:0] f1_way_reg;
  reg  [`LVL_BEAT_W-1:0] f1_data_reg;

  // STAGE F2
  reg                    f2_valid_reg;
  reg                    f2_last_reg;
  reg                    f2_err_any_reg;
  reg                    f2_unique_reg;
  reg                    f2_upgrade_reg;
  reg  [       ID_W-1:0] f2_id_reg;
  reg  [     LINE_W-1:0] f2_line_reg;
  reg  [      WAY_W-1:0] f2_way_reg;
  reg  [`LVL_BEAT_W-1:0] f2_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= rsp_grant;
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    f1_last_reg    <= rsp_beat;
    f1_err_reg     <= rsp_error;
    f1_err_any_reg <= err_any;
    f1_unique_reg  <= rsp_state;
    f1_upgrade_reg <= |(mshr_upgrade & entry_bit(rsp_id));
    f1_id_reg      <= rsp_id;
    f1_line_reg    <= mshr_line[rsp_id*LINE_W+:LINE_W];
    f1_way_reg     <= mshr_way[rsp_id*WAY_W+:WAY_W];
    f1_data_reg    <= rsp_data;
    f2_last_reg    <= f1_last_reg;
    f2_err_any_reg <= f1_err_any_reg;
    f2_unique_reg  <= f1_unique_reg;
    f2_upgrade_reg <= f1_upgrade_reg;
    f2_id_reg      <= f1_id_reg;
    f2_line_reg    <= f1_line_reg;
    f2_way_reg     <= f1_way_reg;
    f2_data_reg    <= f1_data_reg;
  end

  reg f2_pf_reg;

  always @(posedge clk) begin
    f2_pf_reg <= |(mshr_pf & entry_bit(f1_id_reg));
  end

  // MSHR RELEASE
  // An entry whose Grant failed stays allocated until its error event has
  // been delivered, so no new waiter can pick up that error.
  assign fill_free_valid = rsp_grant && rsp_beat && !err_report;
  assign fill_free_id = rsp_id;

  // LINE CAM AND RESERVED WAYS
  // Only F1 answers the line CAM. A load that reads the tags in F1 sees the
  // F2 install through the bypass in its LS1 instead.
  assign fcam_valid = {f2_valid_reg && f2_last_reg, f1_valid_reg && f1_last_reg};
  assign fcam_line = {f2_line_reg, f1_line_reg};
  assign fcam_id = {f2_id_reg, f1_id_reg};
  assign fcam_way = {f2_way_reg, f1_way_reg};

  // BANK WRITES
  // A beat that carries an error is not written, because an upgraded line
  // still holds valid shared data in that way.
  assign fbw_valid = f1_valid_reg && !f1_err_reg;
  assign fbw_part = f1_last_reg;
  assign fbw_set = f2_line_reg[SET_W-1:0];
  assign fbw_way = f2_way_reg;
  assign fbw_data = f2_data_reg;

  // INSTALL
  assign fil_valid = f2_valid_reg && f2_last_reg;
  assign fil_tag_we = !f2_err_any_reg;
  assign fil_set = f2_line_reg[SET_W-1:0];
  assign fil_way = f2_way_reg;
  assign fil_tag = f2_line_reg[LINE_W-1:SET_W];
  assign fil_state = f2_err_any_reg ? `LVL_MESI_I : f2_unique_reg ? `LVL_MESI_E : `LVL_MESI_S;
  assign fil_pf = f2_pf_reg && !f2_err_any_reg;

  // INSTALL PROTECTION
  // A freshly installed way is kept from victim choice for a few cycles, so
  // that the loads woken by its fill can read it before another miss to the
  // same set evicts it. Without this, more lines in flight than ways in one
  // set can evict every fill before its waiters replay.
  localparam PROTECT_CYCLES = 12;
  localparam COUNT_W = 4;

  reg [PROTECT*SET_W-1:0] prot_set_reg;
  reg [PROTECT*WAY_W-1:0] prot_way_reg;
  reg [PROTECT*COUNT_W-1:0] prot_count_reg;
  reg [PROTECT*COUNT_W-1:0] count_dec;
  integer k;

  always @* begin
    for (k = 0; k < PROTECT; k = k + 1) begin
      count_dec[k*COUNT_W+:COUNT_W] = prot_count_reg[k*COUNT_W+:COUNT_W] -
          {{(COUNT_W - 1) {1'b0}}, (prot_count_reg[k*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}})};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prot_count_reg <= {(PROTECT * COUNT_W) {1'b0}};
    end else if (fil_valid && fil_tag_we) begin
      prot_count_reg <= {count_dec[(PROTECT-1)*COUNT_W-1:0], PROTECT_CYCLES[COUNT_W-1:0]};
    end else begin
      prot_count_reg <= count_dec;
    end
  end

  always @(posedge clk) begin
    if (fil_valid && fil_tag_we) begin
      prot_set_reg <= {prot_set_reg[(PROTECT-1)*SET_W-1:0], fil_set};
      prot_way_reg <= {prot_way_reg[(PROTECT-1)*WAY_W-1:0], fil_way};
    end
  end

  genvar slot;
  generate
    for (slot = 0; slot < PROTECT; slot = slot + 1) begin : g_prot
      assign prot_valid[slot] = (prot_count_reg[slot*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
    end
  endgenerate

  assign prot_set = prot_set_reg;
  assign prot_way = prot_way_reg;

  // EVENTS
  // The fill event is raised with the last beat and reaches the load queue in
  // F1. A woken load reaches LS1 in F2 at the earliest, where the install is
  // bypassed to the tag compare, so the MSHR can be reused from F1 on.
  assign fillw_valid = rsp_grant && rsp_beat;
  assign fillw_id = rsp_id;
  assign fillw_err = err_report;

  // The GrantAck is queued in F1 and leaves in the cycle after the F2 tag
  // write at the earliest.
  assign gack_valid = f1_valid_reg && f1_last_reg;
  assign gack_id = f1_id_reg;
  assign gack_line = f1_line_reg;
  assign drop_valid = fil_valid && f2_err_any_reg && f2_upgrade_reg;
  assign drop_line = f2_line_reg;

endmodule
