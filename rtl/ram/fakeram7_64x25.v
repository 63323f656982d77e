// Simulation model of the 64 x 25 one-port fakeram macro.
module fakeram7_64x25 (
    input             clk,
    input             ce_in,
    input             we_in,
    input      [ 5:0] addr_in,
    input      [24:0] wd_in,
    output reg [24:0] rd_out
);

  reg [24:0] mem[0:63];

  // Read data is only defined the cycle after a read, so any use of a stale
  // output shows up as X in a four-state run.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {25{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {25{1'bx}};
    end
  end

endmodule
