// Atomics unit: reservations, AMO arithmetic, MMIO loads and non-speculative results.
`include "lvl_defs.vh"

module lvl_amo #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // LR reservations from both load pipes
    input wire [            2-1:0] s_lr_valid,
    input wire [ 2*`LVL_TID_W-1:0] s_lr_tid,
    input wire [2*`LVL_LINE_W-1:0] s_lr_line,
    input wire [ 2*`LVL_ROB_W-1:0] s_lr_rob,

    // snoop slots
    input wire [            3-1:0] s_snp_valid,
    input wire [3*`LVL_LINE_W-1:0] s_snp_line,
    input wire [ 3*`LVL_TID_W-1:0] s_snp_tid,
    input wire [            3-1:0] s_snp_all,

    // flush and turn
    input wire                          s_flush_valid,
    input wire [        `LVL_TID_W-1:0] s_flush_tid,
    input wire [        `LVL_ROB_W-1:0] s_flush_rob,
    input wire [           THREADS-1:0] s_turn_valid,
    input wire [THREADS*`LVL_ROB_W-1:0] s_turn_rob,

    // reservations to the miss pipe
    output wire [            THREADS-1:0] m_resv_valid,
    output wire [THREADS*`LVL_LINE_W-1:0] m_resv_line,

    // SC check
    input  wire                   s_scq_valid,
    input  wire [ `LVL_TID_W-1:0] s_scq_tid,
    input  wire [`LVL_LINE_W-1:0] s_scq_line,
    input  wire [ `LVL_ROB_W-1:0] s_scq_rob,
    output wire                   m_sc_ok,

    // ALU
    input  wire [ `LVL_AMO_W-1:0] s_alu_func,
    input  wire [`LVL_SIZE_W-1:0] s_alu_size,
    input  wire [  `LVL_XLEN-1:0] s_alu_old,
    input  wire [  `LVL_XLEN-1:0] s_alu_opnd,
    output wire [  `LVL_XLEN-1:0] m_alu_new,

    // AMO and SC results from the drain
    input  wire                  s_amores_valid,
    input  wire [`LVL_TID_W-1:0] s_amores_tid,
    input  wire [`LVL_ROB_W-1:0] s_amores_rob,
    input  wire [ `LVL_XLEN-1:0] s_amores_data,
    input  wire                  s_amores_exc,
    input  wire [`LVL_EXC_W-1:0] s_amores_cause,
    input  wire [ `LVL_XLEN-1:0] s_amores_tval,
    output wire                  m_amores_ready,

    // AMO or SC start from the drain
    input wire                  s_sqst_valid,
    input wire [`LVL_TID_W-1:0] s_sqst_tid,
    input wire [`LVL_ROB_W-1:0] s_sqst_rob,

    // MMIO load from the LQ
    input  wire                    s_mm_valid,
    // The LQ tracks its own entry through the handshake.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`LVL_LQ_ID_W-1:0] s_mm_lq_id,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `LVL_TID_W-1:0] s_mm_tid,
    input  wire [  `LVL_ROB_W-1:0] s_mm_rob,
    input  wire [   `LVL_PA_W-1:0] s_mm_pa,
    input  wire [ `LVL_SIZE_W-1:0] s_mm_size,
    input  wire                    s_mm_unsigned,
    input  wire [   `LVL_XLEN-1:0] s_mm_va,
    output wire                    m_mm_ready,

    // uncached read
    output wire                   m_ucr_valid,
    output wire [  `LVL_PA_W-1:0] m_ucr_addr,
    output wire [`LVL_SIZE_W-1:0] m_ucr_size,
    input  wire                   s_ucr_ready,
    input  wire                   s_ucr_rsp_valid,
    input  wire [  `LVL_XLEN-1:0] s_ucr_rsp_data,
    input  wire                   s_ucr_rsp_error,

    // started
    output reg                  m_started_valid,
    output reg [`LVL_TID_W-1:0] m_started_tid,
    output reg [`LVL_ROB_W-1:0] m_started_rob,

    // results to the core interface
    output wire                  m_ares_valid,
    output wire [`LVL_TID_W-1:0] m_ares_tid,
    output wire [`LVL_ROB_W-1:0] m_ares_rob,
    output wire [ `LVL_XLEN-1:0] m_ares_data,
    output wire                  m_ares_exc,
    output wire [`LVL_EXC_W-1:0] m_ares_cause,
    output wire [ `LVL_XLEN-1:0] m_ares_tval,
    input  wire                  s_ares_ready
);

  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam RES_W = `LVL_TID_W + `LVL_ROB_W + `LVL_XLEN + 1 + `LVL_EXC_W + `LVL_XLEN;
  localparam LINE_W = `LVL_LINE_W;

  // Thread numbers widened to integers, so that every thread count indexes without truncation.
  function integer thread;
    input [`LVL_TID_W-1:0] index;
    thread = {{(32 - `LVL_TID_W) {1'b0}}, index};
  endfunction

  // MMIO load states
  localparam [1:0] M_IDLE = 2'd0;
  localparam [1:0] M_PEND = 2'd1;  // accepted, start not yet reported
  localparam [1:0] M_REQ = 2'd2;
  localparam [1:0] M_RSP = 2'd3;

  integer                          t;
  integer                          p;

  // ---------------------------------------------------------------------------
  // RESERVATIONS
  // ---------------------------------------------------------------------------
  // LRs execute speculatively, so a reservation keeps the ROB ID of its LR. An SC takes only the
  // reservation of an older LR, and an LR replaces only the reservation of an older one. Once the
  // turn has passed the LR the reservation is marked committed and its ROB ID is no longer compared.
  reg     [           THREADS-1:0] resv_valid_reg;
  reg     [           THREADS-1:0] resv_done_reg;
  reg     [    THREADS*LINE_W-1:0] resv_line_reg;
  reg     [THREADS*`LVL_ROB_W-1:0] resv_rob_reg;

  // LR taking the reservation of each thread, the younger one when both pipes carry one
  reg     [           THREADS-1:0] lr_take;
  reg     [    THREADS*LINE_W-1:0] lr_take_line;
  reg     [THREADS*`LVL_ROB_W-1:0] lr_take_rob;
  reg     [        `LVL_ROB_W-1:0] resv_rob;
  reg     [        `LVL_ROB_W-1:0] lr_rob;
  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      lr_take[t] = 1'b0;
      lr_take_line[t*LINE_W+:LINE_W] = resv_line_reg[t*LINE_W+:LINE_W];
      lr_take_rob[t*`LVL_ROB_W+:`LVL_ROB_W] = resv_rob_reg[t*`LVL_ROB_W+:`LVL_ROB_W];
      for (p = 0; p < 2; p = p + 1) begin
        resv_rob = lr_take_rob[t*`LVL_ROB_W+:`LVL_ROB_W];
        lr_rob   = s_lr_rob[p*`LVL_ROB_W+:`LVL_ROB_W];
        if (s_lr_valid[p] && s_lr_tid[p*`LVL_TID_W+:`LVL_TID_W] == t[`LVL_TID_W-1:0] &&
            !(s_flush_valid && s_flush_tid == t[`LVL_TID_W-1:0] &&
            `LVL_ROB_YOUNGER_EQ(lr_rob, s_flush_rob)
            ) && (!(resv_valid_reg[t] || lr_take[t]) || (resv_done_reg[t] && !lr_take[t]) ||
            `LVL_ROB_YOUNGER_EQ(lr_rob, resv_rob)
            )) begin
          lr_take[t] = 1'b1;
          lr_take_line[t*LINE_W+:LINE_W] = s_lr_line[p*LINE_W+:LINE_W];
          lr_take_rob[t*`LVL_ROB_W+:`LVL_ROB_W] = lr_rob;
        end
      end
    end
  end

  // SC check: a reservation of an older LR on the SC's line
  wire [`LVL_ROB_W-1:0] sc_resv_rob = resv_rob_reg[s_scq_tid*`LVL_ROB_W+:`LVL_ROB_W];
  wire sc_resv_older = resv_valid_reg[thread(
      s_scq_tid
  )] && (resv_done_reg[thread(
      s_scq_tid
  )] || !
  `LVL_ROB_YOUNGER_EQ(sc_resv_rob, s_scq_rob)
  );
  assign m_sc_ok = sc_resv_older && (resv_line_reg[s_scq_tid*LINE_W+:LINE_W] == s_scq_line);
  assign m_resv_valid = resv_valid_reg;
  assign m_resv_line = resv_line_reg;

  always @(posedge clk) begin
    if (rst) begin
      resv_valid_reg <= {THREADS{1'b0}};
      resv_done_reg  <= {THREADS{1'b0}};
    end else begin
      for (t = 0; t < THREADS; t = t + 1) begin
        if (s_turn_valid[t] && resv_valid_reg[t] && !
            `LVL_ROB_YOUNGER_EQ(resv_rob_reg[t*`LVL_ROB_W+:`LVL_ROB_W],
                                s_turn_rob[t*`LVL_ROB_W+:`LVL_ROB_W])
            )
          resv_done_reg[t] <= 1'b1;

        if (lr_take[t]) begin
          resv_valid_reg[t] <= 1'b1;
          resv_done_reg[t] <= 1'b0;
          resv_line_reg[t*LINE_W+:LINE_W] <= lr_take_line[t*LINE_W+:LINE_W];
          resv_rob_reg[t*`LVL_ROB_W+:`LVL_ROB_W] <= lr_take_rob[t*`LVL_ROB_W+:`LVL_ROB_W];
        end

        // Clears win over a same-cycle LR, which then has to be repeated.
        for (p = 0; p < 3; p = p + 1) begin
          if (s_snp_valid[p] && (s_snp_all[p] || s_snp_tid[p*`LVL_TID_W+:`LVL_TID_W] != t[`LVL_TID_W-1:0]) &&
              s_snp_line[p*LINE_W+:LINE_W] == lr_take_line[t*LINE_W+:LINE_W])
            resv_valid_reg[t] <= 1'b0;
        end

        // An SC ends only the reservation of an older LR; a younger LR keeps its own for its SC.
        if (s_scq_valid && s_scq_tid == t[`LVL_TID_W-1:0] && sc_resv_older && !lr_take[t])
          resv_valid_reg[t] <= 1'b0;
        // A flush ends the reservation only when it kills the LR that set it.
        if (s_flush_valid && s_flush_tid == t[`LVL_TID_W-1:0] && !lr_take[t] && !resv_done_reg[t] &&
            `LVL_ROB_YOUNGER_EQ(resv_rob_reg[t*`LVL_ROB_W+:`LVL_ROB_W], s_flush_rob)
            )
          resv_valid_reg[t] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------
  lvl_amo_alu u_alu (
      .s_alu_func(s_alu_func),
      .s_alu_size(s_alu_size),
      .s_alu_old (s_alu_old),
      .s_alu_opnd(s_alu_opnd),
      .m_alu_new (m_alu_new)
  );

  // ---------------------------------------------------------------------------
  // MMIO LOADS
  // ---------------------------------------------------------------------------
  reg  [            1:0] mm_state_reg;
  reg  [ `LVL_TID_W-1:0] mm_tid_reg;
  reg  [ `LVL_ROB_W-1:0] mm_rob_reg;
  reg  [  `LVL_PA_W-1:0] mm_pa_reg;
  reg  [`LVL_SIZE_W-1:0] mm_size_reg;
  reg                    mm_unsigned_reg;
  reg  [  `LVL_XLEN-1:0] mm_va_reg;
  reg  [        PTR_W:0] count_reg;
  wire                   room = count_reg <= DEPTH - 4;

  assign m_mm_ready = (mm_state_reg == M_IDLE) && room &&
                      !(s_flush_valid && s_flush_tid == s_mm_tid);
  wire mm_accept = s_mm_valid && m_mm_ready;

  // The start is reported before the read leaves, and a flush until then drops the read.
  wire mm_report = (mm_state_reg == M_PEND) && !s_sqst_valid && !(s_flush_valid && s_flush_tid == mm_tid_reg);
  wire mm_drop = (mm_state_reg == M_PEND) && s_flush_valid && s_flush_tid == mm_tid_reg &&
  `LVL_ROB_YOUNGER_EQ(mm_rob_reg, s_flush_rob)
  ;

  always @(posedge clk) begin
    if (rst) mm_state_reg <= M_IDLE;
    else begin
      case (mm_state_reg)
        M_IDLE:  if (mm_accept) mm_state_reg <= M_PEND;
        M_PEND: begin
          if (mm_drop) mm_state_reg <= M_IDLE;
          else if (mm_report) mm_state_reg <= M_REQ;
          else mm_state_reg <= M_PEND;
        end
        M_REQ:   if (s_ucr_ready) mm_state_reg <= M_RSP;
        M_RSP:   if (s_ucr_rsp_valid) mm_state_reg <= M_IDLE;
        default: mm_state_reg <= M_IDLE;
      endcase
    end
    if (mm_accept) begin
      mm_tid_reg      <= s_mm_tid;
      mm_rob_reg      <= s_mm_rob;
      mm_pa_reg       <= s_mm_pa;
      mm_size_reg     <= s_mm_size;
      mm_unsigned_reg <= s_mm_unsigned;
      mm_va_reg       <= s_mm_va;
    end
  end

  assign m_ucr_valid = mm_state_reg == M_REQ;
  assign m_ucr_addr  = mm_pa_reg;
  assign m_ucr_size  = mm_size_reg;

  // Load value from the memory lanes of the response
  reg [`LVL_XLEN-1:0] mm_shifted;
  reg [`LVL_XLEN-1:0] mm_value;
  always @(*) begin
    mm_shifted = s_ucr_rsp_data >> {mm_pa_reg[2:0], 3'b000};
    case (mm_size_reg)
      `LVL_SIZE_B:
      mm_value = mm_unsigned_reg ? {56'd0, mm_shifted[7:0]} : {{56{mm_shifted[7]}}, mm_shifted[7:0]};
      `LVL_SIZE_H:
      mm_value = mm_unsigned_reg ? {48'd0, mm_shifted[15:0]} : {{48{mm_shifted[15]}}, mm_shifted[15:0]};
      `LVL_SIZE_W32:
      mm_value = mm_unsigned_reg ? {32'd0, mm_shifted[31:0]} : {{32{mm_shifted[31]}}, mm_shifted[31:0]};
      default: mm_value = mm_shifted;
    endcase
  end

  // ---------------------------------------------------------------------------
  // STARTED
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) m_started_valid <= 1'b0;
    else m_started_valid <= s_sqst_valid || mm_report;
    m_started_tid <= s_sqst_valid ? s_sqst_tid : mm_tid_reg;
    m_started_rob <= s_sqst_valid ? s_sqst_rob : mm_rob_reg;
  end

  // ---------------------------------------------------------------------------
  // RESULT QUEUE
  // ---------------------------------------------------------------------------
  // The drain sends one cycle after it sees ready, so ready keeps room for the results in flight.
  reg  [RES_W-1:0] queue_reg                                             [0:DEPTH-1];
  reg  [PTR_W-1:0] rd_ptr_reg;
  reg  [PTR_W-1:0] wr_ptr_reg;
  wire             mm_done = (mm_state_reg == M_RSP) && s_ucr_rsp_valid;
  wire             pop = m_ares_valid && s_ares_ready;
  wire [      1:0] push_count = {1'b0, s_amores_valid} + {1'b0, mm_done};

  always @(posedge clk) begin
    if (rst) begin
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {(PTR_W + 1) {1'b0}};
    end else begin
      rd_ptr_reg <= rd_ptr_reg + {{(PTR_W - 1) {1'b0}}, pop};
      wr_ptr_reg <= wr_ptr_reg + {{(PTR_W - 2) {1'b0}}, push_count};
      count_reg  <= count_reg + {{(PTR_W - 1) {1'b0}}, push_count} - {{PTR_W{1'b0}}, pop};
    end
    if (s_amores_valid)
      queue_reg[wr_ptr_reg] <= {
        s_amores_tval, s_amores_cause, s_amores_exc, s_amores_data, s_amores_rob, s_amores_tid
      };
    if (mm_done) begin
      if (s_amores_valid)
        queue_reg[wr_ptr_reg+1'b1] <= {
          mm_va_reg, `LVL_EXC_LD_ACCESS, s_ucr_rsp_error, mm_value, mm_rob_reg, mm_tid_reg
        };
      else
        queue_reg[wr_ptr_reg] <= {
          mm_va_reg, `LVL_EXC_LD_ACCESS, s_ucr_rsp_error, mm_value, mm_rob_reg, mm_tid_reg
        };
    end
  end

  assign m_amores_ready = room;

  wire [RES_W-1:0] head = queue_reg[rd_ptr_reg];
  assign m_ares_valid = count_reg != {(PTR_W + 1) {1'b0}};
  assign m_ares_tid   = head[`LVL_TID_W-1:0];
  assign m_ares_rob   = head[`LVL_TID_W+:`LVL_ROB_W];
  assign m_ares_data  = head[`LVL_TID_W+`LVL_ROB_W+:`LVL_XLEN];
  assign m_ares_exc   = head[`LVL_TID_W+`LVL_ROB_W+`LVL_XLEN];
  assign m_ares_cause = head[`LVL_TID_W+`LVL_ROB_W+`LVL_XLEN+1+:`LVL_EXC_W];
  assign m_ares_tval  = head[RES_W-1-:`LVL_XLEN];

endmodule
