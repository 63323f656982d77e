// Two-port RAM wrapper with one write and one read port.
module lvl_ram_2p #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 256,
    parameter MACRO  = 0,             // 1 maps the array to a macro even under the flop limit
    parameter ADDR_W = $clog2(DEPTH)
) (
    input               clk,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data
);

  localparam FLOP_LIMIT = 4096;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT && !MACRO) begin : g_flops

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else if ((DEPTH <= 64) && (WIDTH % 64 == 0) && (ADDR_W == 6)) begin : g_64x64

      // 64 X 64 REGISTER-FILE TILES
      // A read of the row written on the same edge is undefined, and the
      // wrapper leaves that case to its user.
      localparam COLS = WIDTH / 64;

      genvar col;
      for (col = 0; col < COLS; col = col + 1) begin : g_col_macros
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(rd_data[col*64+:64]),
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wr_data[col*64+:64]),
            .wmask_in ({64{1'b1}})
        );
      end

    end else begin : g_unmapped

      // No other two-port macro shape is used, so any other array over the
      // flop limit must fail to elaborate.
      lvl_ram_shape_not_mapped u_unmapped ();

    end
  endgenerate

endmodule
