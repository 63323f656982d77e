// One-port RAM wrapper that maps an array to fakeram macros or to flops.
module lvl_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ARRAY_BITS = DEPTH * WIDTH,  // size of the whole array this wrapper is part of
    parameter MACRO = 0,  // 1 maps the array to a macro even under the flop limit
    parameter ADDR_W = $clog2(DEPTH)
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    output [ WIDTH-1:0] rdata
);

  localparam FLOP_LIMIT = 4096;

  generate
    if (ARRAY_BITS <= FLOP_LIMIT && !MACRO) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem[addr];
        end
      end

      assign rdata = rdata_reg;

    end else if ((WIDTH % 32 == 0) && (DEPTH % 256 == 0)) begin : g_256x32

      // 256 X 32 MACRO TILES
      localparam ROWS = DEPTH / 256;
      localparam COLS = WIDTH / 32;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [ROWS*WIDTH-1:0] row_data;
      reg [ROW_W-1:0] row_reg;
      wire [ROW_W-1:0] row_sel;

      if (ROWS > 1) begin : g_rows
        assign row_sel = addr[ADDR_W-1:8];
      end else begin : g_row
        assign row_sel = 1'b0;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          row_reg <= row_sel;
        end
      end

      genvar row, col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row_macros
        for (col = 0; col < COLS; col = col + 1) begin : g_col_macros
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (en && (row_sel == row)),
              .we_in  (we),
              .addr_in(addr[7:0]),
              .wd_in  (wdata[col*32+:32]),
              .rd_out (row_data[row*WIDTH+col*32+:32])
          );
        end
      end

      assign rdata = row_data[row_reg*WIDTH+:WIDTH];

    end else if ((DEPTH == 64) && (WIDTH % 22 == 0)) begin : g_64x22

      // 64 X 22 MACRO TILES
      localparam COLS = WIDTH / 22;

      genvar col;
      for (col = 0; col < COLS; col = col + 1) begin : g_col_macros
        fakeram_64x22 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[col*22+:22]),
            .rd_out (rdata[col*22+:22])
        );
      end

    end else if ((DEPTH == 64) && (WIDTH > 44) && (WIDTH <= 46)) begin : g_64x46

      // 64 X 21 AND 64 X 25 MACRO PAIR
      wire [45:0] wide_wdata;
      // The padding bits of the read data are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [45:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign wide_wdata[WIDTH-1:0] = wdata;
      if (WIDTH < 46) begin : g_pad
        assign wide_wdata[45:WIDTH] = {(46 - WIDTH) {1'b0}};
      end

      fakeram7_64x21 u_low (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[20:0]),
          .rd_out (wide_rdata[20:0])
      );

      fakeram7_64x25 u_high (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[45:21]),
          .rd_out (wide_rdata[45:21])
      );

      assign rdata = wide_rdata[WIDTH-1:0];

    end else if ((DEPTH == 512) && (WIDTH <= 8)) begin : g_512x8

      // 512 X 8 MACRO
      wire [7:0] wide_wdata;
      // The padding bits of the read data are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [7:0] wide_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      assign wide_wdata[WIDTH-1:0] = wdata;
      if (WIDTH < 8) begin : g_pad
        assign wide_wdata[7:WIDTH] = {(8 - WIDTH) {1'b0}};
      end

      fakeram_512x8 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata),
          .rd_out (wide_rdata)
      );

      assign rdata = wide_rdata[WIDTH-1:0];

    end else begin : g_unmapped

      // An array over the flop limit, or one told to use a macro, with no
      // matching macro shape must fail to elaborate instead of turning into
      // flops.
      lvl_ram_shape_not_mapped u_unmapped ();

    end
  endgenerate

endmodule
