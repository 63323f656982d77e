  // ---------------------------------------------------------------------------
  // DUT SIGNALS
  // ---------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg [3:0] disp_valid;
  reg [1:0] disp_tid;
  reg [4*3-1:0] disp_op;
  reg [4*2-1:0] disp_size;
  reg [4*4-1:0] disp_amo;
  reg [4*8-1:0] disp_rob;
  reg [4*8-1:0] disp_pch;
  reg [4*ID_W-1:0] alloc_sq_id;
  reg [T*ID_W-1:0] part_base;
  reg [T*POS_W-1:0] part_size;
  reg [T*POS_W-1:0] part_end;
  wire [T*POS_W-1:0] sq_head, sq_tail;
  wire [T*POS_W-1:0] sq_tail_raw;
  reg [ID_W-1:0] sqe_id = '0;
  wire [1:0] sqe_tid;
  wire [POS_W-1:0] sqe_pos;
  wire [2:0] sqe_op;
  wire [1:0] sqe_size;
  wire [7:0] sqe_pch;
  reg saw_valid;
  reg [ID_W-1:0] saw_id;
  reg saw_part;
  reg [52:0] saw_word;
  reg [7:0] saw_mask;
  reg saw_mmio, saw_exc, saw_last;
  reg [4:0] saw_cause;
  reg [63:0] saw_tval;
  reg sdw_valid;
  reg [ID_W-1:0] sdw_id;
  reg [63:0] sdw_data;
  reg commit_valid;
  reg [1:0] commit_tid;
  reg [2:0] commit_count;
  reg flush_valid;
  reg [1:0] flush_tid;
  reg [7:0] flush_rob;
  reg [T-1:0] turn_valid;
  reg [T*8-1:0] turn_rob;
  reg [1:0] fq_valid;
  reg [2*2-1:0] fq_tid;
  reg [2*9-1:0] fq_idx;
  reg [2*8-1:0] fq_mask;
  reg [2*POS_W-1:0] fq_tail;
  reg [1:0] fq_pred_valid;
  reg [2*POS_W-1:0] fq_pred_pos;
  reg [2*44-1:0] fq_pa_hi;
  reg [1:0] fq_kill;
  wire [1:0] fr_hit, fr_wait_data, fr_wait_drain, fr_pred_wait;
  wire [2*64-1:0] fr_data;
  wire [2*8-1:0] fr_mask;
  wire [2*POS_W-1:0] fr_pos, fr_wait_pos;
  wire stdone_valid, stdone_exc;
  wire [1:0] stdone_tid;
  wire [7:0] stdone_rob;
  wire [4:0] stdone_cause;
  wire [63:0] stdone_tval;
  wire t3q_valid;
  wire [5:0] t3q_set;
  wire t3_gnt;
  reg [8*44-1:0] t3r_tags;
  reg [8*2-1:0] t3r_state;
  wire [15:0] drb_rd, drb_wr, drb_use;
  wire drb_urgent;
  wire [15:0] drg_gnt;
  wire [5:0] drb_set;
  wire [2:0] drb_way;
  wire [8*6-1:0] drb_bank_set;
  wire [8*3-1:0] drb_bank_way;
  wire [511:0] drb_wdata;
  reg [511:0] drr_data;
  wire [16*7-1:0] drb_check;
  reg [16*7-1:0] drr_check;
  reg [7:0] t3r_bad;
  reg own_tag_bad;
  reg [1:0] ras_end;
  reg mnt_valid;
  reg [5:0] mnt_set;
  reg [2:0] mnt_way;
  reg [3:0] mnt_half;
  reg mnt_urgent;
  reg mnt_reserved;
  reg mnd_ready;
  wire mnd_valid;
  wire [1:0] mnd_action;
  wire [6:0] mnd_syndrome;
  wire [49:0] mnd_line;
  wire [15:0] dde_valid, dde_uncorrectable, dde_poison;
  wire [16*7-1:0] dde_syndrome;
  wire [5:0] dde_set;
  wire [2:0] dde_way;
  wire [49:0] dde_line;
  wire [2:0] dde_reader;
  wire dtr_valid;
  wire [5:0] dtr_set;
  wire [7:0] dtr_ways;
  wire [2:0] dtr_reader;
  wire dsw_valid;
  wire [5:0] dsw_set;
  wire [2:0] dsw_way;
  wire own_valid;
  wire [49:0] own_line;
  wire [5:0] own_set;
  wire [1:0] own_tid;
  reg [1:0] own_status;
  reg [3:0] own_id;
  reg [3:0] wk_valid;
  reg [11:0] wk_kind;
  reg [27:0] wk_id;
  reg [3:0] wk_err;
  wire [5:0] lk_valid;
  wire [6*50-1:0] lk_line;
  wire [6*6-1:0] lk_set;
  wire [6*3-1:0] lk_way;
  wire [1:0] vis_valid;
  wire [3:0] vis_tid;
  wire [2*56-1:0] vis_addr;
  wire [15:0] vis_mask;
  wire [127:0] vis_data;
  wire ucw_valid;
  wire [55:0] ucw_addr;
  wire [1:0] ucw_size;
  wire [7:0] ucw_mask;
  wire [63:0] ucw_data;
  reg ucw_ready;
  reg ucw_rsp_valid, ucw_rsp_error;
  wire [3:0] alu_func;
  wire [1:0] alu_size;
  wire [63:0] alu_old, alu_opnd;
  wire [63:0] alu_new;
  wire scq_valid;
  wire [1:0] scq_tid;
  wire [49:0] scq_line;
  wire sc_ok;
  wire amores_valid, amores_exc;
  wire [1:0] amores_tid;
  wire [7:0] amores_rob;
  wire [63:0] amores_data, amores_tval;
  wire [4:0] amores_cause;
  reg amores_ready;
  wire sqst_valid;
  wire [1:0] sqst_tid;
  wire [7:0] sqst_rob;
  wire [T-1:0] st_err_set;

  lvl_sq #(
      .THREADS   (T),
      .SQ_ENTRIES(N)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .s_disp_valid        (disp_valid),
      .s_disp_tid          (disp_tid),
      .s_disp_op           (disp_op),
      .s_disp_size         (disp_size),
      .s_disp_amo          (disp_amo),
      .s_disp_rob          (disp_rob),
      .s_disp_pch          (disp_pch),
      .s_alloc_sq_id       (alloc_sq_id),
      .s_alloc_sq_part_base(part_base),
      .s_alloc_sq_part_size(part_size),
      .s_alloc_sq_part_end (part_end),
      .s_alloc_sq_part_upd ({T{1'b0}}),
      .m_sq_head           (sq_head),
      .m_sq_tail           (sq_tail),
      .m_sq_tail_raw       (sq_tail_raw),
      .s_sqe_sq_id         (sqe_id),
      .m_sqe_tid           (sqe_tid),
      .m_sqe_pos           (sqe_pos),
      .m_sqe_op            (sqe_op),
      .m_sqe_size          (sqe_size),
      .m_sqe_pch           (sqe_pch),
      .s_saw_valid         (saw_valid),
      .s_saw_sq_id         (saw_id),
      .s_saw_part          (saw_part),
      .s_saw_word          (saw_word),
      .s_saw_mask          (saw_mask),
      .s_saw_mmio          (saw_mmio),
      .s_saw_exc           (saw_exc),
      .s_saw_cause         (saw_cause),
      .s_saw_tval          (saw_tval),
      .s_saw_last          (saw_last),
      .s_sdw_valid         (sdw_valid),
      .s_sdw_sq_id         (sdw_id),
      .s_sdw_data          (sdw_data),
      .s_commit_valid      (commit_valid),
      .s_commit_tid        (commit_tid),
      .s_commit_sq_count   (commit_count),
      .s_flush_valid       (flush_valid),
      .s_flush_tid         (flush_tid),
      .s_flush_rob         (flush_rob),
      .s_turn_valid        (turn_valid),
      .s_turn_rob          (turn_rob),
      .s_fwdq_valid        (fq_valid),
      .s_fwdq_tid          (fq_tid),
      .s_fwdq_idx          (fq_idx),
      .s_fwdq_mask         (fq_mask),
      .s_fwdq_tail         (fq_tail),
      .s_fwdq_pred_valid   (fq_pred_valid),
      .s_fwdq_pred_pos     (fq_pred_pos),
      .s_fwdq_pa_hi        (fq_pa_hi),
      .s_fwdq_kill         (fq_kill),
      .m_fwdr_hit          (fr_hit),
      .m_fwdr_data         (fr_data),
      .m_fwdr_mask         (fr_mask),
      .m_fwdr_pos          (fr_pos),
      .m_fwdr_wait_data    (fr_wait_data),
      .m_fwdr_wait_drain   (fr_wait_drain),
      .m_fwdr_pred_wait    (fr_pred_wait),
      .m_fwdr_wait_pos     (fr_wait_pos),
      .m_stdone_valid      (stdone_valid),
      .m_stdone_tid        (stdone_tid),
      .m_stdone_rob        (stdone_rob),
      .m_stdone_exc        (stdone_exc),
      .m_stdone_cause      (stdone_cause),
      .m_stdone_tval       (stdone_tval),
      .m_t3q_valid         (t3q_valid),
      .m_t3q_set           (t3q_set),
      .s_t3_gnt            (t3_gnt),
      .s_t3r_tags          (t3r_tags),
      .s_t3r_state         (t3r_state),
      .m_drb_rd_halves     (drb_rd),
      .m_drb_wr_halves     (drb_wr),
      .m_drb_urgent        (drb_urgent),
      .s_drg_gnt           (drg_gnt),
      .m_drb_set           (drb_set),
      .m_drb_way           (drb_way),
      .m_drb_wdata         (drb_wdata),
      .m_drb_wr_use        (drb_use),
      .m_drb_bank_set      (drb_bank_set),
      .m_drb_bank_way      (drb_bank_way),
      .s_drr_data          (drr_data),
      .m_dsw_valid         (dsw_valid),
      .m_dsw_set           (dsw_set),
      .m_dsw_way           (dsw_way),
      .m_own_valid         (own_valid),
      .m_own_line          (own_line),
      .m_own_set           (own_set),
      .m_own_tid           (own_tid),
      .s_own_status        (own_status),
      .s_own_id            (own_id),
      .s_wk_valid          (wk_valid),
      .s_wk_kind           (wk_kind),
      .s_wk_id             (wk_id),
      .s_wk_err            (wk_err),
      .m_lk_valid          (lk_valid),
      .m_lk_line           (lk_line),
      .m_lk_set            (lk_set),
      .m_lk_way            (lk_way),
      .m_vis_valid         (vis_valid),
      .m_vis_tid           (vis_tid),
      .m_vis_addr          (vis_addr),
      .m_vis_mask          (vis_mask),
      .m_vis_data          (vis_data),
      .m_ucw_valid         (ucw_valid),
      .m_ucw_addr          (ucw_addr),
      .m_ucw_size          (ucw_size),
      .m_ucw_mask          (ucw_mask),
      .m_ucw_data          (ucw_data),
      .s_ucw_ready         (ucw_ready),
      .s_ucw_rsp_valid     (ucw_rsp_valid),
      .s_ucw_rsp_error     (ucw_rsp_error),
      .m_alu_func          (alu_func),
      .m_alu_size          (alu_size),
      .m_alu_old           (alu_old),
      .m_alu_opnd          (alu_opnd),
      .s_alu_new           (alu_new),
      .m_scq_valid         (scq_valid),
      .m_scq_tid           (scq_tid),
      .m_scq_line          (scq_line),
      .s_sc_ok             (sc_ok),
      .m_amores_valid      (amores_valid),
      .m_amores_tid        (amores_tid),
      .m_amores_rob        (amores_rob),
      .m_amores_data       (amores_data),
      .m_amores_exc        (amores_exc),
      .m_amores_cause      (amores_cause),
      .m_amores_tval       (amores_tval),
      .s_amores_ready      (amores_ready),
      .m_sqst_valid        (sqst_valid),
      .m_sqst_tid          (sqst_tid),
      .m_sqst_rob          (sqst_rob),
      .m_st_err_set        (st_err_set),
      .s_t3r_bad           (t3r_bad),
      .s_drr_check         (drr_check),
      .s_own_tag_bad       (own_tag_bad),
      .s_ras_end           (ras_end),
      .s_mnt_valid         (mnt_valid),
      .s_mnt_set           (mnt_set),
      .s_mnt_way           (mnt_way),
      .s_mnt_half          (mnt_half),
      .s_mnt_urgent        (mnt_urgent),
      .s_mnt_reserved      (mnt_reserved),
      .s_mnd_ready         (mnd_ready),
      .m_drb_check         (drb_check),
      .m_mnd_valid         (mnd_valid),
      .m_mnd_action        (mnd_action),
      .m_mnd_syndrome      (mnd_syndrome),
      .m_mnd_line          (mnd_line),
      .m_dde_valid         (dde_valid),
      .m_dde_uncorrectable (dde_uncorrectable),
      .m_dde_poison        (dde_poison),
      .m_dde_syndrome      (dde_syndrome),
      .m_dde_set           (dde_set),
      .m_dde_way           (dde_way),
      .m_dde_line          (dde_line),
      .m_dde_reader        (dde_reader),
      .m_dtr_valid         (dtr_valid),
      .m_dtr_set           (dtr_set),
      .m_dtr_ways          (dtr_ways),
      .m_dtr_reader        (dtr_reader)
  );
