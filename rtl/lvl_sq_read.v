// Store queue drain D3: merge read, decode, merge and encode, error outcome and AMO compute.
`include "lvl_defs.vh"

module lvl_sq_read #(
    parameter SLOTS = 6,
    parameter UNITS = 4
) (
    // drain slots
    input wire [SLOTS*4-1:0] s_state,
    input wire [SLOTS*`LVL_TID_W-1:0] s_tid,
    input wire [SLOTS*2-1:0] s_kind,
    input wire [SLOTS*`LVL_LINE_W-1:0] s_line,
    input wire [SLOTS*`LVL_WAY_W-1:0] s_way,
    input wire [SLOTS-1:0] s_dirty,
    input wire [SLOTS-1:0] s_defer,
    input wire [SLOTS*`LVL_HALVES-1:0] s_rdneed,
    input wire [SLOTS*`LVL_SQ_POS_W-1:0] s_start,
    input wire [SLOTS-1:0] s_start_part,
    input wire [SLOTS*UNITS*3-1:0] s_bank,
    input wire [SLOTS*UNITS*`LVL_MASK_W-1:0] s_cmask,
    input wire [SLOTS*UNITS*`LVL_XLEN-1:0] s_data,
    input wire [SLOTS*UNITS*2*`LVL_CHECK_W-1:0] s_check,
    input wire [SLOTS*`LVL_XLEN-1:0] s_old,
    input wire [SLOTS*3-1:0] s_offset,
    input wire [SLOTS*`LVL_AMO_W-1:0] s_func,
    input wire [SLOTS*`LVL_SIZE_W-1:0] s_size,
    input wire [SLOTS*SLOTS-1:0] s_older,  // [i*SLOTS+j]: slot i holds an older group of its thread than slot j
    input wire [SLOTS-1:0] s_cancel_slot,

    // group in its hit check
    input wire                   s_tag_valid,
    input wire [            2:0] s_tag_slot,
    input wire [`LVL_HALVES-1:0] s_tag_rdneed,

    // merge read
    output reg  [             `LVL_HALVES-1:0] m_drb_rd_halves,
    input  wire [             `LVL_HALVES-1:0] s_drb_wr_halves,
    input  wire [             `LVL_HALVES-1:0] s_drg_gnt,
    input  wire [          `LVL_HALVES*32-1:0] s_drr_data,
    input  wire [`LVL_HALVES*`LVL_CHECK_W-1:0] s_drr_check,
    output wire                                m_rd_granted,
    output wire [                         2:0] m_rd_slot,
    output wire [              `LVL_SET_W-1:0] m_rd1_set,
    output wire [              `LVL_WAY_W-1:0] m_rd1_way,

    // group in D3
    output wire [2:0] m_rd2_slot,
    output wire m_rd2_user,
    output wire m_rd2_defer,
    output wire [`LVL_TID_W-1:0] m_rd2_tid,
    output wire [`LVL_SQ_POS_W-1:0] m_rd2_start,
    output wire m_rd2_start_part,
    output wire [`LVL_SET_W-1:0] m_rd2_set,
    output wire [`LVL_WAY_W-1:0] m_rd2_way,
    output wire [SLOTS-1:0] m_rd2_young,  // the group in D3 and the younger ones of its thread
    output wire m_rd2_cancelled,
    output wire [UNITS*`LVL_XLEN-1:0] m_merged,
    output wire [UNITS*2*`LVL_CHECK_W-1:0] m_merged_check,
    output wire [`LVL_XLEN-1:0] m_fixed_word,  // corrected word of the first unit
    output wire m_clean_unc,
    output wire m_kill_next,
    output wire m_amo_fault,
    output wire [`LVL_MAINT_W-1:0] m_mnt_action,
    output wire [`LVL_SYND_W-1:0] m_mnt_synd,
    output wire m_mnt_write,

    // error reports
    output wire [            `LVL_HALVES-1:0] m_dde_valid,
    output wire [            `LVL_HALVES-1:0] m_dde_uncorrectable,
    output wire [            `LVL_HALVES-1:0] m_dde_poison,
    output wire [`LVL_HALVES*`LVL_SYND_W-1:0] m_dde_syndrome,
    output wire [             `LVL_SET_W-1:0] m_dde_set,
    output wire [             `LVL_WAY_W-1:0] m_dde_way,
    output wire [            `LVL_LINE_W-1:0] m_dde_line,
    output wire [          `LVL_READER_W-1:0] m_dde_reader,

    // AMO ALU
    output reg [`LVL_AMO_W-1:0] m_alu_func,
    output reg [`LVL_SIZE_W-1:0] m_alu_size,
    output reg [`LVL_XLEN-1:0] m_alu_old,
    output reg [`LVL_XLEN-1:0] m_alu_opnd,
    input wire [`LVL_XLEN-1:0] s_alu_new,
    output wire [`LVL_XLEN-1:0] m_calc_new_lanes,  // AMO result in its memory lanes
    output wire [2*`LVL_CHECK_W-1:0] m_calc_check,
    output wire [`LVL_XLEN-1:0] m_calc_result  // AMO result for rd
);

  localparam POS_W = `LVL_SQ_POS_W;
  localparam LINE_W = `LVL_LINE_W;
  localparam XLEN = `LVL_XLEN;
  localparam HALVES = `LVL_HALVES;
  localparam CHECK_W = `LVL_CHECK_W;
  localparam UNIT_CHECK_W = 2 * CHECK_W;

  // Slot states and group kinds of the drain
  localparam [3:0] S_RDREQ = 4'd3;
  localparam [3:0] S_RD1 = 4'd4;
  localparam [3:0] S_RD2 = 4'd5;
  localparam [3:0] S_CALC = 4'd6;
  localparam [1:0] K_STORE = 2'd0;
  localparam [1:0] K_AMO = 2'd1;
  localparam [1:0] K_MAINT = 2'd3;

  integer s;
  integer j;
  integer u;
  genvar g;

  // ---------------------------------------------------------------------------
  // SLOT FIELDS
  // ---------------------------------------------------------------------------
  reg [3:0] sl_state_reg[0:SLOTS-1];
  reg [`LVL_TID_W-1:0] sl_tid_reg[0:SLOTS-1];
  reg [1:0] sl_kind_reg[0:SLOTS-1];
  reg [LINE_W-1:0] sl_line_reg[0:SLOTS-1];
  reg [`LVL_WAY_W-1:0] sl_way_reg[0:SLOTS-1];
  reg sl_dirty_reg[0:SLOTS-1];
  reg sl_defer_reg[0:SLOTS-1];
  reg [HALVES-1:0] sl_rdneed_reg[0:SLOTS-1];
  reg [POS_W-1:0] sl_start_reg[0:SLOTS-1];
  reg sl_start_part_reg[0:SLOTS-1];
  reg [UNITS*3-1:0] sl_bank_reg[0:SLOTS-1];
  reg [UNITS*`LVL_MASK_W-1:0] sl_cmask_reg[0:SLOTS-1];
  reg [UNITS*XLEN-1:0] sl_data_reg[0:SLOTS-1];
  reg [UNITS*UNIT_CHECK_W-1:0] sl_check_reg[0:SLOTS-1];
  reg [XLEN-1:0] sl_old_reg[0:SLOTS-1];
  reg [2:0] sl_offset_reg[0:SLOTS-1];
  reg [`LVL_AMO_W-1:0] sl_func_reg[0:SLOTS-1];
  reg [`LVL_SIZE_W-1:0] sl_size_reg[0:SLOTS-1];
  wire [SLOTS*SLOTS-1:0] older_reg = s_older;
  wire [SLOTS-1:0] cancel_slot = s_cancel_slot;
  wire tag_valid = s_tag_valid;
  wire [2:0] tag_slot = s_tag_slot;
  wire [HALVES-1:0] tag_rdneed = s_tag_rdneed;
  wire [HALVES-1:0] m_drb_wr_halves = s_drb_wr_halves;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      sl_state_reg[s] = s_state[s*4+:4];
      sl_tid_reg[s] = s_tid[s*`LVL_TID_W+:`LVL_TID_W];
      sl_kind_reg[s] = s_kind[s*2+:2];
      sl_line_reg[s] = s_line[s*LINE_W+:LINE_W];
      sl_way_reg[s] = s_way[s*`LVL_WAY_W+:`LVL_WAY_W];
      sl_dirty_reg[s] = s_dirty[s];
      sl_defer_reg[s] = s_defer[s];
      sl_rdneed_reg[s] = s_rdneed[s*HALVES+:HALVES];
      sl_start_reg[s] = s_start[s*POS_W+:POS_W];
      sl_start_part_reg[s] = s_start_part[s];
      sl_bank_reg[s] = s_bank[s*UNITS*3+:UNITS*3];
      sl_cmask_reg[s] = s_cmask[s*UNITS*`LVL_MASK_W+:UNITS*`LVL_MASK_W];
      sl_data_reg[s] = s_data[s*UNITS*XLEN+:UNITS*XLEN];
      sl_check_reg[s] = s_check[s*UNITS*UNIT_CHECK_W+:UNITS*UNIT_CHECK_W];
      sl_old_reg[s] = s_old[s*XLEN+:XLEN];
      sl_offset_reg[s] = s_offset[s*3+:3];
      sl_func_reg[s] = s_func[s*`LVL_AMO_W+:`LVL_AMO_W];
      sl_size_reg[s] = s_size[s*`LVL_SIZE_W+:`LVL_SIZE_W];
    end
  end


  // ---------------------------------------------------------------------------
  // MERGE READ
  // ---------------------------------------------------------------------------
  reg [SLOTS-1:0] rd_ok;
  reg rd_valid;
  reg [2:0] rd_slot;
  reg rd_clear;
  reg [HALVES-1:0] rd_need;
  reg [`LVL_SET_W-1:0] rd1_set;
  reg [`LVL_WAY_W-1:0] rd1_way;
  reg [UNITS*3-1:0] rd2_bank;
  reg [UNITS*`LVL_MASK_W-1:0] rd2_cmask;
  reg [UNITS*XLEN-1:0] rd2_data;
  reg rd2_valid;
  reg [2:0] rd2_slot;
  reg [1:0] rd2_kind;
  reg rd2_dirty;
  reg rd2_defer;
  reg [HALVES-1:0] rd2_rdneed;
  reg [UNITS*UNIT_CHECK_W-1:0] rd2_check;
  reg [`LVL_TID_W-1:0] rd2_tid;
  reg [POS_W-1:0] rd2_start;
  reg rd2_start_part;
  reg [LINE_W-1:0] rd2_line;
  reg [`LVL_WAY_W-1:0] rd2_way;
  always @(*) begin
    rd2_valid = 1'b0;
    rd2_slot = 3'd0;
    rd2_kind = K_STORE;
    rd2_dirty = 1'b0;
    rd2_defer = 1'b0;
    rd2_rdneed = {HALVES{1'b0}};
    rd2_check = {UNITS * UNIT_CHECK_W{1'b0}};
    rd2_tid = {`LVL_TID_W{1'b0}};
    rd2_start = {POS_W{1'b0}};
    rd2_start_part = 1'b0;
    rd2_line = {LINE_W{1'b0}};
    rd2_way = {`LVL_WAY_W{1'b0}};
    rd_valid = 1'b0;
    rd_slot = 3'd0;
    rd_need = {HALVES{1'b0}};
    rd1_set = {`LVL_SET_W{1'b0}};
    rd1_way = {`LVL_WAY_W{1'b0}};
    rd2_bank = {UNITS * 3{1'b0}};
    rd2_cmask = {UNITS * `LVL_MASK_W{1'b0}};
    rd2_data = {UNITS * XLEN{1'b0}};
    // The oldest waiting read of a thread goes first, because the writes follow in its order.
    for (s = 0; s < SLOTS; s = s + 1) begin
      rd_ok[s] = sl_state_reg[s] == S_RDREQ;
      for (j = 0; j < SLOTS; j = j + 1)
      if (j != s && sl_state_reg[j] == S_RDREQ && sl_tid_reg[j] == sl_tid_reg[s] && older_reg[j*SLOTS+s])
        rd_ok[s] = 1'b0;
    end
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (rd_ok[s]) begin
        rd_valid = 1'b1;
        rd_slot  = s[2:0];
        rd_need  = sl_rdneed_reg[s];
      end
      if (sl_state_reg[s] == S_RD1) begin
        rd1_set = sl_line_reg[s][`LVL_SET_W-1:0];
        rd1_way = sl_way_reg[s];
      end
      if (sl_state_reg[s] == S_RD2) begin
        rd2_bank = sl_bank_reg[s];
        rd2_cmask = sl_cmask_reg[s];
        rd2_data = sl_data_reg[s];
        rd2_valid = 1'b1;
        rd2_slot = s[2:0];
        rd2_kind = sl_kind_reg[s];
        rd2_dirty = sl_dirty_reg[s];
        rd2_defer = sl_defer_reg[s];
        rd2_rdneed = sl_rdneed_reg[s];
        rd2_check = sl_check_reg[s];
        rd2_tid = sl_tid_reg[s];
        rd2_start = sl_start_reg[s];
        rd2_start_part = sl_start_part_reg[s];
        rd2_line = sl_line_reg[s];
        rd2_way = sl_way_reg[s];
      end
    end

    // The group in its hit check asks for its read at once and drops it if the line misses.
    if (!rd_valid && tag_valid && tag_rdneed != {HALVES{1'b0}}) begin
      rd_valid = 1'b1;
      rd_slot  = tag_slot;
      rd_need  = tag_rdneed;
    end

    // A merge read goes beside the writes of other groups in halves they do not use. No older
    // group that holds its line writes the halves it reads, so none of their writes is pending.
    rd_clear = (rd_need & m_drb_wr_halves) == {HALVES{1'b0}};
    m_drb_rd_halves = (rd_valid && rd_clear) ? rd_need : {HALVES{1'b0}};
  end

  // The grant is read outside the request block, so that no simulator sees a loop through the
  // bank arbiter.
  wire rd_granted = rd_valid && rd_clear && ((rd_need & ~s_drg_gnt) == {HALVES{1'b0}});

  // ---------------------------------------------------------------------------
  // D3 DECODE, MERGE AND ENCODE
  // ---------------------------------------------------------------------------
  wire [UNITS*XLEN-1:0] merged;
  wire [UNITS*UNIT_CHECK_W-1:0] merged_check;
  wire [UNITS*XLEN-1:0] fixed_word;
  wire [UNITS*2-1:0] unit_single;
  wire [UNITS*2-1:0] unit_unc;
  wire [UNITS*2-1:0] unit_poisoned;
  wire [UNITS*2*`LVL_SYND_W-1:0] unit_synd;

  generate
    for (g = 0; g < UNITS; g = g + 1) begin : g_merge
      wire [2:0] bank = rd2_bank[g*3+:3];

      lvl_sq_merge u_merge (
          .s_old_data     (s_drr_data[bank*XLEN+:XLEN]),
          .s_old_check    (s_drr_check[bank*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .s_dirty        (rd2_dirty),
          .s_cmask        (rd2_cmask[g*`LVL_MASK_W+:`LVL_MASK_W]),
          .s_data         (rd2_data[g*XLEN+:XLEN]),
          .s_store_check  (rd2_check[g*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .m_data         (merged[g*XLEN+:XLEN]),
          .m_check        (merged_check[g*UNIT_CHECK_W+:UNIT_CHECK_W]),
          .m_old          (fixed_word[g*XLEN+:XLEN]),
          .m_single       (unit_single[g*2+:2]),
          .m_uncorrectable(unit_unc[g*2+:2]),
          .m_poisoned     (unit_poisoned[g*2+:2]),
          .m_syndrome     (unit_synd[g*2*`LVL_SYND_W+:2*`LVL_SYND_W])
      );
    end
  endgenerate

  // An AMO is always the first unit, so the other corrected words go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_fixed = ^fixed_word[UNITS*XLEN-1:XLEN];
  /* verilator lint_on UNUSEDSIGNAL */

  // Classes per half of the line, from any unit in its bank
  reg [HALVES-1:0] half_single;
  reg [HALVES-1:0] half_unc;
  reg [HALVES-1:0] half_poisoned;
  reg [HALVES*`LVL_SYND_W-1:0] half_synd;
  integer h;
  always @(*) begin
    half_single = {HALVES{1'b0}};
    half_unc = {HALVES{1'b0}};
    half_poisoned = {HALVES{1'b0}};
    half_synd = {HALVES * `LVL_SYND_W{1'b0}};
    for (h = 0; h < HALVES; h = h + 1) begin
      for (u = 0; u < UNITS; u = u + 1) begin
        if (rd2_bank[u*3+:3] == h[3:1]) begin
          half_single[h] = unit_single[u*2+h%2];
          half_unc[h] = unit_unc[u*2+h%2];
          half_poisoned[h] = unit_poisoned[u*2+h%2];
          half_synd[h*`LVL_SYND_W+:`LVL_SYND_W] = unit_synd[(u*2+h%2)*`LVL_SYND_W+:`LVL_SYND_W];
        end
      end
    end
  end

  // Outcome of the read
  wire [HALVES-1:0] read_single = half_single & rd2_rdneed;
  wire [HALVES-1:0] read_unc = half_unc & rd2_rdneed;
  wire [HALVES-1:0] read_lost = (half_poisoned | (rd2_dirty ? half_unc : {HALVES{1'b0}})) & rd2_rdneed;
  wire rd2_mnt = rd2_valid && rd2_kind == K_MAINT;
  reg [SLOTS-1:0] rd2_young;
  reg rd2_cancelled;
  always @(*) begin
    rd2_cancelled = 1'b0;
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (sl_state_reg[s] == S_RD2 && cancel_slot[s]) rd2_cancelled = 1'b1;
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      rd2_young[s] = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1)
      if (rd2_valid && rd2_slot == j[2:0] && sl_tid_reg[s] == rd2_tid && (j == s || older_reg[j*SLOTS+s]))
        rd2_young[s] = 1'b1;
    end
  end
  wire rd2_user = rd2_valid && !rd2_mnt;
  wire clean_unc = rd2_user && (rd2_kind == K_STORE || rd2_kind == K_AMO) && !rd2_dirty &&
                   read_unc != {HALVES{1'b0}};
  wire kill_next = clean_unc && !rd2_cancelled;
  wire amo_fault = rd2_user && rd2_kind == K_AMO && !clean_unc && read_lost != {HALVES{1'b0}};

  // Maintenance outcome, from the one half the group read
  reg [`LVL_MAINT_W-1:0] mnt_action;
  reg [`LVL_SYND_W-1:0] mnt_synd;
  always @(*) begin
    mnt_synd = {`LVL_SYND_W{1'b0}};
    for (h = 0; h < HALVES; h = h + 1) begin
      if (rd2_rdneed[h]) mnt_synd = half_synd[h*`LVL_SYND_W+:`LVL_SYND_W];
    end
    if (read_single != {HALVES{1'b0}}) mnt_action = `LVL_MAINT_SCRUB;
    else if (read_unc != {HALVES{1'b0}})
      mnt_action = rd2_dirty ? `LVL_MAINT_DIRTY : `LVL_MAINT_CLEAN;
    else mnt_action = `LVL_MAINT_NONE;
  end
  wire mnt_write = mnt_action == `LVL_MAINT_SCRUB || mnt_action == `LVL_MAINT_DIRTY;

  // Error reports of store groups and AMOs
  assign m_dde_valid = rd2_user ? (read_single | read_unc) : {HALVES{1'b0}};
  assign m_dde_uncorrectable = rd2_user ? read_unc : {HALVES{1'b0}};
  assign m_dde_poison = (rd2_user && rd2_kind == K_STORE && rd2_dirty) ? read_unc : {HALVES{1'b0}};
  assign m_dde_syndrome = half_synd;
  assign m_dde_set = rd2_line[`LVL_SET_W-1:0];
  assign m_dde_way = rd2_way;
  assign m_dde_line = rd2_line;
  assign m_dde_reader = (rd2_kind == K_AMO) ? `LVL_READER_AMO : `LVL_READER_DRAIN;


  // ---------------------------------------------------------------------------
  // AMO COMPUTE
  // ---------------------------------------------------------------------------
  reg [XLEN-1:0] calc_word;
  reg [XLEN-1:0] calc_opnd;
  reg [2:0] calc_offset;
  reg [`LVL_AMO_W-1:0] calc_func;
  reg [`LVL_SIZE_W-1:0] calc_size;
  reg [XLEN-1:0] calc_old;
  reg [XLEN-1:0] calc_result;
  always @(*) begin
    calc_word   = {XLEN{1'b0}};
    calc_opnd   = {XLEN{1'b0}};
    calc_offset = 3'd0;
    calc_func   = {`LVL_AMO_W{1'b0}};
    calc_size   = {`LVL_SIZE_W{1'b0}};
    for (s = SLOTS - 1; s >= 0; s = s - 1) begin
      if (sl_state_reg[s] == S_CALC) begin
        calc_word   = sl_old_reg[s];
        calc_opnd   = sl_data_reg[s][XLEN-1:0];
        calc_offset = sl_offset_reg[s];
        calc_func   = sl_func_reg[s];
        calc_size   = sl_size_reg[s];
      end
    end
    calc_old   = calc_word >> {calc_offset, 3'b000};
    m_alu_func = calc_func;
    m_alu_size = calc_size;
    m_alu_old  = calc_old;
    m_alu_opnd = calc_opnd >> {calc_offset, 3'b000};
    if (calc_size == `LVL_SIZE_D) calc_result = calc_old;
    else calc_result = {{32{calc_old[31]}}, calc_old[31:0]};
  end

  // Outside the operand block for the same reason, through the AMO ALU.
  wire [XLEN-1:0] calc_new_lanes = s_alu_new << {calc_offset, 3'b000};

  // AMO result encoded after the ALU. An AMO covers whole halves.
  wire [UNIT_CHECK_W-1:0] calc_check;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_amo_code
      /* verilator lint_off PINCONNECTEMPTY */
      lvl_secded u_encode (
          .s_data         (calc_new_lanes[g*32+:32]),
          .s_check        ({CHECK_W{1'b0}}),
          .s_poison       (1'b0),
          .m_check        (calc_check[g*CHECK_W+:CHECK_W]),
          .m_data         (),
          .m_single       (),
          .m_uncorrectable(),
          .m_poisoned     (),
          .m_syndrome     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate


  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign m_rd_granted = rd_granted;
  assign m_rd_slot = rd_slot;
  assign m_rd1_set = rd1_set;
  assign m_rd1_way = rd1_way;
  assign m_rd2_slot = rd2_slot;
  assign m_rd2_user = rd2_user;
  assign m_rd2_defer = rd2_defer;
  assign m_rd2_tid = rd2_tid;
  assign m_rd2_start = rd2_start;
  assign m_rd2_start_part = rd2_start_part;
  assign m_rd2_set = rd2_line[`LVL_SET_W-1:0];
  assign m_rd2_way = rd2_way;
  assign m_rd2_young = rd2_young;
  assign m_rd2_cancelled = rd2_cancelled;
  assign m_merged = merged;
  assign m_merged_check = merged_check;
  assign m_fixed_word = fixed_word[XLEN-1:0];
  assign m_clean_unc = clean_unc;
  assign m_kill_next = kill_next;
  assign m_amo_fault = amo_fault;
  assign m_mnt_action = mnt_action;
  assign m_mnt_synd = mnt_synd;
  assign m_mnt_write = mnt_write;
  assign m_calc_new_lanes = calc_new_lanes;
  assign m_calc_check = calc_check;
  assign m_calc_result = calc_result;

endmodule
