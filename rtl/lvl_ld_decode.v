// LS2 decode of the two halves of a load pass's bank word.
`include "lvl_defs.vh"

module lvl_ld_decode (
    input  wire [                    `LVL_XLEN-1:0] s_dcr_data,
    input  wire [`LVL_BANK_HALVES*`LVL_CHECK_W-1:0] s_dcr_check,
    output wire [                    `LVL_XLEN-1:0] m_data,           // corrected
    output wire [             `LVL_BANK_HALVES-1:0] m_corrected,
    output wire [             `LVL_BANK_HALVES-1:0] m_uncorrectable,
    output wire [             `LVL_BANK_HALVES-1:0] m_poisoned,
    output wire [ `LVL_BANK_HALVES*`LVL_SYND_W-1:0] m_syndrome
);

  localparam HALF_W = `LVL_HALF_W;
  localparam CHECK_W = `LVL_CHECK_W;
  localparam SYND_W = `LVL_SYND_W;

  genvar half;
  generate
    for (half = 0; half < `LVL_BANK_HALVES; half = half + 1) begin : g_half
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHECK_W-1:0] unused_check;
      /* verilator lint_on UNUSEDSIGNAL */

      lvl_secded u_secded (
          .s_data         (s_dcr_data[half*HALF_W+:HALF_W]),
          .s_check        (s_dcr_check[half*CHECK_W+:CHECK_W]),
          .s_poison       (1'b0),
          .m_check        (unused_check),
          .m_data         (m_data[half*HALF_W+:HALF_W]),
          .m_single       (m_corrected[half]),
          .m_uncorrectable(m_uncorrectable[half]),
          .m_poisoned     (m_poisoned[half]),
          .m_syndrome     (m_syndrome[half*SYND_W+:SYND_W])
      );
    end
  endgenerate

endmodule
