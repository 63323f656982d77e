// MSHR file: line CAM, allocation and entry state.
`include "lvl_defs.vh"

module lvl_miss_mshr #(
    parameter MSHR_ENTRIES = 16,
    parameter LOCKS = 6,
    parameter KEEP_SLOTS = `LVL_KEEP_SLOTS
) (
    input clk,
    input rst,

    // LOAD MISSES, LS1
    input      [                        1:0] mq_valid,
    input      [          2*`LVL_LINE_W-1:0] mq_line,
    input      [ 2*`LVL_WAYS*`LVL_TAG_W-1:0] ldt_tags,
    input      [2*`LVL_WAYS*`LVL_MESI_W-1:0] ldt_state,
    input      [          2*`LVL_PLRU_W-1:0] ldt_plru,
    input      [            2*`LVL_WAYS-1:0] ldt_skip,
    input      [            2*`LVL_WAYS-1:0] ldt_bad,
    output     [                        3:0] mr_status,
    output     [       2*`LVL_MSHR_ID_W-1:0] mr_id,
    output reg [                        1:0] mr_tag_bad,

    // OLDEST LOAD WAITING FOR AN MSHR
    input                       mw_valid,
    input  [  `LVL_LQ_ID_W-1:0] mw_lq_id,
    input  [   `LVL_LINE_W-1:0] mw_line,
    output                      mg_valid,
    output [  `LVL_LQ_ID_W-1:0] mg_lq_id,
    output [`LVL_MSHR_ID_W-1:0] mg_mshr_id,

    // OWNERSHIP REQUESTS AND PREFETCH
    input                           own_valid,
    input      [   `LVL_LINE_W-1:0] own_line,
    output reg [               1:0] own_status,
    output reg [`LVL_MSHR_ID_W-1:0] own_id,
    output                          own_tag_bad,
    input                           pf_valid,
    input      [   `LVL_LINE_W-1:0] pf_line,

    // PREFETCH REQUESTS
    input                                         pfq_valid,
    input      [                 `LVL_LINE_W-1:0] pfq_line,
    output                                        pfq_ready,
    input                                         pfq_cancel,
    input      [              `LVL_MSHR_ID_W-1:0] pfq_reserve,
    input      [                 2*`LVL_PA_W-1:0] mmio_base,
    input      [                 2*`LVL_PA_W-1:0] mmio_mask,
    input      [                             1:0] mmio_en,
    input      [            `LVL_MAX_THREADS-1:0] resv_valid,
    input      [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] resv_line,
    output reg                                    pfq_sent,
    output reg [                             1:0] pfq_useful,

    // LOCKED LINES
    input [            LOCKS-1:0] lk_valid,
    input [LOCKS*`LVL_LINE_W-1:0] lk_line,

    // MISS PIPE TAG READ
    output                             t3m_valid,
    output                             t3m_pf,
    output [           `LVL_SET_W-1:0] t3m_set,
    input                              t3m_gnt,
    input  [ `LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags,
    input  [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state,
    input  [          `LVL_PLRU_W-1:0] t3r_plru,
    input  [            `LVL_WAYS-1:0] t3r_bad,

    // TAG REPAIR REQUEST AND END
    output                  v1_bad,
    output [`LVL_SET_W-1:0] mtr_set,
    output [ `LVL_WAYS-1:0] mtr_ways,
    input                   repair_end,

    // WAYS UNDER REPAIR, BEING RETIRED OR DISABLED
    input [           KEEP_SLOTS-1:0] keep_valid,
    input [KEEP_SLOTS*`LVL_SET_W-1:0] keep_set,
    input [KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way,
    input [       `LVL_WAY_SLOTS-1:0] way_disable,

    // WAYS OF AN EVICTION AND OF A MAINTENANCE GROUP HELD BY AN MSHR OR A FILL
    input  [`LVL_SET_W-1:0] evq_set,
    input  [`LVL_WAY_W-1:0] evq_way,
    output                  evq_held,
    input  [`LVL_SET_W-1:0] mnt_set,
    input  [`LVL_WAY_W-1:0] mnt_way,
    output                  mnt_held,

    // FILL PIPELINE
    input                        fill_free_valid,
    input [  `LVL_MSHR_ID_W-1:0] fill_free_id,
    input                        err_free_valid,
    input [  `LVL_MSHR_ID_W-1:0] err_free_id,
    input [                 1:0] fcam_valid,
    input [   2*`LVL_LINE_W-1:0] fcam_line,
    input [2*`LVL_MSHR_ID_W-1:0] fcam_id,
    input [    2*`LVL_WAY_W-1:0] fcam_way,
    input [                 1:0] fcam_upgrade,
    input [    MSHR_ENTRIES-1:0] wake_block,
    input [                 7:0] prot_valid,
    input [    8*`LVL_SET_W-1:0] prot_set,
    input [    8*`LVL_WAY_W-1:0] prot_way,

    // WRITEBACK BUFFER
    input  [            `LVL_WB_ENTRIES-1:0] wb_busy,
    input  [            `LVL_WB_ENTRIES-1:0] wb_reading,
    input  [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    input                                    wb_free_valid,
    input  [               `LVL_WB_ID_W-1:0] wb_free_id,
    output                                   wba_valid,
    output [                `LVL_LINE_W-1:0] wba_line,
    output [                 `LVL_WAY_W-1:0] wba_way,

    // PROBE PIPELINE EXCLUSION
    input                  prb_set_valid,
    input [`LVL_SET_W-1:0] prb_set,
    input                  prb_way_valid,
    input [`LVL_SET_W-1:0] prb_way_set,
    input [`LVL_WAY_W-1:0] prb_way,

    // EVICTION
    input                    snq_room,
    output                   vic_valid,
    output [ `LVL_SET_W-1:0] vic_set,
    output [ `LVL_WAY_W-1:0] vic_way,
    output                   evict_valid,
    output [`LVL_LINE_W-1:0] evict_line,

    // REQUEST CHANNEL
    input                       req_sent_valid,
    input  [`LVL_MSHR_ID_W-1:0] req_sent_id,
    input  [               5:0] req_credit,
    input                       new_room,
    output                      new_valid,
    output [`LVL_MSHR_ID_W-1:0] new_id,
    output [   `LVL_LINE_W-1:0] new_line,
    output                      new_getm,
    input                       new_sent,

    // ENTRY STATE
    output [            MSHR_ENTRIES-1:0] mshr_ready,
    output                                mshr_victim_rd,
    output [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    output [ MSHR_ENTRIES*`LVL_WAY_W-1:0] mshr_way,
    output [            MSHR_ENTRIES-1:0] mshr_getm,
    output [            MSHR_ENTRIES-1:0] mshr_upgrade,
    output [            MSHR_ENTRIES-1:0] mshr_pf,

    // EVENTS
    output                      free_valid,
    output [`LVL_MSHR_ID_W-1:0] free_id,
    output                      done_valid,
    output [`LVL_MSHR_ID_W-1:0] done_id,
    output                      retry_valid,
    output [`LVL_MSHR_ID_W-1:0] retry_id
);

  localparam ID_W = `LVL_MSHR_ID_W;
  localparam N = MSHR_ENTRIES;
  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam TAGS_W = `LVL_WAYS * `LVL_TAG_W;
  localparam STATE_W = `LVL_WAYS * `LVL_MESI_W;
  localparam OWN_LOAD_GRANTS = 2;

  localparam [1:0] PHASE_VICTIM = 2'd0;  // victim not chosen yet
  localparam [1:0] PHASE_WB = 2'd1;  // dirty victim being read
  localparam [1:0] PHASE_READY = 2'd2;  // request may leave
  localparam [1:0] PHASE_SENT = 2'd3;  // waiting for the Grant

  localparam [1:0] MR_ATTACH = 2'd0;
  localparam [1:0] MR_ALLOC = 2'd1;
  localparam [1:0] MR_FULL = 2'd2;
  localparam [1:0] MR_WB = 2'd3;

  `include "lvl_entry_bit.vh"

  // ENTRY REGISTERS
  reg     [             N-1:0] valid_reg;
  reg     [      N*LINE_W-1:0] line_reg;
  reg     [       N*WAY_W-1:0] way_reg;
  reg     [           N*2-1:0] phase_reg;
  reg     [             N-1:0] getm_reg;
  reg     [             N-1:0] upgrade_reg;
  reg     [N*`LVL_WB_ID_W-1:0] wbid_reg;
  reg     [             N-1:0] mark_reg;  // allocated by a prefetch request, no load joined

  // PENDING OWNERSHIP AND PREFETCH
  reg                          own_pend_reg;
  reg     [        LINE_W-1:0] own_pend_line_reg;
  reg     [               2:0] own_grants_reg;
  reg                          pf_pend_reg;
  reg     [        LINE_W-1:0] pf_line_reg;

  // FREE ENTRIES
  // A freed entry is reused only once its fill event is out, so that no new
  // waiter sees the old fill's event. The load pipes also skip an entry in
  // the cycle its event is on the wake bus, one cycle after it leaves
  // wake_block, because a load that joins in LS1 the entry that the other
  // pipe allocates there counts that cycle's events and would take an old
  // fill's error as its own.
  reg     [             N-1:0] wake_now_reg;
  wire    [             N-1:0] free_vec = ~valid_reg & ~wake_block;
  wire    [             N-1:0] pipe_vec = free_vec & ~wake_now_reg;
  reg     [          ID_W-1:0] free_lo;  // first free entry for the pipes
  reg     [          ID_W-1:0] free_hi;  // last free entry for the pipes
  reg     [          ID_W-1:0] side_lo;
  reg     [          ID_W-1:0] side_hi;
  integer                      f;

  always @* begin
    free_lo = {ID_W{1'b0}};
    free_hi = {ID_W{1'b0}};
    side_lo = {ID_W{1'b0}};
    side_hi = {ID_W{1'b0}};
    for (f = N - 1; f >= 0; f = f - 1) begin
      if (pipe_vec[f]) begin
        free_lo = f[ID_W-1:0];
      end
      if (free_vec[f]) begin
        side_lo = f[ID_W-1:0];
      end
    end
    for (f = 0; f < N; f = f + 1) begin
      if (pipe_vec[f]) begin
        free_hi = f[ID_W-1:0];
      end
      if (free_vec[f]) begin
        side_hi = f[ID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wake_now_reg <= {N{1'b0}};
    end else begin
      wake_now_reg <= wake_block;
    end
  end

  wire free_any = |pipe_vec;
  wire free_two = free_any && (free_lo != free_hi);
  wire side_any = |free_vec;
  wire block_loads = own_pend_reg && (own_grants_reg >= OWN_LOAD_GRANTS);

  // While a load or writer waits for a freed MSHR, the pipes allocate none,
  // so a younger miss can never take the entry that the oldest waiter needs.
  wire pipe_hold = mw_valid || own_pend_reg;

  // SIDE REQUESTER: OWN, PENDING OWN, OLDEST WAITING LOAD, PREFETCH
  // A prefetch request comes last and is dropped whenever it cannot have
  // the side at once.
  // The other requesters are ranked without the ownership request, whose
  // valid arrives late and then only masks them.
  wire side_own = own_valid;
  wire v1_load;
  wire v1_pf;
  wire v1_pfq;
  wire pfq_want;
  wire pfq_fit;
  wire pf_owned;
  wire [LINE_W-1:0] v1_lookup_line;
  wire rest_pend = own_pend_reg && (block_loads || !v1_load);
  wire rest_mw = !rest_pend && v1_load;
  wire rest_pf = !rest_pend && !rest_mw && v1_pf && !pf_owned && !v1_bad;
  wire rest_pfq = !rest_pend && !rest_mw && !rest_pf && pfq_want;
  wire rest_valid = rest_pend || rest_mw || rest_pf || rest_pfq;
  wire [LINE_W-1:0] rest_line = rest_pend ? own_pend_line_reg : (rest_mw || v1_pfq) ? v1_lookup_line : pf_line_reg;

  wire side_pend = !side_own && rest_pend;
  wire side_mw = !side_own && rest_mw;
  wire side_pf = !side_own && rest_pf;
  wire side_pfq = !side_own && rest_pfq;
  wire [LINE_W-1:0] side_line = side_own ? own_line : rest_line;

  // TAG PARITY OF THE LOAD MISSES
  // A load whose copy has bad parity in a valid way of its set allocates
  // nothing, and its pipe is told so beside the answer.
  wire [1:0] mq_bad = {|ldt_bad[`LVL_WAYS+:`LVL_WAYS], |ldt_bad[0+:`LVL_WAYS]};

  always @(posedge clk) begin
    if (rst) begin
      mr_tag_bad <= 2'b00;
    end else begin
      mr_tag_bad <= mq_valid & mq_bad;
    end
  end

  // LINE CAM AND ANSWERS
  wire [LINE_W-1:0] line0 = mq_line[0+:LINE_W];
  wire [LINE_W-1:0] line1 = mq_line[LINE_W+:LINE_W];
  wire alloc0;
  wire alloc1;
  wire [ID_W-1:0] slot1;
  wire [1:0] status0;
  wire [ID_W-1:0] id0;
  wire [1:0] status1;
  wire [ID_W-1:0] id1;
  wire same01;
  wire [ID_W:0] mshr_hit0;
  wire [ID_W:0] mshr_hit1;
  wire attachs;
  wire wbs;
  wire [`LVL_WB_ID_W-1:0] wbs_id;
  wire allocs;
  wire [ID_W-1:0] slots;
  wire [ID_W-1:0] ids;
  wire [ID_W:0] mshr_hits;
  wire rest_answer;

  lvl_miss_cam #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_cam (
      .mq_valid   (mq_valid),
      .mq_line    (mq_line),
      .mq_bad     (mq_bad),
      .own_valid  (own_valid),
      .own_line   (own_line),
      .rest_valid (rest_valid),
      .rest_line  (rest_line),
      .rest_load  (rest_mw),
      .mshr_valid (valid_reg),
      .mshr_line  (line_reg),
      .fcam_valid (fcam_valid),
      .fcam_line  (fcam_line),
      .fcam_id    (fcam_id),
      .wb_busy    (wb_busy),
      .wb_line    (wb_line),
      .free_any   (free_any),
      .free_two   (free_two),
      .free_lo    (free_lo),
      .free_hi    (free_hi),
      .side_any   (side_any),
      .side_lo    (side_lo),
      .side_hi    (side_hi),
      .pipe_hold  (pipe_hold),
      .block_loads(block_loads),
      .alloc0     (alloc0),
      .alloc1     (alloc1),
      .slot1      (slot1),
      .status0    (status0),
      .id0        (id0),
      .status1    (status1),
      .id1        (id1),
      .same01     (same01),
      .mshr_hit0  (mshr_hit0),
      .mshr_hit1  (mshr_hit1),
      .attachs    (attachs),
      .wbs        (wbs),
      .wbs_id     (wbs_id),
      .allocs     (allocs),
      .slots      (slots),
      .ids        (ids),
      .mshr_hits  (mshr_hits),
      .rest_answer(rest_answer)
  );

  wire side_getm = !side_mw && !side_pfq;
  // A waiting load whose lookup met bad parity takes nothing and asks again
  // after the repair. The gate comes last, off the side's line CAM.
  wire side_mw_go = side_mw && !v1_bad;
  // A prefetch request whose line or victim fails in V1 writes no entry, and
  // neither does one whose GetS cannot leave in this cycle. Its MMIO check
  // and cancel then hold for the GetS, which an MMIO register write could
  // otherwise overtake. It also yields the cycle to a load pipe that
  // allocates.
  wire pfq_go = pfq_fit && new_room && !alloc0 && !alloc1;
  wire side_alloc = allocs && !(side_pfq && !pfq_go) && !(side_mw && v1_bad);
  wire pfq_alloc = side_pfq && side_alloc;

  // VICTIMS FROM THE LOADS' OWN TAG READS
  // Each pipe finds a victim in its own tag read, and the pipe that
  // allocates first is picked at the end, because the line CAM that decides
  // it waits for the DTLB.
  wire [1:0] pipe_ok;
  wire [2*WAY_W-1:0] pipe_way;
  wire [2*`LVL_MESI_W-1:0] pipe_way_state;
  wire [2*`LVL_TAG_W-1:0] pipe_tag;

  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_load_victim
      wire [SET_W-1:0] set = mq_line[pipe*LINE_W+:SET_W];
      wire [TAGS_W-1:0] tags = ldt_tags[pipe*TAGS_W+:TAGS_W];
      wire [STATE_W-1:0] state = ldt_state[pipe*STATE_W+:STATE_W];

      wire found;
      wire [WAY_W-1:0] way;
      wire [`LVL_MESI_W-1:0] way_state;

      // A way whose tag the load did not read is never its victim.
      lvl_miss_victim #(
          .MSHR_ENTRIES(MSHR_ENTRIES),
          .LOCKS       (LOCKS),
          .KEEP_SLOTS  (KEEP_SLOTS)
      ) u_victim (
          .set_index    (set),
          .set_tags     (tags),
          .state        (state),
          .plru         (ldt_plru[pipe*`LVL_PLRU_W+:`LVL_PLRU_W]),
          .skip         (ldt_skip[pipe*`LVL_WAYS+:`LVL_WAYS]),
          .mshr_valid   (valid_reg),
          .mshr_phase   (phase_reg),
          .mshr_line    (line_reg),
          .mshr_way     (way_reg),
          .fcam_valid   (fcam_valid),
          .fcam_line    (fcam_line),
          .fcam_way     (fcam_way),
          .lk_valid     (lk_valid),
          .lk_line      (lk_line),
          .prot_valid   (prot_valid),
          .prot_set     (prot_set),
          .prot_way     (prot_way),
          .prb_set_valid(prb_set_valid),
          .prb_set      (prb_set),
          .prb_way_valid(prb_way_valid),
          .prb_way_set  (prb_way_set),
          .prb_way      (prb_way),
          .keep_valid   (keep_valid),
          .keep_set     (keep_set),
          .keep_way     (keep_way),
          .way_disable  (way_disable),
          .found        (found),
          .way          (way),
          .way_state    (way_state)
      );

      assign pipe_ok[pipe] = found && ((way_state != `LVL_MESI_M) || wb_free_valid);
      assign pipe_way[pipe*WAY_W+:WAY_W] = way;
      assign pipe_way_state[pipe*`LVL_MESI_W+:`LVL_MESI_W] = way_state;
      assign pipe_tag[pipe*`LVL_TAG_W+:`LVL_TAG_W] = tags[way*`LVL_TAG_W+:`LVL_TAG_W];
    end
  endgenerate

  wire first_pipe = !alloc0;
  wire load_first = alloc0 || alloc1;
  wire [SET_W-1:0] load_set = first_pipe ? line1[SET_W-1:0] : line0[SET_W-1:0];
  wire [WAY_W-1:0] load_way = pipe_way[first_pipe*WAY_W+:WAY_W];
  wire [`LVL_MESI_W-1:0] load_way_state = pipe_way_state[first_pipe*`LVL_MESI_W+:`LVL_MESI_W];
  wire [`LVL_TAG_W-1:0] load_tag = pipe_tag[first_pipe*`LVL_TAG_W+:`LVL_TAG_W];
  wire load_takes = load_first && pipe_ok[first_pipe] && snq_room;

  // MISS PIPE
  wire [ID_W-1:0] v1_id;
  wire v1_done;
  wire v1_upgrade;
  wire v1_takes;
  wire v1_takes_fit;
  wire [WAY_W-1:0] v1_hit_way;
  wire v1_victim_fit;
  wire [SET_W-1:0] v1_set;
  wire [WAY_W-1:0] v1_way;
  wire [`LVL_MESI_W-1:0] v1_way_state;
  wire [`LVL_TAG_W-1:0] v1_way_tag;
  wire [`LVL_LQ_ID_W-1:0] v1_lq_id;

  wire blocked_valid;
  wire [SET_W-1:0] blocked_set;

  lvl_miss_pipe #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .LOCKS       (LOCKS),
      .KEEP_SLOTS  (KEEP_SLOTS)
  ) u_pipe (
      .clk           (clk),
      .rst           (rst),
      .mshr_valid    (valid_reg),
      .mshr_phase    (phase_reg),
      .mshr_line     (line_reg),
      .mshr_way      (way_reg),
      .mshr_getm     (getm_reg),
      .mw_request    (mw_valid),
      .mw_lq_id      (mw_lq_id),
      .mw_line       (mw_line),
      .pf_pend       (pf_pend_reg),
      .pf_line       (pf_line_reg),
      .pfq_valid     (pfq_valid),
      .pfq_line      (pfq_line),
      .pfq_ready     (pfq_ready),
      .pfq_cancel    (pfq_cancel),
      .pfq_reserve   (pfq_reserve),
      .mmio_base     (mmio_base),
      .mmio_mask     (mmio_mask),
      .mmio_en       (mmio_en),
      .resv_valid    (resv_valid),
      .resv_line     (resv_line),
      .t3m_valid     (t3m_valid),
      .t3m_pf        (t3m_pf),
      .t3m_set       (t3m_set),
      .t3m_gnt       (t3m_gnt),
      .t3r_tags      (t3r_tags),
      .t3r_state     (t3r_state),
      .t3r_plru      (t3r_plru),
      .t3r_bad       (t3r_bad),
      .v1_bad        (v1_bad),
      .blocked_valid (blocked_valid),
      .blocked_set   (blocked_set),
      .mtr_set       (mtr_set),
      .mtr_ways      (mtr_ways),
      .repair_end    (repair_end),
      .keep_valid    (keep_valid),
      .keep_set      (keep_set),
      .keep_way      (keep_way),
      .way_disable   (way_disable),
      .fcam_valid    (fcam_valid),
      .fcam_line     (fcam_line),
      .fcam_way      (fcam_way),
      .lk_valid      (lk_valid),
      .lk_line       (lk_line),
      .prot_valid    (prot_valid),
      .prot_set      (prot_set),
      .prot_way      (prot_way),
      .prb_set_valid (prb_set_valid),
      .prb_set       (prb_set),
      .prb_way_valid (prb_way_valid),
      .prb_way_set   (prb_way_set),
      .prb_way       (prb_way),
      .wb_busy       (wb_busy),
      .wb_line       (wb_line),
      .wb_free_valid (wb_free_valid),
      .snq_room      (snq_room),
      .load_takes    (load_takes),
      .own_pend      (own_pend_reg),
      .req_credit    (req_credit),
      .v1_load       (v1_load),
      .v1_pf         (v1_pf),
      .v1_lq_id      (v1_lq_id),
      .v1_lookup_line(v1_lookup_line),
      .pf_owned      (pf_owned),
      .v1_id         (v1_id),
      .v1_done       (v1_done),
      .v1_upgrade    (v1_upgrade),
      .v1_takes      (v1_takes),
      .v1_takes_fit  (v1_takes_fit),
      .v1_hit_way    (v1_hit_way),
      .v1_victim_fit (v1_victim_fit),
      .v1_set        (v1_set),
      .v1_way        (v1_way),
      .v1_way_state  (v1_way_state),
      .v1_way_tag    (v1_way_tag),
      .v1_pfq        (v1_pfq),
      .pfq_want      (pfq_want),
      .pfq_fit       (pfq_fit)
  );

  // The oldest waiting load or the prefetch takes its victim here when it
  // gets an MSHR.
  wire side_fit = (side_mw || side_pf || side_pfq) && side_alloc && v1_victim_fit;
  wire side_takes = side_fit && !load_takes;

  // EVICTION
  // A victim of the load pipes comes first, and load_takes, which waits for
  // the load misses' line CAM, picks it at the end.
  wire v1_evicts = v1_takes_fit || side_fit;
  wire [SET_W-1:0] victim_set = load_takes ? load_set : v1_set;
  wire [WAY_W-1:0] victim_way = load_takes ? load_way : v1_way;
  wire [`LVL_MESI_W-1:0] victim_state = load_takes ? load_way_state : v1_way_state;
  wire [`LVL_TAG_W-1:0] victim_tag = load_takes ? load_tag : v1_way_tag;
  wire victim_dirty = (victim_state == `LVL_MESI_M);

  assign vic_valid = load_takes ? (load_way_state != `LVL_MESI_I) : (v1_evicts && (v1_way_state != `LVL_MESI_I));
  assign vic_set = victim_set;
  assign vic_way = victim_way;
  assign evict_valid = vic_valid;
  assign evict_line = {victim_tag, victim_set};
  assign wba_valid = load_takes ? (load_way_state == `LVL_MESI_M) : (v1_evicts && (v1_way_state == `LVL_MESI_M));
  assign wba_line = {victim_tag, victim_set};
  assign wba_way = victim_way;

  wire [1:0] victim_phase = victim_dirty ? PHASE_WB : PHASE_READY;

  // ENTRY UPDATE
  wire [N-1:0] alloc_bit0 = alloc0 ? entry_bit(free_lo) : {N{1'b0}};
  wire [N-1:0] alloc_bit1 = alloc1 ? entry_bit(slot1) : {N{1'b0}};
  wire [N-1:0] alloc_bits = side_alloc ? entry_bit(slots) : {N{1'b0}};
  wire [N-1:0] alloc_mask = alloc_bit0 | alloc_bit1 | alloc_bits;
  wire [N-1:0] fill_clear = fill_free_valid ? entry_bit(fill_free_id) : {N{1'b0}};
  wire [N-1:0] error_clear = err_free_valid ? entry_bit(err_free_id) : {N{1'b0}};
  wire [N-1:0] done_clear = v1_done ? entry_bit(v1_id) : {N{1'b0}};
  wire [N-1:0] valid_clear = fill_clear | error_clear | done_clear;
  wire [N-1:0] valid_set = alloc_mask;
  wire [N-1:0] getm_set = (side_alloc && side_getm) ? entry_bit(slots) : {N{1'b0}};
  wire [N-1:0] upgrade_set = v1_upgrade ? entry_bit(v1_id) : {N{1'b0}};

  integer e;
  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {N{1'b0}};
      phase_reg <= {(N * 2) {1'b0}};
    end else begin
      for (e = 0; e < N; e = e + 1) begin
        if ((phase_reg[e*2+:2] == PHASE_WB) && !wb_reading[wbid_reg[e*`LVL_WB_ID_W+:`LVL_WB_ID_W]]) begin
          phase_reg[e*2+:2] <= PHASE_READY;
        end
      end
      if (req_sent_valid) begin
        phase_reg[req_sent_id*2+:2] <= PHASE_SENT;
      end
      valid_reg <= (valid_reg & ~valid_clear) | valid_set;
      if (v1_upgrade) begin
        phase_reg[v1_id*2+:2] <= PHASE_READY;
      end
      if (v1_takes) begin
        phase_reg[v1_id*2+:2] <= victim_phase;
      end
      if (alloc0) begin
        phase_reg[free_lo*2+:2] <= (load_takes && !first_pipe) ? victim_phase : PHASE_VICTIM;
      end
      if (alloc1) begin
        phase_reg[slot1*2+:2] <= (load_takes && first_pipe) ? victim_phase : PHASE_VICTIM;
      end
      if (side_alloc) begin
        phase_reg[slots*2+:2] <= !side_takes ? PHASE_VICTIM : new_sent ? PHASE_SENT : victim_phase;
      end
    end
  end

  always @(posedge clk) begin
    if (v1_upgrade) begin
      way_reg[v1_id*WAY_W+:WAY_W] <= v1_hit_way;
    end
    if (v1_takes) begin
      way_reg[v1_id*WAY_W+:WAY_W] <= v1_way;
      wbid_reg[v1_id*`LVL_WB_ID_W+:`LVL_WB_ID_W] <= wb_free_id;
    end
    if (alloc0) begin
      line_reg[free_lo*LINE_W+:LINE_W] <= line0;
      way_reg[free_lo*WAY_W+:WAY_W] <= load_way;
      wbid_reg[free_lo*`LVL_WB_ID_W+:`LVL_WB_ID_W] <= wb_free_id;
    end
    if (alloc1) begin
      line_reg[slot1*LINE_W+:LINE_W] <= line1;
      way_reg[slot1*WAY_W+:WAY_W] <= load_way;
      wbid_reg[slot1*`LVL_WB_ID_W+:`LVL_WB_ID_W] <= wb_free_id;
    end
    if (side_alloc) begin
      line_reg[slots*LINE_W+:LINE_W] <= side_line;
      way_reg[slots*WAY_W+:WAY_W] <= v1_way;
      wbid_reg[slots*`LVL_WB_ID_W+:`LVL_WB_ID_W] <= wb_free_id;
    end
    getm_reg <= (getm_reg & ~alloc_mask) | getm_set;
    upgrade_reg <= (upgrade_reg & ~alloc_mask) | upgrade_set;
  end

  // PENDING OWNERSHIP REQUEST AND PREFETCH
  // An ownership request that finds no MSHR is kept, and after at most two
  // more load grants the loads are held off until it has one.
  wire own_full = side_own && !attachs && !wbs && !allocs;
  wire pend_done = side_pend && (attachs || wbs || allocs);
  wire [2:0] load_grants = {2'b00, alloc0} + {2'b00, alloc1} + {2'b00, mg_valid};

  always @(posedge clk) begin
    if (rst) begin
      own_pend_reg   <= 1'b0;
      own_grants_reg <= 3'd0;
      pf_pend_reg    <= 1'b0;
    end else begin
      own_pend_reg <= !pend_done && (own_pend_reg || own_full);
      if (!own_pend_reg || pend_done) begin
        own_grants_reg <= 3'd0;
      end else if (own_grants_reg < OWN_LOAD_GRANTS) begin
        own_grants_reg <= ((own_grants_reg + load_grants) > OWN_LOAD_GRANTS) ? OWN_LOAD_GRANTS[2:0] :
                          (own_grants_reg + load_grants);
      end
      pf_pend_reg <= pf_pend_reg ? !(side_pf || (v1_pf && (pf_owned || v1_bad))) : pf_valid;
    end
  end

  always @(posedge clk) begin
    if (own_full && !own_pend_reg) begin
      own_pend_line_reg <= own_line;
    end
    if (pf_valid && !pf_pend_reg) begin
      pf_line_reg <= pf_line;
    end
  end

  // PREFETCH MARKS
  // A demand load that joins a marked MSHR clears its mark. An ownership
  // request that meets it leaves the mark alone.
  wire [N-1:0] join0 = (mq_valid[0] && mshr_hit0[ID_W]) ? entry_bit(mshr_hit0[ID_W-1:0]) : {N{1'b0}};
  wire [N-1:0] join1 = (mq_valid[1] && !same01 && mshr_hit1[ID_W]) ? entry_bit(mshr_hit1[ID_W-1:0]) : {N{1'b0}};
  wire [N-1:0] joins = (side_mw_go && mshr_hits[ID_W]) ? entry_bit(mshr_hits[ID_W-1:0]) : {N{1'b0}};
  wire [N-1:0] mark_join = mark_reg & (join0 | join1 | joins);
  wire [N-1:0] mark_set = pfq_alloc ? entry_bit(slots) : {N{1'b0}};

  reg [1:0] useful_count;
  integer u;

  always @* begin
    useful_count = 2'd0;
    for (u = 0; u < N; u = u + 1) begin
      useful_count = useful_count + {1'b0, mark_join[u]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mark_reg   <= {N{1'b0}};
      pfq_sent   <= 1'b0;
      pfq_useful <= 2'd0;
    end else begin
      mark_reg   <= (mark_reg & ~mark_join & ~alloc_mask) | mark_set;
      pfq_sent   <= pfq_alloc;
      pfq_useful <= useful_count;
    end
  end

  // An eviction waits while an MSHR or a fill holds its way, because the
  // fill of an upgrade writes that way again. A maintenance group ends
  // without action on a way taken as a victim. An upgrade keeps the line
  // the group holds locked, so it does not count there.
  function way_held;
    input [SET_W-1:0] set;
    input [WAY_W-1:0] way;
    input victims_only;
    integer x;
    begin
      way_held = 1'b0;
      for (x = 0; x < N; x = x + 1) begin
        if (valid_reg[x] && (phase_reg[x*2+:2] != PHASE_VICTIM) && (line_reg[x*LINE_W+:SET_W] == set) &&
            (way_reg[x*WAY_W+:WAY_W] == way) && !(victims_only && upgrade_reg[x])) begin
          way_held = 1'b1;
        end
      end
      for (x = 0; x < 2; x = x + 1) begin
        if (fcam_valid[x] && (fcam_line[x*LINE_W+:SET_W] == set) && (fcam_way[x*WAY_W+:WAY_W] == way) &&
            !(victims_only && fcam_upgrade[x])) begin
          way_held = 1'b1;
        end
      end
    end
  endfunction

  assign evq_held = way_held(evq_set, evq_way, 1'b0);
  assign mnt_held = way_held(mnt_set, mnt_way, 1'b1);

  // RESPONSES
  reg [1:0] mr_status_reg[0:1];
  reg [ID_W-1:0] mr_id_reg[0:1];

  // A waiting load's request with a clean victim is offered to the channel
  // in its allocation cycle.
  assign new_valid = side_fit && (v1_way_state != `LVL_MESI_M) && !load_takes;
  assign new_id = slots;
  assign new_line = side_line;
  assign new_getm = side_getm;

  // The MSHR goes to the waiting load in the same cycle, so the load queue
  // can offer its next waiting load one cycle later.
  assign mg_valid = side_mw_go && rest_answer;
  assign mg_lq_id = v1_lq_id;
  assign mg_mshr_id = ids;

  always @(posedge clk) begin
    mr_status_reg[0] <= status0;
    mr_status_reg[1] <= status1;
    mr_id_reg[0]     <= id0;
    mr_id_reg[1]     <= id1;
    own_id           <= wbs ? {{(ID_W - `LVL_WB_ID_W) {1'b0}}, wbs_id} : ids;
    own_status       <= attachs ? MR_ATTACH : wbs ? MR_WB : allocs ? MR_ALLOC : MR_FULL;
  end

  // OWNERSHIP IN A BLOCKED SET
  // An ownership request that would allocate in the set whose miss-pipe
  // lookup met bad parity is told to wait for the end of a repair. The entry
  // is still allocated and waits for the repair like the entry of a load, so
  // the retry attaches to it. The flag is withheld when a repair ends in the
  // request or the answer cycle, because the drain would miss that end and
  // then falls back on the fill of the entry.
  reg own_tag_bad_reg;

  always @(posedge clk) begin
    if (rst) begin
      own_tag_bad_reg <= 1'b0;
    end else begin
      own_tag_bad_reg <= own_valid && allocs && !attachs && !wbs && blocked_valid &&
                         (own_line[SET_W-1:0] == blocked_set) && !repair_end;
    end
  end

  assign own_tag_bad = own_tag_bad_reg && !repair_end;

  assign mr_status = {mr_status_reg[1], mr_status_reg[0]};
  assign mr_id = {mr_id_reg[1], mr_id_reg[0]};

  // ENTRY STATE AND EVENTS
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_ready
      assign mshr_ready[entry] = valid_reg[entry] && (phase_reg[entry*2+:2] == PHASE_READY);
    end
  endgenerate

  reg victim_rd;
  integer v;

  always @* begin
    victim_rd = 1'b0;
    for (v = 0; v < N; v = v + 1) begin
      if (valid_reg[v] && (phase_reg[v*2+:2] == PHASE_WB)) begin
        victim_rd = 1'b1;
      end
    end
  end

  assign mshr_victim_rd = victim_rd;
  assign mshr_line = line_reg;
  assign mshr_way = way_reg;
  assign mshr_getm = getm_reg;
  assign mshr_upgrade = upgrade_reg;
  assign mshr_pf = mark_reg;

  assign free_valid = fill_free_valid;
  assign free_id = fill_free_id;
  assign done_valid = v1_done;
  assign done_id = v1_id;

  // A resolved pending ownership request is announced as a freed MSHR, so
  // the drain asks again and finds it.
  assign retry_valid = pend_done;
  assign retry_id = ids;

endmodule
