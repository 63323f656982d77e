// Fill pipeline: Grant beats to the data banks, then the tag and state install.
`include "lvl_defs.vh"

module lvl_miss_fill #(
    parameter MSHR_ENTRIES = 16,
    parameter PROTECT = 8,
    parameter INVALIDATES = 2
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
    output [                 1:0] fcam_upgrade,

    // RECENT INSTALLS
    output [           PROTECT-1:0] prot_valid,
    output [PROTECT*`LVL_SET_W-1:0] prot_set,
    output [PROTECT*`LVL_WAY_W-1:0] prot_way,

    // BANK WRITES
    output                                     fbw_valid,
    output                                     fbw_part,
    output [                   `LVL_SET_W-1:0] fbw_set,
    output [                   `LVL_WAY_W-1:0] fbw_way,
    output [                  `LVL_BEAT_W-1:0] fbw_data,
    output [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] fbw_check,

    // TAG AND STATE INSTALL
    output                       fil_valid,
    output                       fil_tag_we,
    output [     `LVL_SET_W-1:0] fil_set,
    output [     `LVL_WAY_W-1:0] fil_way,
    output [     `LVL_TAG_W-1:0] fil_tag,
    output [    `LVL_MESI_W-1:0] fil_state,
    output                       fil_pf,
    output                       fil_repair,
    output                       fil_parity,
    output [`LVL_TAG_WORD_W-1:0] fil_flip,
    output [`LVL_TAG_COPIES-1:0] fil_flip_copies,

    // ERROR INJECTION
    input                           inj_armed,
    input                           inj_tag,
    input  [   `LVL_HALF_IDX_W-1:0] inj_half,
    input  [`LVL_INJECT_COPY_W-1:0] inj_copy,
    input  [   `LVL_TAG_WORD_W-1:0] inj_mask,
    output                          inj_taken,

    // TAG REPAIR WRITE
    input                   rtw_valid,
    input  [`LVL_SET_W-1:0] rtw_set,
    input  [`LVL_WAY_W-1:0] rtw_way,
    input  [`LVL_TAG_W-1:0] rtw_tag,
    output                  rtw_ready,
    output                  rtw_dropped,

    // WAYS UNDER REPAIR AND THEIR INVALIDATIONS
    input [           `LVL_KEEP_SLOTS-1:0] keep_valid,
    input [`LVL_KEEP_SLOTS*`LVL_SET_W-1:0] keep_set,
    input [`LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way,
    input [               INVALIDATES-1:0] inv_valid,
    input [    INVALIDATES*`LVL_SET_W-1:0] inv_set,
    input [    INVALIDATES*`LVL_WAY_W-1:0] inv_way,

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
  localparam BEAT_CHECK_W = `LVL_BEAT_HALVES * `LVL_CHECK_W;
  localparam KEEP = `LVL_KEEP_SLOTS;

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

  wire                          err_any = rsp_error || (rsp_beat && beat0_err_reg);

  // PREFETCH MARK
  // An error on a marked MSHR is reported as a plain fill, which installs
  // nothing. A load that joins in the cycle of the last beat is not seen
  // here, so it is woken without the fault, replays and takes its own miss.
  // The mark is read again in F1 for the prefetched bit, so such a load
  // keeps the line from counting as prefetched a second time.
  wire                          grant_pf = |(mshr_pf & entry_bit(rsp_id));
  wire                          err_report = err_any && !grant_pf;

  // STAGE F1
  reg                           f1_valid_reg;
  reg                           f1_last_reg;
  reg                           f1_err_reg;
  reg                           f1_err_any_reg;
  reg                           f1_unique_reg;
  reg                           f1_upgrade_reg;
  reg  [              ID_W-1:0] f1_id_reg;
  reg  [            LINE_W-1:0] f1_line_reg;
  reg  [             WAY_W-1:0] f1_way_reg;
  reg  [       `LVL_BEAT_W-1:0] f1_data_reg;

  // STAGE F2
  reg                           f2_valid_reg;
  reg                           f2_last_reg;
  reg                           f2_err_any_reg;
  reg                           f2_unique_reg;
  reg                           f2_upgrade_reg;
  reg  [              ID_W-1:0] f2_id_reg;
  reg  [            LINE_W-1:0] f2_line_reg;
  reg  [             WAY_W-1:0] f2_way_reg;
  reg  [       `LVL_BEAT_W-1:0] f2_data_reg;
  reg  [      BEAT_CHECK_W-1:0] f2_check_reg;
  reg                           f2_parity_reg;
  reg  [   `LVL_TAG_WORD_W-1:0] f2_flip_reg;
  reg  [   `LVL_TAG_COPIES-1:0] f2_copies_reg;

  // ERROR INJECTION
  // The flip is taken with the first beat of a Grant and applies to that
  // Grant's beats and install only, so its fields are held from then on.
  reg                           inj_live_reg;
  reg                           inj_tag_reg;
  reg  [   `LVL_HALF_IDX_W-1:0] inj_half_reg;
  reg  [`LVL_INJECT_COPY_W-1:0] inj_copy_reg;
  reg  [   `LVL_TAG_WORD_W-1:0] inj_mask_reg;

  wire                          first_beat = rsp_grant && !rsp_beat;
  assign inj_taken = first_beat && inj_armed;

  always @(posedge clk) begin
    if (rst) begin
      inj_live_reg <= 1'b0;
    end else if (first_beat) begin
      inj_live_reg <= inj_armed;
    end
  end

  always @(posedge clk) begin
    if (inj_taken) begin
      inj_tag_reg  <= inj_tag;
      inj_half_reg <= inj_half;
      inj_copy_reg <= inj_copy;
      inj_mask_reg <= inj_mask;
    end
  end

  // FILL ENCODE
  wire    [BEAT_CHECK_W-1:0] beat_check;
  reg     [ `LVL_BEAT_W-1:0] beat_flip_data;
  reg     [BEAT_CHECK_W-1:0] beat_flip_check;
  integer                    h;

  genvar half;
  generate
    for (half = 0; half < `LVL_BEAT_HALVES; half = half + 1) begin : g_encode
      wire [`LVL_HALF_W-1:0] unused_data;
      wire unused_single;
      wire unused_uncorrectable;
      wire unused_poisoned;
      wire [`LVL_SYND_W-1:0] unused_syndrome;

      lvl_secded u_encode (
          .s_data         (f1_data_reg[half*`LVL_HALF_W+:`LVL_HALF_W]),
          .s_check        ({`LVL_CHECK_W{1'b0}}),
          .s_poison       (1'b0),
          .m_check        (beat_check[half*`LVL_CHECK_W+:`LVL_CHECK_W]),
          .m_data         (unused_data),
          .m_single       (unused_single),
          .m_uncorrectable(unused_uncorrectable),
          .m_poisoned     (unused_poisoned),
          .m_syndrome     (unused_syndrome)
      );
    end
  endgenerate

  always @* begin
    beat_flip_data  = {`LVL_BEAT_W{1'b0}};
    beat_flip_check = {BEAT_CHECK_W{1'b0}};
    for (h = 0; h < `LVL_BEAT_HALVES; h = h + 1) begin
      if (inj_live_reg && !inj_tag_reg && (inj_half_reg == {f1_last_reg, h[2:0]})) begin
        beat_flip_data[h*`LVL_HALF_W+:`LVL_HALF_W] = inj_mask_reg[`LVL_HALF_W-1:0];
        beat_flip_check[h*`LVL_CHECK_W+:`LVL_CHECK_W] = inj_mask_reg[`LVL_CODE_W-1:`LVL_HALF_W];
      end
    end
  end

  // The tag flip rides with the last beat, because the next Grant can take
  // the injection registers before this one installs.
  wire tag_inject = inj_live_reg && inj_tag_reg && f1_last_reg;
  wire [`LVL_TAG_WORD_W-1:0] tag_flip = tag_inject ? inj_mask_reg : {`LVL_TAG_WORD_W{1'b0}};
  wire [`LVL_TAG_COPIES-1:0] tag_copies = !tag_inject ? {`LVL_TAG_COPIES{1'b0}} :
      (inj_copy_reg == `LVL_INJECT_COPY_ALL) ? {`LVL_TAG_COPIES{1'b1}} :
      ({{(`LVL_TAG_COPIES - 1) {1'b0}}, 1'b1} << inj_copy_reg);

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
    f2_data_reg    <= f1_data_reg ^ beat_flip_data;
    f2_check_reg   <= beat_check ^ beat_flip_check;
    f2_parity_reg  <= ^f1_line_reg[LINE_W-1:SET_W];
    f2_flip_reg    <= tag_flip;
    f2_copies_reg  <= tag_copies;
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
  assign fcam_upgrade = {f2_upgrade_reg, f1_upgrade_reg};

  // BANK WRITES
  // A beat that carries an error is not written, because an upgraded line
  // still holds valid shared data in that way.
  assign fbw_valid = f1_valid_reg && !f1_err_reg;
  assign fbw_part = f1_last_reg;
  assign fbw_set = f2_line_reg[SET_W-1:0];
  assign fbw_way = f2_way_reg;
  assign fbw_data = f2_data_reg;
  assign fbw_check = f2_check_reg;

  // INSTALL
  wire                  install = f2_valid_reg && f2_last_reg;

  // TAG REPAIR WRITE
  // A repair is taken in a cycle whose next cycle has no fill tag write,
  // and writes in that next cycle through the fill's tag-write port. The
  // way must still be valid, so every write by the miss unit to a way of the
  // repair queue is recorded, and the repair is dropped when its way was
  // written after its entry was queued.
  reg                   rep_valid_reg;
  reg                   rep_drop_reg;
  reg  [     SET_W-1:0] rep_set_reg;
  reg  [     WAY_W-1:0] rep_way_reg;
  reg  [`LVL_TAG_W-1:0] rep_tag_reg;
  reg                   rep_parity_reg;
  reg  [      KEEP-1:0] keep_last_valid_reg;
  reg  [KEEP*SET_W-1:0] keep_last_set_reg;
  reg  [KEEP*WAY_W-1:0] keep_last_way_reg;
  reg  [      KEEP-1:0] gone_reg;  // the kept way was written since it was queued

  function written;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    input fill;
    input [SET_W-1:0] fill_set;
    input [WAY_W-1:0] fill_way;
    input [INVALIDATES-1:0] valid;
    input [INVALIDATES*SET_W-1:0] sets;
    input [INVALIDATES*WAY_W-1:0] ways;
    integer i;
    begin
      written = fill && (fill_set == set) && (fill_way == way);
      for (i = 0; i < INVALIDATES; i = i + 1) begin
        if (valid[i] && (sets[i*SET_W+:SET_W] == set) && (ways[i*WAY_W+:WAY_W] == way)) begin
          written = 1'b1;
        end
      end
    end
  endfunction

  reg     [KEEP-1:0] keep_same;
  reg     [KEEP-1:0] gone_next;
  reg                rtw_gone;
  integer            k2;

  always @* begin
    rtw_gone = written(rtw_set, rtw_way, install, f2_line_reg[SET_W-1:0], f2_way_reg, inv_valid, inv_set, inv_way);
    for (k2 = 0; k2 < KEEP; k2 = k2 + 1) begin
      keep_same[k2] = keep_valid[k2] && keep_last_valid_reg[k2] &&
                      (keep_set[k2*SET_W+:SET_W] == keep_last_set_reg[k2*SET_W+:SET_W]) &&
                      (keep_way[k2*WAY_W+:WAY_W] == keep_last_way_reg[k2*WAY_W+:WAY_W]);
      gone_next[k2] = keep_valid[k2] && ((keep_same[k2] && gone_reg[k2]) || written(
        keep_set[k2*SET_W+:SET_W],
        keep_way[k2*WAY_W+:WAY_W],
        install,
        f2_line_reg[SET_W-1:0],
        f2_way_reg,
        inv_valid,
        inv_set,
        inv_way
      ));
      if (keep_same[k2] && gone_reg[k2] && (keep_set[k2*SET_W+:SET_W] == rtw_set) &&
          (keep_way[k2*WAY_W+:WAY_W] == rtw_way)) begin
        rtw_gone = 1'b1;
      end
    end
  end

  wire rep_take = rtw_valid && !rep_valid_reg && !(f1_valid_reg && f1_last_reg);

  wire rep_write = rep_valid_reg && !rep_drop_reg;

  // An invalidation in the write cycle itself leaves the repaired tag in an
  // invalid way, where nothing reads it, and the repair is reported as
  // dropped. The tag write is not gated by it to keep the probe and victim
  // paths off the tag write enable.
  wire rep_gone = rep_drop_reg || written(
      rep_set_reg, rep_way_reg, 1'b0, rep_set_reg, rep_way_reg, inv_valid, inv_set, inv_way
  );

  always @(posedge clk) begin
    if (rst) begin
      rep_valid_reg       <= 1'b0;
      keep_last_valid_reg <= {KEEP{1'b0}};
      gone_reg            <= {KEEP{1'b0}};
    end else begin
      rep_valid_reg       <= rep_take;
      keep_last_valid_reg <= keep_valid;
      gone_reg            <= gone_next;
    end
  end

  always @(posedge clk) begin
    keep_last_set_reg <= keep_set;
    keep_last_way_reg <= keep_way;
    if (rep_take) begin
      rep_drop_reg   <= rtw_gone;
      rep_set_reg    <= rtw_set;
      rep_way_reg    <= rtw_way;
      rep_tag_reg    <= rtw_tag;
      rep_parity_reg <= ^rtw_tag;
    end
  end

  assign rtw_ready = rep_valid_reg;
  assign rtw_dropped = rep_valid_reg && rep_gone;

  assign fil_valid = install || rep_write;
  assign fil_repair = rep_write;
  assign fil_tag_we = rep_write || !f2_err_any_reg;
  assign fil_set = rep_write ? rep_set_reg : f2_line_reg[SET_W-1:0];
  assign fil_way = rep_write ? rep_way_reg : f2_way_reg;
  assign fil_tag = rep_write ? rep_tag_reg : f2_line_reg[LINE_W-1:SET_W];
  assign fil_state = (rep_write || f2_err_any_reg) ? `LVL_MESI_I : f2_unique_reg ? `LVL_MESI_E : `LVL_MESI_S;
  assign fil_pf = !rep_write && f2_pf_reg && !f2_err_any_reg;
  assign fil_parity = rep_write ? rep_parity_reg : f2_parity_reg;
  assign fil_flip = rep_write ? {`LVL_TAG_WORD_W{1'b0}} : f2_flip_reg;
  assign fil_flip_copies = rep_write ? {`LVL_TAG_COPIES{1'b0}} : f2_copies_reg;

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
    end else if (install && !f2_err_any_reg) begin
      prot_count_reg <= {count_dec[(PROTECT-1)*COUNT_W-1:0], PROTECT_CYCLES[COUNT_W-1:0]};
    end else begin
      prot_count_reg <= count_dec;
    end
  end

  always @(posedge clk) begin
    if (install && !f2_err_any_reg) begin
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
  assign drop_valid = install && f2_err_any_reg && f2_upgrade_reg;
  assign drop_line = f2_line_reg;

endmodule
