// AND-OR select of one field by a one-hot choice.
// This file is included inside a generate scope that defines SELECT_WAYS and SELECT_WIDTH, one
// scope per field width, so it has no include guard. With no choice bit set the result is zero.

function automatic [SELECT_WIDTH-1:0] select_onehot;
  input [SELECT_WAYS-1:0] choice;
  input [SELECT_WAYS*SELECT_WIDTH-1:0] fields;
  integer way;
  begin
    select_onehot = {SELECT_WIDTH{1'b0}};
    for (way = 0; way < SELECT_WAYS; way = way + 1) begin
      select_onehot = select_onehot |
          ({SELECT_WIDTH{choice[way]}} & fields[way*SELECT_WIDTH+:SELECT_WIDTH]);
    end
  end
endfunction
