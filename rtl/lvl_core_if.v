// Core-side ports: dispatch fan-out, issue ready, result ports and pass-through status.
`include "lvl_defs.vh"

module lvl_core_if #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // DISPATCH PORT
    input  wire [             `LVL_DISP_W-1:0] s_disp_valid,
    input  wire [              `LVL_TID_W-1:0] s_disp_tid,
    input  wire [   `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input  wire [ `LVL_DISP_W*`LVL_SIZE_W-1:0] s_disp_size,
    input  wire [             `LVL_DISP_W-1:0] s_disp_unsigned,
    input  wire [  `LVL_DISP_W*`LVL_AMO_W-1:0] s_disp_amo,
    input  wire [  `LVL_DISP_W*`LVL_ROB_W-1:0] s_disp_rob,
    input  wire [  `LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch,
    output wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_disp_lq_id,
    output wire [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] m_disp_sq_id,

    // DISPATCH BUS
    output wire [             `LVL_DISP_W-1:0] m_disp_valid,
    output wire [              `LVL_TID_W-1:0] m_disp_tid,
    output wire [   `LVL_DISP_W*`LVL_OP_W-1:0] m_disp_op,
    output wire [ `LVL_DISP_W*`LVL_SIZE_W-1:0] m_disp_size,
    output wire [             `LVL_DISP_W-1:0] m_disp_unsigned,
    output wire [  `LVL_DISP_W*`LVL_AMO_W-1:0] m_disp_amo,
    output wire [  `LVL_DISP_W*`LVL_ROB_W-1:0] m_disp_rob,
    output wire [  `LVL_DISP_W*`LVL_PCH_W-1:0] m_disp_pch,
    input  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_alloc_lq_id,
    input  wire [`LVL_DISP_W*`LVL_SQ_ID_W-1:0] s_alloc_sq_id,

    // LOAD ISSUE READY
    input  wire [1:0] s_rp_next,
    input  wire       s_rtr_next,
    output wire [1:0] m_ld_ready,

    // PIPE RESULTS IN LS3
    input wire [             1:0] s_res_valid,
    input wire [2*`LVL_TID_W-1:0] s_res_tid,
    input wire [2*`LVL_ROB_W-1:0] s_res_rob,
    input wire [ 2*`LVL_XLEN-1:0] s_res_data,
    input wire [             1:0] s_res_exc,
    input wire [2*`LVL_EXC_W-1:0] s_res_cause,
    input wire [ 2*`LVL_XLEN-1:0] s_res_tval,
    input wire [             1:0] s_res_busy,

    // AMO, SC AND MMIO RESULTS
    input  wire                  s_ares_valid,
    input  wire [`LVL_TID_W-1:0] s_ares_tid,
    input  wire [`LVL_ROB_W-1:0] s_ares_rob,
    input  wire [ `LVL_XLEN-1:0] s_ares_data,
    input  wire                  s_ares_exc,
    input  wire [`LVL_EXC_W-1:0] s_ares_cause,
    input  wire [ `LVL_XLEN-1:0] s_ares_tval,
    output wire                  m_ares_ready,

    // RESULT PORTS
    output reg [             1:0] m_ldres_valid,
    output reg [2*`LVL_TID_W-1:0] m_ldres_tid,
    output reg [2*`LVL_ROB_W-1:0] m_ldres_rob,
    output reg [ 2*`LVL_XLEN-1:0] m_ldres_data,
    output reg [             1:0] m_ldres_exc,
    output reg [2*`LVL_EXC_W-1:0] m_ldres_cause,
    output reg [ 2*`LVL_XLEN-1:0] m_ldres_tval,

    // WAKEUP AND REPLAY
    input  wire [             1:0] s_swk_valid,
    input  wire [2*`LVL_TID_W-1:0] s_swk_tid,
    input  wire [2*`LVL_ROB_W-1:0] s_swk_rob,
    input  wire [             1:0] s_rpl_valid,
    input  wire [2*`LVL_TID_W-1:0] s_rpl_tid,
    input  wire [2*`LVL_ROB_W-1:0] s_rpl_rob,
    output wire [             1:0] m_wake_valid,
    output wire [2*`LVL_TID_W-1:0] m_wake_tid,
    output wire [2*`LVL_ROB_W-1:0] m_wake_rob,
    output wire [             1:0] m_replay_valid,
    output wire [2*`LVL_TID_W-1:0] m_replay_tid,
    output wire [2*`LVL_ROB_W-1:0] m_replay_rob,

    // STORE COMPLETION
    input  wire                  s_stdone_valid,
    input  wire [`LVL_TID_W-1:0] s_stdone_tid,
    input  wire [`LVL_ROB_W-1:0] s_stdone_rob,
    input  wire                  s_stdone_exc,
    input  wire [`LVL_EXC_W-1:0] s_stdone_cause,
    input  wire [ `LVL_XLEN-1:0] s_stdone_tval,
    output wire                  m_stdone_valid,
    output wire [`LVL_TID_W-1:0] m_stdone_tid,
    output wire [`LVL_ROB_W-1:0] m_stdone_rob,
    output wire                  m_stdone_exc,
    output wire [`LVL_EXC_W-1:0] m_stdone_cause,
    output wire [ `LVL_XLEN-1:0] m_stdone_tval,

    // SQUASH REQUESTS
    input  wire [           THREADS-1:0] s_squash_valid,
    input  wire [THREADS*`LVL_ROB_W-1:0] s_squash_rob,
    output wire [           THREADS-1:0] m_squash_valid,
    output wire [THREADS*`LVL_ROB_W-1:0] m_squash_rob,

    // STARTED
    input  wire                  s_started_valid,
    input  wire [`LVL_TID_W-1:0] s_started_tid,
    input  wire [`LVL_ROB_W-1:0] s_started_rob,
    output wire                  m_started_valid,
    output wire [`LVL_TID_W-1:0] m_started_tid,
    output wire [`LVL_ROB_W-1:0] m_started_rob,

    // COMMIT
    input  wire                                s_commit_valid,
    input  wire [              `LVL_TID_W-1:0] s_commit_tid,
    input  wire [             `LVL_DISP_W-1:0] s_commit_lq_valid,
    input  wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_commit_lq_id,
    input  wire [         `LVL_DISP_CNT_W-1:0] s_commit_sq_count,
    output wire                                m_commit_valid,
    output wire [              `LVL_TID_W-1:0] m_commit_tid,
    output wire [             `LVL_DISP_W-1:0] m_commit_lq_valid,
    output wire [`LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_commit_lq_id,
    output wire [         `LVL_DISP_CNT_W-1:0] m_commit_sq_count,

    // FLUSH
    input  wire                  s_flush_valid,
    input  wire [`LVL_TID_W-1:0] s_flush_tid,
    input  wire [`LVL_ROB_W-1:0] s_flush_rob,
    output wire                  m_flush_valid,
    output wire [`LVL_TID_W-1:0] m_flush_tid,
    output wire [`LVL_ROB_W-1:0] m_flush_rob
);

  localparam XLEN = `LVL_XLEN;
  localparam TID_W = `LVL_TID_W;
  localparam ROB_W = `LVL_ROB_W;
  localparam EXC_W = `LVL_EXC_W;

  // DISPATCH
  assign m_disp_valid = s_disp_valid;
  assign m_disp_tid = s_disp_tid;
  assign m_disp_op = s_disp_op;
  assign m_disp_size = s_disp_size;
  assign m_disp_unsigned = s_disp_unsigned;
  assign m_disp_amo = s_disp_amo;
  assign m_disp_rob = s_disp_rob;
  assign m_disp_pch = s_disp_pch;
  assign m_disp_lq_id = s_alloc_lq_id;
  assign m_disp_sq_id = s_alloc_sq_id;

  // ISSUE READY
  // The register resets to 1 and is masked during reset, so the port is
  // closed while rst is high and open in the first cycle after it.
  reg [1:0] ld_ready_reg;

  always @(posedge clk) begin
    if (rst) begin
      ld_ready_reg <= 2'b11;
    end else begin
      ld_ready_reg <= ~(s_rp_next |{2{s_rtr_next}});
    end
  end

  assign m_ld_ready = ld_ready_reg & {2{~rst}};

  // RESULT PORTS
  // An AMO, SC or MMIO result takes a port whose LS3 stage is empty, so it
  // never meets a pipe result. Pipe 0 is tried first.
  // A result that a flush kills in this cycle is popped and dropped. Only an
  // unstarted AMO or SC, that is a translation exception, can be hit.
  wire ares_younger = `LVL_ROB_YOUNGER_EQ(s_ares_rob, s_flush_rob);
  wire ares_flushed = s_ares_valid && s_flush_valid && (s_ares_tid == s_flush_tid) && ares_younger;
  wire ares_port = s_res_busy[0];
  assign m_ares_ready = ares_flushed || ~(s_res_busy[0] & s_res_busy[1]);
  wire ares_take = s_ares_valid && m_ares_ready && !ares_flushed;

  integer p;
  always @(posedge clk) begin
    if (rst) begin
      m_ldres_valid <= 2'b00;
    end else begin
      for (p = 0; p < 2; p = p + 1) begin
        m_ldres_valid[p] <= s_res_valid[p] || (ares_take && ares_port == p[0]);
      end
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (s_res_valid[p]) begin
        m_ldres_tid[p*TID_W+:TID_W]   <= s_res_tid[p*TID_W+:TID_W];
        m_ldres_rob[p*ROB_W+:ROB_W]   <= s_res_rob[p*ROB_W+:ROB_W];
        m_ldres_data[p*XLEN+:XLEN]    <= s_res_data[p*XLEN+:XLEN];
        m_ldres_exc[p]                <= s_res_exc[p];
        m_ldres_cause[p*EXC_W+:EXC_W] <= s_res_cause[p*EXC_W+:EXC_W];
        m_ldres_tval[p*XLEN+:XLEN]    <= s_res_tval[p*XLEN+:XLEN];
      end else begin
        m_ldres_tid[p*TID_W+:TID_W]   <= s_ares_tid;
        m_ldres_rob[p*ROB_W+:ROB_W]   <= s_ares_rob;
        m_ldres_data[p*XLEN+:XLEN]    <= s_ares_data;
        m_ldres_exc[p]                <= s_ares_exc;
        m_ldres_cause[p*EXC_W+:EXC_W] <= s_ares_cause;
        m_ldres_tval[p*XLEN+:XLEN]    <= s_ares_tval;
      end
    end
  end

  // WAKEUP AND REPLAY
  assign m_wake_valid = s_swk_valid;
  assign m_wake_tid = s_swk_tid;
  assign m_wake_rob = s_swk_rob;
  assign m_replay_valid = s_rpl_valid;
  assign m_replay_tid = s_rpl_tid;
  assign m_replay_rob = s_rpl_rob;

  // STORE COMPLETION, SQUASH AND STARTED
  assign m_stdone_valid = s_stdone_valid;
  assign m_stdone_tid = s_stdone_tid;
  assign m_stdone_rob = s_stdone_rob;
  assign m_stdone_exc = s_stdone_exc;
  assign m_stdone_cause = s_stdone_cause;
  assign m_stdone_tval = s_stdone_tval;

  assign m_squash_valid = s_squash_valid;
  assign m_squash_rob = s_squash_rob;

  assign m_started_valid = s_started_valid;
  assign m_started_tid = s_started_tid;
  assign m_started_rob = s_started_rob;

  // COMMIT AND FLUSH
  assign m_commit_valid = s_commit_valid;
  assign m_commit_tid = s_commit_tid;
  assign m_commit_lq_valid = s_commit_lq_valid;
  assign m_commit_lq_id = s_commit_lq_id;
  assign m_commit_sq_count = s_commit_sq_count;

  assign m_flush_valid = s_flush_valid;
  assign m_flush_tid = s_flush_tid;
  assign m_flush_rob = s_flush_rob;

endmodule
