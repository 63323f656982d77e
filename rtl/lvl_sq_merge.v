// Drain D3 for one write unit: decode of the bank word, merge of the group's bytes and encode.
`include "lvl_defs.vh"

module lvl_sq_merge (
    input wire [     `LVL_XLEN-1:0] s_old_data,    // bank word as read
    input wire [2*`LVL_CHECK_W-1:0] s_old_check,
    input wire                      s_dirty,       // line in M under the lock
    input wire [   `LVL_MASK_W-1:0] s_cmask,       // bytes the group writes in this bank
    input wire [     `LVL_XLEN-1:0] s_data,
    input wire [2*`LVL_CHECK_W-1:0] s_store_check, // code of the group's bytes alone

    output wire [     `LVL_XLEN-1:0] m_data,           // merge over the corrected word
    output wire [2*`LVL_CHECK_W-1:0] m_check,
    output wire [     `LVL_XLEN-1:0] m_old,            // corrected word
    output wire [               1:0] m_single,
    output wire [               1:0] m_uncorrectable,  // poisoned halves excluded
    output wire [               1:0] m_poisoned,
    output wire [ 2*`LVL_SYND_W-1:0] m_syndrome
);

  localparam CHECK_W = `LVL_CHECK_W;
  localparam HALF_W = `LVL_HALF_W;

  wire [`LVL_XLEN-1:0] keep;
  genvar b;
  generate
    for (b = 0; b < `LVL_MASK_W; b = b + 1) begin : g_keep
      assign keep[b*8+:8] = {8{~s_cmask[b]}};
    end
  endgenerate

  // PER HALF
  // The code of the merged half is the code of the kept old bytes, taken straight from the
  // read, XORed with the code of the group's bytes. A corrected bit in a kept byte changes the
  // code by its column, which equals the syndrome, so the syndrome is XORed in as well.
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      wire [HALF_W-1:0] raw = s_old_data[h*HALF_W+:HALF_W];
      wire [HALF_W-1:0] kept = keep[h*HALF_W+:HALF_W];
      wire [HALF_W-1:0] fixed;
      wire [CHECK_W-1:0] syndrome;
      wire single;
      wire uncorrectable;
      wire poisoned;
      wire [CHECK_W-1:0] kept_check;

      // Decode
      /* verilator lint_off PINCONNECTEMPTY */
      lvl_secded u_decode (
          .s_data         (raw),
          .s_check        (s_old_check[h*CHECK_W+:CHECK_W]),
          .s_poison       (1'b0),
          .m_check        (),
          .m_data         (fixed),
          .m_single       (single),
          .m_uncorrectable(uncorrectable),
          .m_poisoned     (poisoned),
          .m_syndrome     (syndrome)
      );

      // Code of the kept old bytes
      lvl_secded u_kept (
          .s_data         (raw & kept),
          .s_check        ({CHECK_W{1'b0}}),
          .s_poison       (1'b0),
          .m_check        (kept_check),
          .m_data         (),
          .m_single       (),
          .m_uncorrectable(),
          .m_poisoned     (),
          .m_syndrome     ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      wire kept_flip = |((fixed ^ raw) & kept);
      wire whole = kept == {HALF_W{1'b0}};
      wire lost = poisoned || (uncorrectable && s_dirty);

      // A partial write into a lost half stays poisoned, and a whole-half write clears it.
      assign m_check[h*CHECK_W+:CHECK_W] = s_store_check[h*CHECK_W+:CHECK_W] ^ kept_check ^
          (kept_flip ? syndrome : {CHECK_W{1'b0}}) ^ {CHECK_W{lost && !whole}};
      assign m_data[h*HALF_W+:HALF_W] = (fixed & kept) | (s_data[h*HALF_W+:HALF_W] & ~kept);
      assign m_old[h*HALF_W+:HALF_W] = fixed;
      assign m_single[h] = single;
      assign m_uncorrectable[h] = uncorrectable && !poisoned;
      assign m_poisoned[h] = poisoned;
      assign m_syndrome[h*CHECK_W+:CHECK_W] = syndrome;
    end
  endgenerate

endmodule
