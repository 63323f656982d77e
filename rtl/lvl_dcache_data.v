// L1D data array: eight banks of two 32-bit halves, each 512 words deep.
`include "lvl_defs.vh"

module lvl_dcache_data (
    input                                     clk,
    input  [                 `LVL_HALVES-1:0] en,
    input  [                 `LVL_HALVES-1:0] we,
    input  [`LVL_HALVES*`LVL_BANK_ADDR_W-1:0] addr,
    input  [              `LVL_HALVES*32-1:0] wdata,
    output [              `LVL_HALVES*32-1:0] rdata
);

  localparam HALF_DEPTH = 1 << `LVL_BANK_ADDR_W;

  genvar half;
  generate
    for (half = 0; half < `LVL_HALVES; half = half + 1) begin : g_half
      lvl_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(32)
      ) u_ram (
          .clk  (clk),
          .en   (en[half]),
          .we   (we[half]),
          .addr (addr[half*`LVL_BANK_ADDR_W+:`LVL_BANK_ADDR_W]),
          .wdata(wdata[half*32+:32]),
          .rdata(rdata[half*32+:32])
      );
    end
  endgenerate

endmodule
