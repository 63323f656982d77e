// One-port RAM wrapper that maps an array to fakeram macros or to flops.
module lvl_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 32,
    parameter ARRAY_BITS = DEPTH * WIDTH,  // size of the whole array this wrapper is part of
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
    if (ARRAY_BITS <= FLOP_LIMIT) begin : g_flops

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

    end else begin : g_unmapped

      // An array over the flop limit with no matching macro shape must fail
      // to elaborate instead of turning into flops.
      lvl_ram_shape_not_mapped u_unmapped ();

    end
  endgenerate

endmodule
