// Formal harness of miss handling with four MSHRs against a model of the L2.
`include "lvl_defs.vh"

module lvl_miss_formal (
    input logic clk,

    // requests from the pipes, the drain and the prefetcher
    input logic [              1:0] mq_valid,
    input logic [              5:0] mq_line,
    input logic [              7:0] ldt_tag_bit,
    input logic [2*`LVL_WAYS*`LVL_MESI_W-1:0] ldt_state,
    input logic [2*`LVL_PLRU_W-1:0] ldt_plru,
    input logic [  2*`LVL_WAYS-1:0] ldt_skip,
    input logic                     mw_valid,
    input logic [              2:0] mw_line,
    input logic [ `LVL_LQ_ID_W-1:0] mw_lq_id,
    input logic                     own_valid,
    input logic [              2:0] own_line,
    input logic                     pf_valid,
    input logic [              2:0] pf_line,
    input logic                     pfq_valid,
    input logic [              2:0] pfq_line,
    input logic                     pfq_cancel,
    input logic [`LVL_MSHR_ID_W-1:0] pfq_reserve,
    input logic [  2*`LVL_PA_W-1:0] mmio_base,
    input logic [  2*`LVL_PA_W-1:0] mmio_mask,
    input logic [              1:0] mmio_en,
    input logic [`LVL_MAX_THREADS-1:0] resv_valid,
    input logic [3*`LVL_MAX_THREADS-1:0] resv_line,
    input logic [              5:0] lk_valid,
    input logic [             17:0] lk_line,

    // L1D arrays
    input logic [              2:0] t3_gnt,
    input logic [              7:0] t3r_tag_bit,
    input logic [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state,
    input logic [  `LVL_PLRU_W-1:0] t3r_plru,
    input logic                     mrd_gnt,

    // L2
    input logic [              1:0] credit,
    input logic                     grant_go,
    input logic [              1:0] grant_id,
    input logic                     grant_state,
    input logic                     grant_error,
    input logic                     put_ack_go,
    input logic [              1:0] put_ack_id,
    input logic                     probe_go,
    input logic [              2:0] probe_line,
    input logic                     probe_op
);

  localparam M = 4;  // MSHRs
  localparam LINE_W = `LVL_LINE_W;
  localparam CREDITS = 4;  // credits of each class the L2 hands out

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // model lines: one tag bit and two set bits
  function automatic [LINE_W-1:0] line_of(input [2:0] x);
    return {{(LINE_W - 7) {1'b0}}, x[2], 4'd0, x[1:0]};
  endfunction

  function automatic [`LVL_WAYS*`LVL_TAG_W-1:0] tags_of(input [7:0] bits);
    for (int j = 0; j < `LVL_WAYS; j++) tags_of[j*`LVL_TAG_W+:`LVL_TAG_W] = `LVL_TAG_W'(bits[j]);
  endfunction

  // ---------------------------------------------------------------------------
  // L2 MODEL
  // ---------------------------------------------------------------------------
  // A line is busy from its GET until its GRANT_ACK, first as the GET of
  // its MSHR ID and then, from the last GRANT beat, as the GRANT of that ID.
  // The L2 grants an ID again only after its GRANT_ACK, so one record of each
  // kind per ID covers every busy line.
  logic [M-1:0] get_out_reg;  // GET sent, last GRANT beat not yet given
  logic [M*LINE_W-1:0] get_line_reg;
  logic [M-1:0] granted_reg;  // both beats received, GRANT_ACK not yet sent
  logic [M*LINE_W-1:0] ack_line_reg;
  logic get_ok;
  logic gack_ok;
  logic [3:0] put_out_reg;  // PUTM sent, PUT_ACK not yet given
  logic beat1_reg;
  logic [1:0] beat1_id_reg;
  logic beat1_state_reg;
  logic beat1_error_reg;
  logic [3:0] held_reg[2];  // credits held by the LSU
  logic [3:0] owed_reg;  // GRANTs and probes not yet acknowledged
  logic [M-1:0] getm_reg;  // the outstanding GET is a GETM
  logic [1:0] probe_credit_reg;

  logic l2req_valid;
  logic [`LVL_L2REQ_W-1:0] l2req_op;
  logic [`LVL_L2_ID_W-1:0] l2req_id;
  logic [`LVL_PA_W-1:0] l2req_addr;
  logic l2req_beat;
  logic prb_credit;

  logic rsp_valid;
  logic [`LVL_L2RSP_W-1:0] rsp_op;
  logic [`LVL_L2_ID_W-1:0] rsp_id;
  logic rsp_state;
  logic rsp_beat;
  logic rsp_error;
  always_comb begin
    rsp_valid = 1'b0;
    rsp_op = `LVL_L2RSP_GRANT;
    rsp_id = '0;
    rsp_state = 1'b0;
    rsp_beat = 1'b0;
    rsp_error = 1'b0;
    if (beat1_reg) begin
      rsp_valid = 1'b1;
      rsp_id = `LVL_L2_ID_W'(beat1_id_reg);
      rsp_state = beat1_state_reg;
      rsp_beat = 1'b1;
      rsp_error = beat1_error_reg;
    end else if (grant_go) begin
      rsp_valid = 1'b1;
      rsp_id = `LVL_L2_ID_W'(grant_id);
      rsp_state = grant_state;
      rsp_error = grant_error;
    end else if (put_ack_go) begin
      rsp_valid = 1'b1;
      rsp_op = `LVL_L2RSP_PUT_ACK;
      rsp_id = `LVL_L2_ID_W'(put_ack_id);
    end
  end

  // ---------------------------------------------------------------------------
  // MISS HANDLING
  // ---------------------------------------------------------------------------
  logic [6*LINE_W-1:0] lk_line_full;
  logic [`LVL_MAX_THREADS*LINE_W-1:0] resv_line_full;
  always_comb begin
    for (int s = 0; s < 6; s++) lk_line_full[s*LINE_W+:LINE_W] = line_of(lk_line[s*3+:3]);
    for (int t = 0; t < `LVL_MAX_THREADS; t++) resv_line_full[t*LINE_W+:LINE_W] = line_of(resv_line[t*3+:3]);
  end

  logic [3:0] mr_status;
  logic [2*`LVL_MSHR_ID_W-1:0] mr_id;
  logic mg_valid;
  logic [`LVL_MSHR_ID_W-1:0] mg_mshr_id;
  logic pfq_sent;
  logic [1:0] pfq_useful;
  logic fil_valid;
  logic fil_pf;

  lvl_miss #(
      .THREADS     (2),
      .LQ_ENTRIES  (8),
      .SQ_ENTRIES  (8),
      .MSHR_ENTRIES(M)
  ) u_miss (
      .clk            (clk),
      .rst            (init),
      .s_mq_valid     (mq_valid),
      .s_mq_line      ({line_of(mq_line[5:3]), line_of(mq_line[2:0])}),
      .s_mq_set       ('0),
      .s_mq_lq_id     ('0),
      .s_mq_tid       ('0),
      .m_mr_status    (mr_status),
      .m_mr_id        (mr_id),
      .s_ldt_tags     ({tags_of(ldt_tag_bit), tags_of(ldt_tag_bit)}),
      .s_ldt_state    (ldt_state),
      .s_ldt_plru     (ldt_plru),
      .s_ldt_skip     (ldt_skip),
      .s_mw_valid     (mw_valid),
      .s_mw_lq_id     (mw_lq_id),
      .s_mw_line      (line_of(mw_line)),
      .s_mw_set       ('0),
      .m_mg_valid     (mg_valid),
      .m_mg_lq_id     (),
      .m_mg_mshr_id   (mg_mshr_id),
      .s_own_valid    (own_valid),
      .s_own_line     (line_of(own_line)),
      .s_own_set      ('0),
      .s_own_tid      ('0),
      .m_own_status   (),
      .m_own_id       (),
      .s_pf_valid     (pf_valid),
      .s_pf_line      (line_of(pf_line)),
      .s_pfq_valid    (pfq_valid),
      .s_pfq_line     (line_of(pfq_line)),
      .m_pfq_ready    (),
      .s_pfq_cancel   (pfq_cancel),
      .s_pfq_reserve  (pfq_reserve),
      .s_mmio_base    (mmio_base),
      .s_mmio_mask    (mmio_mask),
      .s_mmio_en      (mmio_en),
      .s_resv_valid   (resv_valid),
      .s_resv_line    (resv_line_full),
      .m_pfq_sent     (pfq_sent),
      .m_pfq_useful   (pfq_useful),
      .s_ucw_valid    (1'b0),
      .s_ucw_addr     ('0),
      .s_ucw_size     ('0),
      .s_ucw_mask     ('0),
      .s_ucw_data     ('0),
      .m_ucw_ready    (),
      .m_ucw_rsp_valid(),
      .m_ucw_rsp_error(),
      .s_ucr_valid    (1'b0),
      .s_ucr_addr     ('0),
      .s_ucr_size     ('0),
      .m_ucr_ready    (),
      .m_ucr_rsp_valid(),
      .m_ucr_rsp_data (),
      .m_ucr_rsp_error(),
      .s_lk_valid     (lk_valid),
      .s_lk_line      (lk_line_full),
      .s_lk_set       ('0),
      .s_lk_way       ('0),
      .m_l2req_valid  (l2req_valid),
      .m_l2req_op     (l2req_op),
      .m_l2req_id     (l2req_id),
      .m_l2req_addr   (l2req_addr),
      .m_l2req_size   (),
      .m_l2req_mask   (),
      .m_l2req_data   (),
      .m_l2req_beat   (l2req_beat),
      .m_l2req_last   (),
      .s_l2req_credit (credit),
      .s_l2rsp_valid  (rsp_valid),
      .s_l2rsp_op     (rsp_op),
      .s_l2rsp_id     (rsp_id),
      .s_l2rsp_state  (rsp_state),
      .s_l2rsp_data   ('0),
      .s_l2rsp_beat   (rsp_beat),
      .s_l2rsp_error  (rsp_error),
      .s_l2prb_valid  (probe_go),
      .s_l2prb_addr   ({line_of(probe_line), 6'd0}),
      .s_l2prb_op     (probe_op),
      .m_l2prb_credit (prb_credit),
      .m_wk_valid     (),
      .m_wk_kind      (),
      .m_wk_id        (),
      .m_wk_err       (),
      .m_snp_valid    (),
      .m_snp_line     (),
      .m_snp_tid      (),
      .m_snp_all      (),
      .m_t3p_valid    (),
      .m_t3p_set      (),
      .m_t3m_valid    (),
      .m_t3m_pf       (),
      .m_t3m_set      (),
      .s_t3_gnt       (t3_gnt),
      .s_t3r_tags     (tags_of(t3r_tag_bit)),
      .s_t3r_state    (t3r_state),
      .s_t3r_plru     (t3r_plru),
      .m_fbw_valid    (),
      .m_fbw_part     (),
      .m_fbw_set      (),
      .m_fbw_way      (),
      .m_fbw_data     (),
      .m_fil_valid    (fil_valid),
      .m_fil_tag_we   (),
      .m_fil_set      (),
      .m_fil_way      (),
      .m_fil_tag      (),
      .m_fil_state    (),
      .m_fil_pf       (fil_pf),
      .m_mrd_valid    (),
      .m_mrd_part     (),
      .m_mrd_set      (),
      .m_mrd_way      (),
      .s_mrd_gnt      (mrd_gnt),
      .s_mrr_data     ('0),
      .m_vic_valid    (),
      .m_vic_set      (),
      .m_vic_way      (),
      .m_psw_valid    (),
      .m_psw_set      (),
      .m_psw_way      (),
      .m_psw_state    (),
      .s_ldt_bad      ('0),
      .s_t3r_bad      ('0),
      .s_mrr_check    ('0),
      .s_rtw_valid    ('0),
      .s_rtw_set      ('0),
      .s_rtw_way      ('0),
      .s_rtw_tag      ('0),
      .s_evq_valid    ('0),
      .s_evq_drop     ('0),
      .s_evq_set      ('0),
      .s_evq_way      ('0),
      .s_evq_line     ('0),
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
      .m_l2req_poison (),
      .m_fbw_check    (),
      .m_fil_repair   (),
      .m_fil_parity   (),
      .m_fil_flip     (),
      .m_fil_flip_copies(),
      .m_mde_valid    (),
      .m_mde_uncorrectable(),
      .m_mde_syndrome (),
      .m_mde_set      (),
      .m_mde_way      (),
      .m_mde_part     (),
      .m_mde_reader   (),
      .m_mde_request  (),
      .m_mtr_valid    (),
      .m_mtr_set      (),
      .m_mtr_ways     (),
      .m_mtr_reader   (),
      .m_rtw_ready    (),
      .m_rtw_dropped  (),
      .m_evq_ready    (),
      .m_inj_taken    ()
  );

  // ---------------------------------------------------------------------------
  // REQUEST DECODE
  // ---------------------------------------------------------------------------
  logic first_beat;
  logic send_get;
  logic send_gack;
  logic send_putm;
  logic [LINE_W-1:0] req_line;
  logic [1:0] req_class;  // credits used this cycle
  assign first_beat = l2req_valid && !l2req_beat;
  assign send_get = first_beat && (l2req_op == `LVL_L2REQ_GETS || l2req_op == `LVL_L2REQ_GETM);
  assign send_gack = first_beat && l2req_op == `LVL_L2REQ_GRANT_ACK;
  assign send_putm = first_beat && l2req_op == `LVL_L2REQ_PUTM;
  assign req_line = l2req_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W];
  always_comb begin
    req_class = 2'b00;
    if (first_beat) begin
      if (l2req_op == `LVL_L2REQ_PROBE_ACK || l2req_op == `LVL_L2REQ_PROBE_ACK_DATA
          || l2req_op == `LVL_L2REQ_GRANT_ACK)
        req_class[`LVL_L2_CLASS_ACK] = 1'b1;
      else req_class[`LVL_L2_CLASS_REQ] = 1'b1;
    end
  end

  // lines between their GRANT and the GRANT_ACK take no probe
  logic probe_blocked;
  always_comb begin
    probe_blocked = beat1_reg && get_line_reg[beat1_id_reg*LINE_W+:LINE_W] == line_of(probe_line);
    for (int i = 0; i < M; i++)
      if (granted_reg[i] && ack_line_reg[i*LINE_W+:LINE_W] == line_of(probe_line)) probe_blocked = 1'b1;
  end

  always_comb begin
    if (!init) begin
      for (int c = 0; c < 2; c++) assume (!credit[c] || held_reg[c] < 4'(CREDITS));

      // a load skips at most the one way whose tag a fill writes
      for (int p = 0; p < 2; p++) begin
        automatic logic [`LVL_WAYS-1:0] skip = ldt_skip[p*`LVL_WAYS+:`LVL_WAYS];
        assume ((skip & (skip - 1'b1)) == '0);
      end
      if (ldt_skip[0+:`LVL_WAYS] != '0 && ldt_skip[`LVL_WAYS+:`LVL_WAYS] != '0)
        assume (ldt_skip[0+:`LVL_WAYS] == ldt_skip[`LVL_WAYS+:`LVL_WAYS]);
      assume (!grant_go || beat1_reg || get_out_reg[grant_id]);
      assume (!grant_go || beat1_reg || !getm_reg[grant_id] || grant_state == `LVL_GRANT_UNIQUE);

      // a GRANT or a probe comes only with an ACK credit reserved for its answer
      assume (held_reg[`LVL_L2_CLASS_ACK] >= owed_reg + 4'(grant_go && !beat1_reg) + 4'(probe_go));
      assume (!put_ack_go || beat1_reg || grant_go || put_out_reg[put_ack_id]);
      assume (!probe_go || (probe_credit_reg != 2'd0 && !probe_blocked));
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      get_out_reg <= '0;
      granted_reg <= '0;
      put_out_reg <= '0;
      beat1_reg <= 1'b0;
      held_reg[0] <= '0;
      held_reg[1] <= '0;
      owed_reg <= '0;
      probe_credit_reg <= 2'(`LVL_PROBE_CREDITS);
    end else begin
      for (int c = 0; c < 2; c++) held_reg[c] <= held_reg[c] + 4'(credit[c]) - 4'(req_class[c]);
      owed_reg <= owed_reg + 4'(grant_go && !beat1_reg) + 4'(probe_go) - 4'(req_class[`LVL_L2_CLASS_ACK]);
      probe_credit_reg <= probe_credit_reg - 2'(probe_go) + 2'(prb_credit);
      if (send_gack) granted_reg[l2req_id[1:0]] <= 1'b0;
      if (beat1_reg) begin
        get_out_reg[beat1_id_reg] <= 1'b0;
        ack_line_reg[beat1_id_reg*LINE_W+:LINE_W] <= get_line_reg[beat1_id_reg*LINE_W+:LINE_W];
      end
      if (send_get) begin
        get_out_reg[l2req_id[1:0]] <= 1'b1;
        get_line_reg[l2req_id[1:0]*LINE_W+:LINE_W] <= req_line;
        getm_reg[l2req_id[1:0]] <= l2req_op == `LVL_L2REQ_GETM;
      end
      if (send_putm) put_out_reg[l2req_id[1:0]] <= 1'b1;
      beat1_reg <= !beat1_reg && grant_go;
      if (grant_go && !beat1_reg) begin
        beat1_id_reg <= grant_id;
        beat1_state_reg <= grant_state;
        beat1_error_reg <= grant_error;
      end
      if (beat1_reg) granted_reg[beat1_id_reg] <= 1'b1;
      if (put_ack_go && !beat1_reg && !grant_go) put_out_reg[put_ack_id] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY
  // ---------------------------------------------------------------------------
  // A GET leaves only with an MSHR ID whose last request has its GRANT, and
  // for a line that no request holds until its GRANT_ACK. A GRANT_ACK names
  // an ID that holds a GRANT, and the line of that GRANT.
  always_comb begin
    get_ok = l2req_id < `LVL_L2_ID_W'(M) && !get_out_reg[l2req_id[1:0]];
    for (int i = 0; i < M; i++) begin
      if (get_out_reg[i] && get_line_reg[i*LINE_W+:LINE_W] == req_line) get_ok = 1'b0;
      if (granted_reg[i] && ack_line_reg[i*LINE_W+:LINE_W] == req_line) get_ok = 1'b0;
    end
    gack_ok = l2req_id < `LVL_L2_ID_W'(M) && granted_reg[l2req_id[1:0]] &&
        ack_line_reg[l2req_id[1:0]*LINE_W+:LINE_W] == req_line;
    if (!init && send_get) assert (get_ok);
    if (!init && send_gack) assert (gack_ok);
  end

  // ---------------------------------------------------------------------------
  // PREFETCH MARK
  // ---------------------------------------------------------------------------
  // A marked MSHR sends a GETS, and no load waits on it. A load waits on an
  // MSHR that it allocated, or that held its line when it joined, from its
  // answer until the MSHR is freed.
  localparam ID_W = `LVL_MSHR_ID_W;
  localparam [1:0] MR_ATTACH = 2'd0;
  localparam [1:0] MR_ALLOC = 2'd1;

  logic [M-1:0] mark;
  logic [1:0] cam_hit_reg;  // the load's line had a valid MSHR in its answer cycle
  logic [2*ID_W-1:0] cam_id_reg;
  logic mg_reg;
  logic [ID_W-1:0] mg_id_reg;
  logic [M-1:0] joined;
  logic [M-1:0] waiter_reg;
  assign mark = u_miss.u_mshr.mark_reg;

  always_comb begin
    joined = '0;
    for (int p = 0; p < 2; p++) begin
      automatic logic [1:0] status = mr_status[p*2+:2];
      automatic logic [ID_W-1:0] id = mr_id[p*ID_W+:ID_W];
      if (id < ID_W'(M) && (status == MR_ALLOC ||
          (status == MR_ATTACH && cam_hit_reg[p] && cam_id_reg[p*ID_W+:ID_W] == id)))
        joined[id[1:0]] = 1'b1;
    end
    if (mg_reg && mg_id_reg < ID_W'(M)) joined[mg_id_reg[1:0]] = 1'b1;
    if (init) joined = '0;
  end

  always_ff @(posedge clk) begin
    mg_reg <= mg_valid;
    mg_id_reg <= mg_mshr_id;
    for (int p = 0; p < 2; p++) begin
      cam_hit_reg[p] <= 1'b0;
      for (int i = 0; i < M; i++)
        if (mq_valid[p] && u_miss.u_mshr.valid_reg[i] &&
            u_miss.u_mshr.line_reg[i*LINE_W+:LINE_W] == line_of(mq_line[p*3+:3])) begin
          cam_hit_reg[p] <= 1'b1;
          cam_id_reg[p*ID_W+:ID_W] <= ID_W'(i);
        end
    end
    waiter_reg <= init ? '0 : u_miss.u_mshr.valid_reg & (waiter_reg | joined);
  end

  always_comb begin
    if (!init) begin
      if (send_get && l2req_id < `LVL_L2_ID_W'(M) && mark[l2req_id[1:0]])
        assert (l2req_op == `LVL_L2REQ_GETS);
      for (int i = 0; i < M; i++)
        if (u_miss.u_mshr.valid_reg[i] && (joined[i] || waiter_reg[i])) assert (!mark[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // COVER POINTS
  // ---------------------------------------------------------------------------
  logic gack_last_reg;  // a GRANT_ACK was sent in the last cycle
  logic [LINE_W-1:0] gack_last_line_reg;
  logic [M-1:0] failed_reg;  // the last GRANT of the ID failed
  always_ff @(posedge clk) begin
    gack_last_reg <= !init && send_gack;
    gack_last_line_reg <= req_line;
    if (init) failed_reg <= '0;
    else if (beat1_reg) failed_reg[beat1_id_reg] <= beat1_error_reg;
  end

  always_comb begin
    if (!init) begin
      cover (send_gack);
      cover (get_out_reg[0] && get_out_reg[1]);
      cover (send_get && granted_reg != '0);
      cover (send_get && failed_reg[l2req_id[1:0]]);
      cover (send_get && gack_last_reg && gack_last_line_reg == req_line);
      cover (grant_go && !beat1_reg && granted_reg[grant_id]);
      cover (pfq_sent);
      cover (pfq_useful != 2'd0);
      cover (fil_valid && fil_pf);
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // They tie the MSHRs, the fill pipeline, the request channel and the probe
  // buffer to the model of the L2, so that the properties are inductive.
  localparam [1:0] PHASE_VICTIM = 2'd0;
  localparam [1:0] PHASE_SENT = 2'd3;
  localparam REQ = `LVL_L2_CLASS_REQ;

  logic [M-1:0] mshr_valid;
  logic [2*M-1:0] mshr_phase;
  logic [M*LINE_W-1:0] mshr_line;
  logic [M-1:0] error_pend;  // failed fill, error event not yet out
  logic [M-1:0] gack_pend;
  logic [M*LINE_W-1:0] gack_line;
  logic f1_last;
  logic [`LVL_MSHR_ID_W-1:0] f1_id;
  logic [LINE_W-1:0] f1_line;
  logic [1:0] probe_fifo;
  logic probe_ack;
  logic send_pack;
  assign mshr_valid = u_miss.u_mshr.valid_reg;
  assign mshr_phase = u_miss.u_mshr.phase_reg;
  assign mshr_line = u_miss.u_mshr.line_reg;
  assign error_pend = u_miss.u_event.fill_pend_reg & u_miss.u_event.fill_err_reg;
  assign gack_pend = u_miss.u_chan.gack_pend_reg;
  assign gack_line = u_miss.u_chan.gack_line_reg;
  assign f1_last = u_miss.u_fill.f1_valid_reg && u_miss.u_fill.f1_last_reg;
  assign f1_id = u_miss.u_fill.f1_id_reg;
  assign f1_line = u_miss.u_fill.f1_line_reg;
  assign probe_fifo = u_miss.u_probe.fifo_valid_reg;
  assign probe_ack = u_miss.u_probe.ack_valid_reg;
  assign send_pack = first_beat &&
      (l2req_op == `LVL_L2REQ_PROBE_ACK || l2req_op == `LVL_L2REQ_PROBE_ACK_DATA);

  function automatic [3:0] count(input [M-1:0] bits);
    count = '0;
    for (int i = 0; i < M; i++) count += 4'(bits[i]);
  endfunction

  always_comb begin
    if (!init) begin
      // credits held and acknowledgements owed
      for (int c = 0; c < 2; c++)
        assert (7'(held_reg[c]) == 7'(c == REQ ? u_miss.u_chan.req_credit_reg : u_miss.u_chan.ack_credit_reg)
                + 7'(req_class[c]) && held_reg[c] <= 4'(CREDITS));
      assert (owed_reg == 4'(beat1_reg) + count(granted_reg) + 4'(probe_fifo[0]) + 4'(probe_fifo[1])
              + 4'(probe_ack) + 4'(send_pack));
      assert (3'(probe_credit_reg) + 3'(probe_fifo[0]) + 3'(probe_fifo[1]) + 3'(probe_ack) + 3'(prb_credit)
              == 3'(`LVL_PROBE_CREDITS));
      assert (!probe_fifo[1] || probe_fifo[0]);
      assert (!u_miss.u_probe.p1_valid_reg || (probe_fifo[0] && !probe_ack));

      // request channel: no uncached access in this harness, and a second
      // beat follows the first beat of a PUTM or PROBE_ACK_DATA
      assert (!u_miss.u_chan.ucr_pend_reg && !u_miss.u_chan.ucr_wait_reg);
      assert (!u_miss.u_chan.ucw_pend_reg && !u_miss.u_chan.ucw_wait_reg);
      if (l2req_valid) assert (l2req_op != `LVL_L2REQ_UC_RD && l2req_op != `LVL_L2REQ_UC_WR);
      if (u_miss.u_chan.beat1_reg)
        assert (first_beat && (l2req_op == `LVL_L2REQ_PUTM || l2req_op == `LVL_L2REQ_PROBE_ACK_DATA));

      // busy lines of the model
      assert (!beat1_reg || (get_out_reg[beat1_id_reg] && !granted_reg[beat1_id_reg]));
      for (int i = 0; i < M; i++)
        if (get_out_reg[i] && granted_reg[i]) assert (send_gack && l2req_id == `LVL_L2_ID_W'(i));
      if (send_get)
        assert (!u_miss.u_chan.beat1_reg && count(gack_pend) <= 4'd1 &&
                (!granted_reg[l2req_id[1:0]] || gack_pend[l2req_id[1:0]]));
      for (int i = 0; i < M; i++)
        for (int j = 0; j < M; j++) begin
          if (i != j && get_out_reg[i] && get_out_reg[j])
            assert (get_line_reg[i*LINE_W+:LINE_W] != get_line_reg[j*LINE_W+:LINE_W]);
          if (i != j && granted_reg[i] && granted_reg[j])
            assert (ack_line_reg[i*LINE_W+:LINE_W] != ack_line_reg[j*LINE_W+:LINE_W]);
          if (get_out_reg[i] && granted_reg[j])
            assert (get_line_reg[i*LINE_W+:LINE_W] != ack_line_reg[j*LINE_W+:LINE_W]);
        end

      // MSHRs against the GETs of the model
      assert ((u_miss.u_event.fill_err_reg & ~u_miss.u_event.fill_pend_reg) == '0);
      if (send_get)
        assert (l2req_id < `LVL_L2_ID_W'(M) && mshr_valid[l2req_id[1:0]] && !error_pend[l2req_id[1:0]] &&
                mshr_phase[l2req_id[1:0]*2+:2] == PHASE_SENT &&
                mshr_line[l2req_id[1:0]*LINE_W+:LINE_W] == req_line);
      if (u_miss.u_mshr.u_pipe.v1_valid_reg && !u_miss.u_mshr.u_pipe.v1_mw_reg)
        assert (u_miss.u_mshr.u_pipe.v1_id_reg < `LVL_MSHR_ID_W'(M) && mshr_valid[u_miss.u_mshr.u_pipe.v1_id_reg[1:0]] &&
                mshr_phase[u_miss.u_mshr.u_pipe.v1_id_reg[1:0]*2+:2] == PHASE_VICTIM);
      for (int i = 0; i < M; i++) begin
        if (get_out_reg[i])
          assert (mshr_valid[i] && mshr_phase[i*2+:2] == PHASE_SENT && !error_pend[i] &&
                  mshr_line[i*LINE_W+:LINE_W] == get_line_reg[i*LINE_W+:LINE_W]);
        if (error_pend[i]) assert (mshr_valid[i] && mshr_phase[i*2+:2] == PHASE_SENT);
        if (mshr_valid[i] && mshr_phase[i*2+:2] == PHASE_SENT)
          assert (get_out_reg[i] || error_pend[i] || (send_get && l2req_id == `LVL_L2_ID_W'(i)));
        for (int j = 0; j < M; j++)
          if (i != j && mshr_valid[i] && mshr_valid[j])
            assert (mshr_line[i*LINE_W+:LINE_W] != mshr_line[j*LINE_W+:LINE_W]);
      end

      // a marked MSHR was allocated for a GETS
      for (int i = 0; i < M; i++)
        if (mshr_valid[i] && mark[i]) assert (!u_miss.u_mshr.getm_reg[i]);

      // GRANTs on their way to the GRANT_ACK: F1, then pending in the
      // channel, then in its output register
      if (f1_last)
        assert (f1_id < `LVL_MSHR_ID_W'(M) && granted_reg[f1_id[1:0]] && !gack_pend[f1_id[1:0]] &&
                f1_line == ack_line_reg[f1_id[1:0]*LINE_W+:LINE_W] &&
                !(send_gack && l2req_id == `LVL_L2_ID_W'(f1_id)));
      for (int j = 0; j < M; j++) begin
        if (gack_pend[j])
          assert (granted_reg[j] && gack_line[j*LINE_W+:LINE_W] == ack_line_reg[j*LINE_W+:LINE_W] &&
                  !(send_gack && l2req_id == `LVL_L2_ID_W'(j)));
        if (granted_reg[j])
          assert ((f1_last && f1_id == `LVL_MSHR_ID_W'(j)) || gack_pend[j] ||
                  (send_gack && l2req_id == `LVL_L2_ID_W'(j)));
      end

      // An MSHR may take the line of a GRANT only once the GRANT_ACK is
      // queued, and then the GRANT_ACK leaves before its GET.
      for (int i = 0; i < M; i++)
        for (int j = 0; j < M; j++)
          if (mshr_valid[i] && !error_pend[i] && granted_reg[j] &&
              mshr_line[i*LINE_W+:LINE_W] == ack_line_reg[j*LINE_W+:LINE_W])
            assert (mshr_phase[i*2+:2] != PHASE_SENT &&
                    (gack_pend[j] || (send_gack && l2req_id == `LVL_L2_ID_W'(j))));
    end
  end

endmodule
