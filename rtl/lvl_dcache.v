// L1 data cache: tag copies, data banks, line state and bank scheduling.
`include "lvl_defs.vh"

module lvl_dcache (
    input clk,
    input rst,

    // LOAD PIPES, LS0
    input  [                                1:0] s_dcq_valid,
    input  [                   2*`LVL_SET_W-1:0] s_dcq_set,
    input  [                  2*`LVL_BANK_W-1:0] s_dcq_bank,
    input  [                                3:0] s_dcq_halves,
    input  [             2*`LVL_VADDR_IDX_W-1:0] s_dcq_word_va,
    output [                                1:0] m_dcr_gnt,
    // LS1
    input  [                   2*`LVL_TAG_W-1:0] s_dcq_tag,
    output [                                1:0] m_dcr_hit,
    output [                                1:0] m_dcr_rpl,
    output [         2*`LVL_WAYS*`LVL_TAG_W-1:0] m_ldt_tags,
    output [        2*`LVL_WAYS*`LVL_MESI_W-1:0] m_ldt_state,
    output [                  2*`LVL_PLRU_W-1:0] m_ldt_plru,
    output [                    2*`LVL_WAYS-1:0] m_ldt_skip,
    output [                    2*`LVL_WAYS-1:0] m_ldt_bad,
    output [                   2*`LVL_WAY_W-1:0] m_dcr_way,
    output [                                1:0] m_dcr_dirty,
    // LS2
    output [                    2*`LVL_XLEN-1:0] m_dcr_data,
    output [2*`LVL_BANK_HALVES*`LVL_CHECK_W-1:0] m_dcr_check,

    // THIRD TAG COPY
    input  [                      2:0] s_t3q_valid,
    input  [         3*`LVL_SET_W-1:0] s_t3q_set,
    input                              s_t3m_pf,
    output [                      2:0] m_t3_gnt,
    output [ `LVL_WAYS*`LVL_TAG_W-1:0] m_t3r_tags,
    output [`LVL_WAYS*`LVL_MESI_W-1:0] m_t3r_state,
    output [          `LVL_PLRU_W-1:0] m_t3r_plru,
    output [            `LVL_WAYS-1:0] m_t3r_bad,

    // TAG REPAIR READ
    input                                        s_rtr_valid,
    input  [                     `LVL_SET_W-1:0] s_rtr_set,
    input  [                     `LVL_WAY_W-1:0] s_rtr_way,
    output                                       m_rtr_gnt,
    output [`LVL_TAG_COPIES*`LVL_TAG_WORD_W-1:0] m_rtr_words,
    output [                    `LVL_MESI_W-1:0] m_rtr_state,

    // DRAIN BANK ACCESS
    input  [             `LVL_HALVES-1:0] s_drb_rd_halves,
    input  [             `LVL_HALVES-1:0] s_drb_wr_halves,
    input                                 s_drb_urgent,
    output [             `LVL_HALVES-1:0] m_drg_gnt,
    input  [              `LVL_SET_W-1:0] s_drb_set,
    input  [              `LVL_WAY_W-1:0] s_drb_way,
    input  [          `LVL_HALVES*32-1:0] s_drb_wdata,
    input  [`LVL_HALVES*`LVL_CHECK_W-1:0] s_drb_check,
    input  [             `LVL_HALVES-1:0] s_drb_wr_use,
    input  [   `LVL_BANKS*`LVL_SET_W-1:0] s_drb_bank_set,
    input  [   `LVL_BANKS*`LVL_WAY_W-1:0] s_drb_bank_way,
    output [          `LVL_HALVES*32-1:0] m_drr_data,
    output [`LVL_HALVES*`LVL_CHECK_W-1:0] m_drr_check,
    input                                 s_dsw_valid,
    input  [              `LVL_SET_W-1:0] s_dsw_set,
    input  [              `LVL_WAY_W-1:0] s_dsw_way,

    // FILL
    input                                     s_fbw_valid,
    input                                     s_fbw_part,
    input [                   `LVL_SET_W-1:0] s_fbw_set,
    input [                   `LVL_WAY_W-1:0] s_fbw_way,
    input [                  `LVL_BEAT_W-1:0] s_fbw_data,
    input [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] s_fbw_check,
    input                                     s_fil_valid,
    input                                     s_fil_tag_we,
    input [                   `LVL_SET_W-1:0] s_fil_set,
    input [                   `LVL_WAY_W-1:0] s_fil_way,
    input [                   `LVL_TAG_W-1:0] s_fil_tag,
    input [                  `LVL_MESI_W-1:0] s_fil_state,
    input                                     s_fil_pf,
    input                                     s_fil_repair,
    input                                     s_fil_parity,
    input [              `LVL_TAG_WORD_W-1:0] s_fil_flip,
    input [              `LVL_TAG_COPIES-1:0] s_fil_flip_copies,

    // VICTIM AND PROBE READS
    input                                      s_mrd_valid,
    input                                      s_mrd_part,
    input  [                   `LVL_SET_W-1:0] s_mrd_set,
    input  [                   `LVL_WAY_W-1:0] s_mrd_way,
    output                                     m_mrd_gnt,
    output [                  `LVL_BEAT_W-1:0] m_mrr_data,
    output [`LVL_BEAT_HALVES*`LVL_CHECK_W-1:0] m_mrr_check,

    // MISS-SIDE STATE WRITES
    input                   s_vic_valid,
    input [ `LVL_SET_W-1:0] s_vic_set,
    input [ `LVL_WAY_W-1:0] s_vic_way,
    input                   s_psw_valid,
    input [ `LVL_SET_W-1:0] s_psw_set,
    input [ `LVL_WAY_W-1:0] s_psw_way,
    input [`LVL_MESI_W-1:0] s_psw_state,

    // PREFETCHED LINES FOUND BY LOADS
    output [1:0] m_pf_useful
);

  localparam SET_TAGS_W = `LVL_WAYS * `LVL_TAG_W;
  localparam SET_WORDS_W = `LVL_WAYS * `LVL_TAG_WORD_W;
  localparam SET_STATE_W = `LVL_WAYS * `LVL_MESI_W;
  localparam PART_HALVES = `LVL_HALVES / 2;

  wire                   tag_busy = s_fil_valid && s_fil_tag_we;
  wire                   fill_state_we = s_fil_valid && !s_fil_repair;

  // BANK ARBITRATION (cycle R)
  wire [`LVL_HALVES-1:0] own_fill;
  wire [`LVL_HALVES-1:0] own_mrd;
  wire [`LVL_HALVES-1:0] own_drain_rd;
  wire [`LVL_HALVES-1:0] own_drain_wr;
  wire [`LVL_HALVES-1:0] own_ld0;
  wire [`LVL_HALVES-1:0] own_ld1;
  wire [`LVL_HALVES-1:0] shared_ld1;
  wire [            1:0] ld_gnt;
  wire [            1:0] ld_bank_ok;

  lvl_bank_arb u_bank_arb (
      .fbw_valid    (s_fbw_valid),
      .fbw_part     (s_fbw_part),
      .mrd_valid    (s_mrd_valid),
      .mrd_part     (s_mrd_part),
      .mrd_gnt      (m_mrd_gnt),
      .drb_rd_halves(s_drb_rd_halves),
      .drb_wr_halves(s_drb_wr_halves),
      .drb_urgent   (s_drb_urgent),
      .drb_gnt      (m_drg_gnt),
      .ld_valid     (s_dcq_valid),
      .ld_bank      (s_dcq_bank),
      .ld_halves    (s_dcq_halves),
      .ld_word_va   (s_dcq_word_va),
      .ld_gnt       (ld_gnt),
      .ld_bank_ok   (ld_bank_ok),
      .own_fill     (own_fill),
      .own_mrd      (own_mrd),
      .own_drain_rd (own_drain_rd),
      .own_drain_wr (own_drain_wr),
      .own_ld0      (own_ld0),
      .own_ld1      (own_ld1),
      .shared_ld1   (shared_ld1)
  );

  assign m_dcr_gnt = ld_gnt;

  // STAGE REGISTERS (R to R+1)
  reg [            1:0] ls1_valid_reg;
  reg [            1:0] ls1_bank_ok_reg;
  reg [ `LVL_SET_W-1:0] ls1_set_reg      [0:1];
  reg [`LVL_BANK_W-1:0] ls1_bank_reg     [0:1];
  reg [`LVL_BANK_W-1:0] ls2_bank_reg     [0:1];
  reg [`LVL_HALVES-1:0] own_fill_reg;
  reg [`LVL_HALVES-1:0] own_mrd_reg;
  reg [`LVL_HALVES-1:0] own_drain_rd_reg;
  reg [`LVL_HALVES-1:0] own_drain_wr_reg;
  reg [`LVL_HALVES-1:0] own_ld0_reg;
  reg [`LVL_HALVES-1:0] own_ld1_reg;
  reg [`LVL_HALVES-1:0] shared_ld1_reg;
  reg [ `LVL_SET_W-1:0] mrd_set_reg;
  reg [ `LVL_WAY_W-1:0] mrd_way_reg;
  reg                   mrd_part_reg;
  reg                   mrr_part_reg;

  always @(posedge clk) begin
    if (rst) begin
      ls1_valid_reg    <= 2'b00;
      ls1_bank_ok_reg  <= 2'b00;
      own_fill_reg     <= {`LVL_HALVES{1'b0}};
      own_mrd_reg      <= {`LVL_HALVES{1'b0}};
      own_drain_rd_reg <= {`LVL_HALVES{1'b0}};
      own_drain_wr_reg <= {`LVL_HALVES{1'b0}};
      own_ld0_reg      <= {`LVL_HALVES{1'b0}};
      own_ld1_reg      <= {`LVL_HALVES{1'b0}};
      shared_ld1_reg   <= {`LVL_HALVES{1'b0}};
    end else begin
      ls1_valid_reg    <= ld_gnt;
      ls1_bank_ok_reg  <= ld_bank_ok;
      own_fill_reg     <= own_fill;
      own_mrd_reg      <= own_mrd;
      own_drain_rd_reg <= own_drain_rd;
      own_drain_wr_reg <= own_drain_wr;
      own_ld0_reg      <= own_ld0;
      own_ld1_reg      <= own_ld1;
      shared_ld1_reg   <= shared_ld1;
    end
  end

  always @(posedge clk) begin
    ls1_set_reg[0]  <= s_dcq_set[0+:`LVL_SET_W];
    ls1_set_reg[1]  <= s_dcq_set[`LVL_SET_W+:`LVL_SET_W];
    ls1_bank_reg[0] <= s_dcq_bank[0+:`LVL_BANK_W];
    ls1_bank_reg[1] <= s_dcq_bank[`LVL_BANK_W+:`LVL_BANK_W];
    ls2_bank_reg[0] <= ls1_bank_reg[0];
    ls2_bank_reg[1] <= ls1_bank_reg[1];
    if (m_mrd_gnt) begin
      mrd_set_reg  <= s_mrd_set;
      mrd_way_reg  <= s_mrd_way;
      mrd_part_reg <= s_mrd_part;
    end
    mrr_part_reg <= mrd_part_reg;
  end

  // LAST TAG WRITE
  // A load granted in a tag write cycle reads every way but the written one.
  reg                  wr_last_reg;
  reg                  wr_repair_reg;
  reg [`LVL_SET_W-1:0] wr_set_reg;
  reg [`LVL_WAY_W-1:0] wr_way_reg;
  reg [`LVL_TAG_W-1:0] wr_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_last_reg <= 1'b0;
    end else begin
      wr_last_reg <= tag_busy;
    end
  end

  always @(posedge clk) begin
    if (tag_busy) begin
      wr_repair_reg <= s_fil_repair;
      wr_set_reg <= s_fil_set;
      wr_way_reg <= s_fil_way;
      wr_tag_reg <= s_fil_tag;
    end
  end

  // PARTIAL TAGS
  // A few bits of every tag are kept in flops, so that a load whose read
  // skipped the written way can still rule that way out in most cases.
  localparam PTAG_W = 4;

  function [PTAG_W-1:0] tag_hash;
    input [`LVL_TAG_W-1:0] tag;
    integer b;
    begin
      tag_hash = {PTAG_W{1'b0}};
      for (b = 0; b < `LVL_TAG_W; b = b + 1) begin
        tag_hash[b%PTAG_W] = tag_hash[b%PTAG_W] ^ tag[b];
      end
    end
  endfunction

  reg [`LVL_WAYS*PTAG_W-1:0] ptag_reg[0:`LVL_SETS-1];

  always @(posedge clk) begin
    if (tag_busy) begin
      ptag_reg[s_fil_set][s_fil_way*PTAG_W+:PTAG_W] <= tag_hash(s_fil_tag);
    end
  end

  // SKIPPED WAY, read in LS0
  // The partial tag and the valid state of the way that the tag write skips
  // are read with the load's set in the write cycle, so that LS1 starts
  // from flops rather than from a decode of its set register.
  wire [1:0] skip_valid;
  reg [1:0] skip_valid_reg;
  reg [PTAG_W-1:0] skip_ptag_reg[0:1];

  always @(posedge clk) begin
    if (tag_busy) begin
      skip_valid_reg   <= skip_valid;
      skip_ptag_reg[0] <= ptag_reg[s_dcq_set[0+:`LVL_SET_W]][s_fil_way*PTAG_W+:PTAG_W];
      skip_ptag_reg[1] <= ptag_reg[s_dcq_set[`LVL_SET_W+:`LVL_SET_W]][s_fil_way*PTAG_W+:PTAG_W];
    end
  end

  // TAG WORDS WRITTEN
  // The injected flip goes only into the copies it names.
  wire [`LVL_TAG_WORD_W-1:0] fil_word = {s_fil_parity, s_fil_tag};
  wire [`LVL_TAG_WORD_W-1:0] copy_word[0:`LVL_TAG_COPIES-1];

  genvar copy;
  generate
    for (copy = 0; copy < `LVL_TAG_COPIES; copy = copy + 1) begin : g_copy_word
      assign copy_word[copy] = s_fil_flip_copies[copy] ? (fil_word ^ s_fil_flip) : fil_word;
    end
  endgenerate

  // LOAD TAG COPIES
  // A repair read comes only in a cycle with no load issue, so its set can
  // take the load copies' address without a grant.
  wire [SET_WORDS_W-1:0] ld_words[0:1];
  wire [ SET_TAGS_W-1:0] ld_tags [0:1];

  genvar pipe, tag_way;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_ld_tags
      lvl_dcache_tags u_tags (
          .clk     (clk),
          .rd_en   (s_dcq_valid[pipe] || s_rtr_valid),
          .rd_set  (s_rtr_valid ? s_rtr_set : s_dcq_set[pipe*`LVL_SET_W+:`LVL_SET_W]),
          .wr_en   (tag_busy),
          .wr_set  (s_fil_set),
          .wr_way  (s_fil_way),
          .wr_word (copy_word[pipe]),
          .rd_words(ld_words[pipe])
      );

      for (tag_way = 0; tag_way < `LVL_WAYS; tag_way = tag_way + 1) begin : g_strip
        assign ld_tags[pipe][tag_way*`LVL_TAG_W+:`LVL_TAG_W] =
            ld_words[pipe][tag_way*`LVL_TAG_WORD_W+:`LVL_TAG_W];
      end
    end
  endgenerate

  // THIRD TAG COPY PORT
  // The probe pipeline goes first and a tag repair next. The drain and the
  // miss pipe take turns so that neither starves the other. A prefetch
  // lookup of the miss pipe always yields to the drain.
  reg t3_turn_reg;
  reg t3r_read_reg;
  reg [`LVL_SET_W-1:0] t3r_set_reg;
  reg [`LVL_WAY_W-1:0] rtr_way_reg;
  wire [SET_WORDS_W-1:0] t3_words;
  wire [SET_TAGS_W-1:0] t3_tags;

  wire t3_drain_first = !s_t3q_valid[2] || s_t3m_pf || !t3_turn_reg;
  wire t3_probe = s_t3q_valid[0] && !tag_busy;
  wire rtr_read = s_rtr_valid && !tag_busy && !s_t3q_valid[0];
  wire t3_drain = s_t3q_valid[1] && !tag_busy && !s_t3q_valid[0] && !s_rtr_valid && t3_drain_first;
  wire t3_miss = s_t3q_valid[2] && !tag_busy && !s_t3q_valid[0] && !s_rtr_valid &&
                 (!s_t3q_valid[1] || !t3_drain_first);
  wire t3_read = (|m_t3_gnt) || rtr_read;
  wire [`LVL_SET_W-1:0] t3_set = t3_probe ? s_t3q_set[0+:`LVL_SET_W] :
                                 s_rtr_valid ? s_rtr_set :
                                 t3_drain ? s_t3q_set[`LVL_SET_W+:`LVL_SET_W] :
                                            s_t3q_set[2*`LVL_SET_W+:`LVL_SET_W];

  assign m_t3_gnt = {t3_miss, t3_drain, t3_probe};
  assign m_rtr_gnt = rtr_read;

  always @(posedge clk) begin
    if (rst) begin
      t3_turn_reg  <= 1'b0;
      t3r_read_reg <= 1'b0;
    end else begin
      t3_turn_reg  <= t3_drain || (t3_turn_reg && !t3_miss);
      t3r_read_reg <= t3_read;
    end
  end

  wire [`LVL_SET_W-1:0] t3_set_next = t3_read ? t3_set : t3r_set_reg;

  always @(posedge clk) begin
    t3r_set_reg <= t3_set_next;
    if (rtr_read) begin
      rtr_way_reg <= s_rtr_way;
    end
  end

  lvl_dcache_tags u_t3_tags (
      .clk     (clk),
      .rd_en   (t3_read),
      .rd_set  (t3_set),
      .wr_en   (tag_busy),
      .wr_set  (s_fil_set),
      .wr_way  (s_fil_way),
      .wr_word (copy_word[`LVL_COPY_THIRD]),
      .rd_words(t3_words)
  );

  generate
    for (tag_way = 0; tag_way < `LVL_WAYS; tag_way = tag_way + 1) begin : g_t3_strip
      assign t3_tags[tag_way*`LVL_TAG_W+:`LVL_TAG_W] = t3_words[tag_way*`LVL_TAG_WORD_W+:`LVL_TAG_W];
    end
  endgenerate

  // LINE STATE AND PLRU
  wire [3*SET_STATE_W-1:0] rd_state;
  wire [3*`LVL_PLRU_W-1:0] rd_plru;
  wire [1:0] ld_hit;
  wire [1:0] ld_unknown;
  wire [`LVL_WAY_W-1:0] ld_way[0:1];

  lvl_dcache_state u_state (
      .clk        (clk),
      .rst        (rst),
      .rd_set_next({t3_set_next, s_dcq_set}),
      .rd_state   (rd_state),
      .rd_plru    (rd_plru),
      .fil_valid  (fill_state_we),
      .fil_set    (s_fil_set),
      .fil_way    (s_fil_way),
      .fil_state  (s_fil_state),
      .fil_pf     (s_fil_pf),
      .vic_valid  (s_vic_valid),
      .vic_set    (s_vic_set),
      .vic_way    (s_vic_way),
      .psw_valid  (s_psw_valid),
      .psw_set    (s_psw_set),
      .psw_way    (s_psw_way),
      .psw_state  (s_psw_state),
      .dsw_valid  (s_dsw_valid),
      .dsw_set    (s_dsw_set),
      .dsw_way    (s_dsw_way),
      .hit_valid  (ld_hit & ls1_valid_reg),
      .hit_set    ({ls1_set_reg[1], ls1_set_reg[0]}),
      .hit_way    ({ld_way[1], ld_way[0]}),
      .pf_useful  (m_pf_useful),
      .skip_set   (s_dcq_set),
      .skip_way   (s_fil_way),
      .skip_valid (skip_valid)
  );

  assign m_t3r_tags  = t3_tags;
  assign m_t3r_state = rd_state[2*SET_STATE_W+:SET_STATE_W];
  assign m_t3r_plru  = rd_plru[2*`LVL_PLRU_W+:`LVL_PLRU_W];

  // LS1 TAG COMPARE
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_compare
      wire [SET_STATE_W-1:0] state = rd_state[pipe*SET_STATE_W+:SET_STATE_W];
      wire [`LVL_TAG_W-1:0] tag = s_dcq_tag[pipe*`LVL_TAG_W+:`LVL_TAG_W];
      reg [`LVL_WAYS-1:0] match;
      reg [`LVL_WAY_W-1:0] way;
      integer w;

      // The install written in this cycle is compared as well, because
      // this load read the tags a cycle before the write.
      wire install = tag_busy && (s_fil_state != `LVL_MESI_I) &&
                     !s_fil_repair && (s_fil_set == ls1_set_reg[pipe]) && (s_fil_tag == tag);

      // The way written while this load read its tags holds the written tag
      // in the same set. In another set that way was not read, so a load that
      // finds the line in no other way replays while the way is valid and its
      // partial tag matches. A repair of a way in the load's own set is not
      // compared, and the load replays unless another way holds its line.
      wire ptag_differs = (skip_ptag_reg[pipe] != tag_hash(tag));
      wire skipped = wr_last_reg && (wr_set_reg != ls1_set_reg[pipe]);
      wire skipped_same = wr_last_reg && (wr_set_reg == ls1_set_reg[pipe]);
      wire repaired_same = skipped_same && wr_repair_reg;
      wire unknown = skipped ? (skip_valid_reg[pipe] && !ptag_differs) : repaired_same;
      reg [SET_TAGS_W-1:0] read_tags;
      reg [`LVL_WAYS-1:0] eligible;
      reg [`LVL_WAYS-1:0] equal;

      // The tag arrives late, so the compare is kept flat and every other
      // term of a way comes from flops.
      always @* begin
        way = {`LVL_WAY_W{1'b0}};
        read_tags = ld_tags[pipe];
        for (w = 0; w < `LVL_WAYS; w = w + 1) begin
          if (skipped_same && (wr_way_reg == w[`LVL_WAY_W-1:0])) begin
            read_tags[w*`LVL_TAG_W+:`LVL_TAG_W] = wr_tag_reg;
          end
          eligible[w] = (state[w*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I) &&
                        !((skipped || repaired_same) && (wr_way_reg == w[`LVL_WAY_W-1:0]));
          equal[w] = (read_tags[w*`LVL_TAG_W+:`LVL_TAG_W] == tag);
          match[w] = (install && (s_fil_way == w[`LVL_WAY_W-1:0])) || (eligible[w] && equal[w]);
          if (match[w]) begin
            way = w[`LVL_WAY_W-1:0];
          end
        end
      end

      // An install in the skipped way is a match, so the skip needs no
      // install term.
      wire any_match = install || (|(eligible & equal));

      assign ld_hit[pipe] = any_match;
      assign ld_unknown[pipe] = unknown && !any_match;
      assign ld_way[pipe] = way;
      assign m_dcr_way[pipe*`LVL_WAY_W+:`LVL_WAY_W] = way;
      assign m_dcr_dirty[pipe] = state[way*`LVL_MESI_W+:`LVL_MESI_W] == `LVL_MESI_M;
      assign m_dcr_hit[pipe] = ls1_valid_reg[pipe] && (any_match || unknown);
      assign m_ldt_tags[pipe*SET_TAGS_W+:SET_TAGS_W] = read_tags;
      assign m_ldt_skip[pipe*`LVL_WAYS+:`LVL_WAYS] = skipped ? ({{(`LVL_WAYS-1){1'b0}}, 1'b1} << wr_way_reg) :
                                                               {`LVL_WAYS{1'b0}};
      assign m_ldt_state[pipe*SET_STATE_W+:SET_STATE_W] = state;
      assign m_ldt_plru[pipe*`LVL_PLRU_W+:`LVL_PLRU_W] = rd_plru[pipe*`LVL_PLRU_W+:`LVL_PLRU_W];

      // LS1 TAG PARITY
      // The parity trees read the same macro outputs as the compare and end
      // beside it. The way skipped by a tag write was not read.
      for (tag_way = 0; tag_way < `LVL_WAYS; tag_way = tag_way + 1) begin : g_parity
        wire way_valid = state[tag_way*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I;
        wire way_skipped = wr_last_reg && (wr_way_reg == tag_way);

        assign m_ldt_bad[pipe*`LVL_WAYS+tag_way] = ls1_valid_reg[pipe] && way_valid && !way_skipped &&
            (^ld_words[pipe][tag_way*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W]);
      end
    end
  endgenerate

  // THIRD COPY PARITY
  wire [SET_STATE_W-1:0] t3_state = rd_state[2*SET_STATE_W+:SET_STATE_W];

  generate
    for (tag_way = 0; tag_way < `LVL_WAYS; tag_way = tag_way + 1) begin : g_t3_parity
      assign m_t3r_bad[tag_way] = t3r_read_reg &&
          (t3_state[tag_way*`LVL_MESI_W+:`LVL_MESI_W] != `LVL_MESI_I) &&
          (^t3_words[tag_way*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W]);
    end
  endgenerate

  // TAG REPAIR WORDS (cycle X+1)
  assign m_rtr_words = {
    t3_words[rtr_way_reg*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W],
    ld_words[1][rtr_way_reg*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W],
    ld_words[0][rtr_way_reg*`LVL_TAG_WORD_W+:`LVL_TAG_WORD_W]
  };
  assign m_rtr_state = t3_state[rtr_way_reg*`LVL_MESI_W+:`LVL_MESI_W];

  // A hit replays when its bank was not granted, when pipe 1 read a shared
  // half with pipe 0's way and hit in another way, or when a skipped way may
  // hold the line.
  assign m_dcr_rpl[0] = m_dcr_hit[0] && (!ls1_bank_ok_reg[0] || ld_unknown[0]);
  assign m_dcr_rpl[1] = m_dcr_hit[1] && (!ls1_bank_ok_reg[1] || ld_unknown[1] ||
                        ((|shared_ld1_reg) && ld_hit[0] && (ld_way[0] != ld_way[1])));

  // DATA ACCESS (cycle R+1)
  wire [`LVL_WAY_W-1:0] shared_way = ld_hit[0] ? ld_way[0] : ld_way[1];
  wire [`LVL_HALVES-1:0] drain_wr = own_drain_wr_reg & s_drb_wr_use;
  reg [`LVL_HALVES-1:0] bank_en;
  reg [`LVL_HALVES-1:0] bank_we;
  reg [`LVL_HALVES*`LVL_BANK_ADDR_W-1:0] bank_addr;
  reg [`LVL_HALVES*32-1:0] bank_wdata;
  reg [`LVL_HALVES*`LVL_CHECK_W-1:0] bank_wcheck;
  wire [`LVL_HALVES*32-1:0] bank_rdata;
  wire [`LVL_HALVES*`LVL_CHECK_W-1:0] bank_rcheck;
  integer half;

  always @* begin
    for (half = 0; half < `LVL_HALVES; half = half + 1) begin
      bank_en[half] = own_fill_reg[half] || own_mrd_reg[half] || own_drain_rd_reg[half] ||
                      drain_wr[half] || own_ld0_reg[half] || own_ld1_reg[half];
      bank_we[half] = own_fill_reg[half] || drain_wr[half];
      bank_wdata[half*32+:32] = own_fill_reg[half] ? s_fbw_data[(half%PART_HALVES)*32+:32] :
                                                     s_drb_wdata[half*32+:32];
      bank_wcheck[half*`LVL_CHECK_W+:`LVL_CHECK_W] =
          own_fill_reg[half] ? s_fbw_check[(half%PART_HALVES)*`LVL_CHECK_W+:`LVL_CHECK_W] :
                               s_drb_check[half*`LVL_CHECK_W+:`LVL_CHECK_W];
      if (own_fill_reg[half]) begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {s_fbw_way, s_fbw_set};
      end else if (own_mrd_reg[half]) begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {mrd_way_reg, mrd_set_reg};
      end else if (drain_wr[half]) begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {
          s_drb_bank_way[(half/2)*`LVL_WAY_W+:`LVL_WAY_W],
          s_drb_bank_set[(half/2)*`LVL_SET_W+:`LVL_SET_W]
        };
      end else if (own_drain_rd_reg[half] || own_drain_wr_reg[half]) begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {s_drb_way, s_drb_set};
      end else if (own_ld0_reg[half]) begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {shared_way, ls1_set_reg[0]};
      end else begin
        bank_addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] = {ld_way[1], ls1_set_reg[1]};
      end
    end
  end

  lvl_dcache_data u_data (
      .clk  (clk),
      .en   (bank_en),
      .we   (bank_we),
      .addr (bank_addr),
      .wdata (bank_wdata),
      .wcheck(bank_wcheck),
      .rdata (bank_rdata),
      .rcheck(bank_rcheck)
  );

  // READ DATA (cycle R+2)
  assign m_dcr_data = {bank_rdata[ls2_bank_reg[1]*64+:64], bank_rdata[ls2_bank_reg[0]*64+:64]};
  assign m_drr_data = bank_rdata;
  assign m_mrr_data = mrr_part_reg ? bank_rdata[PART_HALVES*32+:PART_HALVES*32] :
                                     bank_rdata[0+:PART_HALVES*32];

  // READ CHECK BITS (cycle R+2)
  localparam BANK_CHECK_W = `LVL_BANK_HALVES * `LVL_CHECK_W;
  localparam PART_CHECK_W = PART_HALVES * `LVL_CHECK_W;

  assign m_dcr_check = {
    bank_rcheck[ls2_bank_reg[1]*BANK_CHECK_W+:BANK_CHECK_W],
    bank_rcheck[ls2_bank_reg[0]*BANK_CHECK_W+:BANK_CHECK_W]
  };
  assign m_drr_check = bank_rcheck;
  assign m_mrr_check = mrr_part_reg ? bank_rcheck[PART_CHECK_W+:PART_CHECK_W] : bank_rcheck[0+:PART_CHECK_W];

endmodule
