// One outstanding L2 request per MSHR and per line.
`include "lvl_defs.vh"

module lvl_mshr_unique_chk #(
    parameter MSHR_ENTRIES = 16
) (
    input logic clk,
    input logic rst,

    input logic                    m_l2req_valid,
    input logic [`LVL_L2REQ_W-1:0] m_l2req_op,
    input logic [`LVL_L2_ID_W-1:0] m_l2req_id,
    input logic [   `LVL_PA_W-1:0] m_l2req_addr,
    input logic                    m_l2req_beat,
    input logic                    s_l2rsp_valid,
    input logic [`LVL_L2RSP_W-1:0] s_l2rsp_op,
    input logic [`LVL_L2_ID_W-1:0] s_l2rsp_id,
    input logic                    s_l2rsp_beat,

    input logic [                          1:0] s_mq_valid,
    input logic [            2*`LVL_LINE_W-1:0] s_mq_line,
    input logic [                          3:0] m_mr_status,
    input logic [         2*`LVL_MSHR_ID_W-1:0] m_mr_id,
    input logic                                 m_mg_valid,
    input logic [           `LVL_MSHR_ID_W-1:0] m_mg_mshr_id,
    input logic [             MSHR_ENTRIES-1:0] mshr_valid,
    input logic [MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input logic [             MSHR_ENTRIES-1:0] mshr_mark
);

  localparam LINE_W = `LVL_LINE_W;
  localparam SLOTS = 2 * MSHR_ENTRIES;

  // An MSHR ID is busy from its GET to the last GRANT beat, and the line from
  // the GET to its GRANT_ACK, which follows the fill's tag write.
  logic [MSHR_ENTRIES-1:0] id_busy_reg;
  logic [SLOTS-1:0] line_busy_reg;
  logic [LINE_W-1:0] line_reg[SLOTS];
  logic first;
  logic get;
  logic gack;
  logic last_beat;
  logic [LINE_W-1:0] line;
  logic id_clash;
  logic line_clash;
  int free_slot;

  // A GRANT_ACK answers the oldest GRANT of its ID whose last beat has come,
  // with that GRANT's line. The next GRANT of an MSHR can end before the
  // GRANT_ACK of the previous one, so two are kept per ID.
  logic [LINE_W-1:0] get_line_reg[MSHR_ENTRIES];
  logic [1:0] ack_count_reg[MSHR_ENTRIES];
  logic [LINE_W-1:0] ack_line_reg[MSHR_ENTRIES][2];
  logic ack_pop;
  logic [1:0] ack_left;
  assign first = m_l2req_valid && !m_l2req_beat;
  assign get = first && (m_l2req_op == `LVL_L2REQ_GETS || m_l2req_op == `LVL_L2REQ_GETM);
  assign gack = first && m_l2req_op == `LVL_L2REQ_GRANT_ACK;
  assign last_beat = s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_GRANT && s_l2rsp_beat;
  assign line = m_l2req_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W];

  always_comb begin
    id_clash = m_l2req_id >= MSHR_ENTRIES || id_busy_reg[m_l2req_id];
    line_clash = 1'b0;
    free_slot = SLOTS;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (line_busy_reg[s] && line_reg[s] == line) line_clash = 1'b1;
      if (!line_busy_reg[s]) free_slot = s;
    end
  end

  assign ack_pop = gack && m_l2req_id < MSHR_ENTRIES && ack_count_reg[m_l2req_id] != 2'd0;
  assign ack_left = ack_count_reg[s_l2rsp_id] - 2'(ack_pop && m_l2req_id == s_l2rsp_id);

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < MSHR_ENTRIES; i++) ack_count_reg[i] <= 2'd0;
    end else begin
      if (ack_pop) begin
        ack_count_reg[m_l2req_id] <= ack_count_reg[m_l2req_id] - 2'd1;
        ack_line_reg[m_l2req_id][0] <= ack_line_reg[m_l2req_id][1];
      end
      if (last_beat && s_l2rsp_id < MSHR_ENTRIES && ack_left != 2'd2) begin
        ack_count_reg[s_l2rsp_id] <= ack_left + 2'd1;
        ack_line_reg[s_l2rsp_id][ack_left[0]] <= get_line_reg[s_l2rsp_id];
      end
      if (get && m_l2req_id < MSHR_ENTRIES) get_line_reg[m_l2req_id] <= line;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      id_busy_reg   <= '0;
      line_busy_reg <= '0;
    end else begin
      if (last_beat && s_l2rsp_id < MSHR_ENTRIES) id_busy_reg[s_l2rsp_id] <= 1'b0;
      if (gack) begin
        for (int s = 0; s < SLOTS; s++) if (line_busy_reg[s] && line_reg[s] == line) line_busy_reg[s] <= 1'b0;
      end
      if (get && m_l2req_id < MSHR_ENTRIES) id_busy_reg[m_l2req_id] <= 1'b1;
      if (get && free_slot < SLOTS) begin
        line_busy_reg[free_slot] <= 1'b1;
        line_reg[free_slot] <= line;
      end
    end
  end

  a_mshr_id_unique :
  assert property (@(posedge clk) disable iff (rst) get |-> !id_clash)
  else $error("GET on MSHR %0d before the GRANT of its last request", m_l2req_id);
  a_mshr_line_unique :
  assert property (@(posedge clk) disable iff (rst) get |-> !line_clash && free_slot < SLOTS)
  else $error("GET of line %h while a request for it awaits its GRANT_ACK", m_l2req_addr);
  a_gack_match :
  assert property (@(posedge clk) disable iff (rst)
      gack |-> m_l2req_id < MSHR_ENTRIES && ack_count_reg[m_l2req_id] != 2'd0 &&
               ack_line_reg[m_l2req_id][0] == line)
  else $error("GRANT_ACK on MSHR %0d of line %h without a GRANT of that line waiting", m_l2req_id,
              m_l2req_addr);
  a_gack_depth :
  assert property (@(posedge clk) disable iff (rst)
      last_beat && s_l2rsp_id < MSHR_ENTRIES |-> ack_left != 2'd2)
  else $error("third GRANT on MSHR %0d before a GRANT_ACK", s_l2rsp_id);

  // PREFETCH MARK
  // A marked MSHR sends a GETS, and no load waits on it. A load waits on an
  // MSHR that it allocated, or that held its line when it joined, from its
  // answer until the MSHR is freed.
  localparam ID_W = `LVL_MSHR_ID_W;
  localparam logic [1:0] MR_ATTACH = 2'd0;
  localparam logic [1:0] MR_ALLOC = 2'd1;

  logic [1:0] cam_hit_reg;  // the load's line had a valid MSHR in its answer cycle
  logic [ID_W-1:0] cam_id_reg[2];
  logic mg_reg;
  logic [ID_W-1:0] mg_id_reg;
  logic [MSHR_ENTRIES-1:0] joined;
  logic [MSHR_ENTRIES-1:0] waiter_reg;

  always_comb begin
    joined = '0;
    for (int p = 0; p < 2; p++) begin
      if (m_mr_id[p*ID_W+:ID_W] < MSHR_ENTRIES &&
          (m_mr_status[p*2+:2] == MR_ALLOC || (m_mr_status[p*2+:2] == MR_ATTACH && cam_hit_reg[p] &&
                                               cam_id_reg[p] == m_mr_id[p*ID_W+:ID_W])))
        joined[m_mr_id[p*ID_W+:ID_W]] = 1'b1;
    end
    if (mg_reg && mg_id_reg < MSHR_ENTRIES) joined[mg_id_reg] = 1'b1;
  end

  always_ff @(posedge clk) begin
    mg_reg <= !rst && m_mg_valid;
    mg_id_reg <= m_mg_mshr_id;
    for (int p = 0; p < 2; p++) begin
      cam_hit_reg[p] <= 1'b0;
      for (int i = 0; i < MSHR_ENTRIES; i++)
        if (!rst && s_mq_valid[p] && mshr_valid[i] &&
            mshr_line[i*LINE_W+:LINE_W] == s_mq_line[p*LINE_W+:LINE_W]) begin
          cam_hit_reg[p] <= 1'b1;
          cam_id_reg[p] <= ID_W'(i);
        end
    end
    waiter_reg <= rst ? '0 : mshr_valid & (waiter_reg | joined);
  end

  a_pf_mark_gets :
  assert property (@(posedge clk) disable iff (rst)
      get && m_l2req_id < MSHR_ENTRIES && mshr_mark[m_l2req_id] |-> m_l2req_op == `LVL_L2REQ_GETS)
  else $error("GETM on MSHR %0d, which a prefetch allocated", m_l2req_id);
  a_pf_mark_no_waiter :
  assert property (@(posedge clk) disable iff (rst) (mshr_valid & mshr_mark & (joined | waiter_reg)) == '0)
  else $error("MSHR prefetch mark set while a load waits on it (%b)", mshr_valid & mshr_mark & (joined | waiter_reg));

endmodule

bind lvl_miss lvl_mshr_unique_chk #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_mshr_unique_chk (
    .*,
    .mshr_valid(u_mshr.valid_reg),
    .mshr_line (u_mshr.line_reg),
    .mshr_mark (u_mshr.mark_reg)
);
