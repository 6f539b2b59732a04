// ============================================================================
// regs_header_tb.sv : C register header against eyd_pkg
// ============================================================================

module regs_header_tb;
  import eyd_pkg::*;

  import "DPI-C" function int eyd_hdr_offset_count();
  import "DPI-C" function int eyd_hdr_value_count();
  import "DPI-C" function int eyd_hdr_field_count();
  import "DPI-C" function int eyd_hdr_offset(input string name, output int value);
  import "DPI-C" function int eyd_hdr_value(input string name, output int value);
  import "DPI-C" function int eyd_hdr_field_width(input string name);

  int unsigned errors;
  int unsigned offsets_checked;
  int unsigned values_checked;
  int unsigned fields_checked;
  string       first_error;

  function automatic void fail(string text);
    if (errors == 0) first_error = text;
    errors++;
    $display("mismatch: %s", text);
  endfunction

  function automatic void check_offset(string name, logic [ApbAddrW-1:0] expected);
    int value;
    offsets_checked++;
    if (eyd_hdr_offset(name, value) == 0) fail($sformatf("%s missing from header", name));
    else if (value != int'(expected))
      fail($sformatf("%s is 0x%04x in the header, 0x%04x in eyd_pkg", name, value, expected));
  endfunction

  function automatic void check_value(string name, int unsigned expected);
    int value;
    values_checked++;
    if (eyd_hdr_value(name, value) == 0) fail($sformatf("%s missing from header", name));
    else if (value != int'(expected))
      fail($sformatf("%s is 0x%08x in the header, 0x%08x in eyd_pkg", name, value, expected));
  endfunction

  function automatic void check_width(string name, int unsigned expected);
    int width;
    fields_checked++;
    width = eyd_hdr_field_width(name);
    if (width == -2) fail($sformatf("%s missing from header", name));
    else if (width == -1) fail($sformatf("%s mask does not match its shift", name));
    else if (width != int'(expected))
      fail($sformatf("%s is %0d bits wide in the header, %0d in eyd_pkg", name, width, expected));
  endfunction

  function automatic int unsigned config_value(int unsigned sets);
    return (NumAgents << 24) | (NumDmaPorts << 20) | (NumSlices << 16) | (NumWays << 8)
        | $clog2(sets);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  initial begin
    errors          = 0;
    offsets_checked = 0;
    values_checked  = 0;
    fields_checked  = 0;

    // offsets
    check_offset("EYD_ID", REG_ID);
    check_offset("EYD_CONFIG", REG_CONFIG);
    check_offset("EYD_STATUS", REG_STATUS);
    check_offset("EYD_PART_WAYS", REG_PART_WAYS);
    check_offset("EYD_SRC_PARTS", REG_SRC_PARTS);
    check_offset("EYD_SRC_QUOTA", REG_SRC_QUOTA);
    check_offset("EYD_FWD_TIMEOUT", REG_FWD_TIMEOUT);
    check_offset("EYD_EGRESS_TIMEOUT", REG_EGRESS_TIMEOUT);
    check_offset("EYD_FENCE", REG_FENCE);
    check_offset("EYD_FENCE_SET", REG_FENCE_SET);
    check_offset("EYD_FENCE_RELEASE", REG_FENCE_RELEASE);
    check_offset("EYD_SCRUB_CTRL", REG_SCRUB_CTRL);
    check_offset("EYD_SCRUB_STATUS", REG_SCRUB_STATUS);
    check_offset("EYD_SCRUB_COUNT", REG_SCRUB_COUNT);
    check_offset("EYD_MAINT_CMD", REG_MAINT_CMD);
    check_offset("EYD_MAINT_START_LO", REG_MAINT_START_LO);
    check_offset("EYD_MAINT_START_HI", REG_MAINT_START_HI);
    check_offset("EYD_MAINT_END_LO", REG_MAINT_END_LO);
    check_offset("EYD_MAINT_END_HI", REG_MAINT_END_HI);
    check_offset("EYD_MAINT_STATUS", REG_MAINT_STATUS);
    check_offset("EYD_DIR_READ_CTRL", REG_DIR_READ_CTRL);
    check_offset("EYD_DIR_READ_STAT", REG_DIR_READ_STAT);
    check_offset("EYD_DIR_READ_DATA", REG_DIR_READ_DATA);
    check_offset("EYD_ERR_STATUS", REG_ERR_STATUS);
    check_offset("EYD_ERR_MASK", REG_ERR_MASK);
    check_offset("EYD_ERR_FIRST_INFO", REG_ERR_FIRST_INFO);
    check_offset("EYD_ERR_FIRST_ALO", REG_ERR_FIRST_ALO);
    check_offset("EYD_ERR_FIRST_AHI", REG_ERR_FIRST_AHI);
    check_offset("EYD_ERR_FIRST_SYND", REG_ERR_FIRST_SYND);
    check_offset("EYD_ERR_LOG_STATUS", REG_ERR_LOG_STATUS);
    check_offset("EYD_ERR_LOG_POP", REG_ERR_LOG_POP);
    check_offset("EYD_ERR_LOG_INFO", REG_ERR_LOG_INFO);
    check_offset("EYD_ERR_LOG_ALO", REG_ERR_LOG_ALO);
    check_offset("EYD_ERR_LOG_AHI", REG_ERR_LOG_AHI);
    check_offset("EYD_ERR_LOG_SYND", REG_ERR_LOG_SYND);
    check_offset("EYD_IRQ_STATUS", REG_IRQ_STATUS);
    check_offset("EYD_IRQ_ENABLE", REG_IRQ_ENABLE);
    check_offset("EYD_ERR_COUNT", REG_ERR_COUNT);
    check_offset("EYD_SLICE_STATUS", REG_SLICE_STATUS);

    // reset values and counts
    check_value("EYD_ID_RESET", IdValue);
    check_value("EYD_CONFIG_RESET_FULL", config_value(SetsFull));
    check_value("EYD_CONFIG_RESET_LAYOUT", config_value(SetsLayout));
    check_value("EYD_PART_WAYS_RESET", (1 << NumWays) - 1);
    check_value("EYD_SRC_PARTS_RESET", (1 << NumPartitions) - 1);
    check_value("EYD_SRC_QUOTA_RESET", QuotaReset);
    check_value("EYD_FWD_TIMEOUT_RESET", FwdTimeoutReset);
    check_value("EYD_EGRESS_TIMEOUT_RESET", EgressTimeoutReset);
    check_value("EYD_SCRUB_CTRL_RESET", ScrubIntervalReset << (ApbDataW - TimeoutW));
    check_value("EYD_NUM_PARTITIONS", NumPartitions);
    check_value("EYD_NUM_SOURCES", NumSources);
    check_value("EYD_NUM_AGENTS", NumAgents);
    check_value("EYD_NUM_SLICES", NumSlices);
    check_value("EYD_NUM_WAYS", NumWays);
    check_value("EYD_NUM_ERR_CLASSES", NumErrClasses);
    check_value("EYD_QUOTA_MAX", NumReqTrk);

    // command codes
    check_value("EYD_MAINT_OP_FLUSH", int'(MNT_FLUSH));
    check_value("EYD_MAINT_OP_INVALIDATE", int'(MNT_INVALIDATE));
    check_value("EYD_MAINT_OP_LOSS_CLEAR", int'(MNT_LOSS_CLEAR));
    check_value("EYD_MAINT_OP_LOST_CLEAR", int'(MNT_LOST_CLEAR));

    // directory states
    check_value("EYD_DIR_I", int'(DIR_I));
    check_value("EYD_DIR_V", int'(DIR_V));
    check_value("EYD_DIR_S", int'(DIR_S));
    check_value("EYD_DIR_E", int'(DIR_E));
    check_value("EYD_DIR_M", int'(DIR_M));
    check_value("EYD_DIR_SD", int'(DIR_SD));
    check_value("EYD_DIR_MD", int'(DIR_MD));
    check_value("EYD_DIR_SMA", int'(DIR_SMA));
    check_value("EYD_DIR_SIA", int'(DIR_SIA));
    check_value("EYD_DIR_EID", int'(DIR_EID));
    check_value("EYD_DIR_MID", int'(DIR_MID));

    // error classes
    check_value("EYD_ERR_PARITY", int'(ERR_PARITY));
    check_value("EYD_ERR_FORMAT", int'(ERR_FORMAT));
    check_value("EYD_ERR_SOURCE", int'(ERR_SOURCE));
    check_value("EYD_ERR_PARTITION", int'(ERR_PARTITION));
    check_value("EYD_ERR_FENCED", int'(ERR_FENCED));
    check_value("EYD_ERR_UNEXPECTED", int'(ERR_UNEXPECTED));
    check_value("EYD_ERR_DUPLICATE", int'(ERR_DUPLICATE));
    check_value("EYD_ERR_FWD_TIMEOUT", int'(ERR_FWD_TIMEOUT));
    check_value("EYD_ERR_EGRESS_TIMEOUT", int'(ERR_EGRESS_TIMEOUT));
    check_value("EYD_ERR_TAG_CORRECTED", int'(ERR_TAG_CORRECTED));
    check_value("EYD_ERR_TAG_DOUBLE", int'(ERR_TAG_DOUBLE));
    check_value("EYD_ERR_DATA_CORRECTED", int'(ERR_DATA_CORRECTED));
    check_value("EYD_ERR_DATA_DOUBLE", int'(ERR_DATA_DOUBLE));
    check_value("EYD_ERR_AXI_READ", int'(ERR_AXI_READ));
    check_value("EYD_ERR_AXI_WRITE", int'(ERR_AXI_WRITE));
    check_value("EYD_ERR_AXI_WRITE_LOST", int'(ERR_AXI_WRITE_LOST));
    check_value("EYD_ERR_BUF_PARITY", int'(ERR_BUF_PARITY));
    check_value("EYD_ERR_SET_LOSS", int'(ERR_SET_LOSS));

    // field widths
    check_width("EYD_CONFIG_SET_BITS", 5);
    check_width("EYD_STATUS_SWEEP", NumSlices);
    check_width("EYD_SLICE_STATUS_TRK_LIVE", TrkW + 1);
    check_width("EYD_SLICE_STATUS_WB_LIVE", WbIdW + 1);
    check_width("EYD_SLICE_STATUS_READS_LIVE", TrkW + 1);
    check_width("EYD_PART_WAYS_WAYS", NumWays);
    check_width("EYD_SRC_PARTS_PARTS", NumPartitions);
    check_width("EYD_SRC_QUOTA_QUOTA", TrkW + 1);
    check_width("EYD_FWD_TIMEOUT_CYCLES", TimeoutW);
    check_width("EYD_EGRESS_TIMEOUT_LIMIT", TimeoutW);
    check_width("EYD_FENCE_FENCED", NumAgents);
    check_width("EYD_FENCE_RELEASED", NumAgents);
    check_width("EYD_FENCE_SET_FENCE", NumAgents);
    check_width("EYD_FENCE_RELEASE_RELEASE", NumAgents);
    check_width("EYD_SCRUB_CTRL_INTERVAL", TimeoutW);
    check_width("EYD_SCRUB_STATUS_RUNNING", NumSlices);
    check_width("EYD_MAINT_CMD_OP", $bits(maint_op_e));
    check_width("EYD_MAINT_CMD_SLICES", NumSlices);
    check_width("EYD_MAINT_CMD_SET", SetW);
    check_width("EYD_MAINT_STATUS_BUSY", NumSlices);
    check_width("EYD_MAINT_STATUS_DONE", NumSlices);
    check_width("EYD_DIR_READ_CTRL_SET", SetW);
    check_width("EYD_DIR_READ_CTRL_SLICE", SliceW);
    check_width("EYD_DIR_TAG", TagW);
    check_width("EYD_DIR_STATE", $bits(dir_state_e));
    check_width("EYD_DIR_OWNER", AgentW);
    check_width("EYD_DIR_SHARERS", NumAgents);
    check_width("EYD_DIR_RRIP", RripW);
    check_width("EYD_ERR_INFO_CLASS", $bits(err_class_e));
    check_width("EYD_ERR_INFO_SOURCE", SourceW);
    check_width("EYD_ERR_INFO_SLICE", SliceW);
    check_width("EYD_ERR_LOG_STATUS_COUNT", 5);

    // every header entry checked exactly once
    if (offsets_checked != eyd_hdr_offset_count())
      fail($sformatf("header lists %0d offsets, %0d checked", eyd_hdr_offset_count(),
                     offsets_checked));
    if (values_checked != eyd_hdr_value_count())
      fail($sformatf("header lists %0d values, %0d checked", eyd_hdr_value_count(),
                     values_checked));
    if (fields_checked != eyd_hdr_field_count())
      fail($sformatf("header lists %0d fields, %0d checked", eyd_hdr_field_count(),
                     fields_checked));

    if (errors == 0) begin
      $display("TEST PASSED regs_header");
      $finish(0);
    end else begin
      $display("TEST FAILED regs_header: %0d mismatches, first: %s", errors, first_error);
      $fatal(1);
    end
  end

  // watchdog
  initial begin
    #1000;
    $display("TEST FAILED regs_header: watchdog");
    $fatal(1);
  end

endmodule
