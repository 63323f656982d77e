// One-hot decode of an MSHR ID.
// This file is included inside a module body that defines N and ID_W, once per module, so it has
// no include guard. The ID is wider than needed when there are fewer than 16 MSHRs.

function [N-1:0] entry_bit;
  input [ID_W-1:0] id;
  integer i;
  begin
    entry_bit = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      entry_bit[i] = (id == i[ID_W-1:0]);
    end
  end
endfunction
