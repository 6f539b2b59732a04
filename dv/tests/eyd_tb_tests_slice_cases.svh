// ============================================================================
// eyd_tb_tests_slice_cases.svh : directed slice cases
// ============================================================================

  task run_slice_cases(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
