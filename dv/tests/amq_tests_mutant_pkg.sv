// Amlune-EQ directed tests for planted faults

package amq_tests_mutant_pkg;

  import amq_pkg::*;
  import amq_env_pkg::*;
  import amq_test_lib_pkg::*;

  // Test names and their runs
  task automatic run(string name, amq_env env, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask

endpackage
