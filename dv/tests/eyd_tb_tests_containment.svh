// ============================================================================
// eyd_tb_tests_containment.svh : timeouts, fences and error accounting
// ============================================================================

  task run_containment(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
