// Simulation model of the 512 x 8 one-port fakeram macro.
module fakeram_512x8 (
    input            clk,
    input            ce_in,
    input            we_in,
    input      [8:0] addr_in,
    input      [7:0] wd_in,
    output reg [7:0] rd_out
);

  reg [7:0] mem[0:511];

  // Read data is only defined the cycle after a read, so any use of a stale
  // output shows up as X in a four-state run.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {8{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {8{1'bx}};
    end
  end

endmodule
