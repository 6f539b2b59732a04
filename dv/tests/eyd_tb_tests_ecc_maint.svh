// ============================================================================
// eyd_tb_tests_ecc_maint.svh : array errors, scrubbing, maintenance and registers
// ============================================================================

  task run_ecc_maint(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
