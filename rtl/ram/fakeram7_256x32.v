// Simulation model of the 256 x 32 one-port fakeram macro.
module fakeram7_256x32 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 7:0] addr_in,
    input      [31:0] wd_in,
    output reg [31:0] rd_out
);

  reg [31:0] mem[0:255];

  // Read data is only defined the cycle after a read, so any use of a stale
  // output shows up as X in a four-state run.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {32{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {32{1'bx}};
    end
  end

endmodule
