// Miss pipe: third tag copy reads for MSHRs and side requests, and the V1 decision.
`include "lvl_defs.vh"

module lvl_miss_pipe #(
    parameter MSHR_ENTRIES = 16,
    parameter LOCKS = 6,
    parameter KEEP_SLOTS = `LVL_KEEP_SLOTS
) (
    input clk,
    input rst,

    // ENTRIES
    input [            MSHR_ENTRIES-1:0] mshr_valid,
    input [          MSHR_ENTRIES*2-1:0] mshr_phase,
    input [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input [ MSHR_ENTRIES*`LVL_WAY_W-1:0] mshr_way,
    input [            MSHR_ENTRIES-1:0] mshr_getm,

    // OLDEST WAITING LOAD AND OWNERSHIP PREFETCH
    input                    mw_request,
    input [`LVL_LQ_ID_W-1:0] mw_lq_id,
    input [ `LVL_LINE_W-1:0] mw_line,
    input                    pf_pend,
    input [ `LVL_LINE_W-1:0] pf_line,

    // PREFETCH REQUEST
    input                                     pfq_valid,
    input  [                 `LVL_LINE_W-1:0] pfq_line,
    output                                    pfq_ready,
    input                                     pfq_cancel,
    input  [              `LVL_MSHR_ID_W-1:0] pfq_reserve,
    input  [                 2*`LVL_PA_W-1:0] mmio_base,
    input  [                 2*`LVL_PA_W-1:0] mmio_mask,
    input  [                             1:0] mmio_en,
    input  [            `LVL_MAX_THREADS-1:0] resv_valid,
    input  [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] resv_line,

    // THIRD TAG COPY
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
    output                  blocked_valid,
    output [`LVL_SET_W-1:0] blocked_set,
    output [`LVL_SET_W-1:0] mtr_set,
    output [ `LVL_WAYS-1:0] mtr_ways,
    input                   repair_end,

    // WAYS UNDER REPAIR, BEING RETIRED OR DISABLED
    input [           KEEP_SLOTS-1:0] keep_valid,
    input [KEEP_SLOTS*`LVL_SET_W-1:0] keep_set,
    input [KEEP_SLOTS*`LVL_WAY_W-1:0] keep_way,
    input [       `LVL_WAY_SLOTS-1:0] way_disable,

    // WAYS HELD ELSEWHERE
    input [                  1:0] fcam_valid,
    input [    2*`LVL_LINE_W-1:0] fcam_line,
    input [     2*`LVL_WAY_W-1:0] fcam_way,
    input [            LOCKS-1:0] lk_valid,
    input [LOCKS*`LVL_LINE_W-1:0] lk_line,
    input [                  7:0] prot_valid,
    input [     8*`LVL_SET_W-1:0] prot_set,
    input [     8*`LVL_WAY_W-1:0] prot_way,
    input                         prb_set_valid,
    input [       `LVL_SET_W-1:0] prb_set,
    input                         prb_way_valid,
    input [       `LVL_SET_W-1:0] prb_way_set,
    input [       `LVL_WAY_W-1:0] prb_way,

    // WRITEBACK BUFFER AND SNOOP ROOM
    input [            `LVL_WB_ENTRIES-1:0] wb_busy,
    input [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    input                                   wb_free_valid,
    input                                   snq_room,

    // VICTIM TAKEN BY A LOAD PIPE THIS CYCLE
    input load_takes,

    // OTHER DEMAND AND REQUEST CREDITS
    input own_pend,
    input [5:0] req_credit,

    // V1 LOOKUP FOR THE WAITING LOAD OR THE PREFETCH
    output                    v1_load,
    output                    v1_pf,
    output [`LVL_LQ_ID_W-1:0] v1_lq_id,
    output [ `LVL_LINE_W-1:0] v1_lookup_line,
    output                    pf_owned,

    // V1 ENTRY
    output [`LVL_MSHR_ID_W-1:0] v1_id,
    output                      v1_done,
    output                      v1_upgrade,
    output                      v1_takes,
    output                      v1_takes_fit,
    output [    `LVL_WAY_W-1:0] v1_hit_way,

    // V1 VICTIM
    output                   v1_victim_fit,
    output [ `LVL_SET_W-1:0] v1_set,
    output [ `LVL_WAY_W-1:0] v1_way,
    output [`LVL_MESI_W-1:0] v1_way_state,
    output [ `LVL_TAG_W-1:0] v1_way_tag,

    // PREFETCH REQUEST CHECKS: REGISTERED STATE, THEN TAGS AND VICTIM
    output v1_pfq,
    output pfq_want,
    output pfq_fit
);

  localparam ID_W = `LVL_MSHR_ID_W;
  localparam N = MSHR_ENTRIES;
  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam TAG_W = `LVL_TAG_W;
  localparam PA_W = `LVL_PA_W;
  localparam OFF_W = `LVL_LINE_OFF_W;

  localparam [1:0] PHASE_VICTIM = 2'd0;
  localparam [1:0] PHASE_SENT = 2'd3;

  `include "lvl_entry_bit.vh"

  // V1 REGISTERS
  reg                        v1_valid_reg;
  reg     [        ID_W-1:0] v1_id_reg;
  reg                        v1_mw_reg;  // a line lookup, else a pending entry
  reg                        v1_pf_reg;  // the line lookup is for the ownership prefetch
  reg                        v1_pfq_reg;  // the line lookup is for a prefetch request
  reg                        v1_mmio_reg;
  reg                        v1_cancel_reg;
  reg     [`LVL_LQ_ID_W-1:0] v1_lq_id_reg;
  reg     [      LINE_W-1:0] v1_mw_line_reg;
  reg                        v0_turn_reg;

  // V0: tag read for the oldest waiting load or a pending entry
  // Entries that still need a victim take the tag port in rotation. With a
  // fixed order, reused low entries could keep a high one from ever finding
  // a victim in a busy set.
  wire    [           N-1:0] v1_onehot = (v1_valid_reg && !v1_mw_reg) ? entry_bit(v1_id_reg) : {N{1'b0}};
  reg     [           N-1:0] pending_vec;
  reg     [           N-1:0] pend_after_reg;  // entries after the one served last
  reg     [        ID_W-1:0] pending_id;
  reg                        pending_late;
  integer                    p;

  // BLOCKED SET
  // A set whose lookup met bad tag parity is not looked up again for an
  // entry or the waiting load until a repair ends. One set is kept, and a
  // second one only costs its requesters another lookup.
  reg                        blocked_valid_reg;
  reg     [       SET_W-1:0] blocked_set_reg;

  wire                       mw_valid = mw_request && !(blocked_valid_reg && (mw_line[SET_W-1:0] == blocked_set_reg));

  assign blocked_valid = blocked_valid_reg;
  assign blocked_set   = blocked_set_reg;

  always @* begin
    for (p = 0; p < N; p = p + 1) begin
      pending_vec[p] = mshr_valid[p] && (mshr_phase[p*2+:2] == PHASE_VICTIM) &&
                       !(blocked_valid_reg && (mshr_line[p*LINE_W+:SET_W] == blocked_set_reg));
    end
    pending_vec  = pending_vec & ~v1_onehot;
    pending_late = |(pending_vec & pend_after_reg);
    pending_id   = {ID_W{1'b0}};
    for (p = N - 1; p >= 0; p = p - 1) begin
      if (pending_vec[p] && (pend_after_reg[p] || !pending_late)) begin
        pending_id = p[ID_W-1:0];
      end
    end
  end

  // The oldest waiting load and the entries that still need a victim take
  // turns at the tag port. The ownership prefetch comes next and a prefetch
  // request last, and both yield to the drain there.
  wire v0_pending = (|pending_vec) && (!mw_valid || !v0_turn_reg);
  wire v0_pf = !(|pending_vec) && !mw_valid && pf_pend && !(v1_valid_reg && v1_pf_reg);
  wire v0_pfq = !(|pending_vec) && !mw_valid && !pf_pend && pfq_valid;
  assign t3m_valid = (|pending_vec) || mw_valid || v0_pf || v0_pfq;
  assign t3m_pf = v0_pf || v0_pfq;
  assign t3m_set   = v0_pending ? mshr_line[pending_id*LINE_W+:SET_W] :
                     mw_valid ? mw_line[SET_W-1:0] :
                     v0_pfq ? pfq_line[SET_W-1:0] : pf_line[SET_W-1:0];
  assign pfq_ready = v0_pfq && t3m_gnt;

  // V0 MMIO CHECK
  // The request is checked against the MMIO registers of its V0 cycle. A
  // register write in V0 or V1 cancels it, so the check still holds in the
  // cycle after V1, when a GETS sent at once is on the channel.
  reg [1:0] region_hit;
  integer r;

  always @* begin
    for (r = 0; r < 2; r = r + 1) begin
      region_hit[r] = mmio_en[r] && ~|((pfq_line ^ mmio_base[r*PA_W+OFF_W+:LINE_W]) & mmio_mask[r*PA_W+OFF_W+:LINE_W]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      v1_valid_reg      <= 1'b0;
      v1_pfq_reg        <= 1'b0;
      blocked_valid_reg <= 1'b0;
      v0_turn_reg       <= 1'b0;
      pend_after_reg    <= {N{1'b0}};
    end else begin
      v1_valid_reg <= t3m_valid && t3m_gnt;
      v1_pfq_reg   <= pfq_ready;
      if (v1_bad) begin
        blocked_valid_reg <= 1'b1;
      end else if (repair_end) begin
        blocked_valid_reg <= 1'b0;
      end
      if (t3m_valid && t3m_gnt && (|pending_vec) && mw_valid) begin
        v0_turn_reg <= !v0_turn_reg;
      end
      if (t3m_valid && t3m_gnt && v0_pending) begin
        for (p = 0; p < N; p = p + 1) begin
          pend_after_reg[p] <= (p > pending_id);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (v1_bad) begin
      blocked_set_reg <= v1_set;
    end
    if (t3m_valid && t3m_gnt) begin
      v1_id_reg <= pending_id;
      v1_mw_reg <= !v0_pending;
      v1_pf_reg <= v0_pf;
      v1_lq_id_reg <= mw_lq_id;
      v1_mw_line_reg <= v0_pf ? pf_line : v0_pfq ? pfq_line : mw_line;
      v1_mmio_reg <= |region_hit;
      v1_cancel_reg <= pfq_cancel;
    end
  end

  // V1: decide from the third tag copy
  wire [LINE_W-1:0] v1_line = v1_mw_reg ? v1_mw_line_reg : mshr_line[v1_id_reg*LINE_W+:LINE_W];
  wire v1_entry = v1_valid_reg && !v1_mw_reg;
  wire v1_getm = |(mshr_getm & entry_bit(v1_id_reg));
  reg [`LVL_WAYS-1:0] v1_match;
  reg [WAY_W-1:0] hit_way;
  reg [`LVL_MESI_W-1:0] hit_state;
  integer w;

  always @* begin
    hit_way   = {WAY_W{1'b0}};
    hit_state = `LVL_MESI_I;
    for (w = 0; w < `LVL_WAYS; w = w + 1) begin
      v1_match[w] = (t3r_tags[w*`LVL_TAG_W+:`LVL_TAG_W] == v1_line[LINE_W-1:SET_W]) &&
                    (t3r_state[w*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I);
      if (v1_match[w]) begin
        hit_way   = w[WAY_W-1:0];
        hit_state = t3r_state[w*`LVL_MESI_W+:`LVL_MESI_W];
      end
    end
  end

  wire v1_found;

  lvl_miss_victim #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .LOCKS       (LOCKS),
      .KEEP_SLOTS  (KEEP_SLOTS)
  ) u_victim (
      .set_index    (v1_set),
      .set_tags     (t3r_tags),
      .state        (t3r_state),
      .plru         (t3r_plru),
      .skip         ({`LVL_WAYS{1'b0}}),
      .mshr_valid   (mshr_valid),
      .mshr_phase   (mshr_phase),
      .mshr_line    (mshr_line),
      .mshr_way     (mshr_way),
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
      .found        (v1_found),
      .way          (v1_way),
      .way_state    (v1_way_state)
  );

  // A line that is present, or that was evicted to the writeback buffer
  // after the entry was allocated, needs no request. The entry is released
  // with a fill event so that its waiters look again.
  reg v1_in_wb;
  integer b;

  always @* begin
    v1_in_wb = 1'b0;
    for (b = 0; b < `LVL_WB_ENTRIES; b = b + 1) begin
      if (wb_busy[b] && (wb_line[b*LINE_W+:LINE_W] == v1_line)) begin
        v1_in_wb = 1'b1;
      end
    end
  end

  // The ownership prefetch first looks up its line and is dropped when the
  // line is held E or M, so it takes no MSHR and raises no event.
  wire v1_hit = |v1_match;
  wire v1_dirty = (v1_way_state == `LVL_MESI_M);
  assign pf_owned = v1_hit && ((hit_state == `LVL_MESI_E) || (hit_state == `LVL_MESI_M));
  // A lookup that meets bad parity in a valid way of its set neither ends,
  // upgrades nor takes a victim there, because a flipped tag can name any
  // line and is the writeback address of a dirty victim.
  assign v1_bad = v1_valid_reg && (|t3r_bad);
  assign mtr_set = v1_set;
  assign mtr_ways = t3r_bad;
  assign v1_done = v1_entry && !v1_bad && ((v1_hit && (!v1_getm || (hit_state != `LVL_MESI_S))) || v1_in_wb);
  assign v1_upgrade = v1_entry && !v1_bad && !v1_done && v1_hit && !load_takes;
  // A load pipe's victim comes first. The fit leaves it out, so that the
  // eviction can take load_takes last.
  assign v1_victim_fit = !v1_bad && !v1_hit && v1_found && snq_room && (!v1_dirty || wb_free_valid);
  assign v1_takes_fit = v1_entry && !v1_done && v1_victim_fit;
  assign v1_takes = v1_takes_fit && !load_takes;

  assign v1_load = v1_valid_reg && v1_mw_reg && !v1_pf_reg && !v1_pfq_reg;
  assign v1_pf = v1_valid_reg && v1_mw_reg && v1_pf_reg && pf_pend;
  assign v1_lq_id = v1_lq_id_reg;
  assign v1_lookup_line = v1_mw_line_reg;
  assign v1_id = v1_id_reg;
  assign v1_hit_way = hit_way;
  assign v1_set = v1_line[SET_W-1:0];
  assign v1_way_tag = t3r_tags[v1_way*`LVL_TAG_W+:`LVL_TAG_W];

  // V1 CHECKS OF A PREFETCH REQUEST
  // Every valid way is compared with the LR reservations beside the victim
  // choice, so only the select by the victim way comes after it.
  reg [`LVL_WAYS-1:0] resv_way;
  integer v, t;

  always @* begin
    resv_way = {`LVL_WAYS{1'b0}};
    for (v = 0; v < `LVL_WAYS; v = v + 1) begin
      for (t = 0; t < `LVL_MAX_THREADS; t = t + 1) begin
        if (resv_valid[t] && (resv_line[t*LINE_W+:SET_W] == v1_set) &&
            (resv_line[t*LINE_W+SET_W+:TAG_W] == t3r_tags[v*TAG_W+:TAG_W]) &&
            (t3r_state[v*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I)) begin
          resv_way[v] = 1'b1;
        end
      end
    end
  end

  // MSHRs, writeback entries and credits kept for demand misses
  reg [ID_W:0] free_count;
  reg [6:0] credit_need;  // one REQ credit per unsent MSHR request, and two more
  reg [2:0] wb_free_count;
  integer c;

  always @* begin
    free_count  = {(ID_W + 1) {1'b0}};
    credit_need = 7'd2;
    for (c = 0; c < N; c = c + 1) begin
      free_count  = free_count + {{ID_W{1'b0}}, !mshr_valid[c]};
      credit_need = credit_need + {6'd0, mshr_valid[c] && (mshr_phase[c*2+:2] != PHASE_SENT)};
    end
    wb_free_count = 3'd0;
    for (c = 0; c < `LVL_WB_ENTRIES; c = c + 1) begin
      wb_free_count = wb_free_count + {2'b00, !wb_busy[c]};
    end
  end

  // DROP REASONS
  wire pfq_present = v1_hit;
  wire pfq_no_victim = !v1_found || load_takes || !snq_room;
  wire pfq_dirty = v1_dirty;
  wire pfq_reserved = resv_way[v1_way];
  wire pfq_reserve_low = (free_count <= {1'b0, pfq_reserve});
  wire pfq_waiter = mw_request || own_pend;
  wire pfq_wb_low = (wb_free_count < 3'd2);
  wire pfq_credit_low = ({1'b0, req_credit} < credit_need);
  wire pfq_mmio = v1_mmio_reg;
  wire pfq_cancelled = v1_cancel_reg || pfq_cancel;

  // The checks on registered state decide whether the request asks for the
  // side at all, and those on the tag read only gate its entry write, which
  // keeps the tag read off the side's line CAM. The credit count is deep
  // enough to be kept off it too.
  assign pfq_want = v1_pfq_reg && !pfq_reserve_low && !pfq_waiter && !pfq_wb_low && !pfq_mmio && !pfq_cancelled;
  assign v1_pfq   = v1_pfq_reg;
  assign pfq_fit  = !v1_bad && !pfq_present && !pfq_no_victim && !pfq_dirty && !pfq_reserved && !pfq_credit_low;

endmodule
