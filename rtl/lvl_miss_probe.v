// Probe pipeline: lookup in the third tag copy, state change, acknowledgement.
`include "lvl_defs.vh"

module lvl_miss_probe #(
    parameter LOCKS = 6
) (
    input clk,
    input rst,

    // PROBE CHANNEL
    input                        prb_valid,
    input      [`LVL_LINE_W-1:0] prb_line,
    input                        prb_op,
    output reg                   prb_credit,

    // THIRD TAG COPY
    output                             t3p_valid,
    output [           `LVL_SET_W-1:0] t3p_set,
    input                              t3p_gnt,
    input  [ `LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags,
    input  [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state,
    input  [            `LVL_WAYS-1:0] t3r_bad,

    // TAG REPAIR REQUEST AND END
    output                  mtr_valid,
    output [`LVL_SET_W-1:0] mtr_set,
    output [ `LVL_WAYS-1:0] mtr_ways,
    input                   repair_end,

    // LINE EVICTION
    input                    evq_valid,
    input                    evq_drop,
    input  [ `LVL_SET_W-1:0] evq_set,
    input  [ `LVL_WAY_W-1:0] evq_way,
    input  [`LVL_LINE_W-1:0] evq_line,
    input                    evq_held,
    input                    evq_reserved,
    input                    evq_group_lock,
    input                    evq_recovery,
    input                    evq_refilled,
    output                   evq_ready,
    input                    wb_free_valid,
    output                   ewb_valid,

    // LOCKED LINES
    input [            LOCKS-1:0] lk_valid,
    input [LOCKS*`LVL_LINE_W-1:0] lk_line,
    input                         mnd_valid,
    input [      `LVL_LINE_W-1:0] mnd_line,

    // WRITEBACK BUFFER
    input  [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    input  [            `LVL_WB_ENTRIES-1:0] wb_probed,
    input  [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    output                                   ptake_valid,
    output [               `LVL_WB_ID_W-1:0] ptake_id,
    output                                   pfree_valid,
    output [               `LVL_WB_ID_W-1:0] pfree_id,

    // DATA READ
    output                  prd_valid,
    output                  prd_request,
    output [`LVL_SET_W-1:0] prd_set,
    output [`LVL_WAY_W-1:0] prd_way,
    input                   prd_ready,
    input                   prd_busy,

    // STATE WRITE AND SNOOP
    output                   psw_valid,
    output [ `LVL_SET_W-1:0] psw_set,
    output [ `LVL_WAY_W-1:0] psw_way,
    output [`LVL_MESI_W-1:0] psw_state,
    output                   psnp_valid,
    output [`LVL_LINE_W-1:0] psnp_line,
    input                    snq_room,
    input                    snq_empty,

    // VICTIM EXCLUSION
    output                  prb_set_valid,
    output [`LVL_SET_W-1:0] prb_set,
    output                  prb_way_valid,
    output [`LVL_SET_W-1:0] prb_way_set,
    output [`LVL_WAY_W-1:0] prb_way,

    // ACKNOWLEDGEMENT
    output                    ack_valid,
    output                    ack_has_data,
    output                    ack_from_wb,
    output [`LVL_WB_ID_W-1:0] ack_wb_id,
    output [ `LVL_LINE_W-1:0] ack_line,
    input                     ack_sent,

    // PUTM STARTING THIS CYCLE
    input                    putm_sent_valid,
    input [`LVL_WB_ID_W-1:0] putm_sent_id
);

  localparam LINE_W = `LVL_LINE_W;
  localparam SET_W = `LVL_SET_W;
  localparam WAY_W = `LVL_WAY_W;
  localparam DEPTH = `LVL_PROBE_CREDITS;

  localparam [1:0] WB_READ = 2'd1;
  localparam [1:0] WB_DATA = 2'd2;
  localparam [1:0] WB_ADDR = 2'd3;

  // PROBE BUFFER
  reg [DEPTH-1:0] fifo_valid_reg;
  reg [LINE_W-1:0] fifo_line_reg[0:DEPTH-1];
  reg [DEPTH-1:0] fifo_op_reg;

  wire [LINE_W-1:0] head_line = fifo_line_reg[0];
  wire head_op = fifo_op_reg[0];

  // WAITS AT P0
  // A probe waits for a lock to drop, for a victim read to finish, and for
  // the PutAck of a line whose PutM has been sent.
  reg head_locked;
  reg head_wb_wait;
  integer i;

  always @* begin
    head_locked  = 1'b0;
    head_wb_wait = 1'b0;
    for (i = 0; i < LOCKS; i = i + 1) begin
      if (lk_valid[i] && (lk_line[i*LINE_W+:LINE_W] == head_line)) begin
        head_locked = 1'b1;
      end
    end
    for (i = 0; i < `LVL_WB_ENTRIES; i = i + 1) begin
      if ((wb_line[i*LINE_W+:LINE_W] == head_line) &&
          ((wb_state[i*2+:2] == WB_READ) || (wb_state[i*2+:2] == WB_ADDR) || wb_probed[i])) begin
        head_wb_wait = 1'b1;
      end
    end
  end

  reg p1_valid_reg;
  reg ack_valid_reg;
  reg ack_has_data_reg;
  reg ack_from_wb_reg;
  reg ack_wait_read_reg;
  reg [`LVL_WB_ID_W-1:0] ack_wb_id_reg;
  reg [LINE_W-1:0] ack_line_reg;
  reg [WAY_W-1:0] ack_way_reg;

  // A probe that met bad tag parity waits for the end of a repair, and the
  // probes behind it wait in order. An eviction goes ahead of the probes, so
  // that a stream of probes cannot keep it out. An eviction that waits for a
  // drain's lock, for an MSHR or a fill to release its way, or for a free
  // writeback entry stays out of P0 and lets the probes pass, since the
  // drain or the MSHR can wait for a Grant that follows a probe and an entry
  // is freed only by a PutAck. The held eviction stays out of P0 even when a
  // probe has emptied its way, so no Grant is installed in a retired way.
  reg wait_repair_reg;
  reg p1_evict_reg;
  reg evict_wb_reg;  // the queued eviction met its line in M
  reg evict_locked;

  always @* begin
    evict_locked = 1'b0;
    for (i = 0; i < LOCKS; i = i + 1) begin
      if (lk_valid[i] && (lk_line[i*LINE_W+:LINE_W] == evq_line)) begin
        evict_locked = 1'b1;
      end
    end
  end

  // A lost tag has no trusted address to match a lock with.
  wire evict_wait_lock = !evq_drop && evict_locked && !evq_group_lock;
  wire evict_wait_held = evq_held && !evq_recovery;
  wire evict_wait_wb = evict_wb_reg && !wb_free_valid;
  wire evict_go = evq_valid && !evict_wait_lock && !evict_wait_held && !evict_wait_wb;

  // A maintenance group that has decided has made its writes, and a clean
  // recovery keeps its lock until its eviction, which can wait for an
  // upgrade or behind a held retirement. A probe passes such a lock, since
  // nothing more is written under it.
  wire group_pass = mnd_valid && (mnd_line == head_line);
  wire head_wait_lock = head_locked && !group_pass;

  wire evict_p0 = evict_go && !p1_valid_reg;
  wire probe_p0 = fifo_valid_reg[0] && !p1_valid_reg && !ack_valid_reg && !head_wait_lock &&
                  !head_wb_wait && !prd_busy && !wait_repair_reg && !evict_go;

  assign t3p_valid = evict_p0 || probe_p0;
  assign t3p_set   = evict_go ? evq_set : head_line[SET_W-1:0];

  // P1 LOOKUP
  reg [`LVL_WAYS-1:0] match;
  reg [WAY_W-1:0] hit_way;
  reg [`LVL_MESI_W-1:0] hit_state;
  reg p1_locked;
  reg wb_take;
  reg wb_wait;
  reg [`LVL_WB_ID_W-1:0] wb_id;

  always @* begin
    hit_way   = {WAY_W{1'b0}};
    hit_state = `LVL_MESI_I;
    for (i = 0; i < `LVL_WAYS; i = i + 1) begin
      match[i] = (t3r_tags[i*`LVL_TAG_W+:`LVL_TAG_W] == head_line[LINE_W-1:SET_W]) &&
                 (t3r_state[i*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I);
      if (match[i]) begin
        hit_way   = i[WAY_W-1:0];
        hit_state = t3r_state[i*`LVL_MESI_W+:`LVL_MESI_W];
      end
    end
    p1_locked = 1'b0;
    for (i = 0; i < LOCKS; i = i + 1) begin
      if (lk_valid[i] && (lk_line[i*LINE_W+:LINE_W] == head_line)) begin
        p1_locked = 1'b1;
      end
    end
    wb_take = 1'b0;
    wb_wait = 1'b0;
    wb_id   = {`LVL_WB_ID_W{1'b0}};
    for (i = 0; i < `LVL_WB_ENTRIES; i = i + 1) begin
      if (wb_line[i*LINE_W+:LINE_W] == head_line) begin
        if ((wb_state[i*2+:2] == WB_DATA) && !wb_probed[i] &&
            !(putm_sent_valid && (putm_sent_id == i[`LVL_WB_ID_W-1:0]))) begin
          wb_take = 1'b1;
          wb_id   = i[`LVL_WB_ID_W-1:0];
        end else if (wb_state[i*2+:2] != 2'd0) begin
          wb_wait = 1'b1;
        end
      end
    end
  end

  wire hit = |match;
  wire change = !wb_take && hit && ((hit_state != `LVL_MESI_S) || (head_op == `LVL_PROBE_TO_I));
  wire probe_p1 = p1_valid_reg && !p1_evict_reg;
  wire tag_bad = |t3r_bad;
  wire p1_wait_lock = p1_locked && !group_pass;
  wire p1_done = probe_p1 && !tag_bad && !p1_wait_lock && !wb_wait && (!change || snq_room);
  wire dirty = hit && (hit_state == `LVL_MESI_M);

  // EVICTION AT P1
  // The way is dropped to I whatever its tag says. A line in M leaves
  // through a writeback entry with the address it was given, unless its tag
  // was lost. Every state waits for the lock of a drain, which could
  // otherwise make an E line M after its invalidation.
  wire [`LVL_MESI_W-1:0] evict_state = t3r_state[evq_way*`LVL_MESI_W+:`LVL_MESI_W];
  wire evict_idle = (evict_state == `LVL_MESI_I);
  wire evict_wb = !evq_drop && (evict_state == `LVL_MESI_M);
  wire evict_void = evq_recovery && (evq_reserved || evq_refilled);

  wire evict_p1 = p1_valid_reg && p1_evict_reg;
  wire evict_done = evict_p1 && (evict_idle || evict_void ||
      (!evict_wait_held && !evict_wait_lock && snq_room && (!evict_wb || wb_free_valid)));
  wire evict_change = evict_done && !evict_idle && !evict_void;

  assign evq_ready = evict_done;
  assign ewb_valid = evict_change && evict_wb;

  // STATE WRITE AND SNOOP
  assign psw_valid = (p1_done && change) || evict_change;
  assign psw_set = evict_p1 ? evq_set : head_line[SET_W-1:0];
  assign psw_way = evict_p1 ? evq_way : hit_way;
  assign psw_state = (!evict_p1 && (head_op == `LVL_PROBE_TO_S) && (hit_state != `LVL_MESI_S)) ?
                     `LVL_MESI_S : `LVL_MESI_I;
  assign psnp_valid = psw_valid;
  assign psnp_line = evict_p1 ? evq_line : head_line;
  assign ptake_valid = p1_done && wb_take;
  assign ptake_id = wb_id;
  assign prd_valid = p1_done && !wb_take && dirty;
  assign prd_request = (head_op == `LVL_PROBE_TO_S);
  assign prd_set = head_line[SET_W-1:0];
  assign prd_way = hit_way;

  // TAG REPAIR REQUEST
  assign mtr_valid = probe_p1 && tag_bad;
  assign mtr_set = head_line[SET_W-1:0];
  assign mtr_ways = t3r_bad;

  // BUFFER UPDATE
  reg [ DEPTH-1:0] next_valid;
  reg [LINE_W-1:0] next_line  [0:DEPTH-1];
  reg [ DEPTH-1:0] next_op;
  reg              pushed;

  always @* begin
    pushed = 1'b0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (p1_done) begin
        next_valid[i] = (i + 1 < DEPTH) ? fifo_valid_reg[(i+1)%DEPTH] : 1'b0;
        next_line[i]  = fifo_line_reg[(i+1)%DEPTH];
        next_op[i]    = fifo_op_reg[(i+1)%DEPTH];
      end else begin
        next_valid[i] = fifo_valid_reg[i];
        next_line[i]  = fifo_line_reg[i];
        next_op[i]    = fifo_op_reg[i];
      end
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (prb_valid && !pushed && !next_valid[i]) begin
        next_valid[i] = 1'b1;
        next_line[i]  = prb_line;
        next_op[i]    = prb_op;
        pushed        = 1'b1;
      end
    end
  end

  // SEQUENCE
  always @(posedge clk) begin
    if (rst) begin
      fifo_valid_reg    <= {DEPTH{1'b0}};
      p1_valid_reg      <= 1'b0;
      p1_evict_reg      <= 1'b0;
      evict_wb_reg      <= 1'b0;
      wait_repair_reg   <= 1'b0;
      ack_valid_reg     <= 1'b0;
      ack_wait_read_reg <= 1'b0;
      prb_credit        <= 1'b0;
    end else begin
      fifo_valid_reg <= next_valid;
      p1_valid_reg   <= t3p_valid && t3p_gnt;
      p1_evict_reg   <= evict_p0 && t3p_gnt;
      if (!evq_valid || evict_done) begin
        evict_wb_reg <= 1'b0;
      end else if (evict_p1 && evict_wb) begin
        evict_wb_reg <= 1'b1;
      end
      if (mtr_valid) begin
        wait_repair_reg <= 1'b1;
      end else if (repair_end) begin
        wait_repair_reg <= 1'b0;
      end
      prb_credit <= ack_sent;
      if (p1_done) begin
        ack_valid_reg     <= 1'b1;
        ack_wait_read_reg <= !wb_take && dirty;
      end else begin
        if (ack_sent) begin
          ack_valid_reg <= 1'b0;
        end
        if (prd_ready) begin
          ack_wait_read_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      fifo_line_reg[i] <= next_line[i];
    end
    fifo_op_reg <= next_op;
    if (p1_done) begin
      ack_has_data_reg <= wb_take || dirty;
      ack_from_wb_reg  <= wb_take;
      ack_wb_id_reg    <= wb_id;
      ack_line_reg     <= head_line;
      ack_way_reg      <= hit_way;
    end
  end

  // ACKNOWLEDGEMENT
  // The probe credit goes back with the acknowledgement. The acknowledgement
  // leaves only after every queued snoop event has been delivered, so no load
  // keeps a value that another core then overwrites.
  assign ack_valid = ack_valid_reg && !ack_wait_read_reg && snq_empty;
  assign ack_has_data = ack_has_data_reg;
  assign ack_from_wb = ack_from_wb_reg;
  assign ack_wb_id = ack_wb_id_reg;
  assign ack_line = ack_line_reg;
  assign pfree_valid = ack_sent && ack_from_wb_reg;
  assign pfree_id = ack_wb_id_reg;

  // VICTIM EXCLUSION
  assign prb_set_valid = p1_valid_reg;
  assign prb_set = p1_evict_reg ? evq_set : head_line[SET_W-1:0];
  assign prb_way_valid = ack_valid_reg && ack_wait_read_reg;
  assign prb_way_set = ack_line_reg[SET_W-1:0];
  assign prb_way = ack_way_reg;

endmodule
