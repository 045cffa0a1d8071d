module cbm_tb_checker #(
    parameter int ErrorLimit = 0
) (
    input longint cycle_i
);

  int passed = 0;
  int failed = 0;

  // messages stop at the ErrorLimit-th failure, and a limit of zero prints every one
  function automatic void fail(input string what);
    failed++;
    if (ErrorLimit == 0 || failed < ErrorLimit) $error("%0d: %s", cycle_i, what);
  endfunction

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  // the coverage run parses the summary line, so its form stays fixed
  task automatic report(input string test, input string label = "", input string detail = "");
    $display("%s%0d passed, %0d failed%s", label, passed, failed, detail);
    if (failed != 0) $fatal(1, "%s test failed", test);
    $finish;
  endtask

endmodule
