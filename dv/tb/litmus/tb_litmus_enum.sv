// Checks the TSO outcome enumeration of a litmus test against the outcome
// count and the forbidden and relaxed outcomes written in the test.
module tb_litmus_enum;
  import lvl_litmus_pkg::*;

  initial begin
    litmus_test test;
    string path;

    test = new();

    if (!$value$plusargs("litmus=%s", path)) $fatal(1, "no +litmus=FILE given");
    if (test.parse(path) != 0) $fatal(1, "%s", test.error);
    test.enumerate();
    if (test.error.len() > 0) $fatal(1, "%s", test.error);
    foreach (test.allowed[text]) $display("LITMUS %s allowed: %s", test.name, text);
    if (test.check_enumeration() != 0) $fatal(1, "%s", test.error);
    $display("LITMUS %s: %0d outcomes, enumeration agrees with the test", test.name, test.allowed.size());
    $finish;
  end
endmodule
