// ============================================================================
// eyd_tb_tests_maint_regs.svh : maintenance, registers and reset
// ============================================================================

  task run_maint_regs(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
