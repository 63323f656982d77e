// Bank halves touched by a store word, for the drain group and write stages.
// This file is included inside a module body that defines HALVES, once per module, so it has no
// include guard.

function [1:0] halves_of;
  input [`LVL_MASK_W-1:0] mask;
  begin
    halves_of = {|mask[7:4], |mask[3:0]};
  end
endfunction

function [HALVES-1:0] unit_halves;
  input [2:0] bank;
  input [`LVL_MASK_W-1:0] mask;
  begin
    unit_halves = {{(HALVES - 2) {1'b0}}, halves_of(mask)} << {bank, 1'b0};
  end
endfunction
