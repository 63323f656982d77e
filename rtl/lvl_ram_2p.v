// Two-port RAM wrapper with one write and one read port, mapped to flops.
module lvl_ram_2p #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 256,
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
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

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

    end else begin : g_unmapped

      // No two-port macro is used, so a larger array must fail to elaborate.
      lvl_ram_shape_not_mapped u_unmapped ();

    end
  endgenerate

endmodule
