// Directed tests for paths the CI list leaves unreached, included in the module body

  task automatic run_cov_test(string name);
    /* verilator no_inline_task */
    case (name)
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
