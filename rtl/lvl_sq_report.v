// Store queue reports: store completion and the results of AMOs and SCs.
`include "lvl_defs.vh"

module lvl_sq_report #(
    parameter SQ_ENTRIES = 48
) (
    input wire clk,
    input wire rst,

    // entry state
    input wire [           SQ_ENTRIES-1:0] s_ent_valid,
    input wire [           SQ_ENTRIES-1:0] s_ent_store,
    input wire [           SQ_ENTRIES-1:0] s_ent_amosc,
    input wire [           SQ_ENTRIES-1:0] s_ent_reported,
    input wire [           SQ_ENTRIES-1:0] s_ent_err,
    input wire [           SQ_ENTRIES-1:0] s_ent_addr_done,
    input wire [           SQ_ENTRIES-1:0] s_ent_data_ready,
    input wire [SQ_ENTRIES*`LVL_TID_W-1:0] s_ent_tid,
    input wire [SQ_ENTRIES*`LVL_ROB_W-1:0] s_ent_rob,
    input wire [SQ_ENTRIES*`LVL_EXC_W-1:0] s_ent_cause,
    input wire [ SQ_ENTRIES*`LVL_XLEN-1:0] s_ent_data,
    input wire [           SQ_ENTRIES-1:0] s_flush_kill,

    // fields read by entry number, padded to every entry number
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word0,
    input wire [(1<<`LVL_SQ_ID_W)*`LVL_WORD_W-1:0] s_ent_word1,
    input wire [          (1<<`LVL_SQ_ID_W)*3-1:0] s_ent_offset,

    // turns and heads, padded to every thread number
    input wire [              (1<<`LVL_TID_W)-1:0] s_turn_valid,
    input wire [   (1<<`LVL_TID_W)*`LVL_ROB_W-1:0] s_turn_rob,
    input wire [(1<<`LVL_TID_W)*`LVL_SQ_POS_W-1:0] s_head,

    // AMO and SC results from the drain
    input wire                  s_res_valid,
    input wire [`LVL_TID_W-1:0] s_res_tid,
    input wire [`LVL_ROB_W-1:0] s_res_rob,
    input wire [ `LVL_XLEN-1:0] s_res_data,
    input wire                  s_res_exc,

    // entries reported in this cycle
    output reg                    m_done_take,
    output reg [`LVL_SQ_ID_W-1:0] m_done_idx,
    output reg                    m_exc_take,
    output reg [`LVL_SQ_ID_W-1:0] m_exc_idx,

    // store completion
    output reg                  m_stdone_valid,
    output reg [`LVL_TID_W-1:0] m_stdone_tid,
    output reg [`LVL_ROB_W-1:0] m_stdone_rob,
    output reg                  m_stdone_exc,
    output reg [`LVL_EXC_W-1:0] m_stdone_cause,
    output reg [ `LVL_XLEN-1:0] m_stdone_tval,

    // AMO and SC results
    output reg                   m_amores_valid,
    output reg  [`LVL_TID_W-1:0] m_amores_tid,
    output reg  [`LVL_ROB_W-1:0] m_amores_rob,
    output reg  [ `LVL_XLEN-1:0] m_amores_data,
    output reg                   m_amores_exc,
    output reg  [`LVL_EXC_W-1:0] m_amores_cause,
    output reg  [ `LVL_XLEN-1:0] m_amores_tval,
    input  wire                  s_amores_ready
);

  localparam N = SQ_ENTRIES;
  localparam ID_W = `LVL_SQ_ID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam RES_DEPTH = 4;
  localparam RES_W = `LVL_TID_W + `LVL_ROB_W + `LVL_XLEN + 1;

  // The part 1 word of an AMO or SC holds the virtual address bits PA_W to 12.
  localparam VA_LOW_W = `LVL_PAGE_OFF_W;
  localparam VA_KEEP_W = `LVL_PA_W + 1 - VA_LOW_W;

  integer e;

  reg [RES_DEPTH*RES_W-1:0] res_queue_reg;
  reg [2:0] res_count_reg;
  wire res_nonempty = res_count_reg != 3'd0;
  wire res_take = res_nonempty && s_amores_ready;
  wire [2:0] res_fill = res_take ? res_count_reg - 3'd1 : res_count_reg;

  // ---------------------------------------------------------------------------
  // STORE COMPLETION
  // ---------------------------------------------------------------------------
  reg [N-1:0] done_pending;
  reg [N-1:0] exc_pending;
  always @(*) begin
    for (e = 0; e < N; e = e + 1) begin
      done_pending[e] = s_ent_valid[e] && s_ent_store[e] && !s_ent_reported[e] &&
                        (s_ent_err[e] || (s_ent_addr_done[e] && s_ent_data_ready[e]));
      // A faulting AMO or SC reports at its turn, where no flush can take it back any more.
      exc_pending[e] = s_ent_valid[e] && s_ent_amosc[e] && !s_ent_reported[e] && s_ent_err[e] &&
                       s_turn_valid[s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W]] &&
          (s_turn_rob[s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W]*`LVL_ROB_W+:`LVL_ROB_W] ==
           s_ent_rob[e*`LVL_ROB_W+:`LVL_ROB_W]);
    end
    m_done_take = |(done_pending & ~s_flush_kill);
    m_exc_take  = 1'b0;
    m_done_idx  = {ID_W{1'b0}};
    m_exc_idx   = {ID_W{1'b0}};
    for (e = N - 1; e >= 0; e = e - 1) begin
      if (done_pending[e] && !s_flush_kill[e]) m_done_idx = e[ID_W-1:0];
      if (exc_pending[e] && !s_flush_kill[e]) m_exc_idx = e[ID_W-1:0];
    end
    if (!res_nonempty && s_amores_ready) m_exc_take = |(exc_pending & ~s_flush_kill);
  end

  // Fields of both reports
  // The fields are selected by comparing the entry number with each entry. Synthesis knows that
  // an encoded number stays below the queue size and reads an index past it as x, even from a
  // padded vector, where the size is no power of two.
  reg [`LVL_TID_W-1:0] done_tid;
  reg [`LVL_ROB_W-1:0] done_rob;
  reg                  done_err;
  reg [`LVL_EXC_W-1:0] done_cause;
  reg [ `LVL_XLEN-1:0] done_tval;
  reg [`LVL_TID_W-1:0] exc_tid;
  reg [`LVL_ROB_W-1:0] exc_rob;
  reg [`LVL_EXC_W-1:0] exc_cause;
  reg [ `LVL_XLEN-1:0] exc_tval;
  always @(*) begin
    done_tid   = {`LVL_TID_W{1'b0}};
    done_rob   = {`LVL_ROB_W{1'b0}};
    done_err   = 1'b0;
    done_cause = {`LVL_EXC_W{1'b0}};
    done_tval  = {`LVL_XLEN{1'b0}};
    exc_tid    = {`LVL_TID_W{1'b0}};
    exc_rob    = {`LVL_ROB_W{1'b0}};
    exc_cause  = {`LVL_EXC_W{1'b0}};
    exc_tval   = {`LVL_XLEN{1'b0}};
    for (e = 0; e < N; e = e + 1) begin
      if (m_done_idx == e[ID_W-1:0]) begin
        done_tid   = s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W];
        done_rob   = s_ent_rob[e*`LVL_ROB_W+:`LVL_ROB_W];
        done_err   = s_ent_err[e];
        done_cause = s_ent_cause[e*`LVL_EXC_W+:`LVL_EXC_W];
        done_tval  = s_ent_data[e*`LVL_XLEN+:`LVL_XLEN];
      end
      if (m_exc_idx == e[ID_W-1:0]) begin
        exc_tid   = s_ent_tid[e*`LVL_TID_W+:`LVL_TID_W];
        exc_rob   = s_ent_rob[e*`LVL_ROB_W+:`LVL_ROB_W];
        exc_cause = s_ent_cause[e*`LVL_EXC_W+:`LVL_EXC_W];
        exc_tval  = s_ent_data[e*`LVL_XLEN+:`LVL_XLEN];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) m_stdone_valid <= 1'b0;
    else m_stdone_valid <= m_done_take;
    m_stdone_tid   <= done_tid;
    m_stdone_rob   <= done_rob;
    m_stdone_exc   <= done_err;
    m_stdone_cause <= done_cause;
    m_stdone_tval  <= done_tval;
  end

  // ---------------------------------------------------------------------------
  // ATOMIC RESULTS
  // ---------------------------------------------------------------------------
  // At most one started AMO or SC per thread waits here, so the queue never overflows.
  wire [    RES_W-1:0] res_head = res_queue_reg[RES_W-1:0];

  // The started AMO or SC is its thread's head until its result frees it. A faulting one carries
  // its virtual address in the data field.
  reg  [     ID_W-1:0] res_idx;
  reg  [VA_KEEP_W-1:0] res_va_high;
  reg  [`LVL_XLEN-1:0] res_value;
  always @(*) begin
    res_idx     = s_head[s_res_tid*POS_W+:ID_W];
    res_va_high = s_ent_word1[res_idx*`LVL_WORD_W+:VA_KEEP_W];
    if (s_res_exc)
      res_value = {
        {(`LVL_XLEN - VA_LOW_W - VA_KEEP_W) {res_va_high[VA_KEEP_W-1]}},
        res_va_high,
        s_ent_word0[res_idx*`LVL_WORD_W+:VA_LOW_W-3],
        s_ent_offset[res_idx*3+:3]
      };
    else res_value = s_res_data;
  end

  wire [`LVL_XLEN-1:0] res_head_value = res_head[`LVL_TID_W+`LVL_ROB_W+:`LVL_XLEN];
  wire [`LVL_XLEN-1:0] res_head_tval = res_head[RES_W-1] ? res_head_value : {`LVL_XLEN{1'b0}};

  always @(posedge clk) begin
    if (rst) res_count_reg <= 3'd0;
    else res_count_reg <= res_count_reg + {2'b00, s_res_valid} - {2'b00, res_take};
    if (res_take) res_queue_reg <= {{RES_W{1'b0}}, res_queue_reg[RES_DEPTH*RES_W-1:RES_W]};
    if (s_res_valid)
      res_queue_reg[res_fill*RES_W+:RES_W] <= {s_res_exc, res_value, s_res_rob, s_res_tid};
  end

  always @(posedge clk) begin
    if (rst) m_amores_valid <= 1'b0;
    else m_amores_valid <= res_take || m_exc_take;
    if (res_take) begin
      m_amores_tid   <= res_head[`LVL_TID_W-1:0];
      m_amores_rob   <= res_head[`LVL_TID_W+:`LVL_ROB_W];
      m_amores_data  <= res_head_value;
      m_amores_exc   <= res_head[RES_W-1];
      m_amores_cause <= `LVL_EXC_ST_ACCESS;
      m_amores_tval  <= res_head_tval;
    end else begin
      m_amores_tid   <= exc_tid;
      m_amores_rob   <= exc_rob;
      m_amores_data  <= {`LVL_XLEN{1'b0}};
      m_amores_exc   <= 1'b1;
      m_amores_cause <= exc_cause;
      m_amores_tval  <= exc_tval;
    end
  end

endmodule
