// ============================================================================
// eyd_tb_tests_ecc.svh : array errors, poison and scrubbing
// ============================================================================

  task run_ecc(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
