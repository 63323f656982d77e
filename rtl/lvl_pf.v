// Per-thread stride and next-line prefetcher: training, stride table and targets.
`include "lvl_defs.vh"

module lvl_pf #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // training records of both load pipes
    input wire [                              1:0] s_pft_valid,
    input wire [                 2*`LVL_TID_W-1:0] s_pft_tid,
    input wire [                 2*`LVL_PCH_W-1:0] s_pft_pch,
    input wire [                  2*`LVL_XLEN-1:0] s_pft_va,
    input wire [2*(`LVL_PA_W-`LVL_PAGE_OFF_W)-1:0] s_pft_page,
    input wire [                2*`LVL_PGSZ_W-1:0] s_pft_pgsz,
    input wire [                              1:0] s_pft_alloc,

    // thread control
    input wire [               THREADS-1:0] s_active,
    input wire [THREADS*`LVL_PF_CTRL_W-1:0] s_csr_pf_ctrl,
    input wire [               THREADS-1:0] s_csr_pf_clear,

    // MMIO regions
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_base,
    input wire [2*`LVL_PA_W-1:0] s_csr_mmio_mask,
    input wire [            1:0] s_csr_mmio_en,
    input wire                   s_csr_mmio_write,

    // requests to the miss pipe
    output wire                   m_pfq_valid,
    output wire [`LVL_LINE_W-1:0] m_pfq_line,
    input  wire                   s_pfq_ready,
    output wire                   m_pfq_cancel
);

  localparam XLEN = `LVL_XLEN;
  localparam TID_W = `LVL_TID_W;
  localparam PAGE_W = `LVL_PA_W - `LVL_PAGE_OFF_W;
  localparam PGSZ_W = `LVL_PGSZ_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam LINE_OFF_W = `LVL_LINE_OFF_W;
  localparam VLINE_W = XLEN - LINE_OFF_W;  // VA[63:6]
  localparam IDX_W = `LVL_PF_IDX_W;
  localparam TAG_W = `LVL_PF_TAG_W;
  localparam ENT_W = TID_W + IDX_W;
  localparam ENTRIES = THREADS * `LVL_PF_TABLE;
  localparam STRIDE_W = `LVL_PF_STRIDE_W;
  localparam MULT_W = STRIDE_W + 2;  // four times the stride
  localparam PAGE_NUM_W = XLEN - `LVL_PAGE_OFF_W;
  // line number bits inside a 4 KiB, 2 MiB and 1 GiB page
  localparam SMALL_W = 6;
  localparam MID_W = 15;
  localparam LOW_W = 24;
  localparam SHORT_W = 12;  // line bits of the target's short add
  localparam MIDDLE_W = LOW_W - SHORT_W;
  localparam HIGH_W = VLINE_W - LOW_W;
  localparam SENT_W = VLINE_W + 2;  // last request with its carry unresolved
  localparam CONF_W = 2;
  localparam CTRL_W = `LVL_PF_CTRL_W;
  localparam DIST_W = `LVL_PF_DIST_W;
  // Line distance of a target: at most 15 strides of 4,095 bytes plus the line offset.
  localparam DELTA_W = 12;
  localparam PROD_W = STRIDE_W + DIST_W + 1;
  localparam [CONF_W-1:0] CONF_MAX = 2'd3;

  integer e;
  integer p;
  integer t;

  // ---------------------------------------------------------------------------
  // THREAD CONTROL
  // ---------------------------------------------------------------------------
  reg [THREADS-1:0] active_reg;
  reg [THREADS-1:0] stride_on;
  reg [THREADS-1:0] next_on;
  reg [THREADS-1:0] clear;

  always @(posedge clk) begin
    if (rst) active_reg <= {THREADS{1'b0}};
    else active_reg <= s_active;
  end

  always @(*) begin
    for (t = 0; t < THREADS; t = t + 1) begin
      stride_on[t] = s_csr_pf_ctrl[t*CTRL_W+`LVL_PF_STRIDE_BIT];
      next_on[t] = s_csr_pf_ctrl[t*CTRL_W+`LVL_PF_NEXT_BIT];
      clear[t] = s_csr_pf_clear[t] | (active_reg[t] & ~s_active[t]);
    end
  end

  // clear of a record's thread
  function thread_clear;
    input [TID_W-1:0] tid;
    input [THREADS-1:0] clears;
    integer thread;
    begin
      thread_clear = 1'b0;
      for (thread = 0; thread < THREADS; thread = thread + 1)
      if (tid == thread[TID_W-1:0]) thread_clear = clears[thread];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // STRIDE TABLE
  // ---------------------------------------------------------------------------
  // Entry {thread, PC hash [2:0]}. The last requested line is a virtual line
  // number, so that requests dropped later still count as sent.
  reg [         ENTRIES-1:0] tab_valid_reg;
  reg [   ENTRIES*TAG_W-1:0] tab_tag_reg;
  reg [    ENTRIES*XLEN-1:0] tab_last_reg;
  reg [ENTRIES*STRIDE_W-1:0] tab_stride_reg;
  reg [  ENTRIES*CONF_W-1:0] tab_conf_reg;
  reg [         ENTRIES-1:0] tab_sent_valid_reg;
  reg [  ENTRIES*SENT_W-1:0] tab_sent_line_reg;

  // ---------------------------------------------------------------------------
  // STAGE 1: RECORD
  // ---------------------------------------------------------------------------
  // A record trains only while its thread has an enable on. Pipe 1's record
  // is dropped whole when pipe 0's addresses the same entry of the same thread.
  reg [                 1:0] rec_take;
  reg [                 1:0] rec_valid_reg;
  reg [         2*TID_W-1:0] rec_tid_reg;
  reg [         2*IDX_W-1:0] rec_idx_reg;
  reg [         2*TAG_W-1:0] rec_tag_reg;
  reg [          2*XLEN-1:0] rec_va_reg;
  reg [        2*PAGE_W-1:0] rec_page_reg;
  reg [        2*PGSZ_W-1:0] rec_pgsz_reg;
  reg [                 1:0] rec_alloc_reg;
  reg [       2*ENTRIES-1:0] rec_sel_reg;  // entry of each pipe, one-hot
  reg [       2*ENTRIES-1:0] rec_sel;
  reg [             2*2-1:0] rec_fwd_reg;  // the pipe of the stage ahead with the same entry
  reg [             2*2-1:0] rec_fwd;

  always @(*) begin
    for (p = 0; p < 2; p = p + 1) begin
      rec_take[p] = 1'b0;
      for (t = 0; t < THREADS; t = t + 1)
      if (s_pft_tid[p*TID_W+:TID_W] == t[TID_W-1:0])
        rec_take[p] = s_pft_valid[p] & (stride_on[t] | next_on[t]) & ~clear[t];
    end
    if (rec_take[0] && s_pft_tid[0+:TID_W] == s_pft_tid[TID_W+:TID_W] &&
        s_pft_pch[0+:IDX_W] == s_pft_pch[`LVL_PCH_W+:IDX_W])
      rec_take[1] = 1'b0;

    // The entry is decoded here, and compared with the entries of the
    // records ahead, which write the table while this one reads it, because
    // the read in the next stage comes before a 64-bit compare.
    for (p = 0; p < 2; p = p + 1) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        rec_sel[p*ENTRIES+e] = {s_pft_tid[p*TID_W+:TID_W], s_pft_pch[p*`LVL_PCH_W+:IDX_W]} ==
              e[ENT_W-1:0];
      end
      for (e = 0; e < 2; e = e + 1)
      rec_fwd[p*2+e] = rec_valid_reg[e] &&
            s_pft_tid[p*TID_W+:TID_W] == rec_tid_reg[e*TID_W+:TID_W] &&
            s_pft_pch[p*`LVL_PCH_W+:IDX_W] == rec_idx_reg[e*IDX_W+:IDX_W];
    end
  end

  always @(posedge clk) begin
    if (rst) rec_valid_reg <= 2'b00;
    else rec_valid_reg <= rec_take;
  end

  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      rec_tid_reg[p*TID_W+:TID_W] <= s_pft_tid[p*TID_W+:TID_W];
      rec_idx_reg[p*IDX_W+:IDX_W] <= s_pft_pch[p*`LVL_PCH_W+:IDX_W];
      rec_tag_reg[p*TAG_W+:TAG_W] <= s_pft_pch[p*`LVL_PCH_W+IDX_W+:TAG_W];
    end
    rec_sel_reg <= rec_sel;
    rec_fwd_reg <= rec_fwd;
    rec_va_reg <= s_pft_va;
    rec_page_reg <= s_pft_page;
    rec_pgsz_reg <= s_pft_pgsz;
    rec_alloc_reg <= s_pft_alloc;
  end

  // ---------------------------------------------------------------------------
  // STAGE 2: LOOKUP AND DELTA
  // ---------------------------------------------------------------------------
  reg  [           1:0] upd_valid_reg;
  reg  [   2*TID_W-1:0] upd_tid_reg;
  reg  [   2*TAG_W-1:0] upd_tag_reg;
  reg  [           1:0] upd_hit_reg;
  reg  [           1:0] upd_zero_reg;
  reg  [           1:0] upd_near_reg;
  reg  [2*STRIDE_W-1:0] upd_delta_reg;
  reg  [    2*XLEN-1:0] upd_va_reg;
  reg  [  2*PAGE_W-1:0] upd_page_reg;
  reg  [  2*PGSZ_W-1:0] upd_pgsz_reg;
  reg  [           1:0] upd_alloc_reg;
  reg  [ 2*ENTRIES-1:0] upd_sel_reg;
  reg  [2*STRIDE_W-1:0] upd_stride_reg;
  reg  [  2*CONF_W-1:0] upd_conf_reg;
  reg  [       2*2-1:0] upd_fwd_reg;  // the pipe in the next stage whose update to take

  wire [           1:0] look_hit;
  wire [           1:0] look_zero;
  wire [           1:0] look_near;
  wire [2*STRIDE_W-1:0] look_delta;
  wire [           1:0] look_kill;
  wire [2*STRIDE_W-1:0] look_stride;
  wire [  2*CONF_W-1:0] look_conf;

  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_look
      wire    [   TID_W-1:0] tid = rec_tid_reg[gp*TID_W+:TID_W];
      wire    [    XLEN-1:0] va = rec_va_reg[gp*XLEN+:XLEN];
      reg                    ent_valid;
      reg     [   TAG_W-1:0] ent_tag;
      reg     [    XLEN-1:0] ent_last;
      reg     [STRIDE_W-1:0] ent_stride;
      reg     [  CONF_W-1:0] ent_conf;
      integer                le;
      integer                lq;

      // An entry written at the end of this cycle by the stage ahead is taken
      // from that stage. Its tag, address and valid bit are known before its
      // update, because an update always leaves last = va. Its stride and
      // confidence are not, and the next stage takes them from the stage
      // after.
      always @(*) begin
        ent_valid = 1'b0;
        ent_tag = {TAG_W{1'b0}};
        ent_last = {XLEN{1'b0}};
        ent_stride = {STRIDE_W{1'b0}};
        ent_conf = {CONF_W{1'b0}};
        for (le = 0; le < ENTRIES; le = le + 1) begin
          if (rec_sel_reg[gp*ENTRIES+le]) begin
            ent_valid = tab_valid_reg[le];
            ent_tag = tab_tag_reg[le*TAG_W+:TAG_W];
            ent_last = tab_last_reg[le*XLEN+:XLEN];
            ent_stride = tab_stride_reg[le*STRIDE_W+:STRIDE_W];
            ent_conf = tab_conf_reg[le*CONF_W+:CONF_W];
          end
        end
        for (lq = 0; lq < 2; lq = lq + 1) begin
          if (rec_fwd_reg[gp*2+lq]) begin
            ent_valid = 1'b1;
            ent_tag   = upd_tag_reg[lq*TAG_W+:TAG_W];
            ent_last  = upd_va_reg[lq*XLEN+:XLEN];
          end
        end
      end

      // The delta is under 4 KiB in magnitude when the page numbers differ by
      // the borrow of the page offsets, or by one less with the offsets not
      // equal, so no 64-bit subtract is needed. The neighbours of the record's
      // page number are formed while the entry is read.
      wire [PAGE_NUM_W-1:0] page = va[XLEN-1:`LVL_PAGE_OFF_W];
      wire [PAGE_NUM_W-1:0] page_up = page + 1'b1;
      wire [PAGE_NUM_W-1:0] page_down = page - 1'b1;
      wire [PAGE_NUM_W-1:0] last_page = ent_last[XLEN-1:`LVL_PAGE_OFF_W];
      wire borrow = va[`LVL_PAGE_OFF_W-1:0] < ent_last[`LVL_PAGE_OFF_W-1:0];
      wire offset_same = va[`LVL_PAGE_OFF_W-1:0] == ent_last[`LVL_PAGE_OFF_W-1:0];
      wire page_same = page == last_page;
      wire page_above = page_down == last_page;
      wire page_below = page_up == last_page;

      assign look_hit[gp] = ent_valid && ent_tag == rec_tag_reg[gp*TAG_W+:TAG_W];
      assign look_zero[gp] = page_same && offset_same;
      assign look_near[gp] = borrow ? page_same || page_above :
          page_same || (page_below && !offset_same);
      assign look_delta[gp*STRIDE_W+:STRIDE_W] = va[STRIDE_W-1:0] - ent_last[STRIDE_W-1:0];
      assign look_kill[gp] = thread_clear(tid, clear);
      assign look_stride[gp*STRIDE_W+:STRIDE_W] = ent_stride;
      assign look_conf[gp*CONF_W+:CONF_W] = ent_conf;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) upd_valid_reg <= 2'b00;
    else upd_valid_reg <= rec_valid_reg & ~look_kill;
  end

  always @(posedge clk) begin
    upd_tid_reg <= rec_tid_reg;
    upd_tag_reg <= rec_tag_reg;
    upd_hit_reg <= look_hit;
    upd_zero_reg <= look_zero;
    upd_near_reg <= look_near;
    upd_delta_reg <= look_delta;
    upd_va_reg <= rec_va_reg;
    upd_page_reg <= rec_page_reg;
    upd_pgsz_reg <= rec_pgsz_reg;
    upd_alloc_reg <= rec_alloc_reg;
    upd_sel_reg <= rec_sel_reg;
    upd_stride_reg <= look_stride;
    upd_conf_reg <= look_conf;
    upd_fwd_reg <= rec_fwd_reg;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: UPDATE
  // ---------------------------------------------------------------------------
  reg  [           1:0] tgt_valid_reg;
  reg  [           1:0] tgt_stride_reg;  // stride target, else next line
  reg  [   2*TID_W-1:0] tgt_tid_reg;
  reg  [ 2*DELTA_W-1:0] tgt_delta_reg;
  reg  [ 2*VLINE_W-1:0] tgt_vline_reg;
  reg  [  2*PAGE_W-1:0] tgt_page_reg;
  reg  [  2*PGSZ_W-1:0] tgt_pgsz_reg;
  reg  [ 2*ENTRIES-1:0] tgt_sel_reg;
  reg  [2*STRIDE_W-1:0] tgt_new_stride_reg;  // the entry after the update
  reg  [  2*CONF_W-1:0] tgt_new_conf_reg;
  reg  [           1:0] tgt_sent_valid_reg;  // the entry's last request
  reg  [  2*SENT_W-1:0] tgt_sent_line_reg;
  wire [  2*SENT_W-1:0] tgt_sent;  // this stage's request, written to the table

  wire [           1:0] upd_write;
  wire [           1:0] upd_alloc;
  wire [2*STRIDE_W-1:0] upd_stride;
  wire [  2*CONF_W-1:0] upd_conf;
  wire [           1:0] upd_stride_tgt;
  wire [           1:0] upd_next_tgt;
  wire [ 2*DELTA_W-1:0] upd_delta;
  wire [           1:0] upd_kill;
  wire [           1:0] upd_sent_valid;
  wire [  2*SENT_W-1:0] upd_sent_line;

  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_upd
      wire    [     TID_W-1:0] tid = upd_tid_reg[gp*TID_W+:TID_W];
      wire    [LINE_OFF_W-1:0] offset = upd_va_reg[gp*XLEN+:LINE_OFF_W];
      wire                     hit = upd_hit_reg[gp];
      wire                     zero = upd_zero_reg[gp];
      wire                     near = upd_near_reg[gp];
      wire    [  STRIDE_W-1:0] delta = upd_delta_reg[gp*STRIDE_W+:STRIDE_W];
      reg     [  STRIDE_W-1:0] stride;
      reg     [    CONF_W-1:0] conf;
      reg     [    DIST_W-1:0] distance;
      reg                      use_stride;
      reg                      use_next;
      integer                  ue;
      integer                  ut;

      reg                      sent_valid;
      reg     [    SENT_W-1:0] sent_line;

      // The last request is read here and taken from the next stage when
      // that stage writes it at the end of this cycle.
      always @(*) begin
        sent_valid = 1'b0;
        sent_line  = {SENT_W{1'b0}};
        for (ue = 0; ue < ENTRIES; ue = ue + 1) begin
          if (upd_sel_reg[gp*ENTRIES+ue]) begin
            sent_valid = tab_sent_valid_reg[ue];
            sent_line  = tab_sent_line_reg[ue*SENT_W+:SENT_W];
          end
        end
        for (ue = 0; ue < 2; ue = ue + 1) begin
          if (tgt_valid_reg[ue] && tgt_stride_reg[ue] &&
              |(tgt_sel_reg[ue*ENTRIES+:ENTRIES] & upd_sel_reg[gp*ENTRIES+:ENTRIES])) begin
            sent_valid = 1'b1;
            sent_line  = tgt_sent[ue*SENT_W+:SENT_W];
          end
        end
      end

      always @(*) begin
        stride = upd_stride_reg[gp*STRIDE_W+:STRIDE_W];
        conf   = upd_conf_reg[gp*CONF_W+:CONF_W];
        for (ue = 0; ue < 2; ue = ue + 1) begin
          if (upd_fwd_reg[gp*2+ue]) begin
            stride = tgt_new_stride_reg[ue*STRIDE_W+:STRIDE_W];
            conf   = tgt_new_conf_reg[ue*CONF_W+:CONF_W];
          end
        end
        distance = {DIST_W{1'b0}};
        use_stride = 1'b0;
        use_next = 1'b0;
        for (ut = 0; ut < THREADS; ut = ut + 1) begin
          if (tid == ut[TID_W-1:0]) begin
            distance = s_csr_pf_ctrl[ut*CTRL_W+`LVL_PF_DIST_LSB+:DIST_W];
            use_stride = stride_on[ut];
            use_next = next_on[ut];
          end
        end
      end

      // multiples of the stride
      wire signed [MULT_W-1:0] once = {{2{stride[STRIDE_W-1]}}, stride};
      wire signed [MULT_W-1:0] twice = {stride[STRIDE_W-1], stride, 1'b0};
      wire signed [MULT_W-1:0] four = {stride, 2'b00};
      wire signed [MULT_W-1:0] thrice = once + twice;
      wire signed [MULT_W-1:0] step = {{2{delta[STRIDE_W-1]}}, delta};
      wire multiple = |stride && (step == once || step == twice || step == thrice || step == four);

      // next fields
      reg [STRIDE_W-1:0] stride_next;
      reg [CONF_W-1:0] conf_next;
      reg write;
      reg match;

      always @(*) begin
        stride_next = stride;
        conf_next = conf;
        write = 1'b1;
        match = 1'b0;
        if (!hit) begin
          stride_next = {STRIDE_W{1'b0}};
          conf_next   = {CONF_W{1'b0}};
        end else if (zero) begin
          write = 1'b0;
        end else if (!near) begin
          conf_next = {CONF_W{1'b0}};
        end else if (multiple) begin
          match = 1'b1;
          if (conf != CONF_MAX) conf_next = conf + 1'b1;
        end else if (conf != {CONF_W{1'b0}}) begin
          conf_next = conf - 1'b1;
        end else begin
          stride_next = delta;
        end
      end

      // target distance in lines
      wire signed [PROD_W-1:0] product = $signed({1'b0, distance}) * $signed(stride);
      // The low bits of the sum are the target's offset in its line, and its
      // top bit is a copy of the sign.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [PROD_W:0] reach = product + $signed(
          {{(PROD_W - LINE_OFF_W + 1) {1'b0}}, offset}
      );
      /* verilator lint_on UNUSEDSIGNAL */
      wire wide = ~(~|stride[STRIDE_W-1:LINE_OFF_W] || (&stride[STRIDE_W-1:LINE_OFF_W] && |stride[LINE_OFF_W-1:0]));
      wire [DELTA_W-1:0] distance_lines = {{(DELTA_W - DIST_W) {1'b0}}, distance};
      wire stride_tgt = match && conf != {CONF_W{1'b0}} && use_stride;
      reg [DELTA_W-1:0] lines;

      always @(*) begin
        if (!stride_tgt) lines = {{(DELTA_W - 1) {1'b0}}, 1'b1};
        else if (wide) lines = reach[LINE_OFF_W+:DELTA_W];
        else if (stride[STRIDE_W-1]) lines = -distance_lines;
        else lines = distance_lines;
      end

      assign upd_write[gp] = write;
      assign upd_alloc[gp] = !hit;
      assign upd_stride[gp*STRIDE_W+:STRIDE_W] = stride_next;
      assign upd_conf[gp*CONF_W+:CONF_W] = conf_next;
      assign upd_stride_tgt[gp] = stride_tgt;
      assign upd_next_tgt[gp] = !stride_tgt && upd_alloc_reg[gp] && use_next;
      assign upd_delta[gp*DELTA_W+:DELTA_W] = lines;
      assign upd_kill[gp] = thread_clear(tid, clear);
      assign upd_sent_valid[gp] = sent_valid;
      assign upd_sent_line[gp*SENT_W+:SENT_W] = sent_line;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      tgt_valid_reg <= 2'b00;
    end else begin
      tgt_valid_reg <= upd_valid_reg & (upd_stride_tgt | upd_next_tgt) & ~upd_kill;
    end
  end

  always @(posedge clk) begin
    tgt_stride_reg <= upd_stride_tgt;
    tgt_tid_reg <= upd_tid_reg;
    tgt_delta_reg <= upd_delta;
    for (p = 0; p < 2; p = p + 1) begin
      tgt_vline_reg[p*VLINE_W+:VLINE_W] <= upd_va_reg[p*XLEN+LINE_OFF_W+:VLINE_W];
    end
    tgt_page_reg <= upd_page_reg;
    tgt_pgsz_reg <= upd_pgsz_reg;
    tgt_sel_reg <= upd_sel_reg;
    tgt_new_stride_reg <= upd_stride;
    tgt_new_conf_reg <= upd_conf;
    tgt_sent_valid_reg <= upd_sent_valid;
    tgt_sent_line_reg <= upd_sent_line;
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: TARGET
  // ---------------------------------------------------------------------------
  reg  [         1:0] enq_valid_reg;
  reg  [ 2*TID_W-1:0] enq_tid_reg;
  reg  [2*LINE_W-1:0] enq_line_reg;

  wire [         1:0] tgt_take;
  wire [         1:0] tgt_repeat;

  wire [2*LINE_W-1:0] tgt_line;

  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_tgt
      wire [TID_W-1:0] tid = tgt_tid_reg[gp*TID_W+:TID_W];
      wire [DELTA_W-1:0] delta = tgt_delta_reg[gp*DELTA_W+:DELTA_W];
      wire [VLINE_W-1:0] base = tgt_vline_reg[gp*VLINE_W+:VLINE_W];
      wire [PAGE_W-1:0] page = tgt_page_reg[gp*PAGE_W+:PAGE_W];
      wire [PGSZ_W-1:0] pgsz = tgt_pgsz_reg[gp*PGSZ_W+:PGSZ_W];

      // The target line is formed from a 12-bit add of the low line bits,
      // whose carry of -1, 0 or +1 selects the middle bits (up to the offset
      // of the largest page) or one of their neighbours. The table keeps the
      // carry out of the middle bits unresolved, so no carry runs through the
      // high part. A kept target lies in the training page and has no such
      // carry, so the last request equals it when the low parts agree and
      // the stored high part plus its carry is the record's. The decision
      // waits only for the short add, because every compare of a wider part
      // is made against all three neighbours beforehand.
      wire [SHORT_W+1:0] line_sum = {2'b00, base[SHORT_W-1:0]} + {{2{delta[DELTA_W-1]}}, delta};
      wire carry_up = line_sum[SHORT_W+1:SHORT_W] == 2'b01;
      wire carry_down = line_sum[SHORT_W+1];
      wire [MIDDLE_W-1:0] middle = base[LOW_W-1:SHORT_W];
      wire [MIDDLE_W-1:0] middle_up = middle + 1'b1;
      wire [MIDDLE_W-1:0] middle_down = middle - 1'b1;
      wire [LOW_W+1:0] low = {
        carry_up && &middle ? 2'b01 : carry_down && ~|middle ? 2'b11 : 2'b00,
        carry_up ? middle_up : carry_down ? middle_down : middle,
        line_sum[SHORT_W-1:0]
      };
      wire [HIGH_W-1:0] high = base[VLINE_W-1:LOW_W];
      wire [HIGH_W-1:0] high_up = high + 1'b1;
      wire [HIGH_W-1:0] high_down = high - 1'b1;
      wire sent_valid = tgt_sent_valid_reg[gp];
      wire [SENT_W-1:0] sent_line = tgt_sent_line_reg[gp*SENT_W+:SENT_W];
      reg sent_high;
      reg sent_middle;
      reg in_page;
      reg [LINE_W-1:0] line;

      always @(*) begin
        case (sent_line[LOW_W+1:LOW_W])
          2'b01:   sent_high = sent_line[SENT_W-1:LOW_W+2] == high_down;
          2'b11:   sent_high = sent_line[SENT_W-1:LOW_W+2] == high_up;
          default: sent_high = sent_line[SENT_W-1:LOW_W+2] == high;
        endcase
        if (carry_up) sent_middle = sent_line[LOW_W-1:SHORT_W] == middle_up;
        else if (carry_down) sent_middle = sent_line[LOW_W-1:SHORT_W] == middle_down;
        else sent_middle = sent_line[LOW_W-1:SHORT_W] == middle;
      end

      // Page check and physical line, with the page size of the training access
      always @(*) begin
        case (pgsz)
          `LVL_PGSZ_2M: begin
            in_page = !(carry_up && &middle[MID_W-SHORT_W-1:0]) &&
                !(carry_down && ~|middle[MID_W-SHORT_W-1:0]);
            line = {page[PAGE_W-1:MID_W-SMALL_W], low[MID_W-1:0]};
          end
          `LVL_PGSZ_1G: begin
            in_page = !(carry_up && &middle) && !(carry_down && ~|middle);
            line = {page[PAGE_W-1:LOW_W-SMALL_W], low[LOW_W-1:0]};
          end
          default: begin
            in_page = line_sum[SHORT_W+1:SMALL_W] == {2'b00, base[SHORT_W-1:SMALL_W]};
            line = {page, low[SMALL_W-1:0]};
          end
        endcase
      end

      assign tgt_repeat[gp] = tgt_stride_reg[gp] && sent_valid && sent_high && sent_middle &&
          sent_line[SHORT_W-1:0] == line_sum[SHORT_W-1:0];
      assign tgt_take[gp] = tgt_valid_reg[gp] && !tgt_repeat[gp] && in_page &&
          !thread_clear(tid, clear);
      assign tgt_sent[gp*SENT_W+:SENT_W] = {high, low};
      assign tgt_line[gp*LINE_W+:LINE_W] = line;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) enq_valid_reg <= 2'b00;
    else enq_valid_reg <= tgt_take;
  end

  always @(posedge clk) begin
    enq_tid_reg  <= tgt_tid_reg;
    enq_line_reg <= tgt_line;
  end

  // ---------------------------------------------------------------------------
  // TABLE WRITE
  // ---------------------------------------------------------------------------
  // The two pipes of one stage never write one entry. A new allocation in
  // the update stage forgets the last requested line that an older record
  // of the same entry writes in the target stage in the same cycle.
  always @(posedge clk) begin
    if (rst) begin
      tab_valid_reg <= {ENTRIES{1'b0}};
      tab_conf_reg <= {(ENTRIES * CONF_W) {1'b0}};
      tab_sent_valid_reg <= {ENTRIES{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (p = 0; p < 2; p = p + 1) begin
          if (tgt_valid_reg[p] && tgt_stride_reg[p] && tgt_sel_reg[p*ENTRIES+e])
            tab_sent_valid_reg[e] <= 1'b1;
        end
        for (p = 0; p < 2; p = p + 1) begin
          if (upd_valid_reg[p] && upd_write[p] && upd_sel_reg[p*ENTRIES+e]) begin
            tab_valid_reg[e] <= 1'b1;
            tab_conf_reg[e*CONF_W+:CONF_W] <= upd_conf[p*CONF_W+:CONF_W];
            if (upd_alloc[p]) tab_sent_valid_reg[e] <= 1'b0;
          end
        end
        if (clear[e/`LVL_PF_TABLE]) begin
          tab_valid_reg[e] <= 1'b0;
          tab_sent_valid_reg[e] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < ENTRIES; e = e + 1) begin
      for (p = 0; p < 2; p = p + 1) begin
        if (tgt_valid_reg[p] && tgt_stride_reg[p] && tgt_sel_reg[p*ENTRIES+e])
          tab_sent_line_reg[e*SENT_W+:SENT_W] <= tgt_sent[p*SENT_W+:SENT_W];
        if (upd_valid_reg[p] && upd_write[p] && upd_sel_reg[p*ENTRIES+e]) begin
          tab_tag_reg[e*TAG_W+:TAG_W] <= upd_tag_reg[p*TAG_W+:TAG_W];
          tab_last_reg[e*XLEN+:XLEN] <= upd_va_reg[p*XLEN+:XLEN];
          tab_stride_reg[e*STRIDE_W+:STRIDE_W] <= upd_stride[p*STRIDE_W+:STRIDE_W];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUEST QUEUES
  // ---------------------------------------------------------------------------
  lvl_pf_queue #(
      .THREADS(THREADS)
  ) u_queue (
      .clk(clk),
      .rst(rst),
      .s_tgt_valid(enq_valid_reg),
      .s_tgt_tid(enq_tid_reg),
      .s_tgt_line(enq_line_reg),
      .s_clear(clear),
      .s_mmio_base(s_csr_mmio_base),
      .s_mmio_mask(s_csr_mmio_mask),
      .s_mmio_en(s_csr_mmio_en),
      .s_mmio_write(s_csr_mmio_write),
      .m_pfq_valid(m_pfq_valid),
      .m_pfq_line(m_pfq_line),
      .s_pfq_ready(s_pfq_ready),
      .m_pfq_cancel(m_pfq_cancel)
  );

endmodule
