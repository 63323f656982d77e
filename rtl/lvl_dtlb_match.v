// Sum-addressed page match of base plus offset against a set of DTLB tags.
`include "lvl_defs.vh"

module lvl_dtlb_match #(
    parameter ENTRIES = 48
) (
    input  wire [`LVL_PAGE_OFF_W+`LVL_VPN_W-1:0] s_base,    // VA bits that reach the page number
    input  wire [                `LVL_OFF_W-1:0] s_offset,
    input  wire [        ENTRIES*`LVL_VPN_W-1:0] s_vpn,
    input  wire [       ENTRIES*`LVL_PGSZ_W-1:0] s_size,
    output wire [                   ENTRIES-1:0] m_match
);

  localparam VPN_W = `LVL_VPN_W;
  localparam BIT_2M = 21 - `LVL_PAGE_OFF_W;  // VPN bit of VA[21]
  localparam BIT_1G = 30 - `LVL_PAGE_OFF_W;  // VPN bit of VA[30]

  // CARRIES OF THE PAGE-OFFSET ADD
  // The offset is sign-extended, so every addend bit above the page offset
  // equals its sign. The carries into VA[21] and VA[30] then need only an
  // AND or OR of the base bits in between, not an adder.
  wire                     sign = s_offset[`LVL_OFF_W-1];
  // Only the carry out of the page-offset add is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LVL_PAGE_OFF_W:0] low_sum = {1'b0, s_base[`LVL_PAGE_OFF_W-1:0]} + {1'b0, s_offset};
  /* verilator lint_on UNUSEDSIGNAL */
  wire                     carry_12 = low_sum[`LVL_PAGE_OFF_W];
  wire [              8:0] base_mid = s_base[20:12];
  wire [             17:0] base_wide = s_base[29:12];
  wire                     carry_21 = sign ? (carry_12 | (|base_mid)) : (carry_12 & (&base_mid));
  wire                     carry_30 = sign ? (carry_12 | (|base_wide)) : (carry_12 & (&base_wide));

  wire [        VPN_W-1:0] addend_a = s_base[`LVL_PAGE_OFF_W+VPN_W-1:`LVL_PAGE_OFF_W];
  wire [        VPN_W-1:0] addend_b = {VPN_W{sign}};

  // PER-ENTRY COMPARE
  // A + B + cin == K holds exactly when every bit of A ^ B ^ K equals the
  // carry that K implies at the bit below, (A & B) | ((A | B) & ~K).
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [VPN_W-1:0] key = s_vpn[e*VPN_W+:VPN_W];
      wire [`LVL_PGSZ_W-1:0] size = s_size[e*`LVL_PGSZ_W+:`LVL_PGSZ_W];
      wire [VPN_W-1:0] half_sum = addend_a ^ addend_b ^ key;
      // The carry out of the top page-number bit is not compared.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [VPN_W-1:0] implied_carry = (addend_a & addend_b) | ((addend_a | addend_b) & ~key);
      /* verilator lint_on UNUSEDSIGNAL */
      wire [VPN_W-1:0] bit_ok = ~(half_sum ^{implied_carry[VPN_W-2:0], carry_12});

      wire upper_ok = &bit_ok[VPN_W-1:BIT_1G+1];
      wire mid_ok = &bit_ok[BIT_1G-1:BIT_2M+1];
      wire low_ok = &bit_ok[BIT_2M-1:0];
      wire bit_1g_ok = ~(half_sum[BIT_1G] ^ carry_30);
      wire bit_2m_ok = ~(half_sum[BIT_2M] ^ carry_21);

      reg hit;
      always @(*) begin
        case (size)
          `LVL_PGSZ_1G: hit = upper_ok & bit_1g_ok;
          `LVL_PGSZ_2M: hit = upper_ok & bit_ok[BIT_1G] & mid_ok & bit_2m_ok;
          default:      hit = upper_ok & bit_ok[BIT_1G] & mid_ok & bit_ok[BIT_2M] & low_ok;
        endcase
      end
      assign m_match[e] = hit;
    end
  endgenerate

endmodule
