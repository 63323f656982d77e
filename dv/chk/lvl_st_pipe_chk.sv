`include "lvl_defs.vh"

module lvl_st_pipe_chk #(
    parameter SQ_ENTRIES = 48
) (
    input logic clk,
    input logic rst,

    input logic [              `LVL_DISP_W-1:0] s_disp_valid,
    input logic [    `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input logic [ `LVL_DISP_W*`LVL_SQ_ID_W-1:0] s_alloc_sq_id,
    input logic [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] s_alloc_sq_tail,
    input logic                                 s_sta_valid,
    input logic                                 m_sta_ready,
    input logic                                 s_std_valid,
    input logic [             `LVL_SQ_ID_W-1:0] s_std_sq_id,
    input logic                                 m_std_ready,
    input logic                                 m_tlbq_valid,
    input logic                                 m_tlbq_kill,
    input logic                                 s_tlbr_hit,
    input logic                                 s_tlbr_miss,
    input logic                                 m_saw_valid,
    input logic                                 m_saw_part,
    input logic                                 m_saw_exc,
    input logic                                 m_saw_mmio,
    input logic                                 m_saw_last,
    input logic [              `LVL_WORD_W-1:0] m_saw_word,
    input logic [              `LVL_MASK_W-1:0] m_saw_mask,
    input logic [                `LVL_XLEN-1:0] m_saw_tval,
    input logic                                 m_chk_valid,
    input logic                                 m_pf_valid,
    input logic                                 m_sdw_valid,
    input logic [             `LVL_SQ_ID_W-1:0] m_sdw_sq_id,
    input logic [                          1:0] m_wk_valid,
    input logic                                 p1_valid_reg,
    input logic                                 rt_valid_reg,
    input logic                                 sa0_alive,
    input logic                                 sa0_split,
    input logic                                 sa0_part,
    input logic                                 sa1_req_reg,
    input logic                                 sa1_alive,
    input logic                                 sa1_valid_reg,
    input logic                                 sa1_part_reg,
    input logic                                 sa1_split_reg,
    input logic                                 sa1_misaligned_reg,
    input logic                                 rb_insert,
    input logic [                          3:0] rb_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // PORTS IN RESET
  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) rst |-> !m_sta_ready && !m_std_ready);

  a_open_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) $fell(rst) |-> m_std_ready);

  a_known :
  assert property (!$isunknown(
      {
        m_sta_ready,
        m_std_ready,
        m_tlbq_valid,
        m_tlbq_kill,
        m_saw_valid,
        m_chk_valid,
        m_pf_valid,
        m_sdw_valid,
        m_wk_valid
      }
  ));

  // DISPATCH
  // A store's own SQ position is the tail that its slot sees
  genvar k;
  generate
    for (k = 0; k < `LVL_DISP_W; k = k + 1) begin : g_slot
      wire [`LVL_OP_W-1:0] op = s_disp_op[k*`LVL_OP_W+:`LVL_OP_W];
      wire takes_sq = op == `LVL_OP_STORE || op == `LVL_OP_SC || op == `LVL_OP_AMO ||
          op == `LVL_OP_FENCE;
      a_store_position :
      assert property (s_disp_valid[k] && takes_sq |->
                       s_alloc_sq_tail[k*`LVL_SQ_POS_W+:`LVL_SQ_ID_W] ==
                       s_alloc_sq_id[k*`LVL_SQ_ID_W+:`LVL_SQ_ID_W]);
    end
  endgenerate

  // SA0 SOURCES
  a_one_source :
  assert property (!(p1_valid_reg && rt_valid_reg));

  a_port_closed_for_own :
  assert property (p1_valid_reg || rt_valid_reg |-> !m_sta_ready);

  a_part1_follows :
  assert property (sa0_alive && sa0_split && !sa0_part |=> p1_valid_reg);

  // TRANSLATION
  a_tlb_answer :
  assert property (sa1_req_reg && sa1_alive |-> s_tlbr_hit != s_tlbr_miss);

  a_no_tlb_for_misaligned :
  assert property (sa1_valid_reg && sa1_misaligned_reg |-> !sa1_req_reg);

  // RETRY BUFFER
  a_retry_room :
  assert property (rb_insert |-> !(&rb_valid_reg));

  // SA2 OUTPUTS
  a_part1_is_last :
  assert property (m_saw_valid && m_saw_part |-> m_saw_last);

  a_exc_is_last :
  assert property (m_saw_valid && m_saw_exc |-> m_saw_last);

  a_chk_clean :
  assert property (m_chk_valid |-> m_saw_valid && !m_saw_exc && !m_saw_mmio);

  a_addr_wake :
  assert property (m_wk_valid[1] == (m_saw_valid && m_saw_last));

  a_pf_clean :
  assert property (m_pf_valid |-> m_chk_valid);

  // STORE DATA
  a_data_write :
  assert property (s_std_valid && m_std_ready |=> m_sdw_valid && m_sdw_sq_id == $past(s_std_sq_id));

  a_data_wake :
  assert property (m_wk_valid[0] == m_sdw_valid);

  // ADDRESS OF A TRANSLATED PART
  // The SQ keeps only the virtual address bits PA_W to 12 of an AMO or SC, and takes the rest from
  // the physical address or from bit PA_W.
  function automatic logic [2:0] first_byte(input logic [`LVL_MASK_W-1:0] mask);
    first_byte = 3'd0;
    for (int b = `LVL_MASK_W - 1; b >= 0; b--) if (mask[b]) first_byte = 3'(b);
  endfunction

  wire [2:0] saw_offset = first_byte(m_saw_mask);
  wire saw_offset_fits = m_saw_tval[`LVL_PAGE_OFF_W-1:3] == m_saw_word[`LVL_PAGE_OFF_W-4:0] &&
      m_saw_tval[2:0] == saw_offset;
  wire saw_high_fits = m_saw_tval[`LVL_XLEN-1:`LVL_PA_W] == '0 ||
      m_saw_tval[`LVL_XLEN-1:`LVL_PA_W] == '1;

  a_va_shape :
  assert property (m_saw_valid && !m_saw_exc |-> saw_offset_fits && saw_high_fits)
  else
    $error(
        "translated address %h does not fit word %h mask %h", m_saw_tval, m_saw_word, m_saw_mask
    );

endmodule

bind lvl_st_pipe lvl_st_pipe_chk #(
    .SQ_ENTRIES(SQ_ENTRIES)
) u_st_pipe_chk (
    .clk               (clk),
    .rst               (rst),
    .s_disp_valid      (s_disp_valid),
    .s_disp_op         (s_disp_op),
    .s_alloc_sq_id     (s_alloc_sq_id),
    .s_alloc_sq_tail   (s_alloc_sq_tail),
    .s_sta_valid       (s_sta_valid),
    .m_sta_ready       (m_sta_ready),
    .s_std_valid       (s_std_valid),
    .s_std_sq_id       (s_std_sq_id),
    .m_std_ready       (m_std_ready),
    .m_tlbq_valid      (m_tlbq_valid),
    .m_tlbq_kill       (m_tlbq_kill),
    .s_tlbr_hit        (s_tlbr_hit),
    .s_tlbr_miss       (s_tlbr_miss),
    .m_saw_valid       (m_saw_valid),
    .m_saw_part        (m_saw_part),
    .m_saw_exc         (m_saw_exc),
    .m_saw_mmio        (m_saw_mmio),
    .m_saw_last        (m_saw_last),
    .m_saw_word        (m_saw_word),
    .m_saw_mask        (m_saw_mask),
    .m_saw_tval        (m_saw_tval),
    .m_chk_valid       (m_chk_valid),
    .m_pf_valid        (m_pf_valid),
    .m_sdw_valid       (m_sdw_valid),
    .m_sdw_sq_id       (m_sdw_sq_id),
    .m_wk_valid        (m_wk_valid),
    .p1_valid_reg      (p1_valid_reg),
    .rt_valid_reg      (rt_valid_reg),
    .sa0_alive         (sa0_alive),
    .sa0_split         (sa0_split),
    .sa0_part          (sa0_part),
    .sa1_req_reg       (sa1_req_reg),
    .sa1_alive         (sa1_alive),
    .sa1_valid_reg     (sa1_valid_reg),
    .sa1_part_reg      (sa1_part_reg),
    .sa1_split_reg     (sa1_split_reg),
    .sa1_misaligned_reg(sa1_misaligned_reg),
    .rb_insert         (rb_insert),
    .rb_valid_reg      (rb_valid_reg)
);
