`include "lvl_defs.vh"

module lvl_miss_chk #(
    parameter MSHR_ENTRIES = 16
) (
    input logic                                   clk,
    input logic                                   rst,
    input logic                                   m_l2req_valid,
    input logic [               `LVL_L2REQ_W-1:0] m_l2req_op,
    input logic [               `LVL_L2_ID_W-1:0] m_l2req_id,
    input logic [                  `LVL_PA_W-1:0] m_l2req_addr,
    input logic                                   m_l2req_beat,
    input logic                                   m_l2req_last,
    input logic [            `LVL_L2_CLASSES-1:0] s_l2req_credit,
    input logic                                   s_l2rsp_valid,
    input logic [               `LVL_L2RSP_W-1:0] s_l2rsp_op,
    input logic [               `LVL_L2_ID_W-1:0] s_l2rsp_id,
    input logic                                   s_l2rsp_beat,
    input logic                                   s_l2prb_valid,
    input logic [                  `LVL_PA_W-1:0] s_l2prb_addr,
    input logic                                   m_l2prb_credit,
    input logic                                   m_wk_valid,
    input logic                                   m_snp_valid,
    input logic                                   m_mg_valid,
    input logic                                   m_ucr_rsp_valid,
    input logic                                   m_ucw_rsp_valid,
    input logic [               MSHR_ENTRIES-1:0] mshr_valid,
    input logic [             MSHR_ENTRIES*2-1:0] mshr_phase,
    input logic [   MSHR_ENTRIES*`LVL_LINE_W-1:0] mshr_line,
    input logic [          2*`LVL_WB_ENTRIES-1:0] wb_state,
    input logic [`LVL_WB_ENTRIES*`LVL_LINE_W-1:0] wb_line,
    input logic [                            1:0] fcam_valid,
    input logic [              2*`LVL_LINE_W-1:0] fcam_line,
    input logic                                   fillw_valid,
    input logic [             `LVL_MSHR_ID_W-1:0] fillw_id,
    input logic [               MSHR_ENTRIES-1:0] gack_pend,
    input logic                                   tag_write,
    input logic [             `LVL_MSHR_ID_W-1:0] tag_write_id,
    input logic [                            5:0] ack_credit,
    input logic                                   ucr_wait,
    input logic                                   ucw_wait,
    input logic [                            2:0] snq_count,
    input logic                                   load_takes,
    input logic [                2*`LVL_WAYS-1:0] ldt_skip,
    input logic                                   first_pipe,
    input logic [                 `LVL_WAY_W-1:0] load_way,

    // ERROR PROTECTION
    input logic                                   m_l2req_poison,
    input logic                                   s_rtw_valid,
    input logic [                 `LVL_SET_W-1:0] s_rtw_set,
    input logic [                 `LVL_WAY_W-1:0] s_rtw_way,
    input logic [                 `LVL_TAG_W-1:0] s_rtw_tag,
    input logic                                   m_rtw_ready,
    input logic                                   s_evq_valid,
    input logic                                   s_evq_drop,
    input logic [                 `LVL_SET_W-1:0] s_evq_set,
    input logic [                 `LVL_WAY_W-1:0] s_evq_way,
    input logic [                `LVL_LINE_W-1:0] s_evq_line,
    input logic                                   m_evq_ready,
    input logic                                   fill_install,
    input logic                                   repair_write,
    input logic                                   first_beat,
    input logic                                   m_inj_taken,
    input logic                                   mshr_wba,
    input logic                                   evict_wba,
    input logic [                            1:0] load_alloc,
    input logic [                            1:0] load_bad,
    input logic                                   victim_valid,
    input logic [                 `LVL_SET_W-1:0] victim_set,
    input logic [                 `LVL_WAY_W-1:0] victim_way,
    input logic [        `LVL_KEEP_SLOTS+1-1:0] keep_valid,
    input logic [(`LVL_KEEP_SLOTS+1)*`LVL_SET_W-1:0] keep_set,
    input logic [(`LVL_KEEP_SLOTS+1)*`LVL_WAY_W-1:0] keep_way,
    input logic [             `LVL_WAY_SLOTS-1:0] way_disable,
    input logic                                   v1_bad,
    input logic                                   v1_takes,
    input logic                                   v1_done,
    input logic                                   m_rtw_dropped,
    input logic                                   s_own_valid,
    input logic [                            1:0] m_own_status,
    input logic                                   m_own_tag_bad,
    input logic [                            5:0] s_lk_valid,
    input logic [              6*`LVL_LINE_W-1:0] s_lk_line,
    input logic                                   s_mnd_valid,
    input logic [                `LVL_LINE_W-1:0] s_mnd_line,
    input logic [            `LVL_KEEP_SLOTS-1:0] s_keep_valid,
    input logic [`LVL_KEEP_SLOTS*`LVL_SET_W-1:0] s_keep_set,
    input logic [`LVL_KEEP_SLOTS*`LVL_WAY_W-1:0] s_keep_way,
    input logic                                   m_fil_valid,
    input logic                                   m_fil_repair,
    input logic [                 `LVL_SET_W-1:0] m_fil_set,
    input logic [                 `LVL_TAG_W-1:0] m_fil_tag,
    input logic                                   m_psw_valid,
    input logic [                 `LVL_SET_W-1:0] m_psw_set,
    input logic [                 `LVL_WAY_W-1:0] m_psw_way,
    input logic [                `LVL_MESI_W-1:0] m_psw_state,
    input logic                                   evict_write
);

  localparam int N = MSHR_ENTRIES;
  localparam int LINE_W = `LVL_LINE_W;
  localparam logic [1:0] PHASE_VICTIM = 2'd0;
  localparam logic [1:0] PHASE_SENT = 2'd3;
  localparam logic [1:0] WB_ADDR = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // AUXILIARY STATE
  int req_credits;
  int ack_credits;
  int probes_held;
  logic grant_open;
  logic [`LVL_L2_ID_W-1:0] grant_id;
  logic [N-1:0] unacked;
  logic [N*LINE_W-1:0] unacked_line;

  // L2 PROTOCOL VIOLATIONS
  // A test that breaks the protocol on purpose (+expect_l2_violations) counts
  // each flagged violation instead of failing, and checks the counts itself.
  bit expect_l2_violations;
  int l2_violations[string];

  initial expect_l2_violations = $test$plusargs("expect_l2_violations");

  function automatic void l2_violation(string name);
    if (expect_l2_violations) begin
      l2_violations[name]++;
      $display("lvl_miss_chk: L2 protocol violation %s flagged as expected", name);
    end else begin
      $error("lvl_miss_chk: %s, the L2 broke the protocol", name);
    end
  endfunction

  wire req_first = m_l2req_valid && !m_l2req_beat;
  wire is_ack_class = (m_l2req_op == `LVL_L2REQ_PROBE_ACK) || (m_l2req_op == `LVL_L2REQ_PROBE_ACK_DATA) ||
                      (m_l2req_op == `LVL_L2REQ_GRANT_ACK);
  wire rsp_grant = s_l2rsp_valid && (s_l2rsp_op == `LVL_L2RSP_GRANT);
  wire gack_sent = req_first && (m_l2req_op == `LVL_L2REQ_GRANT_ACK);

  always_ff @(posedge clk) begin
    if (rst) begin
      req_credits <= 0;
      ack_credits <= 0;
      probes_held <= 0;
      grant_open  <= 1'b0;
      unacked     <= '0;
    end else begin
      req_credits <= req_credits + s_l2req_credit[`LVL_L2_CLASS_REQ] - (req_first && !is_ack_class);
      ack_credits <= ack_credits + s_l2req_credit[`LVL_L2_CLASS_ACK] - (req_first && is_ack_class);
      probes_held <= probes_held + s_l2prb_valid - m_l2prb_credit;
      if (rsp_grant) begin
        grant_open <= !s_l2rsp_beat;
        grant_id   <= s_l2rsp_id;
      end
      if (rsp_grant && !s_l2rsp_beat) begin
        unacked[s_l2rsp_id] <= 1'b1;
        unacked_line[s_l2rsp_id*LINE_W+:LINE_W] <= mshr_line[s_l2rsp_id*LINE_W+:LINE_W];
      end
      if (gack_sent) unacked[m_l2req_id] <= 1'b0;
    end
  end

  // KNOWN CONTROL
  a_known :
  assert property (!$isunknown(
      {
        m_l2req_valid,
        m_l2prb_credit,
        m_wk_valid,
        m_snp_valid,
        m_mg_valid,
        m_ucr_rsp_valid,
        m_ucw_rsp_valid
      }
  ));

  // REQUEST CHANNEL
  a_req_credit :
  assert property (req_credits >= 0 && ack_credits >= 0);
  a_two_beats_back_to_back :
  assert property (m_l2req_valid && !m_l2req_last |=>
                   m_l2req_valid && m_l2req_beat && m_l2req_last && $stable(
      m_l2req_op
  ) && $stable(
      m_l2req_id
  ));
  a_beat1_follows_beat0 :
  assert property (m_l2req_valid && m_l2req_beat |-> $past(m_l2req_valid && !m_l2req_last));
  a_line_address :
  assert property (req_first && m_l2req_op != `LVL_L2REQ_UC_RD && m_l2req_op !=
  `LVL_L2REQ_UC_WR
  |-> m_l2req_addr[`LVL_LINE_OFF_W-1:0] == '0);

  // RESPONSE CHANNEL
  // A Grant names an MSHR that sent its request, its beats come in order,
  // and a PutAck names a writeback entry whose PutM was sent.
  a_grant_id :
  assert property (rsp_grant && !s_l2rsp_beat |->
                   s_l2rsp_id < N && mshr_valid[s_l2rsp_id] && mshr_phase[s_l2rsp_id*2+:2] == PHASE_SENT)
  else l2_violation("a_grant_id");
  a_grant_beat0 :
  assert property (rsp_grant && !s_l2rsp_beat |-> !grant_open)
  else l2_violation("a_grant_beat0");
  a_grant_beat1 :
  assert property (rsp_grant && s_l2rsp_beat |-> grant_open && s_l2rsp_id == grant_id)
  else l2_violation("a_grant_beat1");
  a_grant_not_interleaved :
  assert property (grant_open && s_l2rsp_valid |-> rsp_grant)
  else l2_violation("a_grant_not_interleaved");
  a_put_ack_id :
  assert property (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_PUT_ACK |->
                   s_l2rsp_id < `LVL_WB_ENTRIES && wb_state[s_l2rsp_id*2+:2] == WB_ADDR)
  else l2_violation("a_put_ack_id");
  a_uc_read_rsp :
  assert property (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_UC_RD |-> ucr_wait)
  else l2_violation("a_uc_read_rsp");
  a_uc_write_rsp :
  assert property (s_l2rsp_valid && s_l2rsp_op == `LVL_L2RSP_UC_WR |-> ucw_wait)
  else l2_violation("a_uc_write_rsp");

  // PROBE CHANNEL
  a_probe_credit :
  assert property (probes_held >= 0 && probes_held <= `LVL_PROBE_CREDITS)
  else l2_violation("a_probe_credit");

  // The L2 sends no probe for a line between its Grant and the GrantAck.
  function automatic logic probe_hits_unacked(logic [LINE_W-1:0] line);
    for (int i = 0; i < N; i++)
    if (unacked[i] && unacked_line[i*LINE_W+:LINE_W] == line) return 1'b1;
    return 1'b0;
  endfunction

  a_no_probe_before_grant_ack :
  assert property (s_l2prb_valid |-> !probe_hits_unacked(s_l2prb_addr[`LVL_PA_W-1:`LVL_LINE_OFF_W]))
  else l2_violation("a_no_probe_before_grant_ack");
  a_grant_ack_once :
  assert property (fillw_valid |-> !gack_pend[fillw_id]);

  // Every probe and Grant comes with an ACK credit reserved for its answer.
  a_ack_credit_reserved :
  assert property (ack_credits >= probes_held + $countones(unacked))
  else l2_violation("a_ack_credit_reserved");

  // GRANT ACKNOWLEDGEMENT
  // A GrantAck is owed from the end of the fill's tag write until it is sent.
  // It takes the first cycle after the tag write that does not carry a second
  // beat, which is at most two cycles when the L2 keeps its ACK credits.
  logic [N-1:0] gack_owed;
  wire probe_ack_sent = req_first &&
      (m_l2req_op == `LVL_L2REQ_PROBE_ACK || m_l2req_op == `LVL_L2REQ_PROBE_ACK_DATA);

  always_ff @(posedge clk) begin
    if (rst) begin
      gack_owed <= '0;
    end else begin
      if (gack_sent) gack_owed[m_l2req_id] <= 1'b0;
      if (tag_write) gack_owed[tag_write_id] <= 1'b1;
    end
  end

  a_grant_ack_after_tag_write :
  assert property (gack_sent |-> m_l2req_id < N && gack_owed[m_l2req_id]);
  a_grant_ack_per_grant :
  assert property (tag_write |-> !gack_owed[tag_write_id]);
  a_grant_ack_not_held :
  assert property ((|gack_owed) && !m_l2req_beat && $past(ack_credit != '0) |-> gack_sent);
  a_grant_ack_latest :
  assert property ((gack_owed & $past(gack_owed) & $past(gack_owed, 2)) == '0);
  a_probe_ack_behind_grant_ack :
  assert property (probe_ack_sent |-> !$past((|gack_owed) && !gack_sent));

  // ONE PLACE PER LINE
  function automatic logic mshr_lines_unique();
    for (int i = 0; i < N; i++)
    for (int j = i + 1; j < N; j++)
    if (mshr_valid[i] && mshr_valid[j] && mshr_line[i*LINE_W+:LINE_W] == mshr_line[j*LINE_W+:LINE_W])
      return 1'b0;
    return 1'b1;
  endfunction

  // A line in the writeback buffer has no MSHR that chose its way and is not
  // in the fill pipeline.
  function automatic logic wb_lines_alone();
    for (int b = 0; b < `LVL_WB_ENTRIES; b++) begin
      if (wb_state[b*2+:2] == 2'd0) continue;
      for (int i = 0; i < N; i++)
      if (mshr_valid[i] && mshr_phase[i*2+:2] != PHASE_VICTIM &&
            mshr_line[i*LINE_W+:LINE_W] == wb_line[b*LINE_W+:LINE_W])
        return 1'b0;
      for (int f = 0; f < 2; f++)
      if (fcam_valid[f] && fcam_line[f*LINE_W+:LINE_W] == wb_line[b*LINE_W+:LINE_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_mshr_lines_unique :
  assert property (mshr_lines_unique());
  a_wb_lines_alone :
  assert property (wb_lines_alone());

  // A load whose tag read skipped a way never evicts that way, because its
  // tag, and so the evicted line, is unknown.
  a_victim_not_skipped :
  assert property (load_takes |-> !ldt_skip[{first_pipe, load_way}]);

  // SNOOP QUEUE
  a_snoop_queue_bound :
  assert property (snq_count <= 3'd6);

  // TAG REPAIR WRITE
  // The error unit holds a repair and an eviction unchanged until the miss
  // unit takes them, and the miss unit answers only a request it holds.
  a_rtw_held :
  assert property (s_rtw_valid && !m_rtw_ready |=> s_rtw_valid && $stable({s_rtw_set, s_rtw_way, s_rtw_tag}));
  a_rtw_ready_valid :
  assert property (m_rtw_ready |-> s_rtw_valid);
  a_repair_slot_free :
  assert property (repair_write |-> !fill_install);

  a_rtw_dropped_with_ready :
  assert property (m_rtw_dropped |-> m_rtw_ready);

  // EVICTION
  // An eviction writes no state while a drain other than the deciding
  // maintenance group holds its line, and a clean recovery that is no
  // retirement never invalidates a line installed after its decision.
  localparam int RETIRE_SLOT = `LVL_KEEP_SLOTS - 1;

  function automatic logic locked_by_drain(logic [LINE_W-1:0] line);
    locked_by_drain = 1'b0;
    for (int i = 0; i < 6; i++) begin
      if (s_lk_valid[i] && s_lk_line[i*LINE_W+:LINE_W] == line) locked_by_drain = 1'b1;
    end
    if (s_mnd_valid && s_mnd_line == line) locked_by_drain = 1'b0;
  endfunction

  logic line_refilled;
  wire  evq_retire = s_keep_valid[RETIRE_SLOT] &&
      s_keep_set[RETIRE_SLOT*`LVL_SET_W+:`LVL_SET_W] == s_evq_set &&
      s_keep_way[RETIRE_SLOT*`LVL_WAY_W+:`LVL_WAY_W] == s_evq_way;
  wire  evq_clean_recovery = s_evq_valid && !s_evq_drop && !evq_retire && s_mnd_valid &&
      s_mnd_line == s_evq_line;

  always_ff @(posedge clk) begin
    if (rst || !s_mnd_valid) line_refilled <= 1'b0;
    else if (m_fil_valid && !m_fil_repair && {m_fil_tag, m_fil_set} == s_mnd_line) line_refilled <= 1'b1;
  end

  a_evict_after_unlock :
  assert property (evict_write && !s_evq_drop |-> !locked_by_drain(s_evq_line));
  a_evict_state_write :
  assert property (evict_write |-> m_psw_valid && m_psw_set == s_evq_set && m_psw_way == s_evq_way &&
                   m_psw_state == `LVL_MESI_I);
  a_recovery_not_on_refill :
  assert property (evict_write && evq_clean_recovery |-> !line_refilled);

  // OWNERSHIP IN A SET UNDER REPAIR
  // The flag comes only with the answer of an allocation, so the retry of
  // the drain attaches to that entry.
  a_own_tag_bad_answer :
  assert property (m_own_tag_bad |-> $past(s_own_valid) && m_own_status == 2'd1);

  a_evq_held :
  assert property (s_evq_valid && !m_evq_ready |=>
                   s_evq_valid && $stable({s_evq_drop, s_evq_set, s_evq_way, s_evq_line}));
  a_evq_ready_valid :
  assert property (m_evq_ready |-> s_evq_valid);
  a_one_wb_allocation :
  assert property (!(mshr_wba && evict_wba));

  // POISON AND INJECTION
  a_poison_on_data_beats :
  assert property (m_l2req_poison |-> m_l2req_valid &&
                   (m_l2req_op == `LVL_L2REQ_PUTM || m_l2req_op == `LVL_L2REQ_PROBE_ACK_DATA));
  a_inject_first_beat :
  assert property (m_inj_taken |-> first_beat);

  // TAG PARITY
  // No MSHR is taken by a load whose copy has bad parity, and a miss-pipe
  // lookup that met bad parity neither ends its entry nor takes a victim.
  a_no_alloc_on_bad_tag :
  assert property ((load_alloc & load_bad) == 2'b00);
  a_no_victim_on_bad_tag :
  assert property (v1_bad |-> !v1_takes && !v1_done);

  // VICTIM CHOICE
  // The keep list is matched in a combinational block, because a function in
  // the assertion would read it after the clock edge.
  logic victim_kept;
  always_comb begin
    victim_kept = way_disable[{victim_set, victim_way}];
    for (int i = 0; i <= `LVL_KEEP_SLOTS; i++) begin
      if (keep_valid[i] && keep_set[i*`LVL_SET_W+:`LVL_SET_W] == victim_set &&
          keep_way[i*`LVL_WAY_W+:`LVL_WAY_W] == victim_way)
        victim_kept = 1'b1;
    end
  end

  a_victim_not_kept :
  assert property (victim_valid |-> !victim_kept);

endmodule

bind lvl_miss lvl_miss_chk #(
    .MSHR_ENTRIES(MSHR_ENTRIES)
) u_lvl_miss_chk (
    .clk            (clk),
    .rst            (rst),
    .m_l2req_valid  (m_l2req_valid),
    .m_l2req_op     (m_l2req_op),
    .m_l2req_id     (m_l2req_id),
    .m_l2req_addr   (m_l2req_addr),
    .m_l2req_beat   (m_l2req_beat),
    .m_l2req_last   (m_l2req_last),
    .s_l2req_credit (s_l2req_credit),
    .s_l2rsp_valid  (s_l2rsp_valid),
    .s_l2rsp_op     (s_l2rsp_op),
    .s_l2rsp_id     (s_l2rsp_id),
    .s_l2rsp_beat   (s_l2rsp_beat),
    .s_l2prb_valid  (s_l2prb_valid),
    .s_l2prb_addr   (s_l2prb_addr),
    .m_l2prb_credit (m_l2prb_credit),
    .m_wk_valid     (m_wk_valid),
    .m_snp_valid    (m_snp_valid),
    .m_mg_valid     (m_mg_valid),
    .m_ucr_rsp_valid(m_ucr_rsp_valid),
    .m_ucw_rsp_valid(m_ucw_rsp_valid),
    .mshr_valid     (u_mshr.valid_reg),
    .mshr_phase     (u_mshr.phase_reg),
    .mshr_line      (u_mshr.line_reg),
    .wb_state       (wb_state),
    .wb_line        (wb_line),
    .fcam_valid     (fcam_valid),
    .fcam_line      (fcam_line),
    .fillw_valid    (gack_valid),
    .fillw_id       (gack_id),
    .gack_pend      (u_chan.gack_pend_reg),
    .tag_write      (m_fil_valid && !m_fil_repair),
    .tag_write_id   (u_fill.f2_id_reg),
    .ack_credit     (u_chan.ack_credit_reg),
    .ucr_wait       (u_chan.ucr_wait_reg),
    .ucw_wait       (u_chan.ucw_wait_reg),
    .snq_count      (u_event.snq_count_reg),
    .load_takes     (u_mshr.load_takes),
    .ldt_skip       (u_mshr.ldt_skip),
    .first_pipe     (u_mshr.first_pipe),
    .load_way       (u_mshr.load_way),
    .m_l2req_poison (m_l2req_poison),
    .s_rtw_valid    (s_rtw_valid),
    .s_rtw_set      (s_rtw_set),
    .s_rtw_way      (s_rtw_way),
    .s_rtw_tag      (s_rtw_tag),
    .m_rtw_ready    (m_rtw_ready),
    .s_evq_valid    (s_evq_valid),
    .s_evq_drop     (s_evq_drop),
    .s_evq_set      (s_evq_set),
    .s_evq_way      (s_evq_way),
    .s_evq_line     (s_evq_line),
    .m_evq_ready    (m_evq_ready),
    .fill_install   (u_fill.install),
    .repair_write   (m_fil_repair),
    .first_beat     (u_fill.first_beat),
    .m_inj_taken    (m_inj_taken),
    .mshr_wba       (mshr_wba_valid),
    .evict_wba      (evict_wba_valid),
    .load_alloc     ({u_mshr.alloc1, u_mshr.alloc0}),
    .load_bad       (u_mshr.mq_bad),
    .victim_valid   (u_mshr.load_takes || u_mshr.v1_evicts),
    .victim_set     (u_mshr.victim_set),
    .victim_way     (u_mshr.victim_way),
    .keep_valid     (keep_valid),
    .keep_set       (keep_set),
    .keep_way       (keep_way),
    .way_disable    (s_way_disable),
    .v1_bad         (u_mshr.v1_bad),
    .v1_takes       (u_mshr.v1_takes),
    .v1_done        (u_mshr.v1_done),
    .m_rtw_dropped  (m_rtw_dropped),
    .s_own_valid    (s_own_valid),
    .m_own_status   (m_own_status),
    .m_own_tag_bad  (m_own_tag_bad),
    .s_lk_valid     (s_lk_valid),
    .s_lk_line      (s_lk_line),
    .s_mnd_valid    (s_mnd_valid),
    .s_mnd_line     (s_mnd_line),
    .s_keep_valid   (s_keep_valid),
    .s_keep_set     (s_keep_set),
    .s_keep_way     (s_keep_way),
    .m_fil_valid    (m_fil_valid),
    .m_fil_repair   (m_fil_repair),
    .m_fil_set      (m_fil_set),
    .m_fil_tag      (m_fil_tag),
    .m_psw_valid    (m_psw_valid),
    .m_psw_set      (m_psw_set),
    .m_psw_way      (m_psw_way),
    .m_psw_state    (m_psw_state),
    .evict_write    (u_probe.evict_change)
);
