// Drain writes go only into lines held E or M, scrubs only correct, and no fill lands under a maintenance write.
`include "lvl_defs.vh"

module lvl_write_unique_chk (
    input logic clk,
    input logic rst,

    // DRAIN WRITES
    input logic [                `LVL_HALVES-1:0] drain_wr,
    input logic [     `LVL_BANKS*`LVL_SET_W-1:0] s_drb_bank_set,
    input logic [     `LVL_BANKS*`LVL_WAY_W-1:0] s_drb_bank_way,
    input logic [             `LVL_HALVES*32-1:0] s_drb_wdata,
    input logic [`LVL_HALVES*`LVL_CHECK_W-1:0] s_drb_check,

    // BANK ACCESSES
    input logic [                    `LVL_HALVES-1:0] drain_rd,
    input logic [                     `LVL_SET_W-1:0] s_drb_set,
    input logic [                     `LVL_WAY_W-1:0] s_drb_way,
    input logic [                    `LVL_HALVES-1:0] bank_we,
    input logic [`LVL_HALVES*`LVL_BANK_ADDR_W-1:0] bank_addr,
    input logic [                 `LVL_HALVES*32-1:0] bank_rdata,
    input logic [     `LVL_HALVES*`LVL_CHECK_W-1:0] bank_rcheck,

    // VISIBILITY
    input logic [              2-1:0] m_vis_valid,
    input logic [  2*`LVL_PA_W-1:0] m_vis_addr,
    input logic [2*`LVL_MASK_W-1:0] m_vis_mask
);

  // REFERENCE CODE
  // Check-bit masks as the specification gives them, kept apart from the codec.
  localparam logic [31:0] MASKS[7] = '{
      32'h0894965B,
      32'h11292AAD,
      32'h224E4D36,
      32'h447071C7,
      32'h878381F8,
      32'hF803FE00,
      32'hFFFC0000
  };

  function automatic logic [6:0] encode(input logic [31:0] data);
    for (int j = 0; j < 7; j++) encode[j] = ^(data & MASKS[j]);
  endfunction

  function automatic logic [6:0] column(input int i);
    for (int j = 0; j < 7; j++) column[j] = MASKS[j][i];
  endfunction

  // Data bits of a corrected word, or x when the word is clean or cannot be corrected.
  function automatic logic [31:0] corrected(input logic [38:0] word);
    logic [6:0] syndrome = word[38:32] ^ encode(word[31:0]);
    corrected = 'x;
    if ($countones(syndrome) == 1) corrected = word[31:0];
    for (int i = 0; i < 32; i++) begin
      if (syndrome == column(i)) corrected = word[31:0] ^ (32'd1 << i);
    end
  endfunction

  function automatic bit uncorrectable(input logic [38:0] word);
    logic [6:0] syndrome = word[38:32] ^ encode(word[31:0]);
    uncorrectable = syndrome != 0 && syndrome != 7'h7F && $countones(syndrome) != 1;
    for (int i = 0; i < 32; i++) begin
      if (syndrome == column(i)) uncorrectable = 0;
    end
  endfunction

  // STORE AND MAINTENANCE HALVES
  // Every store, AMO and SC write has a visibility record in its write cycle, so a drain write
  // of a half that no record covers is a maintenance write.
  logic [`LVL_HALVES-1:0] visible;
  always_comb begin
    visible = '0;
    for (int r = 0; r < 2; r++) begin
      automatic logic [2:0] bank = m_vis_addr[r*`LVL_PA_W+3+:3];
      if (m_vis_valid[r]) begin
        if (m_vis_mask[r*`LVL_MASK_W+:4] != 0) visible[2*bank] = 1;
        if (m_vis_mask[r*`LVL_MASK_W+4+:4] != 0) visible[2*bank+1] = 1;
      end
    end
  end

  wire [`LVL_HALVES-1:0] store_wr = drain_wr & visible;
  wire [`LVL_HALVES-1:0] maint_wr = drain_wr & ~visible;

  logic [`LVL_HALVES-1:0] held;
  logic [`LVL_HALVES*`LVL_MESI_W-1:0] half_state;
  always_comb begin
    for (int h = 0; h < `LVL_HALVES; h++) begin
      automatic logic [`LVL_SET_W-1:0] set = s_drb_bank_set[(h/2)*`LVL_SET_W+:`LVL_SET_W];
      automatic logic [`LVL_WAY_W-1:0] way = s_drb_bank_way[(h/2)*`LVL_WAY_W+:`LVL_WAY_W];
      automatic logic [`LVL_MESI_W-1:0] state =
          u_dcache.u_state.state_reg[set][way*`LVL_MESI_W+:`LVL_MESI_W];
      half_state[h*`LVL_MESI_W+:`LVL_MESI_W] = state;
      held[h] = state == `LVL_MESI_E || state == `LVL_MESI_M;
    end
  end

  // MAINTENANCE WRITES
  // The drain's last read of each half is kept until the half is written again, so that a
  // maintenance write can be compared with what its group read.
  localparam WORDS = `LVL_HALVES << `LVL_BANK_ADDR_W;
  logic [38:0] last_read[WORDS];
  bit last_read_valid[WORDS];
  logic [`LVL_HALVES-1:0] read_pending_reg;
  logic [`LVL_BANK_ADDR_W-1:0] read_addr_reg;

  // Whether maintenance write h is a scrub or a dirty recovery of the word its group read.
  function automatic bit maint_write_ok(input int h);
    logic [`LVL_SET_W-1:0] set = s_drb_bank_set[(h/2)*`LVL_SET_W+:`LVL_SET_W];
    logic [`LVL_WAY_W-1:0] way = s_drb_bank_way[(h/2)*`LVL_WAY_W+:`LVL_WAY_W];
    int key = (h << `LVL_BANK_ADDR_W) + {way, set};
    logic [31:0] data = s_drb_wdata[h*32+:32];
    logic [6:0] check = s_drb_check[h*`LVL_CHECK_W+:`LVL_CHECK_W];
    logic [`LVL_MESI_W-1:0] state = half_state[h*`LVL_MESI_W+:`LVL_MESI_W];
    logic [38:0] old = last_read[key];
    if (!last_read_valid[key] || state == `LVL_MESI_I) return 0;
    if (check == encode(data)) return corrected(old) === data;
    if (check == (encode(data) ^ 7'h7F))
      return state == `LVL_MESI_M && uncorrectable(old) && data == old[31:0];
    return 0;
  endfunction

  // A scrub or recovery write changes no line state, so the state it saw is there a cycle later.
  logic [`LVL_HALVES-1:0] maint_wr_reg;
  logic [`LVL_HALVES*`LVL_MESI_W-1:0] maint_state_reg;
  logic [`LVL_HALVES*`LVL_BANK_ADDR_W-1:0] maint_addr_reg;

  function automatic bit maint_state_kept(input int h);
    logic [`LVL_BANK_ADDR_W-1:0] addr = maint_addr_reg[h*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W];
    logic [`LVL_WAY_W-1:0] way = addr[`LVL_BANK_ADDR_W-1:`LVL_SET_W];
    return u_dcache.u_state.state_reg[addr[`LVL_SET_W-1:0]][way*`LVL_MESI_W+:`LVL_MESI_W] ==
        maint_state_reg[h*`LVL_MESI_W+:`LVL_MESI_W];
  endfunction

  // CHECKS
  // Made at the clock edge before the arrays and the state change, and then the kept reads
  // are updated.
  always @(posedge clk) begin
    if (!rst) begin
      a_write_unique :
      assert ((store_wr & ~held) == '0)
      else $error("store write of a line not held E or M (halves %h)", store_wr & ~held);

      a_maint_one_half :
      assert ($countones(maint_wr) <= 1)
      else $error("maintenance writes of several halves in one cycle (%h)", maint_wr);

      for (int h = 0; h < `LVL_HALVES; h++) begin
        if (maint_wr[h]) begin
          a_maint_corrects :
          assert (maint_write_ok(h))
          else $error("maintenance write of half %0d is no scrub or dirty recovery of the word read", h);
        end
        if (maint_wr_reg[h]) begin
          a_maint_keeps_state :
          assert (maint_state_kept(h))
          else $error("maintenance write of half %0d changed the line state", h);
        end
      end
    end

    for (int h = 0; h < `LVL_HALVES; h++) begin
      automatic int read_key = (h << `LVL_BANK_ADDR_W) + read_addr_reg;
      automatic int write_key = (h << `LVL_BANK_ADDR_W) +
          bank_addr[h*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W];
      if (!rst && read_pending_reg[h]) begin
        last_read[read_key] = {bank_rcheck[h*`LVL_CHECK_W+:`LVL_CHECK_W], bank_rdata[h*32+:32]};
        last_read_valid[read_key] = 1;
      end
      if (bank_we[h]) last_read_valid[write_key] = 0;
      maint_addr_reg[h*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W] <= {
        s_drb_bank_way[(h/2)*`LVL_WAY_W+:`LVL_WAY_W], s_drb_bank_set[(h/2)*`LVL_SET_W+:`LVL_SET_W]
      };
    end
    read_pending_reg <= rst ? '0 : (drain_rd & ~bank_we);
    read_addr_reg <= {s_drb_way, s_drb_set};
    maint_wr_reg <= rst ? '0 : maint_wr;
    maint_state_reg <= half_state;
  end

  // COVERAGE
  c_maint_write_s :
  cover property (@(posedge clk) disable iff (rst) (maint_wr & ~held) != 0);

  c_maint_write_m :
  cover property (@(posedge clk) disable iff (rst) (maint_wr & held) != 0);

endmodule

bind lvl_top lvl_write_unique_chk u_write_unique_chk (
    .clk           (clk),
    .rst           (rst),
    .drain_wr      (u_dcache.drain_wr),
    .s_drb_bank_set(u_dcache.s_drb_bank_set),
    .s_drb_bank_way(u_dcache.s_drb_bank_way),
    .s_drb_wdata   (u_dcache.s_drb_wdata),
    .s_drb_check   (u_dcache.s_drb_check),
    .drain_rd      (u_dcache.own_drain_rd_reg),
    .s_drb_set     (u_dcache.s_drb_set),
    .s_drb_way     (u_dcache.s_drb_way),
    .bank_we       (u_dcache.bank_we),
    .bank_addr     (u_dcache.bank_addr),
    .bank_rdata    (u_dcache.bank_rdata),
    .bank_rcheck   (u_dcache.bank_rcheck),
    .m_vis_valid   (m_vis_valid),
    .m_vis_addr    (m_vis_addr),
    .m_vis_mask    (m_vis_mask)
);

// No fill writes the way of a maintenance group between its read and its write.
module lvl_sq_fill_chk #(
    parameter SLOTS = 6
) (
    input logic clk,
    input logic rst,

    input logic [          SLOTS*4-1:0] fl_state,
    input logic [SLOTS*`LVL_LINE_W-1:0] fl_line,
    input logic [ SLOTS*`LVL_WAY_W-1:0] fl_way,
    input logic [            SLOTS-1:0] sl_mnt,
    input logic [                  2:0] wa_slot,
    input logic                         wa_go,

    input logic [   `LVL_HALVES-1:0] fill_we,
    input logic [    `LVL_SET_W-1:0] fbw_set,
    input logic [    `LVL_WAY_W-1:0] fbw_way,
    input logic                      fil_valid,
    input logic                      fil_tag_we,
    input logic                      fil_repair,
    input logic [    `LVL_SET_W-1:0] fil_set,
    input logic [    `LVL_WAY_W-1:0] fil_way
);

  localparam logic [3:0] S_RD1 = 4'd4;
  localparam logic [3:0] S_RD2 = 4'd5;
  localparam logic [3:0] S_WRITE = 4'd7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // BANK CYCLES
  // Every access here is taken in the cycle in which the arrays see it. The group reads its
  // half in its first read stage, the write stage writes the banks in the cycle after its
  // grant, and a fill beat is written with its own set and way in the cycle after its bank
  // request.
  logic mnt_write;
  logic [`LVL_SET_W-1:0] mnt_set;
  logic [`LVL_WAY_W-1:0] mnt_way;

  // The tag arrays take a fill's tag in the cycle after it, so it counts in both.
  logic fil_last;
  logic [`LVL_SET_W-1:0] fil_last_set;
  logic [`LVL_WAY_W-1:0] fil_last_way;

  wire fill_write = fill_we != '0;

  function automatic logic fill_meets(input logic [`LVL_SET_W-1:0] set,
                                      input logic [`LVL_WAY_W-1:0] way);
    return (fill_write && fbw_set == set && fbw_way == way) ||
        (fil_valid && !fil_repair && fil_set == set && fil_way == way) ||
        (fil_last && fil_last_set == set && fil_last_way == way);
  endfunction

  // WINDOW FROM READ TO WRITE
  logic in_window;
  logic granted;
  logic fill_hit;
  logic [`LVL_SET_W-1:0] grant_set;
  logic [`LVL_WAY_W-1:0] grant_way;
  always_comb begin
    in_window = mnt_write;
    granted   = 1'b0;
    fill_hit  = mnt_write && fill_meets(mnt_set, mnt_way);
    grant_set = '0;
    grant_way = '0;
    for (int s = 0; s < SLOTS; s++) begin
      automatic logic [`LVL_SET_W-1:0] set = fl_line[s*`LVL_LINE_W+:`LVL_SET_W];
      automatic logic [`LVL_WAY_W-1:0] way = fl_way[s*`LVL_WAY_W+:`LVL_WAY_W];
      if (sl_mnt[s] && (fl_state[s*4+:4] == S_RD1 || fl_state[s*4+:4] == S_RD2 ||
                        fl_state[s*4+:4] == S_WRITE)) begin
        in_window = 1'b1;
        if (fl_state[s*4+:4] == S_WRITE && wa_go && wa_slot == 3'(s)) begin
          granted   = 1'b1;
          grant_set = set;
          grant_way = way;
        end
        if (fill_meets(set, way)) fill_hit = 1'b1;
      end
    end
  end

  logic fill_seen;
  always_ff @(posedge clk) begin
    fil_last <= !rst && fil_valid && fil_tag_we && !fil_repair;
    fil_last_set <= fil_set;
    fil_last_way <= fil_way;
    mnt_write <= !rst && granted;
    mnt_set <= grant_set;
    mnt_way <= grant_way;
    if (rst || !in_window) fill_seen <= 1'b0;
    else if (fill_hit) fill_seen <= 1'b1;
  end

  // CHECKS
  a_mnt_no_fill_write :
  assert property (mnt_write |-> !fill_seen && !fill_hit);

  c_mnt_fill_in_window :
  cover property (in_window && fill_hit);

endmodule

bind lvl_top lvl_sq_fill_chk u_sq_fill_chk (
    .clk       (clk),
    .rst       (rst),
    .fl_state  (u_sq.u_drain.u_group.fl_state),
    .fl_line   (u_sq.u_drain.u_group.fl_line),
    .fl_way    (u_sq.u_drain.u_group.fl_way),
    .sl_mnt    (u_sq.u_drain.u_group.sl_mnt),
    .wa_slot   (u_sq.u_drain.u_group.wa_slot),
    .wa_go     (u_sq.u_drain.u_group.wa_go),
    .fill_we   (u_dcache.own_fill_reg),
    .fbw_set   (u_dcache.s_fbw_set),
    .fbw_way   (u_dcache.s_fbw_way),
    .fil_valid (u_dcache.s_fil_valid),
    .fil_tag_we(u_dcache.s_fil_tag_we),
    .fil_repair(u_dcache.s_fil_repair),
    .fil_set   (u_dcache.s_fil_set),
    .fil_way   (u_dcache.s_fil_way)
);
