// Victim way choice by PLRU, preferring invalid ways and skipping excluded ones.
`include "lvl_defs.vh"

module lvl_miss_victim (
    input  [`LVL_WAYS*`LVL_MESI_W-1:0] state,
    input  [          `LVL_PLRU_W-1:0] plru,
    input  [            `LVL_WAYS-1:0] exclude,
    output                             found,
    output [           `LVL_WAY_W-1:0] way,
    output [          `LVL_MESI_W-1:0] way_state
);

  reg [`LVL_WAYS-1:0] invalid;
  integer w;

  always @* begin
    for (w = 0; w < `LVL_WAYS; w = w + 1) begin
      invalid[w] = (state[w*`LVL_MESI_W+:`LVL_MESI_W] == `LVL_MESI_I);
    end
  end

  wire [`LVL_WAYS-1:0] allowed = ~exclude;
  wire [`LVL_WAYS-1:0] free_ways = allowed & invalid;
  wire [`LVL_WAYS-1:0] mask = (|free_ways) ? free_ways : allowed;

  // TREE WALK
  wire                 upper = (|mask[7:4]) && (plru[0] || !(|mask[3:0]));
  wire [          3:0] quad = upper ? mask[7:4] : mask[3:0];
  wire                 node_bit = upper ? plru[2] : plru[1];
  wire                 upper_pair = (|quad[3:2]) && (node_bit || !(|quad[1:0]));
  wire [          1:0] pair = upper_pair ? quad[3:2] : quad[1:0];
  wire                 leaf_bit = plru[3+{upper, upper_pair}];
  wire                 upper_way = pair[1] && (leaf_bit || !pair[0]);

  assign found = |mask;
  assign way = {upper, upper_pair, upper_way};
  assign way_state = state[way*`LVL_MESI_W+:`LVL_MESI_W];

endmodule
