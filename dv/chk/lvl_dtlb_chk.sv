// Assertions on the DTLB lookup response, walker handshake and wake events.
`include "lvl_defs.vh"

module lvl_dtlb_chk #(
    parameter THREADS = 4
) (
    input logic clk,
    input logic rst,

    input logic [              2:0] s_tlbq_valid,
    input logic [ 3*`LVL_TID_W-1:0] s_tlbq_tid,
    input logic [         3*48-1:0] page_match,
    input logic [           48-1:0] asid_ok,
    input logic [          3*6-1:0] read_entry,
    input logic [              2:0] read_hit,
    input logic [              2:0] fill_hit,
    input logic [              2:0] ls1_valid_reg,
    input logic [              2:0] hit_reg,
    input logic [              2:0] bypass_reg,
    input logic [           48-1:0] valid_reg,
    input logic [48*`LVL_TID_W-1:0] tid_reg,
    input logic                     fill_valid,
    input logic [   `LVL_TID_W-1:0] fill_tid,
    input logic [              5:0] victim,
    input logic [           48-1:0] overlap_kill,
    input logic [              2:0] m_tlbr_hit,
    input logic [              2:0] m_tlbr_miss,
    input logic [              2:0] m_tlbr_mq_full,
    input logic [              2:0] m_tlbr_pf,
    input logic [              2:0] m_tlbr_af,

    input logic                        m_walk_valid,
    input logic [  `LVL_WALK_ID_W-1:0] m_walk_id,
    input logic [      `LVL_TID_W-1:0] m_walk_tid,
    input logic [      `LVL_VPN_W-1:0] m_walk_vpn,
    input logic [`LVL_SATP_MODE_W-1:0] m_walk_mode,
    input logic [     `LVL_ASID_W-1:0] m_walk_asid,
    input logic [      `LVL_PPN_W-1:0] m_walk_root,
    input logic                        s_walk_ready,
    input logic                        s_walkres_valid,
    input logic [  `LVL_WALK_ID_W-1:0] s_walkres_id,

    input logic                      m_wk_valid,
    input logic [   `LVL_WAKE_W-1:0] m_wk_kind,
    input logic [`LVL_WAKE_ID_W-1:0] m_wk_id
);

  localparam WALKS = 1 << `LVL_WALK_ID_W;

  // OUTSTANDING WALKS
  logic [WALKS-1:0] outstanding_reg;

  always_ff @(posedge clk) begin
    if (rst) outstanding_reg <= '0;
    else begin
      if (s_walkres_valid) outstanding_reg[s_walkres_id] <= 1'b0;
      if (m_walk_valid && s_walk_ready) outstanding_reg[m_walk_id] <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (rst);

  // LOOKUP MATCH
  // Every valid entry of the lookup's thread that covers the address under
  // the thread's current ASID, before this cycle's fill and fence.
  logic [3*48-1:0] look_match;

  always_comb begin
    for (int port = 0; port < 3; port++) begin
      for (int e = 0; e < 48; e++) begin
        look_match[port*48+e] = valid_reg[e] && asid_ok[e] && page_match[port*48+e] &&
            tid_reg[e*`LVL_TID_W+:`LVL_TID_W] == s_tlbq_tid[port*`LVL_TID_W+:`LVL_TID_W];
      end
    end
  end

  // LOOKUP RESPONSE
  genvar p;
  generate
    for (p = 0; p < 3; p = p + 1) begin : g_port
      a_one_outcome :
      assert property (ls1_valid_reg[p] |-> m_tlbr_hit[p] ^ m_tlbr_miss[p]);
      a_idle_quiet :
      assert property (!ls1_valid_reg[p] |-> !m_tlbr_hit[p] && !m_tlbr_miss[p]);
      a_full_is_miss :
      assert property (m_tlbr_mq_full[p] |-> m_tlbr_miss[p]);
      a_one_fault :
      assert property (m_tlbr_hit[p] |-> !(m_tlbr_pf[p] && m_tlbr_af[p]));
      a_one_match :
      assert property (s_tlbq_valid[p] |-> $onehot0(look_match[p*48+:48]));
      a_read_valid :
      assert property (s_tlbq_valid[p] && read_hit[p] |-> valid_reg[read_entry[p*6+:6]]);
      // A read of the row that a fill writes on the same edge is undefined,
      // so such a read must never be used.
      a_no_collision :
      assert property (s_tlbq_valid[p] && fill_valid && read_entry[p*6+:6] == victim && !fill_hit[p]
                       |=> !hit_reg[p]);
      a_hit_registered :
      assert property (hit_reg[p] |-> ls1_valid_reg[p]);
      a_bypass_is_hit :
      assert property (bypass_reg[p] |-> hit_reg[p]);
      a_hit_answered :
      assert property (hit_reg[p] |-> m_tlbr_hit[p]);
    end
  endgenerate

  // OVERLAP
  genvar e;
  generate
    for (e = 0; e < 48; e = e + 1) begin : g_entry
      a_overlap_own_thread :
      assert property (overlap_kill[e] |-> fill_valid && tid_reg[e*`LVL_TID_W+:`LVL_TID_W] == fill_tid);
    end
  endgenerate

  // WALKER HANDSHAKE
  a_walk_held :
  assert property (m_walk_valid && !s_walk_ready |=> m_walk_valid && $stable(
      m_walk_id
  ) && $stable(
      m_walk_tid
  ) && $stable(
      m_walk_vpn
  ) && $stable(
      m_walk_mode
  ) && $stable(
      m_walk_asid
  ) && $stable(
      m_walk_root
  ));
  a_walk_id_free :
  assert property (m_walk_valid && s_walk_ready |-> !outstanding_reg[m_walk_id]);
  a_response_known :
  assert property (s_walkres_valid |-> outstanding_reg[s_walkres_id]);

  // WAKE
  a_wake_follows :
  assert property (s_walkres_valid |=> m_wk_valid && m_wk_kind ==
  `LVL_WAKE_WALK
  && m_wk_id == {{(`LVL_WAKE_ID_W - `LVL_WALK_ID_W) {1'b0}}, $past(
      s_walkres_id
  )});
  a_wake_has_cause :
  assert property (m_wk_valid |-> $past(s_walkres_valid));

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_walk_valid && !m_wk_valid);

endmodule

bind lvl_dtlb lvl_dtlb_chk #(.THREADS(THREADS)) u_dtlb_chk (.*);
