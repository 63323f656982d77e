// Replay picker: the two oldest ready entries, or one split entry on both pipes.
`include "lvl_defs.vh"

module lvl_lq_pick #(
    parameter LQ_ENTRIES = 72
) (
    input [           LQ_ENTRIES-1:0] s_ready,
    input [           LQ_ENTRIES-1:0] s_pair,
    input [LQ_ENTRIES*LQ_ENTRIES-1:0] s_older,

    output [LQ_ENTRIES-1:0] m_pick0,
    output [LQ_ENTRIES-1:0] m_pick1,
    output [           1:0] m_valid,
    output                  m_pair
);

  localparam N = LQ_ENTRIES;
  localparam PAD = 128;

  // Count of set bits saturated at two, as a balanced tree of {two, any}
  function [1:0] count_sat;
    input [PAD-1:0] bits;
    reg [PAD-1:0] any;
    reg [PAD-1:0] two;
    integer level;
    integer k;
    begin
      any = bits;
      two = {PAD{1'b0}};
      for (level = 0; level < 7; level = level + 1) begin
        for (k = 0; k < (PAD >> (level + 1)); k = k + 1) begin
          two[k] = two[2*k] | two[2*k+1] | (any[2*k] & any[2*k+1]);
          any[k] = any[2*k] | any[2*k+1];
        end
      end
      count_sat = {two[0], any[0]};
    end
  endfunction

  // OLDEST AND SECOND OLDEST
  reg [N-1:0] first;
  reg [N-1:0] second;
  reg [1:0] older_count;
  integer i;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      older_count = count_sat({{(PAD - N) {1'b0}}, s_ready & s_older[i*N+:N]});
      first[i] = s_ready[i] && !older_count[0];
      second[i] = s_ready[i] && older_count[0] && !older_count[1];
    end
  end

  // PIPE ASSIGNMENT
  // A split entry needs both pipes, so it goes only when it is the oldest.
  wire first_pair = |(first & s_pair);
  wire [N-1:0] second_single = second & ~s_pair;

  assign m_pick0 = first;
  assign m_pick1 = first_pair ? first : second_single;
  assign m_valid = {first_pair | (|second_single), |first};
  assign m_pair  = first_pair;

endmodule
