// L1D data array: eight banks of two halves, each half 512 words of data and check bits.
`include "lvl_defs.vh"

module lvl_dcache_data (
    input                                     clk,
    input  [                 `LVL_HALVES-1:0] en,
    input  [                 `LVL_HALVES-1:0] we,
    input  [`LVL_HALVES*`LVL_BANK_ADDR_W-1:0] addr,
    input  [     `LVL_HALVES*`LVL_HALF_W-1:0] wdata,
    input  [    `LVL_HALVES*`LVL_CHECK_W-1:0] wcheck,
    output [     `LVL_HALVES*`LVL_HALF_W-1:0] rdata,
    output [    `LVL_HALVES*`LVL_CHECK_W-1:0] rcheck
);

  localparam HALF_DEPTH = 1 << `LVL_BANK_ADDR_W;

  // The check bits of a half sit in an array of their own with the same
  // address, enable and write, so a store never needs a write mask. That
  // array is under the flop limit and is mapped to a macro on purpose.
  genvar half;
  generate
    for (half = 0; half < `LVL_HALVES; half = half + 1) begin : g_half
      wire [`LVL_BANK_ADDR_W-1:0] half_addr = addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W];

      lvl_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(`LVL_HALF_W)
      ) u_ram (
          .clk  (clk),
          .en   (en[half]),
          .we   (we[half]),
          .addr (half_addr),
          .wdata(wdata[half*`LVL_HALF_W+:`LVL_HALF_W]),
          .rdata(rdata[half*`LVL_HALF_W+:`LVL_HALF_W])
      );

      lvl_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(`LVL_CHECK_W),
          .MACRO(1)
      ) u_check (
          .clk  (clk),
          .en   (en[half]),
          .we   (we[half]),
          .addr (half_addr),
          .wdata(wcheck[half*`LVL_CHECK_W+:`LVL_CHECK_W]),
          .rdata(rcheck[half*`LVL_CHECK_W+:`LVL_CHECK_W])
      );
    end
  endgenerate

endmodule
