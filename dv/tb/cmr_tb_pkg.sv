// Checks shared by the unit testbenches
package cmr_tb_pkg;

  // Failed check, with the marker that the test runner looks for
  task automatic fail(input string reason);
    $display("TEST FAILED: %s (at %0t)", reason, $time);
    $fatal(1, "TEST FAILED: %s", reason);
  endtask

endpackage
