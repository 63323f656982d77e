// AND-OR select of one field by a one-hot choice.
// This file is included inside a generate scope that defines SELECT_WAYS and SELECT_WIDTH, one
// scope per field width, so it has no include guard. With no choice bit set the result is zero.
// Fields are packed into records of at most 64 bits, because wider ones simulate several times
// slower in Verilator.

function automatic [SELECT_WIDTH-1:0] select_onehot;
  input [SELECT_WAYS-1:0] choice;
  input [SELECT_WAYS*SELECT_WIDTH-1:0] fields;
  integer way;
  begin
    select_onehot = {SELECT_WIDTH{1'b0}};
    for (way = 0; way < SELECT_WAYS; way = way + 1) begin
      select_onehot = select_onehot |
          (choice[way] ? fields[way*SELECT_WIDTH+:SELECT_WIDTH] : {SELECT_WIDTH{1'b0}});
    end
  end
endfunction
