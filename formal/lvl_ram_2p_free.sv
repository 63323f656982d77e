// Two-port RAM whose read data is left free, for proofs that do not depend on the data.
module lvl_ram_2p #(
    parameter DEPTH  = 8,
    parameter WIDTH  = 256,
    parameter MACRO  = 0,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  assign rd_data = 'x;

endmodule
