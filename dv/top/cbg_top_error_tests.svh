// Error-path and corner-case tests, included in the body of cbg_top_tests

  // Returns 0 for a name that is not one of these tests
  task automatic run_error_test(string name, output bit found);
    found = 1'b1;
    case (name)
      default: found = 1'b0;
    endcase
  endtask
