// L2 request channel: message choice, credits, beats and uncached accesses.
`include "lvl_defs.vh"

module lvl_miss_chan #(
    parameter MSHR_ENTRIES = 16
) (
    input clk,
    input rst,

    // REQUEST CHANNEL
    output reg                       m_l2req_valid,
    output reg [   `LVL_L2REQ_W-1:0] m_l2req_op,
    output reg [   `LVL_L2_ID_W-1:0] m_l2req_id,
    output reg [      `LVL_PA_W-1:0] m_l2req_addr,
    output reg [    `LVL_SIZE_W-1:0] m_l2req_size,
    output reg [    `LVL_MASK_W-1:0] m_l2req_mask,
    output     [    `LVL_BEAT_W-1:0] m_l2req_data,
    output reg                       m_l2req_beat,
    output reg                       m_l2req_last,
    output                           m_l2req_poison,
    input      [`LVL_L2_CLASSES-1:0] s_l2req_credit,

    // RESPONSES
    input                    s_l2rsp_valid,
    input [`LVL_L2RSP_W-1:0] s_l2rsp_op,
    input [   `LVL_XLEN-1:0] s_l2rsp_data,
    input                    s_l2rsp_error,

    // MSHRS
    input  [            MSHR_ENTRIES-1:0] mshr_ready,
    input                                 mshr_victim_rd,
    input  [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input  [            MSHR_ENTRIES-1:0] mshr_getm,
    output                                req_sent_valid,
    output [          `LVL_MSHR_ID_W-1:0] req_sent_id,
    output [                         5:0] req_credit,
    output                                new_room,
    input                                 new_valid,
    input  [          `LVL_MSHR_ID_W-1:0] new_id,
    input  [             `LVL_LINE_W-1:0] new_line,
    input                                 new_getm,
    output                                new_sent,
    input                                 gack_set_valid,
    input  [          `LVL_MSHR_ID_W-1:0] gack_set_id,
    input  [             `LVL_LINE_W-1:0] gack_set_line,

    // WRITEBACK BUFFER
    input  [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    input  [            `LVL_WB_ENTRIES-1:0] wb_probed,
    input  [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    output                                   putm_sent_valid,
    output [               `LVL_WB_ID_W-1:0] putm_sent_id,
    output                                   ram_rd_en,
    output [                            3:0] ram_rd_addr,
    input  [                `LVL_BEAT_W-1:0] ram_rd_data,
    input                                    ram_rd_poison,

    // PROBE ACKNOWLEDGEMENT
    input                     ack_valid,
    input                     ack_has_data,
    input                     ack_from_wb,
    input  [`LVL_WB_ID_W-1:0] ack_wb_id,
    input  [ `LVL_LINE_W-1:0] ack_line,
    output                    ack_sent,

    // UNCACHED WRITE
    input                        s_ucw_valid,
    input      [  `LVL_PA_W-1:0] s_ucw_addr,
    input      [`LVL_SIZE_W-1:0] s_ucw_size,
    input      [`LVL_MASK_W-1:0] s_ucw_mask,
    input      [  `LVL_XLEN-1:0] s_ucw_data,
    output                       m_ucw_ready,
    output reg                   m_ucw_rsp_valid,
    output reg                   m_ucw_rsp_error,

    // UNCACHED READ
    input                        s_ucr_valid,
    input      [  `LVL_PA_W-1:0] s_ucr_addr,
    input      [`LVL_SIZE_W-1:0] s_ucr_size,
    output                       m_ucr_ready,
    output reg                   m_ucr_rsp_valid,
    output reg [  `LVL_XLEN-1:0] m_ucr_rsp_data,
    output reg                   m_ucr_rsp_error
);

  localparam N = MSHR_ENTRIES;
  localparam ID_W = `LVL_MSHR_ID_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam CREDIT_W = 6;
  localparam [2:0] PROBE_SLOT = `LVL_WB_ENTRIES;
  localparam [1:0] WB_DATA = 2'd2;

  `include "lvl_entry_bit.vh"

  // CREDITS
  reg     [    CREDIT_W-1:0] req_credit_reg;
  reg     [    CREDIT_W-1:0] ack_credit_reg;

  // SECOND BEAT
  reg                        beat1_reg;
  reg     [             3:0] beat1_addr_reg;

  // GRANT ACKNOWLEDGEMENTS
  reg     [           N-1:0] gack_pend_reg;
  reg     [    N*LINE_W-1:0] gack_line_reg;

  // UNCACHED REQUESTS
  reg                        ucw_pend_reg;
  reg                        ucw_wait_reg;
  reg     [   `LVL_PA_W-1:0] ucw_addr_reg;
  reg     [ `LVL_SIZE_W-1:0] ucw_size_reg;
  reg     [ `LVL_MASK_W-1:0] ucw_mask_reg;
  reg     [   `LVL_XLEN-1:0] ucw_data_reg;
  reg                        ucr_pend_reg;
  reg                        ucr_wait_reg;
  reg     [   `LVL_PA_W-1:0] ucr_addr_reg;
  reg     [ `LVL_SIZE_W-1:0] ucr_size_reg;

  // CANDIDATES
  reg     [        ID_W-1:0] gack_id;
  reg     [        ID_W-1:0] get_id;
  reg     [`LVL_WB_ID_W-1:0] putm_id;
  reg                        putm_found;
  integer                    i;

  always @* begin
    gack_id = {ID_W{1'b0}};
    get_id  = {ID_W{1'b0}};
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (gack_pend_reg[i]) begin
        gack_id = i[ID_W-1:0];
      end
      if (mshr_ready[i]) begin
        get_id = i[ID_W-1:0];
      end
    end
    putm_id = {`LVL_WB_ID_W{1'b0}};
    putm_found = 1'b0;
    for (i = `LVL_WB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if ((wb_state[i*2+:2] == WB_DATA) && !wb_probed[i]) begin
        putm_id = i[`LVL_WB_ID_W-1:0];
        putm_found = 1'b1;
      end
    end
  end

  // CHOICE
  // Acknowledgements go first because the L2 has reserved room for them.
  // GrantAck goes ahead of a ProbeAck that has not started, which bounds it
  // to the cycle after the tag write, or one more behind a second beat.
  // GetS and GetM go ahead of a PutM that has not started, so a miss never
  // waits behind the writeback of its own victim. That includes a miss whose
  // victim read has just ended, which is ready one cycle after its entry.
  wire free = !beat1_reg;
  wire ack_ok = (ack_credit_reg != {CREDIT_W{1'b0}});
  wire req_ok = (req_credit_reg != {CREDIT_W{1'b0}});
  assign req_credit = req_credit_reg;
  wire pick_gack = free && ack_ok && (|gack_pend_reg);
  wire pick_pack = free && ack_ok && !pick_gack && ack_valid;
  wire req_free = free && !pick_pack && !pick_gack && req_ok;
  wire pick_get = req_free && (|mshr_ready);
  wire pick_putm = req_free && !pick_get && !mshr_victim_rd && putm_found;

  // A request allocated by the miss pipe in this cycle may leave at once
  // when nothing older waits, which saves a cycle of every MSHR period. It
  // comes after the PutM, which keeps the load pipes' allocation out of the
  // PutM start that the probe pipe sees in the same cycle.
  // The room is taken from registered state alone, because a prefetch
  // request allocates its MSHR only when its GetS can leave at once.
  assign new_room = req_free && !pick_get && !pick_putm;
  wire pick_new = new_room && new_valid;
  wire pick_ucr = req_free && !pick_putm && !pick_get && !pick_new && ucr_pend_reg;
  wire pick_ucw = req_free && !pick_putm && !pick_get && !pick_new && !pick_ucr && ucw_pend_reg;
  wire send_ack = pick_pack || pick_gack;
  wire send_req = pick_putm || pick_get || pick_new || pick_ucr || pick_ucw;
  wire two_beats = pick_putm || (pick_pack && ack_has_data);
  wire [2:0] data_slot = pick_putm ? {1'b0, putm_id} : ack_from_wb ? {1'b0, ack_wb_id} : PROBE_SLOT;

  assign ram_rd_en = two_beats || beat1_reg;
  assign ram_rd_addr = beat1_reg ? beat1_addr_reg : {data_slot, 1'b0};
  assign req_sent_valid = pick_get;
  assign req_sent_id = get_id;
  assign new_sent = pick_new;
  assign putm_sent_valid = pick_putm;
  assign putm_sent_id = putm_id;
  assign ack_sent = pick_pack;

  // OUTPUT REGISTER
  reg data_from_ram_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_l2req_valid     <= 1'b0;
      beat1_reg         <= 1'b0;
      data_from_ram_reg <= 1'b0;
    end else begin
      m_l2req_valid     <= send_ack || send_req || beat1_reg;
      beat1_reg         <= two_beats;
      data_from_ram_reg <= two_beats || beat1_reg;
    end
  end

  always @(posedge clk) begin
    if (two_beats) begin
      beat1_addr_reg <= {data_slot, 1'b1};
    end
    if (beat1_reg) begin
      m_l2req_beat <= 1'b1;
      m_l2req_last <= 1'b1;
    end else begin
      m_l2req_beat <= 1'b0;
      m_l2req_last <= !two_beats;
      m_l2req_size <= pick_ucr ? ucr_size_reg : ucw_size_reg;
      m_l2req_mask <= ucw_mask_reg;
      if (pick_pack) begin
        m_l2req_op   <= ack_has_data ? `LVL_L2REQ_PROBE_ACK_DATA : `LVL_L2REQ_PROBE_ACK;
        m_l2req_id   <= {`LVL_L2_ID_W{1'b0}};
        m_l2req_addr <= {ack_line, {`LVL_LINE_OFF_W{1'b0}}};
      end else if (pick_gack) begin
        m_l2req_op   <= `LVL_L2REQ_GRANT_ACK;
        m_l2req_id   <= gack_id;
        m_l2req_addr <= {gack_line_reg[gack_id*LINE_W+:LINE_W], {`LVL_LINE_OFF_W{1'b0}}};
      end else if (pick_putm) begin
        m_l2req_op   <= `LVL_L2REQ_PUTM;
        m_l2req_id   <= {{(`LVL_L2_ID_W - `LVL_WB_ID_W) {1'b0}}, putm_id};
        m_l2req_addr <= {wb_line[putm_id*LINE_W+:LINE_W], {`LVL_LINE_OFF_W{1'b0}}};
      end else if (pick_get) begin
        m_l2req_op   <= (|(mshr_getm & entry_bit(get_id))) ? `LVL_L2REQ_GETM : `LVL_L2REQ_GETS;
        m_l2req_id   <= get_id;
        m_l2req_addr <= {mshr_line[get_id*LINE_W+:LINE_W], {`LVL_LINE_OFF_W{1'b0}}};
      end else if (pick_new) begin
        m_l2req_op   <= new_getm ? `LVL_L2REQ_GETM : `LVL_L2REQ_GETS;
        m_l2req_id   <= new_id;
        m_l2req_addr <= {new_line, {`LVL_LINE_OFF_W{1'b0}}};
      end else if (pick_ucr) begin
        m_l2req_op   <= `LVL_L2REQ_UC_RD;
        m_l2req_id   <= {`LVL_L2_ID_W{1'b0}};
        m_l2req_addr <= ucr_addr_reg;
      end else begin
        m_l2req_op   <= `LVL_L2REQ_UC_WR;
        m_l2req_id   <= {{(`LVL_L2_ID_W - 1) {1'b0}}, 1'b1};
        m_l2req_addr <= ucw_addr_reg;
      end
    end
  end

  assign m_l2req_data   = data_from_ram_reg ? ram_rd_data : {{(`LVL_BEAT_W - `LVL_XLEN) {1'b0}}, ucw_data_reg};
  assign m_l2req_poison = data_from_ram_reg && ram_rd_poison;

  // CREDIT COUNT
  always @(posedge clk) begin
    if (rst) begin
      req_credit_reg <= {CREDIT_W{1'b0}};
      ack_credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      req_credit_reg <= req_credit_reg + {{(CREDIT_W - 1) {1'b0}}, s_l2req_credit[`LVL_L2_CLASS_REQ]} -
                        {{(CREDIT_W - 1) {1'b0}}, send_req};
      ack_credit_reg <= ack_credit_reg + {{(CREDIT_W - 1) {1'b0}}, s_l2req_credit[`LVL_L2_CLASS_ACK]} -
                        {{(CREDIT_W - 1) {1'b0}}, send_ack};
    end
  end

  // GRANT ACKNOWLEDGEMENTS PENDING
  always @(posedge clk) begin
    if (rst) begin
      gack_pend_reg <= {N{1'b0}};
    end else begin
      gack_pend_reg <= (gack_pend_reg & ~(pick_gack ? entry_bit(gack_id) : {N{1'b0}})) |
          (gack_set_valid ? entry_bit(gack_set_id) : {N{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (gack_set_valid) begin
      gack_line_reg[gack_set_id*LINE_W+:LINE_W] <= gack_set_line;
    end
  end

  // UNCACHED ACCESSES
  // One read and one write may be outstanding, and each waits for its
  // response before the next is taken.
  wire rsp_ucr = s_l2rsp_valid && (s_l2rsp_op == `LVL_L2RSP_UC_RD);
  wire rsp_ucw = s_l2rsp_valid && (s_l2rsp_op == `LVL_L2RSP_UC_WR);

  assign m_ucr_ready = !ucr_pend_reg && !ucr_wait_reg;
  assign m_ucw_ready = !ucw_pend_reg && !ucw_wait_reg;

  always @(posedge clk) begin
    if (rst) begin
      ucr_pend_reg    <= 1'b0;
      ucr_wait_reg    <= 1'b0;
      ucw_pend_reg    <= 1'b0;
      ucw_wait_reg    <= 1'b0;
      m_ucr_rsp_valid <= 1'b0;
      m_ucw_rsp_valid <= 1'b0;
    end else begin
      ucr_pend_reg <= ucr_pend_reg ? !pick_ucr : (s_ucr_valid && m_ucr_ready);
      if (pick_ucr) begin
        ucr_wait_reg <= 1'b1;
      end else if (rsp_ucr) begin
        ucr_wait_reg <= 1'b0;
      end
      ucw_pend_reg <= ucw_pend_reg ? !pick_ucw : (s_ucw_valid && m_ucw_ready);
      if (pick_ucw) begin
        ucw_wait_reg <= 1'b1;
      end else if (rsp_ucw) begin
        ucw_wait_reg <= 1'b0;
      end
      m_ucr_rsp_valid <= rsp_ucr;
      m_ucw_rsp_valid <= rsp_ucw;
    end
  end

  always @(posedge clk) begin
    if (s_ucr_valid && m_ucr_ready) begin
      ucr_addr_reg <= s_ucr_addr;
      ucr_size_reg <= s_ucr_size;
    end
    if (s_ucw_valid && m_ucw_ready) begin
      ucw_addr_reg <= s_ucw_addr;
      ucw_size_reg <= s_ucw_size;
      ucw_mask_reg <= s_ucw_mask;
      ucw_data_reg <= s_ucw_data;
    end
    m_ucr_rsp_data  <= s_l2rsp_data;
    m_ucr_rsp_error <= s_l2rsp_error;
    m_ucw_rsp_error <= s_l2rsp_error;
  end

endmodule
