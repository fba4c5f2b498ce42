// ib_common_tb_pkg: reference models of the common-cell unit tests and the shared result report.
package ib_common_tb_pkg;

  `include "ib_hsiao_model.svh"
  `include "ib_rr_model.svh"

  // Ends the test with a failure: the message line reads "FAIL <test>: <reason>".
  function automatic void tb_fail(string test, string reason);
    $display("FAIL %s: %s", test, reason);
    $fatal(1, "FAIL %s: %s", test, reason);
  endfunction

  function automatic void tb_pass(string test);
    $display("PASS %s", test);
  endfunction

endpackage : ib_common_tb_pkg
