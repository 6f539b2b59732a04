// ============================================================================
// eyd_tb_tests_dma.svh : DMA data cases
// ============================================================================

  task run_dma(output bit found);
    found = 1;
    case (name)
      default: found = 0;
    endcase
  endtask
