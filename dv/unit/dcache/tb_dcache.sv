// Unit testbench of the L1D arrays: check-bit and parity words, macro mapping, parity checks and the tag repair.
`include "lvl_defs.vh"

module tb_dcache;

  localparam int LINES = 48;  // lines filled, distinct {set, way}
  localparam int COPIES = `LVL_TAG_COPIES;
  localparam int WORD_W = `LVL_TAG_WORD_W;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  int errors = 0;

  // DUT PORTS
  logic [1:0] dcq_valid = '0;
  logic [2*`LVL_SET_W-1:0] dcq_set = '0;
  logic [2*`LVL_BANK_W-1:0] dcq_bank = '0;
  logic [3:0] dcq_halves = '0;
  logic [2*`LVL_VADDR_IDX_W-1:0] dcq_word_va = '0;
  logic [1:0] dcr_gnt;
  logic [2*`LVL_TAG_W-1:0] dcq_tag = '0;
  logic [1:0] dcr_hit;
  logic [1:0] dcr_rpl;
  logic [2*`LVL_WAYS*`LVL_TAG_W-1:0] ldt_tags;
  logic [2*`LVL_WAYS*`LVL_MESI_W-1:0] ldt_state;
  logic [2*`LVL_PLRU_W-1:0] ldt_plru;
  logic [2*`LVL_WAYS-1:0] ldt_skip;
  logic [2*`LVL_WAYS-1:0] ldt_bad;
  logic [2*`LVL_WAY_W-1:0] dcr_way;
  logic [1:0] dcr_dirty;
  logic [2*`LVL_XLEN-1:0] dcr_data;
  logic [2*`LVL_BANK_HALVES*`LVL_CHECK_W-1:0] dcr_check;

  logic [2:0] t3q_valid = '0;
  logic [3*`LVL_SET_W-1:0] t3q_set = '0;
  logic [2:0] t3_gnt;
  logic [`LVL_WAYS*`LVL_TAG_W-1:0] t3r_tags;
  logic [`LVL_WAYS*`LVL_MESI_W-1:0] t3r_state;
  logic [`LVL_PLRU_W-1:0] t3r_plru;
  logic [`LVL_WAYS-1:0] t3r_bad;

  logic rtr_valid = 1'b0;
  logic [`LVL_SET_W-1:0] rtr_set = '0;
  logic [`LVL_WAY_W-1:0] rtr_way = '0;
  logic rtr_gnt;
  logic [COPIES*WORD_W-1:0] rtr_words;
  logic [`LVL_MESI_W-1:0] rtr_state;

  logic [`LVL_HALVES-1:0] drb_rd_halves = '0;
  logic [`LVL_HALVES-1:0] drb_wr_halves = '0;
  logic [`LVL_HALVES-1:0] drg_gnt;
  logic [`LVL_SET_W-1:0] drb_set = '0;
  logic [`LVL_WAY_W-1:0] drb_way = '0;
  logic [`LVL_HALVES*32-1:0] drb_wdata = '0;
  logic [`LVL_HALVES*`LVL_CHECK_W-1:0] drb_check = '0;
  logic [`LVL_HALVES-1:0] drb_wr_use = '0;
  logic [`LVL_BANKS*`LVL_SET_W-1:0] drb_bank_set = '0;
  logic [`LVL_BANKS*`LVL_WAY_W-1:0] drb_bank_way = '0;
  logic [`LVL_HALVES*32-1:0] drr_data;
  logic [`LVL_HALVES*`LVL_CHECK_W-1:0] drr_check;

  logic fbw_valid = 1'b0;
  logic fbw_part = 1'b0;
  logic [`LVL_SET_W-1:0] fbw_set = '0;
  logic [`LVL_WAY_W-1:0] fbw_way = '0;
  logic [`LVL_BEAT_W-1:0] fbw_data = '0;
  logic [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] fbw_check = '0;
  logic fil_valid = 1'b0;
  logic fil_tag_we = 1'b0;
  logic [`LVL_SET_W-1:0] fil_set = '0;
  logic [`LVL_WAY_W-1:0] fil_way = '0;
  logic [`LVL_TAG_W-1:0] fil_tag = '0;
  logic [`LVL_MESI_W-1:0] fil_state = '0;
  logic fil_repair = 1'b0;
  logic fil_parity = 1'b0;
  logic [WORD_W-1:0] fil_flip = '0;
  logic [COPIES-1:0] fil_flip_copies = '0;

  logic mrd_valid = 1'b0;
  logic mrd_part = 1'b0;
  logic [`LVL_SET_W-1:0] mrd_set = '0;
  logic [`LVL_WAY_W-1:0] mrd_way = '0;
  logic mrd_gnt;
  logic [`LVL_BEAT_W-1:0] mrr_data;
  logic [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] mrr_check;
  logic [1:0] pf_useful;

  lvl_dcache u_dcache (
      .clk              (clk),
      .rst              (rst),
      .s_dcq_valid      (dcq_valid),
      .s_dcq_set        (dcq_set),
      .s_dcq_bank       (dcq_bank),
      .s_dcq_halves     (dcq_halves),
      .s_dcq_word_va    (dcq_word_va),
      .m_dcr_gnt        (dcr_gnt),
      .s_dcq_tag        (dcq_tag),
      .m_dcr_hit        (dcr_hit),
      .m_dcr_rpl        (dcr_rpl),
      .m_ldt_tags       (ldt_tags),
      .m_ldt_state      (ldt_state),
      .m_ldt_plru       (ldt_plru),
      .m_ldt_skip       (ldt_skip),
      .m_ldt_bad        (ldt_bad),
      .m_dcr_way        (dcr_way),
      .m_dcr_dirty      (dcr_dirty),
      .m_dcr_data       (dcr_data),
      .m_dcr_check      (dcr_check),
      .s_t3q_valid      (t3q_valid),
      .s_t3q_set        (t3q_set),
      .s_t3m_pf         (1'b0),
      .m_t3_gnt         (t3_gnt),
      .m_t3r_tags       (t3r_tags),
      .m_t3r_state      (t3r_state),
      .m_t3r_plru       (t3r_plru),
      .m_t3r_bad        (t3r_bad),
      .s_rtr_valid      (rtr_valid),
      .s_rtr_set        (rtr_set),
      .s_rtr_way        (rtr_way),
      .m_rtr_gnt        (rtr_gnt),
      .m_rtr_words      (rtr_words),
      .m_rtr_state      (rtr_state),
      .s_drb_rd_halves  (drb_rd_halves),
      .s_drb_wr_halves  (drb_wr_halves),
      .s_drb_urgent     (1'b0),
      .m_drg_gnt        (drg_gnt),
      .s_drb_set        (drb_set),
      .s_drb_way        (drb_way),
      .s_drb_wdata      (drb_wdata),
      .s_drb_check      (drb_check),
      .s_drb_wr_use     (drb_wr_use),
      .s_drb_bank_set   (drb_bank_set),
      .s_drb_bank_way   (drb_bank_way),
      .m_drr_data       (drr_data),
      .m_drr_check      (drr_check),
      .s_dsw_valid      (1'b0),
      .s_dsw_set        ('0),
      .s_dsw_way        ('0),
      .s_fbw_valid      (fbw_valid),
      .s_fbw_part       (fbw_part),
      .s_fbw_set        (fbw_set),
      .s_fbw_way        (fbw_way),
      .s_fbw_data       (fbw_data),
      .s_fbw_check      (fbw_check),
      .s_fil_valid      (fil_valid),
      .s_fil_tag_we     (fil_tag_we),
      .s_fil_set        (fil_set),
      .s_fil_way        (fil_way),
      .s_fil_tag        (fil_tag),
      .s_fil_state      (fil_state),
      .s_fil_pf         (1'b0),
      .s_fil_repair     (fil_repair),
      .s_fil_parity     (fil_parity),
      .s_fil_flip       (fil_flip),
      .s_fil_flip_copies(fil_flip_copies),
      .s_mrd_valid      (mrd_valid),
      .s_mrd_part       (mrd_part),
      .s_mrd_set        (mrd_set),
      .s_mrd_way        (mrd_way),
      .m_mrd_gnt        (mrd_gnt),
      .m_mrr_data       (mrr_data),
      .m_mrr_check      (mrr_check),
      .s_vic_valid      (1'b0),
      .s_vic_set        ('0),
      .s_vic_way        ('0),
      .s_psw_valid      (1'b0),
      .s_psw_set        ('0),
      .s_psw_way        ('0),
      .s_psw_state      ('0),
      .m_pf_useful      (pf_useful)
  );

  // REFERENCE ARRAYS
  // Written from the ports only. A half is {check, data}, a tag word is
  // {parity, tag}, and the copies differ only where a flip was injected.
  logic [`LVL_HALF_W-1:0] line_data[LINES][`LVL_HALVES];
  logic [`LVL_CHECK_W-1:0] line_check[LINES][`LVL_HALVES];
  logic [`LVL_SET_W-1:0] line_set[LINES];
  logic [`LVL_WAY_W-1:0] line_way[LINES];
  logic [`LVL_TAG_W-1:0] line_tag[LINES];
  logic [WORD_W-1:0] line_word[LINES][COPIES];
  logic [LINES-1:0] line_live = '0;
  int checked_loads = 0;

  function automatic int find_line(input int set, input int way);
    for (int i = 0; i < LINES; i++) begin
      if (line_live[i] && line_set[i] == set && line_way[i] == way) return i;
    end
    return -1;
  endfunction

  function automatic logic [`LVL_WAYS-1:0] bad_ways(input int set, input int copy);
    bad_ways = '0;
    for (int i = 0; i < LINES; i++) begin
      if (line_live[i] && line_set[i] == set && ^line_word[i][copy]) bad_ways[line_way[i]] = 1'b1;
    end
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("%s", what);
  endfunction

  // MACRO CELLS
  // Each half and each way is compared with the macro that the fault
  // injection paths name. A data word {way, set} sits in data macro way[2]
  // at row {way[1:0], set}, and in its check-bit macro at row {way, set}.
  event check_cells;
  int half_cells[`LVL_HALVES];
  int tag_cells[`LVL_WAYS][COPIES];

  for (genvar half = 0; half < `LVL_HALVES; half++) begin : g_peek_half
    int count = 0;
    assign half_cells[half] = count;

    always @(check_cells) begin
      for (int i = 0; i < LINES; i++) begin
        if (line_live[i]) begin
          automatic logic [8:0] addr = {line_way[i], line_set[i]};
          automatic
          logic [31:0]
          data = addr[8] ?
              u_dcache.u_data.g_half[half].u_ram.g_256x32.g_row_macros[1].g_col_macros[0].u_macro.mem[addr[7:0]] :
              u_dcache.u_data.g_half[half].u_ram.g_256x32.g_row_macros[0].g_col_macros[0].u_macro.mem[addr[7:0]];
          automatic logic [7:0] check = u_dcache.u_data.g_half[half].u_check.g_512x8.u_macro.mem[addr];
          count++;
          if (data !== line_data[i][half] || check !== {1'b0, line_check[i][half]}) begin
            fail($sformatf(
                 "half %0d word {%0d, %0d}: cells %h %h, expected %h %h",
                 half,
                 line_way[i],
                 line_set[i],
                 check,
                 data,
                 line_check[i][half],
                 line_data[i][half]
                 ));
          end
        end
      end
    end
  end

  for (genvar way = 0; way < `LVL_WAYS; way++) begin : g_peek_way
    for (genvar copy = 0; copy < 2; copy++) begin : g_load_copy
      int count = 0;
      assign tag_cells[way][copy] = count;

      always @(check_cells) begin
        for (int i = 0; i < LINES; i++) begin
          if (line_live[i] && line_way[i] == way) begin
            automatic
            logic [45:0]
            cells = {
              u_dcache.g_ld_tags[copy].u_tags.g_way[way].u_ram.g_64x46.u_high.mem[line_set[i]],
              u_dcache.g_ld_tags[copy].u_tags.g_way[way].u_ram.g_64x46.u_low.mem[line_set[i]]
            };
            count++;
            if (cells !== {1'b0, line_word[i][copy]}) begin
              fail($sformatf(
                   "copy %0d way %0d set %0d: cells %h, expected %h", copy, way, line_set[i], cells, line_word[i][copy]
                   ));
            end
          end
        end
      end
    end

    int count = 0;
    assign tag_cells[way][`LVL_COPY_THIRD] = count;

    always @(check_cells) begin
      for (int i = 0; i < LINES; i++) begin
        if (line_live[i] && line_way[i] == way) begin
          automatic
          logic [45:0]
          cells = {
            u_dcache.u_t3_tags.g_way[way].u_ram.g_64x46.u_high.mem[line_set[i]],
            u_dcache.u_t3_tags.g_way[way].u_ram.g_64x46.u_low.mem[line_set[i]]
          };
          count++;
          if (cells !== {1'b0, line_word[i][`LVL_COPY_THIRD]}) begin
            fail($sformatf(
                 "third copy way %0d set %0d: cells %h, expected %h",
                 way,
                 line_set[i],
                 cells,
                 line_word[i][`LVL_COPY_THIRD]
                 ));
          end
        end
      end
    end
  end

  // DRIVERS
  // Inputs change at the falling edge, and combinational outputs are
  // sampled just before the next rising edge.
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic idle();
    dcq_valid = '0;
    t3q_valid = '0;
    rtr_valid = 1'b0;
    fbw_valid = 1'b0;
    fil_valid = 1'b0;
    fil_tag_we = 1'b0;
    fil_repair = 1'b0;
    fil_flip_copies = '0;
    mrd_valid = 1'b0;
    drb_rd_halves = '0;
    drb_wr_halves = '0;
    drb_wr_use = '0;
  endtask

  // A fill: two beats two cycles apart, then the tag write. Some fills flip
  // one tag bit in chosen copies, as the injection register would.
  task automatic fill(input int i, input bit flip);
    for (int part = 0; part < 2; part++) begin
      next_cycle();
      idle();
      fbw_valid = 1'b1;
      fbw_part  = part[0];
      fbw_set   = line_set[i];
      fbw_way   = line_way[i];
      for (int h = 0; h < `LVL_BEAT_HALVES; h++) begin
        fbw_data[h*32+:32] = line_data[i][part*`LVL_BEAT_HALVES+h];
        fbw_check[h*`LVL_CHECK_W+:`LVL_CHECK_W] = line_check[i][part*`LVL_BEAT_HALVES+h];
      end
      next_cycle();
      fbw_valid = 1'b0;
    end
    next_cycle();
    fil_valid = 1'b1;
    fil_tag_we = 1'b1;
    fil_set = line_set[i];
    fil_way = line_way[i];
    fil_tag = line_tag[i];
    fil_state = `LVL_MESI_E;
    fil_parity = ^line_tag[i];
    fil_flip = '0;
    fil_flip_copies = '0;
    for (int c = 0; c < COPIES; c++) line_word[i][c] = {^line_tag[i], line_tag[i]};
    if (flip) begin
      fil_flip = WORD_W'(1) << $urandom_range(0, WORD_W - 1);
      fil_flip_copies = 3'($urandom_range(1, 7));
      for (int c = 0; c < COPIES; c++) begin
        if (fil_flip_copies[c]) line_word[i][c] ^= fil_flip;
      end
    end
    line_live[i] = 1'b1;
    next_cycle();
    idle();
  endtask

  // One load on pipe p of line i, bank b: LS1 hit, way and parity, LS2 data.
  task automatic load(input int p, input int i, input int b);
    logic [`LVL_WAYS-1:0] expect_bad;
    logic expect_hit;
    expect_bad = bad_ways(line_set[i], p);
    // A flip in the tag bits of this pipe's copy turns the hit into a miss.
    expect_hit = line_word[i][p][`LVL_TAG_W-1:0] == line_tag[i];
    next_cycle();
    idle();
    dcq_valid[p] = 1'b1;
    dcq_set[p*`LVL_SET_W+:`LVL_SET_W] = line_set[i];
    dcq_bank[p*`LVL_BANK_W+:`LVL_BANK_W] = b[`LVL_BANK_W-1:0];
    dcq_halves[p*2+:2] = 2'b11;
    dcq_word_va[p*`LVL_VADDR_IDX_W+:`LVL_VADDR_IDX_W] = {line_set[i], b[`LVL_BANK_W-1:0]};
    #1;
    if (!dcr_gnt[p]) fail($sformatf("load pipe %0d not granted", p));
    next_cycle();
    dcq_valid = '0;
    dcq_tag[p*`LVL_TAG_W+:`LVL_TAG_W] = line_tag[i];
    #1;
    if (dcr_hit[p] !== expect_hit || dcr_rpl[p] || (expect_hit && dcr_way[p*`LVL_WAY_W+:`LVL_WAY_W] != line_way[i])) begin
      fail($sformatf(
           "load pipe %0d line %0d: hit %b replay %b way %0d",
           p,
           i,
           dcr_hit[p],
           dcr_rpl[p],
           dcr_way[p*`LVL_WAY_W+:`LVL_WAY_W]
           ));
    end
    if (ldt_bad[p*`LVL_WAYS+:`LVL_WAYS] !== expect_bad) begin
      fail(
          $sformatf(
          "load pipe %0d set %0d: bad ways %b, expected %b", p, line_set[i], ldt_bad[p*`LVL_WAYS+:`LVL_WAYS], expect_bad
          ));
    end
    next_cycle();
    #1;
    if (expect_hit && (dcr_data[p*64+:64] !== {line_data[i][2*b+1], line_data[i][2*b]} ||
                       dcr_check[p*14+:14] !== {line_check[i][2*b+1], line_check[i][2*b]})) begin
      fail($sformatf(
           "load pipe %0d line %0d bank %0d: read %h %h, expected %h %h %h %h",
           p,
           i,
           b,
           dcr_check[p*14+:14],
           dcr_data[p*64+:64],
           line_check[i][2*b+1],
           line_check[i][2*b],
           line_data[i][2*b+1],
           line_data[i][2*b]
           ));
    end
    checked_loads++;
  endtask

  // A third-copy lookup on the drain's slot.
  task automatic third_lookup(input int i);
    next_cycle();
    idle();
    t3q_valid[1] = 1'b1;
    t3q_set[`LVL_SET_W+:`LVL_SET_W] = line_set[i];
    #1;
    if (t3_gnt != 3'b010) fail("drain lookup not granted");
    next_cycle();
    idle();
    #1;
    if (t3r_bad !== bad_ways(line_set[i], `LVL_COPY_THIRD)) begin
      fail($sformatf(
           "third copy set %0d: bad ways %b, expected %b", line_set[i], t3r_bad, bad_ways(line_set[i], `LVL_COPY_THIRD)
           ));
    end
    if (t3r_tags[line_way[i]*`LVL_TAG_W+:`LVL_TAG_W] !== line_word[i][`LVL_COPY_THIRD][`LVL_TAG_W-1:0]) begin
      fail($sformatf(
           "third copy set %0d way %0d: tag %h", line_set[i], line_way[i], t3r_tags[line_way[i]*`LVL_TAG_W+:`LVL_TAG_W]
           ));
    end
  endtask

  // A repair read, refused while a probe or a fill tag write holds the
  // third copy, then granted.
  task automatic repair_read(input int i, input int blocker);
    next_cycle();
    idle();
    rtr_valid = 1'b1;
    rtr_set   = line_set[i];
    rtr_way   = line_way[i];
    if (blocker == 1) begin
      t3q_valid[0] = 1'b1;
      t3q_set[0+:`LVL_SET_W] = line_set[i];
      #1;
      if (rtr_gnt || t3_gnt != 3'b001) fail("repair read not held behind a probe");
      next_cycle();
      t3q_valid = '0;
    end else if (blocker == 2) begin
      t3q_valid[1] = 1'b1;
      t3q_set[`LVL_SET_W+:`LVL_SET_W] = line_set[i];
      #1;
      if (!rtr_gnt || t3_gnt != 3'b000) fail("repair read not ahead of a drain lookup");
    end
    #1;
    if (!rtr_gnt) fail("repair read not granted");
    next_cycle();
    idle();
    #1;
    for (int c = 0; c < COPIES; c++) begin
      if (rtr_words[c*WORD_W+:WORD_W] !== line_word[i][c]) begin
        fail($sformatf(
             "repair read line %0d copy %0d: %h, expected %h", i, c, rtr_words[c*WORD_W+:WORD_W], line_word[i][c]));
      end
    end
    if (rtr_state !== `LVL_MESI_E) fail($sformatf("repair read state %0d", rtr_state));
  endtask

  // The repair write of line i, with a load of line i on pipe 0 and a load
  // of line other in the same set on pipe 1 issued in the write cycle. The
  // first replays, the second hits. A load of a line in the same way of
  // another set, issued in a second repair write of line i, replays on its
  // partial tag.
  task automatic repair_write(input int i, input int other, input int far);
    next_cycle();
    idle();
    fil_valid = 1'b1;
    fil_tag_we = 1'b1;
    fil_repair = 1'b1;
    fil_set = line_set[i];
    fil_way = line_way[i];
    fil_tag = line_tag[i];
    fil_state = `LVL_MESI_I;  // a repair writes no state
    fil_parity = ^line_tag[i];
    fil_flip_copies = '0;
    dcq_valid = 2'b11;
    dcq_set = {line_set[other], line_set[i]};
    dcq_bank = {3'd5, 3'd1};
    dcq_halves = 4'b1111;
    dcq_word_va = {line_set[other], 3'd5, line_set[i], 3'd1};
    #1;
    if (rtr_gnt || t3_gnt != 3'b000) fail("third copy read in a repair write");
    next_cycle();
    idle();
    dcq_tag = {line_tag[other], line_tag[i]};
    #1;
    if (!dcr_hit[0] || !dcr_rpl[0]) fail("load of the repaired line did not replay");
    if (!dcr_hit[1] || dcr_rpl[1] || dcr_way[`LVL_WAY_W+:`LVL_WAY_W] != line_way[other]) begin
      fail("load of another way of the repaired set did not hit");
    end
    if (ldt_bad[line_way[i]] || ldt_bad[`LVL_WAYS+line_way[i]]) fail("parity checked on the skipped way");
    for (int c = 0; c < COPIES; c++) line_word[i][c] = {^line_tag[i], line_tag[i]};

    next_cycle();
    fil_valid = 1'b1;
    fil_tag_we = 1'b1;
    fil_repair = 1'b1;
    dcq_valid = 2'b01;
    dcq_set[0+:`LVL_SET_W] = line_set[far];
    dcq_bank[0+:`LVL_BANK_W] = 3'd2;
    dcq_word_va[0+:`LVL_VADDR_IDX_W] = {line_set[far], 3'd2};
    next_cycle();
    idle();
    dcq_tag[0+:`LVL_TAG_W] = line_tag[far];
    #1;
    if (!dcr_hit[0] || !dcr_rpl[0]) fail("load of the repaired way in another set did not replay");
    if (u_dcache.u_state.state_reg[line_set[i]][line_way[i]*`LVL_MESI_W+:`LVL_MESI_W] !== `LVL_MESI_E) begin
      fail("repair write changed the line state");
    end
  endtask

  // A victim read of both beats of line i.
  task automatic victim_read(input int i);
    for (int part = 0; part < 2; part++) begin
      next_cycle();
      idle();
      mrd_valid = 1'b1;
      mrd_part  = part[0];
      mrd_set   = line_set[i];
      mrd_way   = line_way[i];
      #1;
      if (!mrd_gnt) fail("victim read not granted");
      next_cycle();
      idle();
      next_cycle();
      #1;
      for (int h = 0; h < `LVL_BEAT_HALVES; h++) begin
        if (mrr_data[h*32+:32] !== line_data[i][part*8+h] ||
            mrr_check[h*`LVL_CHECK_W+:`LVL_CHECK_W] !== line_check[i][part*8+h]) begin
          fail($sformatf(
               "victim read line %0d half %0d: %h %h",
               i,
               part * 8 + h,
               mrr_check[h*`LVL_CHECK_W+:`LVL_CHECK_W],
               mrr_data[h*32+:32]
               ));
        end
      end
    end
  endtask

  // A drain write of one bank of line i with new data and check bits, and a
  // drain read of the same bank.
  task automatic drain_write(input int i, input int b);
    next_cycle();
    idle();
    drb_wr_halves = '0;
    drb_wr_halves[2*b+:2] = 2'b11;
    #1;
    if (drg_gnt[2*b+:2] != 2'b11) fail("drain write not granted");
    next_cycle();
    idle();
    drb_wr_use[2*b+:2] = 2'b11;
    drb_bank_set[b*`LVL_SET_W+:`LVL_SET_W] = line_set[i];
    drb_bank_way[b*`LVL_WAY_W+:`LVL_WAY_W] = line_way[i];
    for (int s = 0; s < 2; s++) begin
      line_data[i][2*b+s] = $urandom;
      line_check[i][2*b+s] = 7'($urandom);
      drb_wdata[(2*b+s)*32+:32] = line_data[i][2*b+s];
      drb_check[(2*b+s)*`LVL_CHECK_W+:`LVL_CHECK_W] = line_check[i][2*b+s];
    end
    next_cycle();
    idle();
    drb_rd_halves[2*b+:2] = 2'b11;
    #1;
    if (drg_gnt[2*b+:2] != 2'b11) fail("drain read not granted");
    next_cycle();
    idle();
    drb_set = line_set[i];
    drb_way = line_way[i];
    next_cycle();
    #1;
    if (drr_data[2*b*32+:64] !== {line_data[i][2*b+1], line_data[i][2*b]} ||
        drr_check[2*b*`LVL_CHECK_W+:2*`LVL_CHECK_W] !== {line_check[i][2*b+1], line_check[i][2*b]}) begin
      fail($sformatf("drain read line %0d bank %0d differs", i, b));
    end
  endtask

  // RUN
  int flipped = -1;
  int same_set = -1;
  int far = -1;
  int seed;
  int checked_cells;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Lines: distinct {set, way}, a few sets with several ways.
    for (int i = 0; i < LINES; i++) begin
      do begin
        line_set[i]  = (i < 16) ? `LVL_SET_W'($urandom_range(0, 3)) : `LVL_SET_W'($urandom);
        line_way[i]  = `LVL_WAY_W'($urandom);
        line_live[i] = 1'b0;
      end while (find_line(
          line_set[i], line_way[i]
      ) >= 0);
      line_live[i] = 1'b1;
      line_tag[i]  = `LVL_TAG_W'({$urandom, $urandom});
      for (int h = 0; h < `LVL_HALVES; h++) begin
        line_data[i][h]  = $urandom;
        line_check[i][h] = 7'($urandom);
      end
    end
    line_live = '0;

    repeat (4) @(posedge clk);
    rst = 1'b0;

    for (int i = 0; i < LINES; i++) fill(i, (i % 5) == 2);
    next_cycle();
    ->check_cells;

    // Loads of every line on both pipes and every bank.
    for (int i = 0; i < LINES; i++) begin
      load(i % 2, i, $urandom_range(0, `LVL_BANKS - 1));
      load((i + 1) % 2, i, $urandom_range(0, `LVL_BANKS - 1));
      third_lookup(i);
    end
    for (int i = 0; i < LINES; i++) victim_read(i);
    for (int i = 0; i < LINES; i += 3) drain_write(i, $urandom_range(0, `LVL_BANKS - 1));

    // Repair of a flipped line that shares its set with another line, and a
    // line in the same way of another set.
    for (int i = 0; i < LINES && flipped < 0; i++) begin
      if (line_word[i][0] != line_word[i][1] || line_word[i][1] != line_word[i][2]) begin
        for (int j = 0; j < LINES; j++) begin
          if (j != i && line_set[j] == line_set[i] && same_set < 0 &&
              line_word[j][1][`LVL_TAG_W-1:0] == line_tag[j]) begin
            same_set = j;
          end
          if (line_set[j] != line_set[i] && line_way[j] == line_way[i] && far < 0) far = j;
        end
        if (same_set >= 0 && far >= 0) flipped = i;
        else begin
          same_set = -1;
          far = -1;
        end
      end
    end
    if (flipped < 0) begin
      fail("no flipped line with a neighbour in its set and a line in its way");
    end else begin
      repair_read(flipped, 0);
      repair_read(flipped, 1);
      repair_read(flipped, 2);
      repair_write(flipped, same_set, far);
      repair_read(flipped, 0);
      load(0, flipped, 0);
      load(1, flipped, 7);
      third_lookup(flipped);
    end

    next_cycle();
    idle();
    ->check_cells;
    next_cycle();
    checked_cells = 0;
    for (int h = 0; h < `LVL_HALVES; h++) checked_cells += half_cells[h];
    for (int w = 0; w < `LVL_WAYS; w++) begin
      for (int c = 0; c < COPIES; c++) checked_cells += tag_cells[w][c];
    end
    // Two checks of every line: after the fills and at the end.
    if (checked_cells != 2 * LINES * (`LVL_HALVES + COPIES)) fail($sformatf("%0d cells checked", checked_cells));
    $display("cells checked %0d, loads checked %0d, errors %0d", checked_cells, checked_loads, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
