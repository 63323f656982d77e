// L1D bank-half arbiter for the access two cycles ahead.
`include "lvl_defs.vh"

module lvl_bank_arb (
    // FILL WRITE
    input fbw_valid,
    input fbw_part,

    // VICTIM AND PROBE READ
    input  mrd_valid,
    input  mrd_part,
    output mrd_gnt,

    // DRAIN
    input  [`LVL_HALVES-1:0] drb_rd_halves,
    input  [`LVL_HALVES-1:0] drb_wr_halves,
    input                    drb_urgent,
    output [`LVL_HALVES-1:0] drb_gnt,

    // LOAD PIPES
    input  [                   1:0] ld_valid,
    input  [     2*`LVL_BANK_W-1:0] ld_bank,
    input  [                   3:0] ld_halves,
    input  [2*`LVL_VADDR_IDX_W-1:0] ld_word_va,
    output [                   1:0] ld_gnt,
    output [                   1:0] ld_bank_ok,

    // HALF OWNERS FOR THE ACCESS
    output [`LVL_HALVES-1:0] own_fill,
    output [`LVL_HALVES-1:0] own_mrd,
    output [`LVL_HALVES-1:0] own_drain_rd,
    output [`LVL_HALVES-1:0] own_drain_wr,
    output [`LVL_HALVES-1:0] own_ld0,
    output [`LVL_HALVES-1:0] own_ld1,
    output [`LVL_HALVES-1:0] shared_ld1
);

  localparam PART_HALVES = `LVL_HALVES / 2;

  function [`LVL_HALVES-1:0] part_mask;
    input part;
    begin
      part_mask = part ? {{PART_HALVES{1'b1}}, {PART_HALVES{1'b0}}} :
                         {{PART_HALVES{1'b0}}, {PART_HALVES{1'b1}}};
    end
  endfunction

  // Every half of a bank that the drain asks for is granted together.
  function [`LVL_HALVES-1:0] drain_grant;
    input [`LVL_HALVES-1:0] want;
    input [`LVL_HALVES-1:0] taken;
    integer bank;
    begin
      drain_grant = {`LVL_HALVES{1'b0}};
      for (bank = 0; bank < `LVL_BANKS; bank = bank + 1) begin
        if ((want[bank*2+:2] & taken[bank*2+:2]) == 2'b00) begin
          drain_grant[bank*2+:2] = want[bank*2+:2];
        end
      end
    end
  endfunction

  function [`LVL_HALVES-1:0] half_mask;
    input [`LVL_BANK_W-1:0] bank;
    input [1:0] halves;
    integer b;
    begin
      half_mask = {`LVL_HALVES{1'b0}};
      for (b = 0; b < `LVL_BANKS; b = b + 1) begin
        if (bank == b[`LVL_BANK_W-1:0]) begin
          half_mask[b*2+:2] = halves;
        end
      end
    end
  endfunction

  // FILL AND MISS READS
  wire [`LVL_HALVES-1:0] fill_halves = fbw_valid ? part_mask(fbw_part) : {`LVL_HALVES{1'b0}};
  wire [`LVL_HALVES-1:0] mrd_want = mrd_valid ? part_mask(mrd_part) : {`LVL_HALVES{1'b0}};
  wire mrd_ok = mrd_valid && ((mrd_want & fill_halves) == {`LVL_HALVES{1'b0}});
  wire [`LVL_HALVES-1:0] mrd_halves = mrd_ok ? mrd_want : {`LVL_HALVES{1'b0}};
  wire [`LVL_HALVES-1:0] taken_miss = fill_halves | mrd_halves;

  // URGENT DRAIN
  wire [`LVL_HALVES-1:0] drain_want = drb_rd_halves | drb_wr_halves;
  wire [`LVL_HALVES-1:0] urgent_fit = drain_grant(drain_want, taken_miss);
  wire [`LVL_HALVES-1:0] urgent_gnt = drb_urgent ? urgent_fit : {`LVL_HALVES{1'b0}};
  wire [`LVL_HALVES-1:0] taken_urgent = taken_miss | urgent_gnt;

  // LOAD PIPE 0
  wire [`LVL_BANK_W-1:0] bank0 = ld_bank[0+:`LVL_BANK_W];
  wire [`LVL_BANK_W-1:0] bank1 = ld_bank[`LVL_BANK_W+:`LVL_BANK_W];
  wire [`LVL_HALVES-1:0] want0 = ld_valid[0] ? half_mask(
      bank0, ld_halves[1:0]
  ) : {`LVL_HALVES{1'b0}};
  wire [`LVL_HALVES-1:0] want1 = ld_valid[1] ? half_mask(
      bank1, ld_halves[3:2]
  ) : {`LVL_HALVES{1'b0}};
  // A load that loses its bank still reads its tags, so a miss is found on
  // this pass and only a hit has to come back for the data.
  wire bank_ok0 = ld_valid[0] && ((want0 & taken_urgent) == {`LVL_HALVES{1'b0}});
  wire [`LVL_HALVES-1:0] halves0 = bank_ok0 ? want0 : {`LVL_HALVES{1'b0}};

  // LOAD PIPE 1
  // Pipe 1 may use a half that pipe 0 reads only for the same word, and then
  // reads it with pipe 0's way.
  wire [`LVL_VADDR_IDX_W-1:0] word0 = ld_word_va[0+:`LVL_VADDR_IDX_W];
  wire [`LVL_VADDR_IDX_W-1:0] word1 = ld_word_va[`LVL_VADDR_IDX_W+:`LVL_VADDR_IDX_W];
  wire same_word = (word0 == word1);
  wire [`LVL_HALVES-1:0] share1 = same_word ? (want1 & halves0) : {`LVL_HALVES{1'b0}};
  wire [`LVL_HALVES-1:0] alone1 = want1 & ~share1;
  wire bank_ok1 = ld_valid[1] && ((alone1 & (taken_urgent | halves0)) == {`LVL_HALVES{1'b0}});
  wire [`LVL_HALVES-1:0] halves1 = bank_ok1 ? alone1 : {`LVL_HALVES{1'b0}};

  // ORDINARY DRAIN
  wire [`LVL_HALVES-1:0] taken_load = taken_urgent | halves0 | halves1;
  wire [`LVL_HALVES-1:0] lazy_fit = drain_grant(drain_want, taken_load);
  wire [`LVL_HALVES-1:0] lazy_gnt = drb_urgent ? {`LVL_HALVES{1'b0}} : lazy_fit;
  wire [`LVL_HALVES-1:0] drain_gnt = urgent_gnt | lazy_gnt;

  // GRANTS
  assign mrd_gnt      = mrd_ok;
  assign drb_gnt      = drain_gnt;
  assign ld_gnt       = ld_valid;
  assign ld_bank_ok   = {bank_ok1, bank_ok0};
  assign own_fill     = fill_halves;
  assign own_mrd      = mrd_halves;
  assign own_drain_rd = drain_gnt & drb_rd_halves;
  assign own_drain_wr = drain_gnt & drb_wr_halves;
  assign own_ld0      = halves0;
  assign own_ld1      = halves1;
  assign shared_ld1   = bank_ok1 ? share1 : {`LVL_HALVES{1'b0}};

endmodule
