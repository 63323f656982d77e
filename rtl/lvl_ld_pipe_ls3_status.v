// Load pipe LS3: fault, error and wait of the pipe's own part of a load.
`include "lvl_defs.vh"

module lvl_ld_pipe_ls3_status #(
    parameter HISTORY = 3
) (
    input wire clk,
    input wire rst,

    // LS3 STAGE
    input wire                      s_ls3_valid,
    input wire                      s_ls3_pair,
    input wire                      s_ls3_part1,
    input wire [     `LVL_OP_W-1:0] s_ls3_op,
    input wire [   `LVL_MASK_W-1:0] s_ls3_mask,
    input wire                      s_ls3_err,
    input wire                      s_ls3_first_split,
    input wire                      s_ls3_lr_mis,
    input wire                      s_ls3_gnt,
    input wire                      s_ls3_tlb_hit,
    input wire                      s_ls3_tlb_miss,
    input wire [`LVL_WALK_ID_W-1:0] s_ls3_walk_id,
    input wire                      s_ls3_mq_full,
    input wire                      s_ls3_pf,
    input wire                      s_ls3_af,
    input wire                      s_ls3_mmio,
    input wire                      s_ls3_hit,
    input wire                      s_ls3_mq,
    input wire                      s_ls3_fwd_req,
    input wire                      s_ls3_event,
    input wire [               1:0] s_ls3_mr_status,
    input wire [`LVL_MSHR_ID_W-1:0] s_ls3_mr_id,
    input wire                      s_ls3_mr_tag_bad,
    input wire                      s_ls3_fill_failed,
    input wire [     `LVL_WAYS-1:0] s_ls3_bad,
    input wire [    `LVL_WAY_W-1:0] s_ls3_way,
    input wire [    `LVL_SET_W-1:0] s_ls3_set,
    input wire [   `LVL_BANK_W-1:0] s_ls3_bank,
    input wire                      s_ls3_dirty,

    // DECODED HALVES
    input wire [            `LVL_BANK_HALVES-1:0] s_ls3_corrected,
    input wire [            `LVL_BANK_HALVES-1:0] s_ls3_uncorrectable,
    input wire [            `LVL_BANK_HALVES-1:0] s_ls3_poisoned,
    input wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] s_ls3_syndrome,

    // SQ FORWARDING
    input wire                     s_fwdr_hit,
    input wire [  `LVL_MASK_W-1:0] s_fwdr_mask,
    input wire                     s_fwdr_wait_data,
    input wire                     s_fwdr_wait_drain,
    input wire                     s_fwdr_pred_wait,
    input wire [`LVL_SQ_POS_W-1:0] s_fwdr_wait_pos,

    // WAKE AND END EVENTS
    input wire [               4*(HISTORY+1)-1:0] s_wk_valid,  // this cycle's slots first
    input wire [   4*(HISTORY+1)*`LVL_WAKE_W-1:0] s_wk_kind,
    input wire [4*(HISTORY+1)*`LVL_WAKE_ID_W-1:0] s_wk_id,
    input wire [                  `LVL_END_W-1:0] s_ras_end,

    // OWN PART STATUS
    output reg                       m_own_exc,
    output reg  [    `LVL_EXC_W-1:0] m_own_cause,
    output reg                       m_own_tlb,
    output reg                       m_own_ok,
    output reg                       m_own_fwd,
    output wire [   `LVL_WAIT_W-1:0] m_own_wait,
    output reg  [`LVL_WAKE_ID_W-1:0] m_own_wait_id,

    // ERROR REPORTS
    output wire [`LVL_BANK_HALVES-1:0] m_lde_valid,
    output wire [`LVL_BANK_HALVES-1:0] m_lde_uncorrectable,
    output wire [`LVL_BANK_HALVES*`LVL_SYND_W-1:0] m_lde_syndrome,
    output wire [`LVL_SET_W-1:0] m_lde_set,
    output wire [`LVL_WAY_W-1:0] m_lde_way,
    output wire [`LVL_BANK_W-1:0] m_lde_bank,
    output wire m_ltr_valid,
    output wire [`LVL_SET_W-1:0] m_ltr_set,
    output wire [`LVL_WAYS-1:0] m_ltr_ways
);

  localparam KIND_W = `LVL_WAKE_W;
  localparam WID_W = `LVL_WAKE_ID_W;
  localparam WAIT_W = `LVL_WAIT_W;
  localparam END_W = `LVL_END_W;
  localparam MASK_W = `LVL_MASK_W;
  localparam HALVES = `LVL_BANK_HALVES;
  localparam HALF_LANES = MASK_W / HALVES;
  localparam [1:0] MR_ATTACH = 2'd0;
  localparam [1:0] MR_ALLOC = 2'd1;
  localparam [1:0] MR_FULL = 2'd2;

  // END EVENTS
  // The end of a maintenance group or a tag repair is kept for the same
  // cycles as the wake slots.
  reg [END_W*HISTORY-1:0] end_hist_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_hist_reg <= {END_W * HISTORY{1'b0}};
    end else begin
      end_hist_reg <= {end_hist_reg[END_W*(HISTORY-1)-1:0], s_ras_end};
    end
  end

  wire [END_W*(HISTORY+1)-1:0] end_all = {end_hist_reg, s_ras_end};

  function automatic end_seen;
    input [WAIT_W-1:0] wait_kind;
    input [END_W*(HISTORY+1)-1:0] ev_end;
    integer e;
    begin
      end_seen = 1'b0;
      for (e = 0; e < HISTORY + 1; e = e + 1) begin
        if (wait_kind == `LVL_WAIT_MAINT && ev_end[e*END_W+`LVL_END_MAINT]) end_seen = 1'b1;
        if (wait_kind == `LVL_WAIT_REPAIR && ev_end[e*END_W+`LVL_END_REPAIR]) end_seen = 1'b1;
      end
    end
  endfunction

  // WAKE MATCH
  // A walk ID is waited on only without a TLB hit and an MSHR ID only with
  // one, so the two share a comparator. Store waits are matched below.
  wire [WID_W-1:0] unit_wait_id = s_ls3_tlb_hit ?
      {{(WID_W - `LVL_MSHR_ID_W) {1'b0}}, s_ls3_mr_id} :
      {{(WID_W - `LVL_WALK_ID_W) {1'b0}}, s_ls3_walk_id};
  reg walk_seen, any_walk_seen, fill_seen, put_ack_seen;
  reg [KIND_W-1:0] slot_kind;
  reg unit_same;
  integer slot;

  always @(*) begin
    walk_seen = 1'b0;
    any_walk_seen = 1'b0;
    fill_seen = 1'b0;
    put_ack_seen = 1'b0;
    for (slot = 0; slot < 4 * (HISTORY + 1); slot = slot + 1) begin
      slot_kind = s_wk_kind[slot*KIND_W+:KIND_W];
      unit_same = s_wk_id[slot*WID_W+:WID_W] == unit_wait_id;
      if (s_wk_valid[slot]) begin
        if (slot_kind == `LVL_WAKE_WALK) any_walk_seen = 1'b1;
        if (slot_kind == `LVL_WAKE_WALK && unit_same) walk_seen = 1'b1;
        if (slot_kind == `LVL_WAKE_FILL && unit_same) fill_seen = 1'b1;
        if (slot_kind == `LVL_WAKE_PUT_ACK && unit_same) put_ack_seen = 1'b1;
      end
    end
  end

  // TAG AND DATA ERRORS
  // A half counts as taken when a byte of the part comes from it and not
  // from the selected store.
  wire ls3_translated = s_ls3_tlb_hit && !s_ls3_pf && !s_ls3_af;
  wire ls3_tag_bad = |s_ls3_bad;
  reg [HALVES-1:0] half_read;
  reg [HALVES-1:0] half_taken;
  integer h;

  always @(*) begin
    for (h = 0; h < HALVES; h = h + 1) begin
      half_read[h] = |s_ls3_mask[h*HALF_LANES+:HALF_LANES];
      half_taken[h] = |(s_ls3_mask[h*HALF_LANES+:HALF_LANES] &
                        ~s_fwdr_mask[h*HALF_LANES+:HALF_LANES]);
    end
  end

  wire [HALVES-1:0] half_lost = s_ls3_poisoned | (s_ls3_uncorrectable & {HALVES{s_ls3_dirty}});
  wire data_lost = |(half_taken & half_lost);
  wire data_refetch = |(half_taken & s_ls3_uncorrectable);

  // OWN PART STATUS
  reg [WAIT_W-1:0] raw_wait;

  always @(*) begin
    m_own_exc = 1'b0;
    m_own_cause = `LVL_EXC_LD_ACCESS;
    m_own_tlb = 1'b0;
    m_own_ok = 1'b0;
    m_own_fwd = 1'b0;
    raw_wait = `LVL_WAIT_NONE;
    m_own_wait_id = {WID_W{1'b0}};
    if (s_ls3_lr_mis) begin
      m_own_exc   = 1'b1;
      m_own_cause = `LVL_EXC_LD_MISALIGN;
    end else if (s_ls3_err) begin
      m_own_exc = 1'b1;
    end else if (s_ls3_first_split) begin
      raw_wait = `LVL_WAIT_PAIR;
    end else if (s_ls3_tlb_hit && s_ls3_pf) begin
      m_own_exc   = 1'b1;
      m_own_cause = `LVL_EXC_LD_PAGE;
    end else if (s_ls3_tlb_hit && s_ls3_af) begin
      m_own_exc = 1'b1;
    end else if (!s_ls3_tlb_hit) begin
      m_own_tlb = 1'b1;
      if (s_ls3_tlb_miss && s_ls3_mq_full) begin
        raw_wait = `LVL_WAIT_TLB_ANY;
      end else if (s_ls3_tlb_miss) begin
        raw_wait = `LVL_WAIT_TLB;
        m_own_wait_id = {{(WID_W - `LVL_WALK_ID_W) {1'b0}}, s_ls3_walk_id};
      end
    end else if (s_ls3_mmio) begin
      // An MMIO access is one uncached read of its size, so an access that
      // needs two parts, and every LR, takes an access fault.
      if (s_ls3_pair || s_ls3_op == `LVL_OP_LR) begin
        m_own_exc = 1'b1;
      end else begin
        raw_wait = `LVL_WAIT_TURN;
      end
    end else if (ls3_tag_bad) begin
      raw_wait = `LVL_WAIT_REPAIR;
    end else if (s_ls3_event) begin
      raw_wait = `LVL_WAIT_NONE;
    end else if (s_ls3_fwd_req && s_fwdr_wait_data) begin
      raw_wait = `LVL_WAIT_ST_DATA;
      m_own_wait_id = s_fwdr_wait_pos;
    end else if (s_ls3_fwd_req && s_fwdr_wait_drain) begin
      raw_wait = `LVL_WAIT_ST_DRAIN;
      m_own_wait_id = s_fwdr_wait_pos;
    end else if (s_ls3_fwd_req && s_fwdr_pred_wait) begin
      raw_wait = `LVL_WAIT_ST_ADDR;
      m_own_wait_id = s_fwdr_wait_pos;
    end else if (s_ls3_fwd_req && s_fwdr_hit) begin
      m_own_ok  = 1'b1;
      m_own_fwd = 1'b1;
    end else if (!s_ls3_gnt) begin
      raw_wait = `LVL_WAIT_NONE;
    end else if (s_ls3_hit) begin
      if (data_lost) begin
        m_own_exc = 1'b1;
      end else if (data_refetch) begin
        raw_wait = `LVL_WAIT_MAINT;
      end else begin
        m_own_ok = 1'b1;
      end
    end else if (s_ls3_mq && s_ls3_mr_tag_bad) begin
      raw_wait = `LVL_WAIT_REPAIR;
    end else if (s_ls3_mq) begin
      case (s_ls3_mr_status)
        MR_ATTACH, MR_ALLOC: begin
          if (s_ls3_fill_failed) begin
            m_own_exc = 1'b1;
          end else begin
            raw_wait = `LVL_WAIT_MISS;
            m_own_wait_id = {{(WID_W - `LVL_MSHR_ID_W) {1'b0}}, s_ls3_mr_id};
          end
        end
        // The LQ gives the miss pipe the line of the part named in bit 0
        MR_FULL: begin
          raw_wait = `LVL_WAIT_MSHR_FULL;
          m_own_wait_id = {{(WID_W - 1) {1'b0}}, s_ls3_part1};
        end
        default: begin
          raw_wait = `LVL_WAIT_WB;
          m_own_wait_id = {{(WID_W - `LVL_MSHR_ID_W) {1'b0}}, s_ls3_mr_id};
        end
      endcase
    end

    // An LR takes bytes from the store queue only on a line that the L1D holds. Otherwise
    // it could reserve a line whose probe has sent its snoop but not yet its ack, and no
    // later event would clear the reservation, so it replays instead.
    if (s_ls3_op == `LVL_OP_LR && !s_ls3_hit) begin
      m_own_ok  = 1'b0;
      m_own_fwd = 1'b0;
    end
  end

  // A wake that came while the load was in flight makes it replay at once.
  // An MSHR_FULL wait is kept, because the miss pipe hands a stored waiter
  // the next free MSHR and a replay would only compete with it.
  reg wake_hit;

  always @(*) begin
    case (raw_wait)
      `LVL_WAIT_TLB: wake_hit = walk_seen;
      `LVL_WAIT_TLB_ANY: wake_hit = any_walk_seen;
      `LVL_WAIT_MISS: wake_hit = fill_seen;
      `LVL_WAIT_WB: wake_hit = put_ack_seen;
      default: wake_hit = 1'b0;
    endcase
  end

  wire [WAIT_W-1:0] kept_wait = (wake_hit || end_seen(raw_wait, end_all)) ? `LVL_WAIT_NONE : raw_wait;

  // STORE WAKE
  // The SQ position comes last, so every slot is qualified by the wait kind
  // first and the position meets only its comparator and the OR of slots.
  wire st_data_wait = raw_wait == `LVL_WAIT_ST_DATA;
  wire st_addr_wait = raw_wait == `LVL_WAIT_ST_ADDR;
  reg [KIND_W-1:0] st_kind;
  reg st_woken;
  integer st_slot;

  always @(*) begin
    st_woken = 1'b0;
    for (st_slot = 0; st_slot < 4 * (HISTORY + 1); st_slot = st_slot + 1) begin
      st_kind = s_wk_kind[st_slot*KIND_W+:KIND_W];
      if (s_wk_valid[st_slot] && s_wk_id[st_slot*WID_W+:WID_W] == s_fwdr_wait_pos &&
          ((st_kind == `LVL_WAKE_ST_DATA && st_data_wait) ||
           (st_kind == `LVL_WAKE_ST_ADDR && st_addr_wait)))
        st_woken = 1'b1;
    end
  end

  assign m_own_wait = st_woken ? `LVL_WAIT_NONE : kept_wait;

  // ERROR REPORTS
  // A pass reports the halves it read from a hit way whose set had good
  // parity. Poisoned halves were counted when they were poisoned.
  wire ls3_read = s_ls3_valid && s_ls3_hit && ls3_translated && !s_ls3_mmio && !ls3_tag_bad;

  assign m_lde_valid = {HALVES{ls3_read}} & half_read & (s_ls3_corrected | s_ls3_uncorrectable);
  assign m_lde_uncorrectable = s_ls3_uncorrectable & m_lde_valid;
  assign m_lde_syndrome = s_ls3_syndrome;
  assign m_lde_set = s_ls3_set;
  assign m_lde_way = s_ls3_way;
  assign m_lde_bank = s_ls3_bank;

  assign m_ltr_valid = s_ls3_valid && ls3_tag_bad;
  assign m_ltr_set = s_ls3_set;
  assign m_ltr_ways = s_ls3_bad;

endmodule
