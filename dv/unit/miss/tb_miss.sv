// Unit testbench of miss handling and the L1D arrays against an L2 and ownership model.
// Run: the simulator with -f dv/unit/miss/files.f --top tb_miss --seed N [+cycles=N] [-G MSHR_ENTRIES=N].
`include "lvl_defs.vh"

module tb_miss;

  // CONFIGURATION
  parameter int MSHR_ENTRIES = 16;
  localparam int NSETS = 8;
  localparam int NTAGS = 16;
  localparam int NLINES = NSETS * NTAGS;
  localparam int TAG_BASE = 'h40;
  localparam int NLQ = 72;
  localparam int LOAD_TIMEOUT = 20000;
  localparam int STORE_TIMEOUT = 20000;
  // A waiter that joins a request after the L2 chose to fail it gets the
  // error too, so an error is accepted if the L2 failed that line recently.
  localparam int ERR_WINDOW = 500;
  localparam int DIR_I = 0;
  localparam int DIR_S = 1;
  localparam int DIR_O = 2;
  localparam int BUSY_NONE = 0;
  localparam int BUSY_GRANT = 1;
  localparam int BUSY_PROBE_WRITE = 2;
  localparam int BUSY_PROBE_READ = 3;

  // Knobs, changed by the phases below.
  int cfg_lat = 40;
  int cfg_jitter = 8;
  int cfg_putack_lat = 20;
  int cfg_req_credits = 4;
  int cfg_ack_credits = 4;
  int cfg_credit_delay = 2;
  int cfg_unique_pct = 50;
  int cfg_err_permille = 10;
  int cfg_other_permille = 20;
  int cfg_load_pct = 60;
  int cfg_store_pct = 10;
  int cfg_pf_pct = 2;
  int cfg_uc_pct = 1;
  int cfg_lock_hold = 0;
  bit cfg_smart_pick = 0;
  bit cfg_lock_fixed = 0;
  int cfg_retry_delay = 0;
  int cfg_sets = NSETS;
  int cfg_tags = NTAGS;
  bit cfg_random = 1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;

  bit trace;
  bit trace_detail;
  initial trace = $test$plusargs("trace");
  initial trace_detail = $test$plusargs("detail");

  always #5 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    $error("[%0d] %s", cycle, msg);
    errors++;
  endfunction

  // ADDRESS MAP
  function automatic logic [`LVL_LINE_W-1:0] line_addr(int index);
    automatic logic [`LVL_TAG_W-1:0] tag = TAG_BASE + index / NSETS;
    automatic logic [`LVL_SET_W-1:0] set = index % NSETS;
    return {tag, set};
  endfunction

  function automatic int line_index(logic [`LVL_LINE_W-1:0] line);
    automatic int tag = int'(line[`LVL_LINE_W-1:`LVL_SET_W]) - TAG_BASE;
    automatic int set = int'(line[`LVL_SET_W-1:0]);
    if (tag < 0 || tag >= NTAGS || set >= NSETS) return -1;
    return tag * NSETS + set;
  endfunction

  function automatic int pick_line();
    return $urandom_range(cfg_tags - 1) * NSETS + $urandom_range(cfg_sets - 1);
  endfunction

  // DUT WIRES
  logic [1:0] dcq_valid;
  logic [2*`LVL_SET_W-1:0] dcq_set;
  logic [2*`LVL_BANK_W-1:0] dcq_bank;
  logic [3:0] dcq_halves;
  logic [2*`LVL_VADDR_IDX_W-1:0] dcq_word_va;
  logic [1:0] dcr_gnt;
  logic [2*`LVL_TAG_W-1:0] dcq_tag;
  logic [1:0] dcr_hit;
  logic [1:0] dcr_rpl;
  logic [2*`LVL_WAYS*`LVL_TAG_W-1:0] ldt_tags;
  logic [2*`LVL_WAYS*`LVL_MESI_W-1:0] ldt_state;
  logic [2*`LVL_PLRU_W-1:0] ldt_plru;
  logic [2*`LVL_XLEN-1:0] dcr_data;
  logic [2*`LVL_WAYS-1:0] ldt_skip;
  logic [2:0] t3q_valid;
  logic [3*`LVL_SET_W-1:0] t3q_set;
  logic [2:0] t3_gnt;
  logic [`LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags;
  logic [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state;
  logic [`LVL_PLRU_W-1:0] t3r_plru;
  logic [`LVL_HALVES-1:0] drb_rd_halves;
  logic [`LVL_HALVES-1:0] drb_wr_halves;
  logic drb_urgent;
  logic [`LVL_HALVES-1:0] drg_gnt;
  logic [`LVL_SET_W-1:0] drb_set;
  logic [`LVL_WAY_W-1:0] drb_way;
  logic [`LVL_HALVES*32-1:0] drb_wdata;
  logic [`LVL_HALVES-1:0] drb_wr_use;
  logic [`LVL_HALVES*32-1:0] drr_data;
  logic dsw_valid;
  logic [`LVL_SET_W-1:0] dsw_set;
  logic [`LVL_WAY_W-1:0] dsw_way;
  logic fbw_valid;
  logic fbw_part;
  logic [`LVL_SET_W-1:0] fbw_set;
  logic [`LVL_WAY_W-1:0] fbw_way;
  logic [`LVL_BEAT_W-1:0] fbw_data;
  logic fil_valid;
  logic fil_tag_we;
  logic [`LVL_SET_W-1:0] fil_set;
  logic [`LVL_WAY_W-1:0] fil_way;
  logic [`LVL_TAG_W-1:0] fil_tag;
  logic [`LVL_MESI_W-1:0] fil_state;
  logic mrd_valid;
  logic mrd_part;
  logic [`LVL_SET_W-1:0] mrd_set;
  logic [`LVL_WAY_W-1:0] mrd_way;
  logic mrd_gnt;
  logic [`LVL_BEAT_W-1:0] mrr_data;
  logic [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] mrr_check;
  logic [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] fbw_check;
  logic l2req_poison;
  logic [`LVL_BEAT_HALVES-1:0] mde_valid;
  logic mtr_valid;
  logic fil_repair;
  logic [`LVL_TAG_WORD_W-1:0] fil_flip;
  logic [`LVL_TAG_COPIES-1:0] fil_flip_copies;
  logic fil_parity;
  logic inj_taken;
  logic evq_ready;
  logic rtw_ready;
  logic vic_valid;
  logic [`LVL_SET_W-1:0] vic_set;
  logic [`LVL_WAY_W-1:0] vic_way;
  logic psw_valid;
  logic [`LVL_SET_W-1:0] psw_set;
  logic [`LVL_WAY_W-1:0] psw_way;
  logic [`LVL_MESI_W-1:0] psw_state;

  logic [1:0] mq_valid;
  logic [2*`LVL_LINE_W-1:0] mq_line;
  logic [3:0] mr_status;
  logic [2*`LVL_MSHR_ID_W-1:0] mr_id;
  logic mw_valid;
  logic [`LVL_LQ_ID_W-1:0] mw_lq_id;
  logic [`LVL_LINE_W-1:0] mw_line;
  logic mg_valid;
  logic [`LVL_LQ_ID_W-1:0] mg_lq_id;
  logic [`LVL_MSHR_ID_W-1:0] mg_mshr_id;
  logic own_valid;
  logic [`LVL_LINE_W-1:0] own_line;
  logic [1:0] own_status;
  logic [`LVL_MSHR_ID_W-1:0] own_id;
  logic pf_valid;
  logic [`LVL_LINE_W-1:0] pf_line;
  logic ucw_valid;
  logic [`LVL_PA_W-1:0] ucw_addr;
  logic [`LVL_XLEN-1:0] ucw_data;
  logic ucw_ready;
  logic ucw_rsp_valid;
  logic ucw_rsp_error;
  logic ucr_valid;
  logic [`LVL_PA_W-1:0] ucr_addr;
  logic ucr_ready;
  logic ucr_rsp_valid;
  logic [`LVL_XLEN-1:0] ucr_rsp_data;
  logic ucr_rsp_error;
  logic [5:0] lk_valid;
  logic [6*`LVL_LINE_W-1:0] lk_line;
  logic l2req_valid;
  logic [`LVL_L2REQ_W-1:0] l2req_op;
  logic [`LVL_L2_ID_W-1:0] l2req_id;
  logic [`LVL_PA_W-1:0] l2req_addr;
  logic [`LVL_SIZE_W-1:0] l2req_size;
  logic [`LVL_MASK_W-1:0] l2req_mask;
  logic [`LVL_BEAT_W-1:0] l2req_data;
  logic l2req_beat;
  logic l2req_last;
  logic [1:0] l2req_credit;
  logic l2rsp_valid;
  logic [`LVL_L2RSP_W-1:0] l2rsp_op;
  logic [`LVL_L2_ID_W-1:0] l2rsp_id;
  logic l2rsp_state;
  logic [`LVL_BEAT_W-1:0] l2rsp_data;
  logic l2rsp_beat;
  logic l2rsp_error;
  logic l2prb_valid;
  logic [`LVL_PA_W-1:0] l2prb_addr;
  logic l2prb_op;
  logic l2prb_credit;
  logic wk_valid;
  logic [`LVL_WAKE_W-1:0] wk_kind;
  logic [`LVL_WAKE_ID_W-1:0] wk_id;
  logic wk_err;
  logic snp_valid;
  logic [`LVL_LINE_W-1:0] snp_line;
  logic [`LVL_TID_W-1:0] snp_tid;
  logic snp_all;
  logic t3p_valid;
  logic [`LVL_SET_W-1:0] t3p_set;
  logic t3m_valid;
  logic t3m_pf;
  logic [`LVL_SET_W-1:0] t3m_set;
  logic drain_t3_valid;
  logic [`LVL_SET_W-1:0] drain_t3_set;

  assign t3q_valid = {t3m_valid, drain_t3_valid, t3p_valid};
  assign t3q_set   = {t3m_set, drain_t3_set, t3p_set};

  // DUT
  lvl_dcache u_dcache (
      .clk            (clk),
      .rst            (rst),
      .s_dcq_valid    (dcq_valid),
      .s_dcq_set      (dcq_set),
      .s_dcq_bank     (dcq_bank),
      .s_dcq_halves   (dcq_halves),
      .s_dcq_word_va  (dcq_word_va),
      .m_dcr_gnt      (dcr_gnt),
      .s_dcq_tag      (dcq_tag),
      .m_dcr_hit      (dcr_hit),
      .m_dcr_rpl      (dcr_rpl),
      .m_ldt_tags     (ldt_tags),
      .m_ldt_state    (ldt_state),
      .m_ldt_plru     (ldt_plru),
      .m_dcr_data     (dcr_data),
      .m_ldt_skip     (ldt_skip),
      .s_t3q_valid    (t3q_valid),
      .s_t3q_set      (t3q_set),
      .s_t3m_pf       (t3m_pf),
      .m_t3_gnt       (t3_gnt),
      .m_t3r_tags     (t3r_tags),
      .m_t3r_state    (t3r_state),
      .m_t3r_plru     (t3r_plru),
      .s_drb_rd_halves(drb_rd_halves),
      .s_drb_wr_halves(drb_wr_halves),
      .s_drb_urgent   (drb_urgent),
      .m_drg_gnt      (drg_gnt),
      .s_drb_set      (drb_set),
      .s_drb_way      (drb_way),
      .s_drb_wdata    (drb_wdata),
      .s_drb_wr_use   (drb_wr_use),
      .s_drb_bank_set ({`LVL_BANKS{drb_set}}),
      .s_drb_bank_way ({`LVL_BANKS{drb_way}}),
      .m_drr_data     (drr_data),
      .s_dsw_valid    (dsw_valid),
      .s_dsw_set      (dsw_set),
      .s_dsw_way      (dsw_way),
      .s_fbw_valid    (fbw_valid),
      .s_fbw_part     (fbw_part),
      .s_fbw_set      (fbw_set),
      .s_fbw_way      (fbw_way),
      .s_fbw_data     (fbw_data),
      .s_fil_valid    (fil_valid),
      .s_fil_tag_we   (fil_tag_we),
      .s_fil_set      (fil_set),
      .s_fil_way      (fil_way),
      .s_fil_tag      (fil_tag),
      .s_fil_state    (fil_state),
      .s_fil_pf       (fil_pf),
      .s_mrd_valid    (mrd_valid),
      .s_mrd_part     (mrd_part),
      .s_mrd_set      (mrd_set),
      .s_mrd_way      (mrd_way),
      .m_mrd_gnt      (mrd_gnt),
      .m_mrr_data     (mrr_data),
      .s_vic_valid    (vic_valid),
      .s_vic_set      (vic_set),
      .s_vic_way      (vic_way),
      .s_psw_valid    (psw_valid),
      .s_psw_set      (psw_set),
      .s_psw_way      (psw_way),
      .s_psw_state    (psw_state),
      .m_ldt_bad      (),
      .m_dcr_way      (),
      .m_dcr_dirty    (),
      .m_dcr_check    (),
      .m_t3r_bad      (),
      .s_rtr_valid    ('0),
      .s_rtr_set      ('0),
      .s_rtr_way      ('0),
      .m_rtr_gnt      (),
      .m_rtr_words    (),
      .m_rtr_state    (),
      .s_drb_check    ('0),
      .m_drr_check    (),
      .s_fbw_check    ('0),
      .s_fil_repair   ('0),
      .s_fil_parity   ('0),
      .s_fil_flip     ('0),
      .s_fil_flip_copies('0),
      .m_mrr_check    ()
  );

  // PREFETCH REQUESTS
  // With +prefetch the random phases also offer prefetch requests, and the
  // MMIO registers move under them. A register write pulses the cancel in
  // the first cycle of the new values, as the register file does.
  localparam int PA_W = `LVL_PA_W;
  localparam int OFF_W = `LVL_LINE_OFF_W;

  bit cfg_prefetch;
  initial cfg_prefetch = $test$plusargs("prefetch");

  logic pfq_valid;
  logic [`LVL_LINE_W-1:0] pfq_line;
  logic pfq_ready;
  logic pfq_cancel;
  logic [`LVL_MSHR_ID_W-1:0] pfq_reserve;
  logic [2*PA_W-1:0] mmio_base;
  logic [2*PA_W-1:0] mmio_mask;
  logic [1:0] mmio_en;
  logic [`LVL_MAX_THREADS-1:0] resv_valid;
  logic [`LVL_MAX_THREADS*`LVL_LINE_W-1:0] resv_line;
  logic pfq_sent;
  logic [1:0] pfq_useful;
  logic fil_pf;
  logic pf_useful_line;

  int stat_pfq_taken;
  int stat_pfq_sent;
  int stat_pfq_useful;
  int stat_pfq_fills;
  int stat_pfq_mmio;
  int cov_pfq_channel_busy;
  int cov_pfq_cancel;
  bit pfq_asked[int];

  // A region covers four sets of one tag, so requests inside it are common.
  function automatic logic [PA_W-1:0] region_mask();
    return {{(PA_W - OFF_W - 2) {1'b1}}, 2'b00, {OFF_W{1'b0}}};
  endfunction

  function automatic bit line_mmio(logic [`LVL_LINE_W-1:0] line);
    for (int r = 0; r < 2; r++) begin
      if (mmio_en[r] && (((line ^ mmio_base[r*PA_W+OFF_W+:`LVL_LINE_W]) &
                          mmio_mask[r*PA_W+OFF_W+:`LVL_LINE_W]) == '0))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    pfq_cancel <= 1'b0;
    if (rst) begin
      pfq_valid  <= 1'b0;
      pfq_line   <= '0;
      mmio_base  <= '0;
      mmio_mask  <= '0;
      mmio_en    <= '0;
      resv_valid <= '0;
      resv_line  <= '0;
    end else begin
      if (pfq_valid && pfq_ready) begin
        stat_pfq_taken++;
        pfq_asked[line_index(pfq_line)] = 1'b1;
        if (line_mmio(pfq_line)) stat_pfq_mmio++;
      end
      if (!pfq_valid || pfq_ready) begin
        pfq_valid <= cfg_prefetch && cfg_random && ($urandom_range(99) < 40);
        if (mmio_en[0] && $urandom_range(7) == 0)
          pfq_line <= mmio_base[OFF_W+:`LVL_LINE_W] | `LVL_LINE_W'($urandom_range(3));
        else pfq_line <= line_addr(pick_line());
      end
      if (cfg_prefetch && $urandom_range(999) < 4) begin
        automatic int r = $urandom_range(1);
        mmio_base[r*PA_W+:PA_W] <= {line_addr(pick_line()) & ~`LVL_LINE_W'(3), {OFF_W{1'b0}}};
        mmio_mask[r*PA_W+:PA_W] <= region_mask();
        mmio_en[r] <= ($urandom_range(3) != 0);
        pfq_cancel <= 1'b1;
      end
      if (cfg_prefetch && $urandom_range(99) < 3) begin
        automatic int t = $urandom_range(`LVL_MAX_THREADS - 1);
        resv_valid[t] <= $urandom_range(1);
        resv_line[t*`LVL_LINE_W+:`LVL_LINE_W] <= line_addr(pick_line());
      end
      if (u_miss.u_mshr.u_pipe.v1_pfq_reg && pfq_cancel) cov_pfq_cancel++;
      if (u_miss.u_mshr.side_pfq && u_miss.u_mshr.allocs && u_miss.u_mshr.pfq_fit && !u_miss.u_mshr.new_room)
        cov_pfq_channel_busy++;
    end
    if (pfq_sent) stat_pfq_sent++;
    stat_pfq_useful += pfq_useful;
    if (fil_valid && fil_pf) begin
      stat_pfq_fills++;
      if (!pfq_asked.exists(line_index({fil_tag, fil_set}))) fail("prefetched fill of a line never requested by a prefetch");
    end
  end

  initial pfq_reserve = $test$plusargs("prefetch") ? `LVL_MSHR_ID_W'($urandom_range(MSHR_ENTRIES / 4)) : '0;

  lvl_miss #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_miss (
      .clk            (clk),
      .rst            (rst),
      .s_mq_valid     (mq_valid),
      .s_mq_line      (mq_line),
      .s_mq_set       ({mq_line[`LVL_LINE_W+:`LVL_SET_W], mq_line[0+:`LVL_SET_W]}),
      .s_mq_lq_id     ('0),
      .s_mq_tid       ('0),
      .m_mr_status    (mr_status),
      .m_mr_id        (mr_id),
      .s_ldt_tags     (ldt_tags),
      .s_ldt_state    (ldt_state),
      .s_ldt_plru     (ldt_plru),
      .s_ldt_skip     (ldt_skip),
      .s_mw_valid     (mw_valid),
      .s_mw_lq_id     (mw_lq_id),
      .s_mw_line      (mw_line),
      .s_mw_set       (mw_line[`LVL_SET_W-1:0]),
      .m_mg_valid     (mg_valid),
      .m_mg_lq_id     (mg_lq_id),
      .m_mg_mshr_id   (mg_mshr_id),
      .s_own_valid    (own_valid),
      .s_own_line     (own_line),
      .s_own_set      (own_line[`LVL_SET_W-1:0]),
      .s_own_tid      ('0),
      .m_own_status   (own_status),
      .m_own_id       (own_id),
      .s_pf_valid     (pf_valid),
      .s_pf_line      (pf_line),
      .s_pfq_valid    (pfq_valid),
      .s_pfq_line     (pfq_line),
      .m_pfq_ready    (pfq_ready),
      .s_pfq_cancel   (pfq_cancel),
      .s_pfq_reserve  (pfq_reserve),
      .s_mmio_base    (mmio_base),
      .s_mmio_mask    (mmio_mask),
      .s_mmio_en      (mmio_en),
      .s_resv_valid   (resv_valid),
      .s_resv_line    (resv_line),
      .m_pfq_sent     (pfq_sent),
      .m_pfq_useful   (pfq_useful),
      .s_ucw_valid    (ucw_valid),
      .s_ucw_addr     (ucw_addr),
      .s_ucw_size     (`LVL_SIZE_D),
      .s_ucw_mask     (8'hff),
      .s_ucw_data     (ucw_data),
      .m_ucw_ready    (ucw_ready),
      .m_ucw_rsp_valid(ucw_rsp_valid),
      .m_ucw_rsp_error(ucw_rsp_error),
      .s_ucr_valid    (ucr_valid),
      .s_ucr_addr     (ucr_addr),
      .s_ucr_size     (`LVL_SIZE_D),
      .m_ucr_ready    (ucr_ready),
      .m_ucr_rsp_valid(ucr_rsp_valid),
      .m_ucr_rsp_data (ucr_rsp_data),
      .m_ucr_rsp_error(ucr_rsp_error),
      .s_lk_valid     (lk_valid),
      .s_lk_line      (lk_line),
      .s_lk_set       ('0),
      .s_lk_way       ('0),
      .m_l2req_valid  (l2req_valid),
      .m_l2req_op     (l2req_op),
      .m_l2req_id     (l2req_id),
      .m_l2req_addr   (l2req_addr),
      .m_l2req_size   (l2req_size),
      .m_l2req_mask   (l2req_mask),
      .m_l2req_data   (l2req_data),
      .m_l2req_beat   (l2req_beat),
      .m_l2req_last   (l2req_last),
      .s_l2req_credit (l2req_credit),
      .s_l2rsp_valid  (l2rsp_valid),
      .s_l2rsp_op     (l2rsp_op),
      .s_l2rsp_id     (l2rsp_id),
      .s_l2rsp_state  (l2rsp_state),
      .s_l2rsp_data   (l2rsp_data),
      .s_l2rsp_beat   (l2rsp_beat),
      .s_l2rsp_error  (l2rsp_error),
      .s_l2prb_valid  (l2prb_valid),
      .s_l2prb_addr   (l2prb_addr),
      .s_l2prb_op     (l2prb_op),
      .m_l2prb_credit (l2prb_credit),
      .m_wk_valid     (wk_valid),
      .m_wk_kind      (wk_kind),
      .m_wk_id        (wk_id),
      .m_wk_err       (wk_err),
      .m_snp_valid    (snp_valid),
      .m_snp_line     (snp_line),
      .m_snp_tid      (snp_tid),
      .m_snp_all      (snp_all),
      .m_t3p_valid    (t3p_valid),
      .m_t3p_set      (t3p_set),
      .m_t3m_valid    (t3m_valid),
      .m_t3m_pf       (t3m_pf),
      .m_t3m_set      (t3m_set),
      .s_t3_gnt       (t3_gnt),
      .s_t3r_tags     (t3r_tags),
      .s_t3r_state    (t3r_state),
      .s_t3r_plru     (t3r_plru),
      .m_fbw_valid    (fbw_valid),
      .m_fbw_part     (fbw_part),
      .m_fbw_set      (fbw_set),
      .m_fbw_way      (fbw_way),
      .m_fbw_data     (fbw_data),
      .m_fil_valid    (fil_valid),
      .m_fil_tag_we   (fil_tag_we),
      .m_fil_set      (fil_set),
      .m_fil_way      (fil_way),
      .m_fil_tag      (fil_tag),
      .m_fil_state    (fil_state),
      .m_fil_pf       (fil_pf),
      .m_mrd_valid    (mrd_valid),
      .m_mrd_part     (mrd_part),
      .m_mrd_set      (mrd_set),
      .m_mrd_way      (mrd_way),
      .s_mrd_gnt      (mrd_gnt),
      .s_mrr_data     (mrr_data),
      .m_vic_valid    (vic_valid),
      .m_vic_set      (vic_set),
      .m_vic_way      (vic_way),
      .m_psw_valid    (psw_valid),
      .m_psw_set      (psw_set),
      .m_psw_way      (psw_way),
      .m_psw_state    (psw_state),
      .s_ldt_bad      ('0),
      .s_t3r_bad      ('0),
      .s_mrr_check    (mrr_check),
      .s_rtw_valid    ('0),
      .s_rtw_set      ('0),
      .s_rtw_way      ('0),
      .s_rtw_tag      ('0),
      .s_evq_valid    ('0),
      .s_evq_drop     ('0),
      .s_evq_set      ('0),
      .s_evq_way      ('0),
      .s_evq_line     ('0),
      .s_mnd_valid    ('0),
      .s_mnd_line     ('0),
      .s_keep_valid   ('0),
      .s_keep_set     ('0),
      .s_keep_way     ('0),
      .s_way_disable  ('0),
      .s_ras_end      ('0),
      .s_inj_armed    ('0),
      .s_inj_tag      ('0),
      .s_inj_half     ('0),
      .s_inj_copy     ('0),
      .s_inj_mask     ('0),
      .m_mr_tag_bad   (),
      .m_own_tag_bad  (),
      .m_l2req_poison (l2req_poison),
      .m_fbw_check    (fbw_check),
      .m_fil_repair   (fil_repair),
      .m_fil_parity   (fil_parity),
      .m_fil_flip     (fil_flip),
      .m_fil_flip_copies(fil_flip_copies),
      .m_mde_valid    (mde_valid),
      .m_mde_uncorrectable(),
      .m_mde_syndrome (),
      .m_mde_set      (),
      .m_mde_way      (),
      .m_mde_part     (),
      .m_mde_reader   (),
      .m_mde_request  (),
      .m_mtr_valid    (mtr_valid),
      .m_mtr_set      (),
      .m_mtr_ways     (),
      .m_mtr_reader   (),
      .m_rtw_ready    (rtw_ready),
      .m_rtw_dropped  (),
      .m_evq_ready    (evq_ready),
      .m_inj_taken    (inj_taken)
  );

  // ==========================================================================
  // L2 AND OWNERSHIP MODEL
  // ==========================================================================
  // ghost holds the last value of every word in the global order, mem the
  // L2's copy, dir what the L2 records about the L1D.
  logic [63:0] ghost[NLINES][8];
  logic [63:0] mem[NLINES][8];
  int dir[NLINES];
  int busy[NLINES];
  bit putm_wait[NLINES];
  int pend_word[NLINES];
  logic [63:0] pend_value[NLINES];
  longint err_at[NLINES];
  logic [63:0] next_value = 64'h1000;

  typedef struct {
    int line;
    int id;
    bit getm;
    longint due;
  } get_t;

  typedef struct {
    int op;
    int id;
    int line;
    bit unique_state;
    bit err;
    logic [63:0] data[8];
    longint due;
  } rsp_t;

  typedef struct {
    int line;
    int id;
    logic [511:0] data;
    longint due;
  } putm_t;

  typedef struct {
    int line;
    bit to_shared;
  } probe_t;

  putm_t putm_q[$];
  bit putm_pend[NLINES];
  int cfg_putm_delay = 20;

  get_t get_q[$];
  rsp_t rsp_q[$];
  probe_t probe_q[$];
  longint credit_due[2][$];
  int l1_credits[2];
  int ack_reserved;
  int probe_credits;
  bit uc_rd_busy;
  bit uc_wr_busy;
  int gack_id[NLINES];

  // Statistics
  int stat_loads, stat_load_err, stat_stores, stat_store_err, stat_fills, stat_putm, stat_probes;
  int stat_probe_data, stat_wb_status, stat_full, stat_uc;

  // The next Grant for this line carries an error.
  int force_err_line = -1;
  bit snoop_owed[NLINES];

  // Request credits can be held back to keep a PutM in the writeback buffer.
  bit cfg_hold_req = 0;
  int held_req_credits = 0;

  function automatic void give_credit(int cls, int delay);
    if (cls == `LVL_L2_CLASS_REQ && cfg_hold_req) held_req_credits++;
    else credit_due[cls].push_back(cycle + delay);
  endfunction

  function automatic void release_credits();
    cfg_hold_req = 0;
    while (held_req_credits > 0) begin
      credit_due[`LVL_L2_CLASS_REQ].push_back(cycle + 1);
      held_req_credits--;
    end
  endfunction

  function automatic void l2_reset();
    for (int l = 0; l < NLINES; l++) begin
      dir[l] = DIR_I;
      busy[l] = BUSY_NONE;
      putm_wait[l] = 0;
      putm_pend[l] = 0;
      snoop_owed[l] = 0;
      err_at[l] = -1;
      for (int w = 0; w < 8; w++) ghost[l][w] = mem[l][w];
    end
    get_q.delete();
    putm_q.delete();
    rsp_q.delete();
    probe_q.delete();
    credit_due[0].delete();
    credit_due[1].delete();
    held_req_credits = 0;
    l1_credits[0] = 0;
    l1_credits[1] = 0;
    ack_reserved = 0;
    probe_credits = `LVL_PROBE_CREDITS;
    uc_rd_busy = 0;
    uc_wr_busy = 0;
    for (int c = 0; c < cfg_req_credits; c++) give_credit(`LVL_L2_CLASS_REQ, c + 1);
    for (int c = 0; c < cfg_ack_credits; c++) give_credit(`LVL_L2_CLASS_ACK, c + 1);
  endfunction

  function automatic logic [63:0] uc_value(logic [`LVL_PA_W-1:0] addr);
    return {addr[31:0], ~addr[31:0]};
  endfunction

  function automatic void check_line_data(int line, logic [511:0] data, string what);
    for (int w = 0; w < 8; w++)
    if (data[w*64+:64] !== ghost[line][w])
      fail($sformatf(
           "%s for line %0d word %0d is %h, last write %h",
           what,
           line,
           w,
           data[w*64+:64],
           ghost[line][w]
           ));
  endfunction

  // Incoming request beats
  logic [255:0] beat0_data;
  int beat0_op = -1;

  task automatic l2_take(int op, int id, logic [`LVL_PA_W-1:0] addr, logic [511:0] data);
    automatic int line = line_index(addr[`LVL_PA_W-1:6]);
    bit is_ack = (op == `LVL_L2REQ_PROBE_ACK) || (op == `LVL_L2REQ_PROBE_ACK_DATA) ||
                 (op == `LVL_L2REQ_GRANT_ACK);
    automatic int cls = is_ack ? `LVL_L2_CLASS_ACK : `LVL_L2_CLASS_REQ;
    l1_credits[cls]--;
    if (l1_credits[cls] < 0)
      fail($sformatf("request op %0d sent without a credit of class %0d", op, cls));
    give_credit(cls, 1 + $urandom_range(cfg_credit_delay));
    if (is_ack) ack_reserved--;
    if (op != `LVL_L2REQ_UC_RD && op != `LVL_L2REQ_UC_WR) begin
      if (line < 0) begin
        fail($sformatf("request op %0d for unknown line %h", op, addr));
        return;
      end
      if (addr[5:0] != 0)
        fail($sformatf("request op %0d address %h is not a line address", op, addr));
    end
    case (op)
      `LVL_L2REQ_GETS, `LVL_L2REQ_GETM: begin
        get_t get;
        if (putm_wait[line] || putm_pend[line])
          fail($sformatf("Get for line %0d before its PutAck", line));
        foreach (get_q[i])
        if (get_q[i].id == id || get_q[i].line == line)
          fail($sformatf("Get for line %0d with ID %0d while one is outstanding", line, id));
        get.line = line;
        get.id   = id;
        get.getm = (op == `LVL_L2REQ_GETM);
        get.due  = cycle + cfg_lat - 1 + $urandom_range(cfg_jitter);
        get_q.push_back(get);
      end
      `LVL_L2REQ_PUTM: begin
        putm_t putm;
        if (putm_pend[line] || putm_wait[line]) fail($sformatf("second PutM for line %0d", line));
        putm.line = line;
        putm.id   = id;
        putm.data = data;
        putm.due  = cycle + $urandom_range(cfg_putm_delay);
        putm_q.push_back(putm);
        putm_pend[line] = 1;
      end
      `LVL_L2REQ_PROBE_ACK, `LVL_L2REQ_PROBE_ACK_DATA: begin
        // The snoop event of a probe's state change goes out before its
        // acknowledgement, so no load keeps a value the other core overwrites.
        if (snoop_owed[line]) fail($sformatf("ProbeAck for line %0d before its snoop event", line));
        if (busy[line] != BUSY_PROBE_WRITE && busy[line] != BUSY_PROBE_READ && !violation_mode)
          fail($sformatf("ProbeAck for line %0d without a probe", line));
        if (op == `LVL_L2REQ_PROBE_ACK_DATA) begin
          stat_probe_data++;
          if (dir[line] != DIR_O)
            fail($sformatf("ProbeAck with data for line %0d not owned", line));
          check_line_data(line, data, "ProbeAck data");
          for (int w = 0; w < 8; w++) mem[line][w] = data[w*64+:64];
        end else begin
          for (int w = 0; w < 8; w++)
          if (mem[line][w] !== ghost[line][w])
            fail($sformatf("ProbeAck without data for line %0d leaves a stale L2 copy", line));
        end
        if (busy[line] == BUSY_PROBE_WRITE) begin
          mem[line][pend_word[line]] = pend_value[line];
          ghost[line][pend_word[line]] = pend_value[line];
          dir[line] = DIR_I;
        end else if (dir[line] == DIR_O) begin
          dir[line] = DIR_S;
        end
        busy[line] = BUSY_NONE;
      end
      `LVL_L2REQ_GRANT_ACK: begin
        if (busy[line] != BUSY_GRANT || gack_id[line] != id)
          fail($sformatf("GrantAck with ID %0d for line %0d without its Grant", id, line));
        busy[line] = BUSY_NONE;
      end
      `LVL_L2REQ_UC_RD, `LVL_L2REQ_UC_WR: begin
        rsp_t rsp;
        rsp.op = (op == `LVL_L2REQ_UC_RD) ? `LVL_L2RSP_UC_RD : `LVL_L2RSP_UC_WR;
        rsp.id = id;
        rsp.line = 0;
        rsp.unique_state = 0;
        rsp.err = ($urandom_range(99) < 5);
        rsp.data[0] = uc_value(addr);
        rsp.due = cycle + 10 + $urandom_range(cfg_jitter);
        if (op == `LVL_L2REQ_UC_RD && uc_rd_busy) fail("second uncached read outstanding");
        if (op == `LVL_L2REQ_UC_WR && uc_wr_busy) fail("second uncached write outstanding");
        if (op == `LVL_L2REQ_UC_RD) uc_rd_busy = 1;
        else uc_wr_busy = 1;
        rsp_q.push_back(rsp);
      end
      default: fail($sformatf("unknown request op %0d", op));
    endcase
  endtask

  // A PutM waits in the L2's input queue for a while, so probes can pass it.
  task automatic l2_take_putm();
    rsp_t  rsp;
    putm_t putm;
    if (putm_q.size() == 0 || putm_q[0].due > cycle) return;
    putm = putm_q.pop_front();
    stat_putm++;
    if (dir[putm.line] != DIR_O)
      fail($sformatf("PutM for line %0d, which the L1D does not own", putm.line));
    check_line_data(putm.line, putm.data, "PutM data");
    for (int w = 0; w < 8; w++) mem[putm.line][w] = putm.data[w*64+:64];
    dir[putm.line] = DIR_I;
    putm_pend[putm.line] = 0;
    putm_wait[putm.line] = 1;
    rsp.op = `LVL_L2RSP_PUT_ACK;
    rsp.id = putm.id;
    rsp.line = putm.line;
    rsp.err = 0;
    rsp.unique_state = 0;
    rsp.due = cycle + 1 + $urandom_range(cfg_putack_lat);
    rsp_q.push_back(rsp);
  endtask

  // Serve the oldest Get whose line is free, once it is due and an
  // acknowledgement credit can be reserved for the GrantAck.
  task automatic l2_serve();
    foreach (get_q[i]) begin
      get_t get = get_q[i];
      if (get.due <= cycle && busy[get.line] == BUSY_NONE &&
          (l1_credits[`LVL_L2_CLASS_ACK] - ack_reserved) > 0) begin
        rsp_t rsp;
        rsp.op = `LVL_L2RSP_GRANT;
        rsp.id = get.id;
        rsp.line = get.line;
        rsp.err = ($urandom_range(999) < cfg_err_permille) || (get.line == force_err_line);
        rsp.unique_state = get.getm || ($urandom_range(99) < cfg_unique_pct);
        rsp.due = cycle;
        for (int w = 0; w < 8; w++) rsp.data[w] = mem[get.line][w];
        if (rsp.err) err_at[get.line] = cycle;
        else dir[get.line] = rsp.unique_state ? DIR_O : DIR_S;
        busy[get.line] = BUSY_GRANT;
        gack_id[get.line] = get.id;
        ack_reserved++;
        stat_fills++;
        get_q.delete(i);
        rsp_q.push_back(rsp);
        break;
      end
    end
  endtask

  // Other cores: a write probes the L1D to I, a read probes an owner to S.
  task automatic other_core(int line, bit write);
    if (busy[line] != BUSY_NONE) return;
    if (write) begin
      automatic int w = $urandom_range(7);
      automatic logic [63:0] value = next_value;
      next_value++;
      if (dir[line] == DIR_I) begin
        mem[line][w]   = value;
        ghost[line][w] = value;
      end else begin
        probe_t probe;
        if (probe_credits - probe_q.size() <= 0 || (l1_credits[`LVL_L2_CLASS_ACK] - ack_reserved) <= 0)
          return;
        probe.line = line;
        probe.to_shared = 0;
        probe_q.push_back(probe);
        busy[line] = BUSY_PROBE_WRITE;
        pend_word[line] = w;
        pend_value[line] = value;
        ack_reserved++;
      end
    end else if (dir[line] == DIR_O) begin
      probe_t probe;
      if (probe_credits - probe_q.size() <= 0 || (l1_credits[`LVL_L2_CLASS_ACK] - ack_reserved) <= 0)
        return;
      probe.line = line;
      probe.to_shared = 1;
      probe_q.push_back(probe);
      busy[line] = BUSY_PROBE_READ;
      ack_reserved++;
    end
  endtask

  // L2 outputs
  rsp_t cur_grant;
  bit grant_beat1;
  bit bad_rsp_valid;
  bit [`LVL_L2RSP_W-1:0] bad_rsp_op;
  bit [`LVL_L2_ID_W-1:0] bad_rsp_id;
  bit bad_rsp_beat;
  bit bad_probe;
  bit violation_mode = $test$plusargs("expect_l2_violations");

  always @(posedge clk) begin
    l2req_credit <= 2'b00;
    l2rsp_valid  <= 1'b0;
    l2prb_valid  <= 1'b0;
    if (rst) begin
      l2_reset();
      grant_beat1 = 0;
      beat0_op = -1;
    end else begin
      // credits
      for (int c = 0; c < 2; c++)
      if (credit_due[c].size() > 0 && credit_due[c][0] <= cycle) begin
        void'(credit_due[c].pop_front());
        l2req_credit[c] <= 1'b1;
        l1_credits[c]++;
      end
      if (l2prb_credit) probe_credits++;

      // requests
      if (l2req_valid) begin
        automatic
        bit
        two = (l2req_op == `LVL_L2REQ_PUTM) || (l2req_op == `LVL_L2REQ_PROBE_ACK_DATA);
        if (beat0_op >= 0) begin
          if (!l2req_beat || !l2req_last || l2req_op != beat0_op)
            fail("second beat of a two-beat message missing or out of order");
          l2_take(beat0_op, int'(l2req_id), l2req_addr, {l2req_data, beat0_data});
          beat0_op = -1;
        end else if (two) begin
          if (l2req_beat || l2req_last) fail("two-beat message starts with beat 1");
          beat0_op   = l2req_op;
          beat0_data = l2req_data;
        end else begin
          if (l2req_beat || !l2req_last) fail("one-beat message with wrong beat flags");
          l2_take(l2req_op, int'(l2req_id), l2req_addr, '0);
          if (l2req_op == `LVL_L2REQ_UC_WR && l2req_data[63:0] !== (uc_value(
                  l2req_addr
              ) ^ 64'h5a5a))
            fail("uncached write data wrong");
        end
      end else if (beat0_op >= 0) begin
        fail("two-beat message interrupted");
        beat0_op = -1;
      end

      l2_take_putm();
      l2_serve();

      // responses: the two Grant beats back to back
      if (grant_beat1) begin
        l2rsp_valid <= 1'b1;
        l2rsp_op <= `LVL_L2RSP_GRANT;
        l2rsp_id <= cur_grant.id;
        l2rsp_state <= cur_grant.unique_state;
        l2rsp_beat <= 1'b1;
        l2rsp_error <= cur_grant.err;
        for (int w = 0; w < 4; w++) l2rsp_data[w*64+:64] <= cur_grant.data[4+w];
        grant_beat1 = 0;
      end else begin
        foreach (rsp_q[i]) begin
          if (rsp_q[i].due <= cycle) begin
            automatic rsp_t rsp = rsp_q[i];
            rsp_q.delete(i);
            l2rsp_valid <= 1'b1;
            l2rsp_op <= rsp.op;
            l2rsp_id <= rsp.id;
            l2rsp_state <= rsp.unique_state;
            l2rsp_beat <= 1'b0;
            l2rsp_error <= rsp.err;
            l2rsp_data <= '0;
            if (rsp.op == `LVL_L2RSP_GRANT) begin
              for (int w = 0; w < 4; w++) l2rsp_data[w*64+:64] <= rsp.data[w];
              cur_grant   = rsp;
              grant_beat1 = 1;
            end else if (rsp.op == `LVL_L2RSP_PUT_ACK) begin
              putm_wait[rsp.line] = 0;
            end else begin
              l2rsp_data[63:0] <= rsp.data[0];
              if (rsp.op == `LVL_L2RSP_UC_RD) uc_rd_busy = 0;
              else uc_wr_busy = 0;
            end
            break;
          end
        end
      end

      // probes
      if (probe_q.size() > 0 && probe_credits > 0) begin
        automatic probe_t probe = probe_q.pop_front();
        l2prb_valid <= 1'b1;
        l2prb_addr <= {line_addr(probe.line), 6'b0};
        l2prb_op <= probe.to_shared;
        probe_credits--;
        stat_probes++;
      end

      if (cfg_random && $urandom_range(999) < cfg_other_permille)
        other_core(pick_line(), $urandom_range(1));

      // a message that breaks the protocol, driven over the model's own
      if (bad_rsp_valid) begin
        l2rsp_valid <= 1'b1;
        l2rsp_op <= bad_rsp_op;
        l2rsp_id <= bad_rsp_id;
        l2rsp_beat <= bad_rsp_beat;
        l2rsp_error <= 1'b0;
        l2rsp_data <= '0;
        bad_rsp_valid = 0;
      end
      if (bad_probe) begin
        l2prb_valid <= 1'b1;
        l2prb_addr <= {line_addr(0), 6'b0};
        l2prb_op <= 1'b0;
        bad_probe = 0;
      end
    end
  end

  // ==========================================================================
  // LOAD REQUESTERS: A SMALL LOAD QUEUE AND TWO PIPES
  // ==========================================================================
  localparam int LQ_FREE = 0;
  localparam int LQ_READY = 1;
  localparam int LQ_FLIGHT = 2;
  localparam int LQ_FILL = 3;
  localparam int LQ_FULL = 4;
  localparam int LQ_PUT = 5;

  int lq_state[NLQ];
  int lq_line[NLQ];
  int lq_word[NLQ];
  int lq_wait_id[NLQ];
  longint lq_start[NLQ];
  longint lq_seq[NLQ];
  longint seq_next = 0;

  // pipe stages
  bit ls1_valid[2], ls2_valid[2];
  int ls1_entry[2], ls2_entry[2];
  bit ls2_hit[2], ls2_rpl[2], ls2_miss[2];
  logic [63:0] ls2_expect[2];
  bit ls1_fill_seen[2][MSHR_ENTRIES];
  bit ls2_fill_seen[2][MSHR_ENTRIES];
  bit ls1_put_seen[2][`LVL_WB_ENTRIES];
  bit ls2_put_seen[2][`LVL_WB_ENTRIES];

  function automatic void lq_reset();
    for (int e = 0; e < NLQ; e++) lq_state[e] = LQ_FREE;
    for (int p = 0; p < 2; p++) begin
      ls1_valid[p] = 0;
      ls2_valid[p] = 0;
    end
  endfunction

  function automatic bit lq_add(int line, int word);
    for (int e = 0; e < NLQ; e++)
    if (lq_state[e] == LQ_FREE) begin
      lq_state[e] = LQ_READY;
      lq_line[e]  = line;
      lq_word[e]  = word;
      lq_start[e] = cycle;
      lq_seq[e]   = seq_next++;
      return 1;
    end
    return 0;
  endfunction

  function automatic int lq_busy();
    automatic int n = 0;
    for (int e = 0; e < NLQ; e++) if (lq_state[e] != LQ_FREE) n++;
    return n;
  endfunction

  function automatic void lq_done(int e, bit err);
    if (err) begin
      stat_load_err++;
      if (err_at[lq_line[e]] < 0 || cycle - err_at[lq_line[e]] > ERR_WINDOW)
        fail($sformatf("load of line %0d ended with an error the L2 never sent", lq_line[e]));
    end
    stat_loads++;
    lq_state[e] = LQ_FREE;
  endfunction

  // The pipes drive the DUT from copies taken with nonblocking assignments,
  // so the DUT never sees the testbench update inside a clock edge.
  int lq_state_q[NLQ];
  int lq_line_q[NLQ];
  int lq_word_q[NLQ];
  longint lq_seq_q[NLQ];
  bit ls1_valid_q[2];
  int ls1_entry_q[2];

  task automatic lq_publish();
    lq_state_q  <= lq_state;
    lq_line_q   <= lq_line;
    lq_word_q   <= lq_word;
    lq_seq_q    <= lq_seq;
    ls1_valid_q <= ls1_valid;
    ls1_entry_q <= ls1_entry;
  endtask

  // LS0 choice, made before the clock edge
  int ls0_entry[2];
  bit issue_en [2];
  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) issue_en[p] <= ($urandom_range(99) < 90);
  end

  always_comb begin
    dcq_valid = 2'b00;
    dcq_set = '0;
    dcq_bank = '0;
    dcq_halves = 4'b1111;
    dcq_word_va = '0;
    ls0_entry[0] = -1;
    ls0_entry[1] = -1;
    if (!rst) begin
      // The picker knows the fill schedule a cycle ahead, as the load queue
      // does, and keeps loads off the banks of a beat.
      for (int p = 0; p < 2; p++) begin
        automatic int best = -1;
        for (int e = 0; e < NLQ; e++) begin
          if (lq_state_q[e] == LQ_READY && e != ls0_entry[0] && (best < 0 || lq_seq_q[e] < lq_seq_q[best]) &&
              !(cfg_smart_pick && fbw_valid && ((lq_word_q[e] >= 4) == fbw_part)) &&
              !(cfg_smart_pick && p == 1 && ls0_entry[0] >= 0 && lq_word_q[e] == lq_word_q[ls0_entry[0]] &&
                lq_line_q[e] != lq_line_q[ls0_entry[0]]))
            best = e;
        end
        if (best >= 0 && issue_en[p]) begin
          ls0_entry[p] = best;
          dcq_valid[p] = 1'b1;
          dcq_set[p*`LVL_SET_W+:`LVL_SET_W] = lq_line_q[best] % NSETS;
          dcq_bank[p*`LVL_BANK_W+:`LVL_BANK_W] = lq_word_q[best];
          dcq_word_va[p*`LVL_VADDR_IDX_W+:`LVL_VADDR_IDX_W] = {
            6'(lq_line_q[best] % NSETS), 3'(lq_word_q[best])
          };
        end
      end
    end
  end

  // LS1 outputs
  always_comb begin
    mq_valid = 2'b00;
    mq_line  = '0;
    dcq_tag  = '0;
    for (int p = 0; p < 2; p++)
    if (ls1_valid_q[p]) begin
      automatic logic [`LVL_LINE_W-1:0] line = line_addr(lq_line_q[ls1_entry_q[p]]);
      dcq_tag[p*`LVL_TAG_W+:`LVL_TAG_W] = line[`LVL_LINE_W-1:`LVL_SET_W];
      mq_line[p*`LVL_LINE_W+:`LVL_LINE_W] = line;
      mq_valid[p] = !dcr_hit[p];
    end
  end

  // mw: the oldest entry waiting for an MSHR, from the state after this edge
  task automatic lq_offer();
    automatic int best = -1;
    for (int e = 0; e < NLQ; e++)
      if (lq_state[e] == LQ_FULL && (best < 0 || lq_seq[e] < lq_seq[best])) best = e;
    mw_valid <= best >= 0;
    mw_lq_id <= best >= 0 ? best[`LVL_LQ_ID_W-1:0] : '0;
    mw_line  <= best >= 0 ? line_addr(lq_line[best]) : '0;
  endtask

  task automatic lq_wake();
    if (!wk_valid) return;
    for (int e = 0; e < NLQ; e++) begin
      if (wk_kind == `LVL_WAKE_FILL && lq_state[e] == LQ_FILL && lq_wait_id[e] == int'(wk_id)) begin
        if (wk_err) lq_done(e, 1);
        else lq_state[e] = LQ_READY;
      end
      if (wk_kind == `LVL_WAKE_PUT_ACK && lq_state[e] == LQ_PUT && lq_wait_id[e] == int'(wk_id))
        lq_state[e] = LQ_READY;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      lq_reset();
      lq_publish();
      mw_valid <= 1'b0;
    end else begin
      // LS2: finish the pass
      for (int p = 0; p < 2; p++)
      if (ls2_valid[p]) begin
        automatic int e = ls2_entry[p];
        if (trace_detail)
          $display(
              "[%0d] ls2 p%0d entry %0d hit %0d rpl %0d miss %0d status %0d id %0d",
              cycle,
              p,
              e,
              ls2_hit[p],
              ls2_rpl[p],
              ls2_miss[p],
              mr_status[p*2+:2],
              mr_id[p*4+:4]
          );
        if (ls2_hit[p] && !ls2_rpl[p]) begin
          if (dcr_data[p*64+:64] !== ls2_expect[p])
            fail($sformatf(
                 "pipe %0d load of line %0d word %0d read %h, expected %h",
                 p,
                 lq_line[e],
                 lq_word[e],
                 dcr_data[p*64+:64],
                 ls2_expect[p]
                 ));
          lq_done(e, 0);
        end else if (ls2_miss[p]) begin
          automatic int status = mr_status[p*2+:2];
          automatic int id = mr_id[p*`LVL_MSHR_ID_W+:`LVL_MSHR_ID_W];
          automatic bit fill_now = wk_valid && wk_kind == `LVL_WAKE_FILL && int'(wk_id) == id;
          automatic bit put_now = wk_valid && wk_kind == `LVL_WAKE_PUT_ACK && int'(wk_id) == id;
          if (status == 0 || status == 1) begin
            if (fill_now && wk_err) lq_done(e, 1);
            else if (ls1_fill_seen[p][id] || ls2_fill_seen[p][id] || fill_now)
              lq_state[e] = LQ_READY;
            else begin
              lq_state[e]   = LQ_FILL;
              lq_wait_id[e] = id;
            end
          end else if (status == 2) begin
            stat_full++;
            lq_state[e] = LQ_FULL;
          end else begin
            stat_wb_status++;
            if (ls1_put_seen[p][id] || ls2_put_seen[p][id] || put_now) lq_state[e] = LQ_READY;
            else begin
              lq_state[e]   = LQ_PUT;
              lq_wait_id[e] = id;
            end
          end
        end else begin
          lq_state[e] = LQ_READY;
        end
      end

      lq_wake();
      // The offer is registered, so one entry can be answered twice, and
      // the second answer must name the same MSHR.
      if (mg_valid) begin
        if (lq_state[mg_lq_id] == LQ_FULL) begin
          lq_state[mg_lq_id]   = LQ_FILL;
          lq_wait_id[mg_lq_id] = mg_mshr_id;
        end else if (!(lq_state[mg_lq_id] == LQ_FILL && lq_wait_id[mg_lq_id] == int'(mg_mshr_id)) &&
                   lq_state[mg_lq_id] != LQ_READY && lq_state[mg_lq_id] != LQ_FLIGHT) begin
          fail($sformatf(
               "MSHR %0d given to LQ entry %0d in state %0d",
               mg_mshr_id,
               mg_lq_id,
               lq_state[mg_lq_id]
               ));
        end
      end

      // LS1 to LS2
      for (int p = 0; p < 2; p++) begin
        ls2_valid[p] = ls1_valid[p];
        ls2_entry[p] = ls1_entry[p];
        if (ls1_valid[p]) begin
          automatic int e = ls1_entry[p];
          ls2_hit[p] = dcr_hit[p];
          ls2_rpl[p] = dcr_rpl[p];
          ls2_miss[p] = !dcr_hit[p];
          ls2_expect[p] = ghost[lq_line[e]][lq_word[e]];
          for (int i = 0; i < MSHR_ENTRIES; i++) begin
            ls2_fill_seen[p][i] = ls1_fill_seen[p][i] || (wk_valid && wk_kind == `LVL_WAKE_FILL && int'(wk_id) == i);
          end
          for (int i = 0; i < `LVL_WB_ENTRIES; i++)
          ls2_put_seen[p][i] = ls1_put_seen[p][i] || (wk_valid && wk_kind == `LVL_WAKE_PUT_ACK && int'(wk_id) == i);
        end
      end

      // LS0 to LS1
      for (int p = 0; p < 2; p++) begin
        ls1_valid[p] = 0;
        if (ls0_entry[p] >= 0 && dcr_gnt[p]) begin
          ls1_valid[p] = 1;
          ls1_entry[p] = ls0_entry[p];
          lq_state[ls0_entry[p]] = LQ_FLIGHT;
          for (int i = 0; i < MSHR_ENTRIES; i++) ls1_fill_seen[p][i] = 0;
          for (int i = 0; i < `LVL_WB_ENTRIES; i++) ls1_put_seen[p][i] = 0;
        end
      end

      // timeouts
      for (int e = 0; e < NLQ; e++)
      if (lq_state[e] != LQ_FREE && cycle - lq_start[e] > LOAD_TIMEOUT) begin
        fail(
            $sformatf(
            "load of line %0d waited %0d cycles in state %0d", lq_line[e], LOAD_TIMEOUT, lq_state[e]
            ));
        lq_state[e] = LQ_FREE;
      end

      // new loads
      if (cfg_random && $urandom_range(99) < cfg_load_pct)
        void'(lq_add(pick_line(), $urandom_range(7)));
      lq_offer();
      lq_publish();
    end
  end

  // ==========================================================================
  // DRAIN MODEL: ONE STORE AT A TIME WITH A LINE LOCK
  // ==========================================================================
  localparam int DR_IDLE = 0;
  localparam int DR_LOOK = 1;
  localparam int DR_CHECK = 2;
  localparam int DR_WRITE = 3;
  localparam int DR_DATA = 4;
  localparam int DR_OWN = 5;
  localparam int DR_WAIT = 6;
  localparam int DR_ASK = 7;
  localparam int DR_PAUSE = 8;
  localparam int DR_READ = 9;  // merge read of the old word
  localparam int DR_READ1 = 10;
  localparam int DR_READ2 = 11;
  int stat_merge_reads;
  int stat_unused_grants;

  int dr_state;
  int dr_line, dr_word, dr_hold;
  int dr_wait_kind, dr_wait_id;
  logic [63:0] dr_value;
  logic [`LVL_WAY_W-1:0] dr_way;
  longint dr_start;
  int st_line_q[$];
  int st_word_q[$];

  // Copies for the outputs, taken with nonblocking assignments.
  int dr_line_q, dr_word_q, dr_hold_q;
  bit dr_skip, dr_skip_q;  // granted write not performed, as for a refused pair partner
  logic [63:0] dr_value_q;
  logic [`LVL_WAY_W-1:0] dr_way_q;

  always_comb begin
    drain_t3_valid = (dr_state == DR_LOOK);
    drain_t3_set = dr_line_q % NSETS;
    drb_rd_halves = '0;
    drb_wr_halves = '0;
    drb_urgent = 1'b0;
    drb_set = dr_line_q % NSETS;
    drb_way = dr_way_q;
    drb_wdata = '0;
    drb_wr_use = '0;
    dsw_valid = 1'b0;
    dsw_set = dr_line_q % NSETS;
    dsw_way = dr_way_q;
    own_line = line_addr(dr_line_q);
    if (dr_state == DR_READ) begin
      drb_rd_halves[dr_word_q*2+:2] = 2'b11;
      drb_urgent = dr_value_q[1];
    end
    if (dr_state == DR_WRITE && dr_hold_q == 0) begin
      drb_wr_halves[dr_word_q*2+:2] = 2'b11;
      drb_urgent = dr_value_q[0];
    end
    // A declined write drives other data and another way, neither of which
    // may reach the array
    if (dr_state == DR_DATA && dr_skip_q) begin
      drb_wdata[dr_word_q*64+:64] = ~dr_value_q;
      drb_way = dr_way_q + 1'b1;
    end else if (dr_state == DR_DATA) begin
      drb_wdata[dr_word_q*64+:64] = dr_value_q;
      drb_wr_use[dr_word_q*2+:2] = 2'b11;
      dsw_valid = 1'b1;
    end
  end

  always @(posedge clk) begin
    own_valid <= 1'b0;
    if (rst) begin
      dr_state <= DR_IDLE;
      lk_valid <= '0;
    end else begin
      case (dr_state)
        DR_IDLE: begin
          if (st_line_q.size() > 0) begin
            dr_line  = st_line_q.pop_front();
            dr_word  = st_word_q.pop_front();
            dr_value = next_value;
            next_value++;
            dr_start = cycle;
            dr_state <= DR_LOOK;
          end else if (cfg_random && $urandom_range(99) < cfg_store_pct) begin
            st_line_q.push_back(pick_line());
            st_word_q.push_back($urandom_range(7));
          end
        end
        DR_LOOK: begin
          if (t3_gnt[1]) begin
            lk_valid[0] <= 1'b1;
            lk_line[0+:`LVL_LINE_W] <= line_addr(dr_line);
            dr_state <= DR_CHECK;
          end
        end
        DR_CHECK: begin
          automatic int hit_way = -1;
          automatic logic [`LVL_LINE_W-1:0] line = line_addr(dr_line);
          for (int w = 0; w < `LVL_WAYS; w++)
          if (t3r_tags[w*`LVL_TAG_W+:`LVL_TAG_W] == line[`LVL_LINE_W-1:`LVL_SET_W] &&
                t3r_state[w*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I)
            hit_way = w;
          if (hit_way >= 0 && t3r_state[hit_way*`LVL_MESI_W+:`LVL_MESI_W] >= `LVL_MESI_E) begin
            dr_way = hit_way;
            dr_hold = cfg_lock_fixed ? cfg_lock_hold :
                cfg_lock_hold > 0 ? $urandom_range(cfg_lock_hold) : 0;
            dr_state <= ($urandom_range(99) < 30) ? DR_READ : DR_WRITE;
          end else begin
            lk_valid[0] <= 1'b0;
            own_valid <= 1'b1;
            dr_state <= DR_ASK;
          end
        end
        // A partial store reads the word, keeps its upper half and writes
        // the whole word back.
        DR_READ: begin
          if (drg_gnt[dr_word*2+:2] == 2'b11) dr_state <= DR_READ1;
        end
        DR_READ1: dr_state <= DR_READ2;
        DR_READ2: begin
          if (drr_data[dr_word*64+:64] !== ghost[dr_line][dr_word])
            fail($sformatf(
                 "drain read of line %0d word %0d got %h, expected %h",
                 dr_line,
                 dr_word,
                 drr_data[dr_word*64+:64],
                 ghost[dr_line][dr_word]
                 ));
          dr_value = {drr_data[dr_word*64+32+:32], dr_value[31:0]};
          stat_merge_reads++;
          dr_state <= DR_WRITE;
        end
        DR_WRITE: begin
          if (dr_hold > 0) dr_hold--;
          else if (drg_gnt[dr_word*2+:2] == 2'b11) begin
            dr_skip = cfg_random && ($urandom_range(99) < 15);
            dr_state <= DR_DATA;
          end
        end
        DR_DATA: begin
          if (dr_skip) begin
            stat_unused_grants++;
            dr_skip = 0;
            dr_state <= DR_WRITE;
          end else begin
            if (dir[dr_line] != DIR_O)
              fail(
                  $sformatf(
                  "store to line %0d written while the L2 does not record the L1D as owner", dr_line
                  ));
            ghost[dr_line][dr_word] = dr_value;
            stat_stores++;
            lk_valid[0] <= 1'b0;
            dr_state <= DR_IDLE;
          end
        end
        DR_ASK:   dr_state <= DR_OWN;
        DR_OWN: begin
          dr_wait_kind = own_status;
          dr_wait_id   = own_id;
          dr_state <= DR_WAIT;
          if (wk_valid && wk_kind == `LVL_WAKE_FILL && own_status <= 1 && int'(wk_id) == int'(own_id))
            dr_state <= DR_LOOK;
        end
        DR_WAIT: begin
          if (wk_valid) begin
            if ((dr_wait_kind <= 1 && wk_kind == `LVL_WAKE_FILL && int'(wk_id) == dr_wait_id) ||
                (dr_wait_kind == 2 && wk_kind == `LVL_WAKE_MSHR_FREE) ||
                (dr_wait_kind == 3 && wk_kind == `LVL_WAKE_PUT_ACK && int'(wk_id) == dr_wait_id)) begin
              if (wk_kind == `LVL_WAKE_FILL && wk_err) begin
                if (err_at[dr_line] < 0 || cycle - err_at[dr_line] > ERR_WINDOW)
                  fail($sformatf("store to line %0d dropped by an error the L2 never sent", dr_line
                       ));
                stat_store_err++;
                dr_state <= DR_IDLE;
              end else if (dr_wait_kind == 2 && cfg_retry_delay > 0) begin
                dr_hold = cfg_retry_delay;
                dr_state <= DR_PAUSE;
              end else begin
                dr_state <= DR_LOOK;
              end
            end
          end
        end
        DR_PAUSE: begin
          if (dr_hold > 0) dr_hold--;
          else dr_state <= DR_LOOK;
        end
        default:  dr_state <= DR_IDLE;
      endcase
      if (dr_state != DR_IDLE && cycle - dr_start > STORE_TIMEOUT) begin
        fail($sformatf(
             "store to line %0d waited %0d cycles in state %0d", dr_line, STORE_TIMEOUT, dr_state));
        lk_valid[0] <= 1'b0;
        dr_state <= DR_IDLE;
      end
    end
    dr_line_q  <= dr_line;
    dr_word_q  <= dr_word;
    dr_hold_q  <= dr_hold;
    dr_skip_q  <= dr_skip;
    dr_value_q <= dr_value;
    dr_way_q   <= dr_way;
  end



  // ==========================================================================
  // PREFETCH AND UNCACHED TRAFFIC
  // ==========================================================================
  bit ucr_wait, ucw_wait;
  logic [63:0] ucr_expect;
  always @(posedge clk) begin
    pf_valid <= 1'b0;
    if (rst) begin
      ucr_valid <= 1'b0;
      ucw_valid <= 1'b0;
      ucr_wait = 0;
      ucw_wait = 0;
    end else begin
      if (cfg_random && $urandom_range(99) < cfg_pf_pct) begin
        pf_valid <= 1'b1;
        pf_line  <= line_addr(pick_line());
      end
      if (ucr_valid && ucr_ready) begin
        ucr_valid <= 1'b0;
        ucr_wait   = 1;
        ucr_expect = uc_value(ucr_addr);
      end
      if (ucw_valid && ucw_ready) begin
        ucw_valid <= 1'b0;
        ucw_wait = 1;
      end
      // a response that the L2 sent against the protocol reaches the requester
      if (ucr_rsp_valid && !violation_mode) begin
        if (!ucr_wait) fail("uncached read response without a request");
        if (!ucr_rsp_error && ucr_rsp_data !== ucr_expect) fail("uncached read data wrong");
        ucr_wait = 0;
        stat_uc++;
      end
      if (ucw_rsp_valid && !violation_mode) begin
        if (!ucw_wait) fail("uncached write response without a request");
        ucw_wait = 0;
        stat_uc++;
      end
      if (cfg_random && !ucr_valid && !ucr_wait && $urandom_range(99) < cfg_uc_pct) begin
        ucr_valid <= 1'b1;
        ucr_addr  <= {8'hf0, 45'($urandom), 3'b000};
      end
      if (cfg_random && !ucw_valid && !ucw_wait && $urandom_range(99) < cfg_uc_pct) begin
        automatic logic [`LVL_PA_W-1:0] addr = {8'hf1, 45'($urandom), 3'b000};
        ucw_valid <= 1'b1;
        ucw_addr  <= addr;
        ucw_data  <= uc_value(addr) ^ 64'h5a5a;
      end
    end
  end

  // ==========================================================================
  // WHITE-BOX CHECKS
  // ==========================================================================
  // DATA CODE
  // The arrays of this testbench hold no check bits. A read returns the code
  // of the data it read, made by a codec of the testbench's own, so the miss
  // unit's decoders see clean halves. The same codec gives the code that
  // every fill half must carry. The code itself is checked by the codec's
  // own checker and proof.
  logic [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] fbw_expect;

  for (genvar h = 0; h < `LVL_BEAT_HALVES; h++) begin : g_code
    lvl_secded u_read_code (
        .s_data         (mrr_data[h*32+:32]),
        .s_check        ('0),
        .s_poison       (1'b0),
        .m_check        (mrr_check[h*`LVL_CHECK_W+:`LVL_CHECK_W]),
        .m_data         (),
        .m_single       (),
        .m_uncorrectable(),
        .m_poisoned     (),
        .m_syndrome     ()
    );
    lvl_secded u_fill_code (
        .s_data         (fbw_data[h*32+:32]),
        .s_check        ('0),
        .s_poison       (1'b0),
        .m_check        (fbw_expect[h*`LVL_CHECK_W+:`LVL_CHECK_W]),
        .m_data         (),
        .m_single       (),
        .m_uncorrectable(),
        .m_poisoned     (),
        .m_syndrome     ()
    );
  end

  logic fbw_valid_q;

  always @(posedge clk) begin
    fbw_valid_q <= !rst && fbw_valid;
  end

  // With no error and no injection, every fill half carries the code of its
  // data, every tag its parity, and no error output moves.
  always @(posedge clk) begin
    if (!rst) begin
      if (fbw_valid_q) begin
        for (int h = 0; h < `LVL_BEAT_HALVES; h++)
          if (fbw_check[h*`LVL_CHECK_W+:`LVL_CHECK_W] != fbw_expect[h*`LVL_CHECK_W+:`LVL_CHECK_W])
            fail($sformatf("fill half %0d of set %0d written with check bits %h", h, fbw_set,
                           fbw_check[h*`LVL_CHECK_W+:`LVL_CHECK_W]));
      end
      if (fil_valid && (fil_parity != ^fil_tag)) fail("fill tag written with a wrong parity bit");
      if (fil_valid && ((fil_flip != '0) || (fil_flip_copies != '0))) fail("tag flipped with no injection");
      if (fil_repair || rtw_ready || evq_ready || inj_taken) fail("repair, eviction or injection with none asked");
      if (l2req_valid && l2req_poison) fail("beat sent with poison and no error");
      if ((mde_valid != '0) || mtr_valid) fail("error reported with no error");
    end
  end

  // Every line the L1D holds E or M must be recorded by the L2 as owned, and
  // every eviction and probe change must reach snoop slot 0.
  logic [`LVL_TAG_W-1:0] shadow_tag[NSETS][`LVL_WAYS];
  int snoop_expect[$];

  always @(posedge clk) begin
    if (rst) begin
      snoop_expect.delete();
    end else begin
      if (fil_valid && fil_tag_we) shadow_tag[fil_set][fil_way] <= fil_tag;
      if (vic_valid) snoop_expect.push_back(line_index({shadow_tag[vic_set][vic_way], vic_set}));
      if (psw_valid) begin
        snoop_expect.push_back(line_index({shadow_tag[psw_set][psw_way], psw_set}));
        snoop_owed[line_index({shadow_tag[psw_set][psw_way], psw_set})] = 1;
      end
      if (snp_valid && line_index(snp_line) >= 0) snoop_owed[line_index(snp_line)] = 0;
      if (snp_valid) begin
        automatic int found = -1;
        foreach (snoop_expect[i])
        if (snoop_expect[i] == line_index(snp_line) && found < 0) found = i;
        if (found >= 0) snoop_expect.delete(found);
        else if (!snp_all) fail("snoop slot 0 event without snp_all");
      end
      if (snoop_expect.size() > 8) begin
        fail("evictions or probe changes without snoop events");
        snoop_expect.delete();
      end
      for (int s = 0; s < NSETS; s++)
      for (int w = 0; w < `LVL_WAYS; w++) begin
        automatic logic [1:0] st = u_dcache.u_state.state_reg[s][w*2+:2];
        if (st >= `LVL_MESI_E) begin
          automatic int l = line_index({shadow_tag[s][w], 6'(s)});
          if (l < 0) fail($sformatf("set %0d way %0d unique with an unknown tag", s, w));
          else if (dir[l] != DIR_O)
            fail($sformatf("line %0d held unique while the L2 records %0d", l, dir[l]));
        end
      end
    end
  end

  // TRACE
  always @(posedge clk)
    if (trace && !rst) begin
      if (l2req_valid)
        $display(
            "[%0d] req op %0d id %0d addr %h beat %0d last %0d",
            cycle,
            l2req_op,
            l2req_id,
            l2req_addr,
            l2req_beat,
            l2req_last
        );
      if (l2rsp_valid)
        $display(
            "[%0d] rsp op %0d id %0d beat %0d err %0d",
            cycle,
            l2rsp_op,
            l2rsp_id,
            l2rsp_beat,
            l2rsp_error
        );
      if (l2prb_valid) $display("[%0d] probe %h to_s %0d", cycle, l2prb_addr, l2prb_op);
      if (wk_valid) $display("[%0d] wake kind %0d id %0d err %0d", cycle, wk_kind, wk_id, wk_err);
      if (snp_valid) $display("[%0d] snoop %h", cycle, snp_line);
      for (int p = 0; p < 2; p++) begin
        if (mq_valid[p])
          $display("[%0d] mq%0d line %h", cycle, p, mq_line[p*`LVL_LINE_W+:`LVL_LINE_W]);
        if (ls2_valid[p] && ls2_miss[p])
          $display("[%0d] mr%0d status %0d id %0d", cycle, p, mr_status[p*2+:2], mr_id[p*4+:4]);
      end
      if (trace_detail && (dcq_valid != 0))
        $display("[%0d] ls0 valid %b gnt %b lq0 %0d", cycle, dcq_valid, dcr_gnt, ls0_entry[0]);
      if (mg_valid) $display("[%0d] mg lq %0d mshr %0d", cycle, mg_lq_id, mg_mshr_id);
      if (own_valid) $display("[%0d] own %h", cycle, own_line);
      if (fil_valid)
        $display(
            "[%0d] install set %0d way %0d tag %h state %0d we %0d",
            cycle,
            fil_set,
            fil_way,
            fil_tag,
            fil_state,
            fil_tag_we
        );
      if (vic_valid) $display("[%0d] victim set %0d way %0d", cycle, vic_set, vic_way);
    end

  // RACE COVERAGE
  // Each race of the specification must be reached, or the run fails.
  int cov_probe_upgrade;  // probe invalidates an S copy whose GetM is outstanding
  int cov_probe_wb_data;  // probe takes a writeback entry before its PutM
  int cov_probe_wb_sent;  // probe waits for the PutAck of a sent PutM
  int cov_probe_locked;  // probe waits for a drain lock
  int cov_miss_on_wb;  // miss finds its line in the writeback buffer
  int cov_error_upgrade;  // failed GetM drops an S copy
  int cov_probe_dirty_shared;  // probe to S takes dirty data
  int cov_share_replay;  // pipe 1 shared pipe 0's read with another way
  int cov_bank_replay;  // a hit whose bank was not granted
  int cov_bank_miss;  // a miss found on a pass without its bank
  int cov_fill_attach;  // a load attaches to a fill between its MSHR's release and its tag write
  int cov_skip_replay;  // a load read beside a tag write and cannot rule out the written way
  int cov_skip_hit;  // a load read beside a tag write and hits

  always @(posedge clk) begin
    if (!rst) begin
      if (psw_valid && psw_state == `LVL_MESI_I) begin
        for (int i = 0; i < MSHR_ENTRIES; i++)
        if (u_miss.u_mshr.valid_reg[i] && u_miss.u_mshr.upgrade_reg[i] &&
              u_miss.u_mshr.line_reg[i*`LVL_LINE_W+:`LVL_LINE_W] == u_miss.u_probe.head_line)
          cov_probe_upgrade++;
      end
      if (u_miss.u_probe.ptake_valid) cov_probe_wb_data++;
      if (u_miss.u_probe.fifo_valid_reg[0] && !u_miss.u_probe.p1_valid_reg && !u_miss.u_probe.ack_valid_reg) begin
        for (int b = 0; b < `LVL_WB_ENTRIES; b++)
        if (u_miss.u_wb.state_reg[b*2+:2] == 2'd3 &&
              u_miss.u_wb.line_reg[b*`LVL_LINE_W+:`LVL_LINE_W] == u_miss.u_probe.head_line)
          cov_probe_wb_sent++;
        if (u_miss.u_probe.head_locked) cov_probe_locked++;
      end
      for (int p = 0; p < 2; p++)
      if (ls2_valid[p] && ls2_miss[p] && mr_status[p*2+:2] == 2'd3) cov_miss_on_wb++;
      if (u_miss.u_fill.drop_valid) cov_error_upgrade++;
      if (dcr_rpl[1] && u_dcache.ls1_bank_ok_reg[1] && !u_dcache.ld_unknown[1]) cov_share_replay++;
      if (u_miss.u_mshr.mq_valid[0] && u_miss.u_mshr.u_cam.attach0 && !u_miss.u_mshr.mshr_hit0[`LVL_MSHR_ID_W])
        cov_fill_attach++;
      for (int p = 0; p < 2; p++) begin
        if (u_dcache.ls1_valid_reg[p] && u_dcache.ld_unknown[p]) cov_skip_replay++;
        if (u_dcache.ls1_valid_reg[p] && u_dcache.wr_last_reg && u_dcache.ld_hit[p]) cov_skip_hit++;
      end
      for (int p = 0; p < 2; p++) begin
        if (dcr_rpl[p] && !u_dcache.ls1_bank_ok_reg[p]) cov_bank_replay++;
        if (u_dcache.ls1_valid_reg[p] && !u_dcache.ls1_bank_ok_reg[p] && !dcr_hit[p])
          cov_bank_miss++;
      end
      if (u_miss.u_probe.prd_valid && u_miss.u_probe.head_op == `LVL_PROBE_TO_S)
        cov_probe_dirty_shared++;
    end
  end

  // ==========================================================================
  // PHASES
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(int limit);
    automatic int n = 0;
    while ((lq_busy() > 0 || dr_state != DR_IDLE || st_line_q.size() > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail("traffic did not settle");
  endtask

  task automatic pulse_reset(int n);
    @(negedge clk);
    rst = 1'b1;
    repeat (n) @(negedge clk);
    rst = 1'b0;
  endtask

  // A dirty line is evicted and read again while its PutM waits for credit
  // or its PutAck is late: the miss must wait for PutAck and see the store.
  task automatic case_writeback_race(int set);
    automatic int a = set;
    cfg_unique_pct = 100;
    cfg_putack_lat = 300;
    void'(lq_add(a, 0));
    wait_idle(5000);
    st_line_q.push_back(a);
    st_word_q.push_back(3);
    wait_idle(5000);
    for (int t = 1; t <= `LVL_WAYS + 1; t++) void'(lq_add(t * NSETS + set, 0));
    wait_cycles(30);
    void'(lq_add(a, 3));
    wait_idle(8000);
    st_line_q.push_back(a);
    st_word_q.push_back(3);
    wait_idle(8000);
    other_core(a, 1);
    wait_cycles(200);
    void'(lq_add(a, 3));
    wait_idle(8000);
    cfg_putack_lat = 20;
    cfg_unique_pct = 50;
  endtask

  // Loads keep every MSHR busy while a store needs ownership; the store must
  // get an MSHR within a few load grants. The drain restarts slowly after an
  // MSHR frees, so only the reserved hand-over can serve it.
  task automatic case_own_starvation();
    longint start;
    cfg_lat = 60;
    cfg_retry_delay = 40;
    for (int i = 0; i < NLQ; i++) void'(lq_add((i % NTAGS) * NSETS + 4 + (i / NTAGS), 0));
    wait_cycles(20);
    st_line_q.push_back(7 * NSETS + 7);
    st_word_q.push_back(1);
    start = cycle;
    while (dr_state != DR_IDLE || st_line_q.size() > 0) begin
      if (lq_busy() < NLQ) void'(lq_add(pick_line(), $urandom_range(7)));
      @(posedge clk);
      if (cycle - start > 400) begin
        fail("store starved for an MSHR behind missing loads");
        break;
      end
    end
    $display("tb_miss: starved store took %0d cycles", cycle - start);
    wait_idle(20000);
    cfg_retry_delay = 0;
    cfg_lat = 40;
  endtask

  // A shared line is upgraded with GetM while another core writes it.
  task automatic case_upgrade_probe(int line);
    cfg_unique_pct = 0;
    void'(lq_add(line, 0));
    wait_idle(5000);
    cfg_lat = 80;
    st_line_q.push_back(line);
    st_word_q.push_back(5);
    wait_cycles(30);
    other_core(line, 1);
    wait_idle(8000);
    void'(lq_add(line, 5));
    wait_idle(8000);
    // The same with a failed GetM, which must drop the shared copy.
    void'(lq_add(line + NSETS, 0));
    wait_idle(5000);
    force_err_line = line + NSETS;
    st_line_q.push_back(line + NSETS);
    st_word_q.push_back(1);
    wait_idle(8000);
    force_err_line = -1;
    void'(lq_add(line + NSETS, 1));
    wait_idle(8000);
    cfg_lat = 40;
    cfg_unique_pct = 50;
  endtask

  // A probe meets a line that the drain holds locked.
  task automatic case_locked_probe(int line);
    cfg_unique_pct = 100;
    cfg_lock_hold  = 60;
    cfg_lock_fixed = 1;
    void'(lq_add(line, 0));
    wait_idle(5000);
    st_line_q.push_back(line);
    st_word_q.push_back(2);
    while (dr_state != DR_WRITE) @(posedge clk);
    other_core(line, 1);
    wait_idle(8000);
    void'(lq_add(line, 2));
    wait_idle(8000);
    cfg_lock_hold  = 0;
    cfg_lock_fixed = 0;
    cfg_unique_pct = 50;
  endtask

  // Independent load misses with a fixed 40-cycle L2: the fill rate must
  // reach the specification's 0.35 lines per cycle.
  real fill_rate;
  task automatic case_fill_rate();
    int next_line = 0;
    int fills_before;
    longint start;
    cfg_lat = 40;
    cfg_jitter = 0;
    cfg_credit_delay = 0;
    cfg_smart_pick = 1;
    repeat (2000) begin
      while (lq_busy() < NLQ) begin
        void'(lq_add(next_line, $urandom_range(7)));
        next_line = (next_line + 1) % NLINES;
      end
      @(posedge clk);
    end
    fills_before = stat_fills;
    start = cycle;
    repeat (4000) begin
      while (lq_busy() < NLQ) begin
        void'(lq_add(next_line, $urandom_range(7)));
        next_line = (next_line + 1) % NLINES;
      end
      @(posedge clk);
    end
    fill_rate = real'(stat_fills - fills_before) / real'(cycle - start);
    $display("tb_miss: %0.3f line fills per cycle with MSHR_ENTRIES=%0d and a %0d-cycle L2",
             fill_rate, MSHR_ENTRIES, cfg_lat);
    if (MSHR_ENTRIES == 16 && fill_rate < 0.35)
      fail($sformatf("fill rate %0.3f below 0.35", fill_rate));
    wait_idle(20000);
    cfg_smart_pick = 0;
    cfg_jitter = 8;
    cfg_credit_delay = 2;
  endtask

  // A probe meets a dirty line in the writeback buffer, first before its
  // PutM can leave (no request credit), then after its PutM has been sent.
  int putm_line = -1;
  always @(posedge clk)
    if (l2req_valid && l2req_op == `LVL_L2REQ_PUTM && !l2req_beat)
      putm_line <= line_index(l2req_addr[`LVL_PA_W-1:6]);

  function automatic bit wb_holds(int line);
    for (int b = 0; b < `LVL_WB_ENTRIES; b++)
    if (u_miss.u_wb.state_reg[b*2+:2] == 2'd2 && line_index(
            u_miss.u_wb.line_reg[b*`LVL_LINE_W+:`LVL_LINE_W]
        ) == line)
      return 1;
    return 0;
  endfunction

  task automatic make_dirty(int a, int word);
    void'(lq_add(a, 0));
    wait_idle(5000);
    st_line_q.push_back(a);
    st_word_q.push_back(word);
    wait_idle(5000);
  endtask

  task automatic case_probe_writeback(int set);
    automatic int a = set;
    automatic int rounds = 0;
    cfg_unique_pct = 100;
    make_dirty(a, 6);
    cfg_hold_req = 1;
    while (!wb_holds(
        a
    ) && rounds < 400) begin
      if (lq_busy() < 8) void'(lq_add((1 + rounds % (NTAGS - 1)) * NSETS + set, 0));
      rounds++;
      @(posedge clk);
    end
    if (!wb_holds(a)) fail("writeback race case: line never reached the writeback buffer");
    other_core(a, 1);
    wait_cycles(100);
    release_credits();
    wait_idle(8000);

    make_dirty(a, 6);
    cfg_putm_delay = 60;
    rounds = 0;
    putm_line = -1;
    while (putm_line != a && rounds < 2000) begin
      if (lq_busy() < 8) void'(lq_add((1 + rounds % (NTAGS - 1)) * NSETS + set, 1));
      rounds++;
      @(posedge clk);
    end
    if (putm_line != a) fail("writeback race case: no PutM for the line");
    other_core(a, 1);
    wait_idle(8000);
    cfg_putm_delay = 20;
    cfg_unique_pct = 50;
  endtask

  // Loads to a line arrive in every cycle around its fill, so one of them
  // reads the old tags just before the install (the fill pipeline must
  // answer for the line) and one just after.
  task automatic case_fill_window(int line);
    automatic longint start = cycle;
    void'(lq_add(line, 0));
    while (!(l2rsp_valid && l2rsp_op == `LVL_L2RSP_GRANT && !l2rsp_beat) && cycle - start < 500)
      @(posedge clk);
    repeat (8) begin
      void'(lq_add(line, $urandom_range(7)));
      @(posedge clk);
    end
    wait_idle(5000);
  endtask

  // The PutM of a dirty line and a probe for it meet in every relative
  // cycle: the probe takes the entry only if its PutM has not started.
  task automatic case_probe_putm_race(int set);
    automatic int a = set;
    for (int offset = 0; offset < 8; offset++) begin
      automatic int rounds = 0;
      cfg_unique_pct = 100;
      make_dirty(a, 3);
      cfg_hold_req = 1;
      while (!wb_holds(
          a
      ) && rounds < 400) begin
        if (lq_busy() < 8) void'(lq_add((1 + rounds % (NTAGS - 1)) * NSETS + set, 0));
        rounds++;
        @(posedge clk);
      end
      wait_cycles(10);
      if (offset < 4) begin
        other_core(a, 1);
        wait_cycles(offset);
        release_credits();
      end else begin
        release_credits();
        wait_cycles(offset - 4);
        other_core(a, 1);
      end
      wait_idle(8000);
    end
    cfg_unique_pct = 50;
  endtask

  // L2 PROTOCOL VIOLATIONS
  // Each broken rule of the L2 must be flagged by the miss handling checker.
  task automatic inject_rsp(bit [`LVL_L2RSP_W-1:0] op, int id, bit beat);
    @(negedge clk);
    bad_rsp_op = op;
    bad_rsp_id = id;
    bad_rsp_beat = beat;
    bad_rsp_valid = 1;
    repeat (3) @(posedge clk);
  endtask

  task automatic expect_flag(string name);
    if (!u_miss.u_lvl_miss_chk.l2_violations.exists(name))
      fail($sformatf("L2 protocol violation %s was not flagged", name));
    pulse_reset(3);
    wait_cycles(4);
  endtask

  task automatic case_violations();
    wait_cycles(20);
    inject_rsp(`LVL_L2RSP_UC_RD, 0, 0);
    expect_flag("a_uc_read_rsp");
    inject_rsp(`LVL_L2RSP_UC_WR, 1, 0);
    expect_flag("a_uc_write_rsp");
    inject_rsp(`LVL_L2RSP_PUT_ACK, 1, 0);
    expect_flag("a_put_ack_id");
    inject_rsp(`LVL_L2RSP_GRANT, 3, 0);
    expect_flag("a_grant_id");
    inject_rsp(`LVL_L2RSP_GRANT, 3, 1);
    expect_flag("a_grant_beat1");
    for (int k = 0; k <= `LVL_PROBE_CREDITS; k++) begin
      @(negedge clk);
      bad_probe = 1;
    end
    repeat (6) @(posedge clk);
    expect_flag("a_probe_credit");
  endtask

  int random_cycles;
  initial begin
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    for (int l = 0; l < NLINES; l++)
    for (int w = 0; w < 8; w++) begin
      mem[l][w]   = {32'(l), 32'(w)};
      ghost[l][w] = mem[l][w];
    end
    lq_reset();
    dr_state = DR_IDLE;
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // directed races
    cfg_random = 0;
    cfg_err_permille = 0;
    cfg_other_permille = 0;
    if ($test$plusargs("expect_l2_violations")) begin
      case_violations();
      if (errors != 0) $fatal(1, "tb_miss: %0d errors", errors);
      $display("tb_miss: PASS, every L2 protocol violation was flagged");
      $finish;
    end
    case_writeback_race(1);
    case_upgrade_probe(2 * NSETS + 2);
    case_locked_probe(3 * NSETS + 3);
    case_probe_writeback(5);
    case_probe_putm_race(6);
    for (int i = 0; i < 4; i++) case_fill_window((8 + i) * NSETS + 7);
    case_own_starvation();
    case_fill_rate();

    // random traffic, reset in the middle, then again from reset
    cfg_random = 1;
    cfg_err_permille = 10;
    cfg_other_permille = 20;
    cfg_req_credits = 1 + $urandom_range(5);
    cfg_sets = 2;
    wait_cycles(random_cycles / 4);
    cfg_sets = NSETS;
    wait_cycles(random_cycles / 4);
    pulse_reset(3);
    cfg_tags = 6;
    wait_cycles(random_cycles / 4);
    cfg_tags = NTAGS;
    cfg_lock_hold = 20;
    wait_cycles(random_cycles / 4);
    cfg_random = 0;
    wait_idle(20000);
    wait_cycles(500);

    $display(
        "tb_miss: %0d loads (%0d errors), %0d stores (%0d dropped), %0d fills, %0d PutM, %0d probes (%0d with data), %0d WB waits, %0d MSHR-full, %0d uncached",
        stat_loads, stat_load_err, stat_stores, stat_store_err, stat_fills, stat_putm, stat_probes,
        stat_probe_data, stat_wb_status, stat_full, stat_uc);
    $display(
        "tb_miss: races: upgrade %0d, writeback taken %0d, after PutM %0d, locked %0d, miss on writeback %0d, failed upgrade %0d, dirty to shared %0d",
        cov_probe_upgrade, cov_probe_wb_data, cov_probe_wb_sent, cov_probe_locked, cov_miss_on_wb,
        cov_error_upgrade, cov_probe_dirty_shared);
    $display("tb_miss: %0d merge reads by the drain, %0d pipe-1 share replays", stat_merge_reads,
             cov_share_replay);
    $display("tb_miss: %0d declined drain grants, %0d hits and %0d misses without their bank",
             stat_unused_grants, cov_bank_replay, cov_bank_miss);
    $display("tb_miss: %0d attaches to a fill, beside a tag write %0d hits and %0d replays",
             cov_fill_attach, cov_skip_hit, cov_skip_replay);
    if (stat_loads < 100 || stat_stores < 20 || stat_putm < 5 || stat_probes < 5)
      fail("too little traffic to mean anything");
    if (cov_probe_upgrade == 0 || cov_probe_wb_data == 0 || cov_probe_wb_sent == 0 || cov_probe_locked == 0 ||
        cov_miss_on_wb == 0 || cov_probe_dirty_shared == 0 || cov_error_upgrade == 0 ||
        stat_unused_grants == 0 || cov_bank_replay == 0 || cov_bank_miss == 0 || cov_fill_attach == 0 ||
        cov_skip_hit == 0 || cov_skip_replay == 0)
      fail("a race of the specification was not reached");
    if (cfg_prefetch) begin
      $display("tb_miss: prefetch %0d taken (%0d in MMIO), %0d GetS, %0d useful, %0d fills, %0d cancelled, %0d on a busy channel",
               stat_pfq_taken, stat_pfq_mmio, stat_pfq_sent, stat_pfq_useful, stat_pfq_fills, cov_pfq_cancel,
               cov_pfq_channel_busy);
      if (stat_pfq_taken == 0 || stat_pfq_mmio == 0 || stat_pfq_sent == 0 || stat_pfq_useful == 0 ||
          stat_pfq_fills == 0 || cov_pfq_cancel == 0 || cov_pfq_channel_busy == 0)
        fail("a prefetch case was not reached");
    end
    if (errors != 0) $fatal(1, "tb_miss: %0d errors", errors);
    $display("tb_miss: PASS");
    $finish;
  end

endmodule
