// Store-set dependence predictor, tagged by thread and cleared at an interval.
`include "lvl_defs.vh"

module lvl_mdp #(
    parameter THREADS = 4
) (
    input wire clk,
    input wire rst,

    // dispatch, cycle d
    input wire [              `LVL_DISP_W-1:0] s_disp_valid,
    input wire [               `LVL_TID_W-1:0] s_disp_tid,
    input wire [    `LVL_DISP_W*`LVL_OP_W-1:0] s_disp_op,
    input wire [   `LVL_DISP_W*`LVL_PCH_W-1:0] s_disp_pch,
    input wire [ `LVL_DISP_W*`LVL_LQ_ID_W-1:0] s_alloc_lq_id,
    input wire [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] s_alloc_sq_tail,

    // prediction, cycle d+1
    output wire [              `LVL_DISP_W-1:0] m_mdp_valid,
    output wire [ `LVL_DISP_W*`LVL_LQ_ID_W-1:0] m_mdp_lq_id,
    output reg  [              `LVL_DISP_W-1:0] m_mdp_pred_valid,
    output reg  [`LVL_DISP_W*`LVL_SQ_POS_W-1:0] m_mdp_pred_pos,

    // training from the store-address check
    input wire                  s_train_valid,
    input wire [`LVL_TID_W-1:0] s_train_tid,
    input wire [`LVL_PCH_W-1:0] s_train_ld_pch,
    input wire [`LVL_PCH_W-1:0] s_train_st_pch,

    input wire [31:0] s_csr_mdp_interval,

    input wire                  s_flush_valid,
    input wire [`LVL_TID_W-1:0] s_flush_tid
);

  localparam SLOTS = `LVL_DISP_W;
  localparam TID_W = `LVL_TID_W;
  localparam OP_W = `LVL_OP_W;
  localparam PCH_W = `LVL_PCH_W;
  localparam SSID_W = `LVL_SSID_W;
  localparam POS_W = `LVL_SQ_POS_W;
  localparam LQ_ID_W = `LVL_LQ_ID_W;
  localparam SSIT_ENTRIES = 1 << PCH_W;
  localparam SETS = 1 << SSID_W;
  localparam LFST_ENTRIES = THREADS * SETS;
  localparam ROW_W = SSID_W + (THREADS > 2 ? 2 : THREADS - 1);
  localparam integer THREAD_LAST = THREADS - 1;
  localparam [TID_W-1:0] THREAD_MASK = THREAD_LAST[TID_W-1:0];

  // STORE-SET ID TABLE
  reg [SSIT_ENTRIES-1:0] ssit_valid_reg;
  reg [SSIT_ENTRIES*TID_W-1:0] ssit_tid_reg;
  reg [SSIT_ENTRIES*SSID_W-1:0] ssit_id_reg;

  // LAST-FETCHED-STORE TABLE, one row of sets per thread
  reg [LFST_ENTRIES-1:0] lfst_valid_reg;
  reg [LFST_ENTRIES*POS_W-1:0] lfst_pos_reg;

  // CLEAR INTERVAL
  // An interval of 0 never clears.
  reg [31:0] clear_count_reg;
  wire clear = s_csr_mdp_interval != 32'd0 && clear_count_reg >= s_csr_mdp_interval - 32'd1;

  // READ AT DISPATCH
  reg [SLOTS-1:0] is_load;
  reg [SLOTS-1:0] is_store;
  reg [SLOTS-1:0] ssid_hit;
  reg [SLOTS*SSID_W-1:0] ssid_read;
  reg [OP_W-1:0] op;
  reg [PCH_W-1:0] pch;
  integer k;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      op = s_disp_op[k*OP_W+:OP_W];
      pch = s_disp_pch[k*PCH_W+:PCH_W];
      is_load[k] = s_disp_valid[k] && (op == `LVL_OP_LOAD || op == `LVL_OP_LR);
      is_store[k] = s_disp_valid[k] && op == `LVL_OP_STORE;
      ssid_hit[k] = ssit_valid_reg[pch] && ssit_tid_reg[pch*TID_W+:TID_W] == s_disp_tid;
      ssid_read[k*SSID_W+:SSID_W] = ssit_id_reg[pch*SSID_W+:SSID_W];
    end
  end

  reg [SLOTS-1:0] d1_valid_reg;
  reg [SLOTS-1:0] d1_load_reg;
  reg [SLOTS-1:0] d1_store_reg;
  reg [SLOTS-1:0] d1_hit_reg;
  reg [TID_W-1:0] d1_tid_reg;
  reg [SLOTS*SSID_W-1:0] d1_ssid_reg;
  reg [SLOTS*LQ_ID_W-1:0] d1_lq_id_reg;
  reg [SLOTS*POS_W-1:0] d1_pos_reg;

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= {SLOTS{1'b0}};
      d1_load_reg  <= {SLOTS{1'b0}};
      d1_store_reg <= {SLOTS{1'b0}};
      d1_hit_reg   <= {SLOTS{1'b0}};
    end else begin
      d1_valid_reg <= s_disp_valid;
      d1_load_reg  <= is_load;
      d1_store_reg <= is_store;
      d1_hit_reg   <= ssid_hit & ~{SLOTS{clear}};
    end
  end

  always @(posedge clk) begin
    d1_tid_reg   <= s_disp_tid & THREAD_MASK;
    d1_ssid_reg  <= ssid_read;
    d1_lq_id_reg <= s_alloc_lq_id;
    d1_pos_reg   <= s_alloc_sq_tail;
  end

  // PREDICT, CYCLE d+1
  // A load sees the youngest store of its set among the older slots of its
  // own group first, then the table.
  reg [SSID_W-1:0] set;
  // Thread bits above the thread count are zero and dropped from the row.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [TID_W+SSID_W-1:0] row;
  reg [SLOTS*(TID_W+SSID_W)-1:0] store_row;
  /* verilator lint_on UNUSEDSIGNAL */
  integer s;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      set = d1_ssid_reg[k*SSID_W+:SSID_W];
      row = {d1_tid_reg, set};
      m_mdp_pred_valid[k] = d1_load_reg[k] && d1_hit_reg[k] && lfst_valid_reg[row[ROW_W-1:0]];
      m_mdp_pred_pos[k*POS_W+:POS_W] = lfst_pos_reg[row[ROW_W-1:0]*POS_W+:POS_W];
      for (s = 0; s < k; s = s + 1) begin
        if (d1_load_reg[k] && d1_hit_reg[k] && d1_store_reg[s] && d1_hit_reg[s]
            && d1_ssid_reg[s*SSID_W+:SSID_W] == set) begin
          m_mdp_pred_valid[k] = 1'b1;
          m_mdp_pred_pos[k*POS_W+:POS_W] = d1_pos_reg[s*POS_W+:POS_W];
        end
      end
    end
  end

  assign m_mdp_valid = d1_valid_reg;
  assign m_mdp_lq_id = d1_lq_id_reg;

  // TRAINING
  // Both PCs end in one set: a new one when neither has a set of the
  // thread, the existing one when one has, the lower ID when both have.
  wire                ld_has = ssit_valid_reg[s_train_ld_pch] && ssit_tid_reg[s_train_ld_pch*TID_W+:TID_W] == s_train_tid;
  wire                st_has = ssit_valid_reg[s_train_st_pch] && ssit_tid_reg[s_train_st_pch*TID_W+:TID_W] == s_train_tid;
  wire [SSID_W-1:0] ld_set = ssit_id_reg[s_train_ld_pch*SSID_W+:SSID_W];
  wire [SSID_W-1:0] st_set = ssit_id_reg[s_train_st_pch*SSID_W+:SSID_W];
  reg [SSID_W-1:0] next_set_reg;
  reg [SSID_W-1:0] train_set;

  always @(*) begin
    case ({
      ld_has, st_has
    })
      2'b11:   train_set = (ld_set < st_set) ? ld_set : st_set;
      2'b10:   train_set = ld_set;
      2'b01:   train_set = st_set;
      default: train_set = next_set_reg;
    endcase
  end

  // TABLE UPDATE
  integer t;

  always @(*) begin
    for (k = 0; k < SLOTS; k = k + 1) begin
      store_row[k*(TID_W+SSID_W)+:TID_W+SSID_W] = {d1_tid_reg, d1_ssid_reg[k*SSID_W+:SSID_W]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ssit_valid_reg <= {SSIT_ENTRIES{1'b0}};
      lfst_valid_reg <= {LFST_ENTRIES{1'b0}};
      clear_count_reg <= 32'd0;
      next_set_reg <= {SSID_W{1'b0}};
    end else if (clear) begin
      ssit_valid_reg  <= {SSIT_ENTRIES{1'b0}};
      lfst_valid_reg  <= {LFST_ENTRIES{1'b0}};
      clear_count_reg <= 32'd0;
    end else begin
      clear_count_reg <= clear_count_reg + 32'd1;
      if (s_train_valid) begin
        ssit_valid_reg[s_train_ld_pch] <= 1'b1;
        ssit_valid_reg[s_train_st_pch] <= 1'b1;
        if (!ld_has && !st_has) next_set_reg <= next_set_reg + 1'b1;
      end
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (d1_store_reg[k] && d1_hit_reg[k]) begin
          lfst_valid_reg[store_row[k*(TID_W+SSID_W)+:ROW_W]] <= 1'b1;
        end
      end
      // a flush leaves the table pointing at freed SQ positions
      if (s_flush_valid) begin
        for (t = 0; t < THREADS; t = t + 1) begin
          if ((s_flush_tid & THREAD_MASK) == t[TID_W-1:0])
            lfst_valid_reg[t*SETS+:SETS] <= {SETS{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_train_valid) begin
      ssit_tid_reg[s_train_ld_pch*TID_W+:TID_W]  <= s_train_tid;
      ssit_tid_reg[s_train_st_pch*TID_W+:TID_W]  <= s_train_tid;
      ssit_id_reg[s_train_ld_pch*SSID_W+:SSID_W] <= train_set;
      ssit_id_reg[s_train_st_pch*SSID_W+:SSID_W] <= train_set;
    end
    // slots in program order, so the youngest store of a set is written last
    for (k = 0; k < SLOTS; k = k + 1) begin
      if (d1_store_reg[k] && d1_hit_reg[k]) begin
        lfst_pos_reg[store_row[k*(TID_W+SSID_W)+:ROW_W]*POS_W+:POS_W] <= d1_pos_reg[k*POS_W+:POS_W];
      end
    end
  end

endmodule
