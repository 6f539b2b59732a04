// ============================================================================
// eyd_regs.sv : APB4 register file, fences and maintenance commands
// ============================================================================

module eyd_regs
  import eyd_pkg::*;
  import eyd_top_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // only pprot[0] qualifies a write, the other bits are ignored
    input  logic [         2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic                pready,
    output logic [ApbDataW-1:0] prdata,
    output logic                pslverr,
    output logic                irq,

    // configuration toward slices and ports
    output cfg_t cfg,
    output logic ports_hold,

    // per-slice maintenance, directory read and status
    output logic       [NumSlices-1:0]                mnt_valid,
    input  logic       [NumSlices-1:0]                mnt_ready,
    output maint_op_e                                 mnt_op     [NumSlices],
    output logic       [NumSlices-1:0]                mnt_all,
    output logic       [NumSlices-1:0][LineAddrW-1:0] mnt_start,
    output logic       [NumSlices-1:0][LineAddrW-1:0] mnt_end,
    output logic       [NumSlices-1:0][NumAgents-1:0] mnt_agents,
    output logic       [NumSlices-1:0][     SetW-1:0] mnt_set,
    input  logic       [NumSlices-1:0]                mnt_done,
    input  logic       [NumSlices-1:0]                dir_valid,
    input  logic       [NumSlices-1:0][     WayW-1:0] dir_way,
    input  dir_entry_t                                dir_entry  [NumSlices],
    input  logic       [NumSlices-1:0][    RripW-1:0] dir_rrip,
    input  logic       [NumSlices-1:0][NumAgents-1:0] fence_req,
    input  logic       [NumSlices-1:0]                sweep_busy,
    input  logic       [NumSlices-1:0][       TrkW:0] trk_live,
    input  logic       [NumSlices-1:0][      WbIdW:0] wb_live,
    input  logic       [NumSlices-1:0][       TrkW:0] reads_live,
    input  logic       [NumSlices-1:0][         31:0] scrub_count,

    // egress drain fences
    input logic [NumAgents-1:0] drain_fence,

    // agents with a request or message still in the block
    input logic [NumAgents-1:0] agent_busy,

    // agents whose release has just started, for their ingress planes
    output logic [NumAgents-1:0] rel_begin,
    // agents whose release runs, for their egress planes
    output logic [NumAgents-1:0] releasing,

    // error aggregator
    output logic       [NumErrClasses-1:0]       err_status_clear,
    output logic       [NumErrClasses-1:0]       err_count_clear,
    output logic                                 err_first_clear,
    output logic                                 err_log_pop,
    output logic                                 err_overflow_clear,
    input  logic       [NumErrClasses-1:0]       err_status,
    input  logic       [NumErrClasses-1:0][31:0] err_count,
    input  logic                                 err_first_valid,
    input  err_event_t                           err_first,
    input  logic                                 err_log_valid,
    input  err_event_t                           err_log_head,
    input  logic       [ ErrLogCountW-1:0]       err_log_count,
    input  logic                                 err_log_overflow
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [ApbAddrW-1:0] RegMapEnd = 16'h0400;

  localparam int unsigned SetBits = $clog2(Sets);
  localparam logic [TimeoutW-1:0] MinScrub = 16;
  localparam int unsigned NumIrq = $bits(reg_irq_t);
  localparam reg_config_t ConfigValue = '{
      agents: 4'(NumAgents),
      dma_ports: 4'(NumDmaPorts),
      slices: 3'(NumSlices),
      ways: 5'(NumWays),
      set_bits: 5'(SetBits),
      default: '0
  };
  localparam logic [NumErrClasses-1:0] MaskReset = NumErrClasses'(32'h0000_0A00);
  localparam logic [NumErrClasses-1:0] MaskWritable = ~(NumErrClasses'(1) << ERR_AXI_WRITE_LOST |
                                                        NumErrClasses'(1) << ERR_SET_LOSS);

  typedef enum logic [1:0] {
    KIND_MAINT   = 2'd0,
    KIND_RELEASE = 2'd1,
    KIND_DIR     = 2'd2
  } kind_e;

  // ==========================================================================
  // Reset release
  // ==========================================================================

  // pready and the ports stay low for one cycle after reset so that the
  // sweep flags of the slices are settled before anything is accepted
  logic armed_q;
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
      ready_q <= armed_q;
    end
  end

  // The sweep flags come late from the slices, so the port hold takes them
  // a cycle later. They only fall after reset, and the flop is set in reset.
  logic sweeping_q;

  always_ff @(posedge clk) begin
    if (!rst_n) sweeping_q <= 1'b1;
    else sweeping_q <= (sweep_busy != '0);
  end

  assign pready     = rst_n && ready_q;
  assign ports_hold = !rst_n || !ready_q || sweeping_q;

  // ==========================================================================
  // Slice status copies
  // ==========================================================================

  // Reads take the slice status from registers, one cycle old, because the
  // slice outputs leave too little of the cycle for the read mux.
  logic [NumSlices-1:0]          sweep_q;
  logic [NumSlices-1:0][ TrkW:0] trk_live_q;
  logic [NumSlices-1:0][WbIdW:0] wb_live_q;
  logic [NumSlices-1:0][ TrkW:0] reads_live_q;
  logic [NumSlices-1:0][   31:0] scrub_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q       <= '1;
      trk_live_q    <= '0;
      wb_live_q     <= '0;
      reads_live_q  <= '0;
      scrub_count_q <= '0;
    end else begin
      sweep_q       <= sweep_busy;
      trk_live_q    <= trk_live;
      wb_live_q     <= wb_live;
      reads_live_q  <= reads_live;
      scrub_count_q <= scrub_count;
    end
  end

  // ==========================================================================
  // Register state
  // ==========================================================================

  logic  [    NumPartitions-1:0][      NumWays-1:0]       part_ways_q;
  logic  [       NumSources-1:0][NumPartitions-1:0]       src_parts_q;
  logic  [       NumSources-1:0][           TrkW:0]       src_quota_q;
  logic  [         TimeoutW-1:0]                          fwd_timeout_q;
  logic  [         TimeoutW-1:0]                          egress_timeout_q;
  logic  [        NumAgents-1:0]                          fence_q;
  logic  [        NumAgents-1:0]                          released_q;
  logic  [        NumAgents-1:0]                          rel_req_q;
  logic  [        NumAgents-1:0]                          rel_run_q;
  logic                                                   rel_active_q;
  logic  [        NumSlices-1:0]                          rel_slice_done_q;
  logic  [         TimeoutW-1:0]                          scrub_interval_q;
  logic                                                   scrub_enable_q;
  logic  [             SetW-1:0]                          mcmd_set_q;
  logic  [        NumSlices-1:0]                          mcmd_slices_q;
  logic                                                   mcmd_all_q;
  logic  [$bits(maint_op_e)-1:0]                          mcmd_op_q;
  logic  [            AddrW-1:0]                          mstart_q;
  logic  [            AddrW-1:0]                          mend_q;
  logic  [        LineAddrW-1:0]                          run_start_q;
  logic  [        LineAddrW-1:0]                          run_end_q;
  logic  [        NumSlices-1:0]                          maint_busy_q;
  logic  [        NumSlices-1:0]                          maint_done_q;
  logic  [           SliceW-1:0]                          dir_slice_q;
  logic  [             SetW-1:0]                          dir_set_q;
  logic                                                   dir_busy_q;
  logic                                                   dir_done_q;
  logic  [          NumWays-1:0][              1:0][31:0] dir_data_q;
  logic  [           NumIrq-1:0]                          irq_enable_q;
  logic  [    NumErrClasses-1:0]                          err_mask_q;
  kind_e                                                  offer_kind_q     [NumSlices];
  kind_e                                                  run_kind_q       [NumSlices];

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic                                                   access;
  logic                                                   mapped;
  logic                                                   read_only;
  logic                                                   refused;
  logic  [                 31:0]                          rdata;
  logic  [                  3:0]                          index4;
  logic  [                  4:0]                          index5;

  assign access = psel && penable && pready;
  assign index4 = paddr[5:2];
  assign index5 = paddr[6:2];

  function automatic logic in_range(logic [ApbAddrW-1:0] addr, logic [ApbAddrW-1:0] base,
                                    int unsigned words);
    return (addr >= base) && (addr < base + ApbAddrW'(4 * words));
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // address and syndrome have registers of their own
  function automatic reg_err_info_t info_word(logic valid, err_event_t e);
    reg_err_info_t w;
    w = '0;
    if (valid) begin
      w.valid        = 1'b1;
      w.slice_valid  = e.slice_valid;
      w.slice        = e.slice;
      w.source_valid = e.source_valid;
      w.source       = e.source;
      w.err_class    = e.cls;
    end
    return w;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic     [NumSlices-1:0] scrub_running;
  logic     [NumSlices-1:0] run_q;
  reg_irq_t                 irq_status;

  assign scrub_running = scrub_enable_q ? ~sweep_q : '0;

  // ==========================================================================
  // Register words with several fields
  // ==========================================================================

  // read words
  reg_status_t         status_rdata;
  reg_slice_status_t   slice_status_rdata;
  reg_fence_t          fence_rdata;
  reg_scrub_ctrl_t     scrub_ctrl_rdata;
  reg_maint_cmd_t      maint_cmd_rdata;
  reg_maint_status_t   maint_status_rdata;
  reg_dir_read_ctrl_t  dir_read_ctrl_rdata;
  reg_dir_read_stat_t  dir_read_stat_rdata;
  reg_err_log_status_t err_log_status_rdata;

  always_comb begin
    status_rdata       = '0;
    status_rdata.ready = (sweep_q == '0);
    status_rdata.sweep = sweep_q;
  end

  always_comb begin
    slice_status_rdata            = '0;
    slice_status_rdata.maint_busy = run_q[index4[1:0]];
    slice_status_rdata.sweep      = sweep_q[index4[1:0]];
    slice_status_rdata.reads_live = reads_live_q[index4[1:0]];
    slice_status_rdata.wb_live    = wb_live_q[index4[1:0]];
    slice_status_rdata.trk_live   = trk_live_q[index4[1:0]];
  end

  always_comb begin
    fence_rdata          = '0;
    fence_rdata.released = released_q;
    fence_rdata.fenced   = fence_q;
  end

  always_comb begin
    scrub_ctrl_rdata          = '0;
    scrub_ctrl_rdata.interval = scrub_interval_q;
    scrub_ctrl_rdata.enable   = scrub_enable_q;
  end

  always_comb begin
    maint_cmd_rdata        = '0;
    maint_cmd_rdata.set    = mcmd_set_q;
    maint_cmd_rdata.slices = mcmd_slices_q;
    maint_cmd_rdata.all    = mcmd_all_q;
    maint_cmd_rdata.op     = maint_op_e'(mcmd_op_q);
  end

  always_comb begin
    maint_status_rdata      = '0;
    maint_status_rdata.done = maint_done_q;
    maint_status_rdata.busy = maint_busy_q;
  end

  always_comb begin
    dir_read_ctrl_rdata       = '0;
    dir_read_ctrl_rdata.slice = dir_slice_q;
    dir_read_ctrl_rdata.set   = dir_set_q;
  end

  always_comb begin
    dir_read_stat_rdata      = '0;
    dir_read_stat_rdata.done = dir_done_q;
    dir_read_stat_rdata.busy = dir_busy_q;
  end

  always_comb begin
    err_log_status_rdata          = '0;
    err_log_status_rdata.overflow = err_log_overflow;
    err_log_status_rdata.count    = err_log_count;
  end

  // write data in the layout of each register
  // verilator lint_off UNUSEDSIGNAL
  // reserved and read-only bits of a write are ignored
  reg_fence_t          fence_wdata;
  reg_scrub_ctrl_t     scrub_ctrl_wdata;
  reg_maint_cmd_t      maint_cmd_wdata;
  reg_maint_status_t   maint_status_wdata;
  reg_dir_read_ctrl_t  dir_read_ctrl_wdata;
  reg_dir_read_stat_t  dir_read_stat_wdata;
  reg_err_info_t       err_info_wdata;
  reg_err_log_status_t err_log_status_wdata;
  reg_err_log_pop_t    err_log_pop_wdata;
  // verilator lint_on UNUSEDSIGNAL

  assign fence_wdata          = pwdata;
  assign scrub_ctrl_wdata     = pwdata;
  assign maint_cmd_wdata      = pwdata;
  assign maint_status_wdata   = pwdata;
  assign dir_read_ctrl_wdata  = pwdata;
  assign dir_read_stat_wdata  = pwdata;
  assign err_info_wdata       = pwdata;
  assign err_log_status_wdata = pwdata;
  assign err_log_pop_wdata    = pwdata;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    refused   = 1'b0;
    rdata     = '0;

    if (paddr[1:0] != 2'b00 || paddr >= RegMapEnd) begin
      mapped = 1'b0;
    end else if (in_range(paddr, REG_PART_WAYS, NumPartitions)) begin
      rdata   = 32'(part_ways_q[index4[2:0]]);
      refused = (pwdata[NumWays-1:0] == '0);
    end else if (in_range(paddr, REG_SRC_PARTS, NumSources)) begin
      rdata = 32'(src_parts_q[index4]);
    end else if (in_range(paddr, REG_SRC_QUOTA, NumSources)) begin
      rdata   = 32'(src_quota_q[index4]);
      refused = (pwdata[TrkW:0] == '0) || (pwdata[TrkW:0] > (TrkW + 1)'(NumReqTrk));
    end else if (in_range(paddr, REG_SCRUB_COUNT, NumSlices)) begin
      rdata     = scrub_count_q[index4[1:0]];
      read_only = 1'b1;
    end else if (in_range(paddr, REG_DIR_READ_DATA, 2 * NumWays)) begin
      rdata     = dir_data_q[index5[4:1]][index5[0]];
      read_only = 1'b1;
    end else if (in_range(paddr, REG_ERR_COUNT, 32)) begin
      rdata = (index5 < 5'(NumErrClasses)) ? err_count[index5] : '0;
    end else if (in_range(paddr, REG_SLICE_STATUS, NumSlices)) begin
      rdata     = slice_status_rdata;
      read_only = 1'b1;
    end else begin
      case (paddr)
        REG_ID: begin
          rdata     = IdValue;
          read_only = 1'b1;
        end
        REG_CONFIG: begin
          rdata     = ConfigValue;
          read_only = 1'b1;
        end
        REG_STATUS: begin
          rdata     = status_rdata;
          read_only = 1'b1;
        end
        REG_FWD_TIMEOUT: begin
          rdata   = 32'(fwd_timeout_q);
          refused = (pwdata[TimeoutW-1:0] == '0);
        end
        REG_EGRESS_TIMEOUT: begin
          rdata   = 32'(egress_timeout_q);
          refused = (pwdata[TimeoutW-1:0] == '0);
        end
        REG_FENCE:          rdata = fence_rdata;
        REG_FENCE_SET:      rdata = 32'(fence_q);
        REG_FENCE_RELEASE:  rdata = 32'(rel_req_q | rel_run_q);
        REG_SCRUB_CTRL:     rdata = scrub_ctrl_rdata;
        REG_SCRUB_STATUS: begin
          rdata     = 32'(scrub_running);
          read_only = 1'b1;
        end
        REG_MAINT_CMD: begin
          rdata = maint_cmd_rdata;
          refused = !(maint_cmd_wdata.op inside {MNT_FLUSH, MNT_INVALIDATE, MNT_LOSS_CLEAR,
                                                 MNT_LOST_CLEAR}) ||
              (maint_cmd_wdata.slices == '0) || (maint_busy_q != '0);
        end
        REG_MAINT_START_LO: rdata = mstart_q[ApbDataW-1:0];
        REG_MAINT_START_HI: rdata = 32'(mstart_q[AddrW-1:ApbDataW]);
        REG_MAINT_END_LO:   rdata = mend_q[ApbDataW-1:0];
        REG_MAINT_END_HI:   rdata = 32'(mend_q[AddrW-1:ApbDataW]);
        REG_MAINT_STATUS:   rdata = maint_status_rdata;
        REG_DIR_READ_CTRL: begin
          rdata   = dir_read_ctrl_rdata;
          refused = dir_busy_q;
        end
        REG_DIR_READ_STAT:  rdata = dir_read_stat_rdata;
        REG_ERR_STATUS:     rdata = 32'(err_status);
        REG_ERR_MASK:       rdata = 32'(err_mask_q);
        REG_ERR_FIRST_INFO: rdata = info_word(err_first_valid, err_first);
        REG_ERR_FIRST_ALO: begin
          rdata     = err_first_valid ? err_first.addr[ApbDataW-1:0] : '0;
          read_only = 1'b1;
        end
        REG_ERR_FIRST_AHI: begin
          rdata     = err_first_valid ? 32'(err_first.addr[AddrW-1:ApbDataW]) : '0;
          read_only = 1'b1;
        end
        REG_ERR_FIRST_SYND: begin
          rdata     = err_first_valid ? 32'(err_first.syndrome) : '0;
          read_only = 1'b1;
        end
        REG_ERR_LOG_STATUS: rdata = err_log_status_rdata;
        REG_ERR_LOG_POP:    rdata = '0;
        REG_ERR_LOG_INFO: begin
          rdata     = info_word(err_log_valid, err_log_head);
          read_only = 1'b1;
        end
        REG_ERR_LOG_ALO: begin
          rdata     = err_log_valid ? err_log_head.addr[ApbDataW-1:0] : '0;
          read_only = 1'b1;
        end
        REG_ERR_LOG_AHI: begin
          rdata     = err_log_valid ? 32'(err_log_head.addr[AddrW-1:ApbDataW]) : '0;
          read_only = 1'b1;
        end
        REG_ERR_LOG_SYND: begin
          rdata     = err_log_valid ? 32'(err_log_head.syndrome) : '0;
          read_only = 1'b1;
        end
        REG_IRQ_STATUS: begin
          rdata     = 32'(irq_status);
          read_only = 1'b1;
        end
        REG_IRQ_ENABLE:     rdata = 32'(irq_enable_q);
        default:            mapped = 1'b0;
      endcase
    end
  end

  logic xfer_error;
  logic wr;

  assign xfer_error = !mapped ||
      (pwrite && (read_only || refused || pstrb != 4'b1111 || !pprot[0]));
  assign wr = access && pwrite && !xfer_error;
  assign pslverr = psel && penable && pready && xfer_error;
  assign prdata = (access && !pwrite && !xfer_error) ? rdata : '0;

  function automatic logic wr_at(logic write, logic [ApbAddrW-1:0] addr,
                                 logic [ApbAddrW-1:0] reg_addr);
    return write && (addr == reg_addr);
  endfunction

  // ==========================================================================
  // Error controls
  // ==========================================================================

  always_comb begin
    err_status_clear = wr_at(wr, paddr, REG_ERR_STATUS) ? pwdata[NumErrClasses-1:0] : '0;
    err_count_clear  = '0;
    if (wr && in_range(paddr, REG_ERR_COUNT, NumErrClasses)) begin
      err_count_clear[index5] = 1'b1;
    end
    err_first_clear    = wr_at(wr, paddr, REG_ERR_FIRST_INFO) && err_info_wdata.valid;
    err_log_pop        = wr_at(wr, paddr, REG_ERR_LOG_POP) && err_log_pop_wdata.pop;
    err_overflow_clear = wr_at(wr, paddr, REG_ERR_LOG_STATUS) && err_log_status_wdata.overflow;
  end

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_ways_q <= '1;
      src_parts_q <= '1;
      for (int unsigned n = 0; n < NumSources; n++) src_quota_q[n] <= (TrkW + 1)'(QuotaReset);
      fwd_timeout_q    <= TimeoutW'(FwdTimeoutReset);
      egress_timeout_q <= TimeoutW'(EgressTimeoutReset);
      scrub_interval_q <= TimeoutW'(ScrubIntervalReset);
      scrub_enable_q   <= 1'b0;
      mstart_q         <= '0;
      mend_q           <= '0;
      irq_enable_q     <= NumIrq'(1);
      err_mask_q       <= MaskReset & MaskWritable;
    end else if (wr) begin
      if (in_range(paddr, REG_PART_WAYS, NumPartitions)) begin
        part_ways_q[index4[2:0]] <= pwdata[NumWays-1:0];
      end
      if (in_range(paddr, REG_SRC_PARTS, NumSources)) begin
        src_parts_q[index4] <= pwdata[NumPartitions-1:0];
      end
      if (in_range(paddr, REG_SRC_QUOTA, NumSources)) begin
        src_quota_q[index4] <= pwdata[TrkW:0];
      end
      if (paddr == REG_FWD_TIMEOUT) fwd_timeout_q <= pwdata[TimeoutW-1:0];
      if (paddr == REG_EGRESS_TIMEOUT) egress_timeout_q <= pwdata[TimeoutW-1:0];
      if (paddr == REG_SCRUB_CTRL) begin
        scrub_interval_q <= scrub_ctrl_wdata.interval;
        scrub_enable_q   <= scrub_ctrl_wdata.enable;
      end
      if (paddr == REG_MAINT_START_LO) mstart_q[ApbDataW-1:0] <= pwdata;
      if (paddr == REG_MAINT_START_HI) mstart_q[AddrW-1:ApbDataW] <= pwdata[AddrW-ApbDataW-1:0];
      if (paddr == REG_MAINT_END_LO) mend_q[ApbDataW-1:0] <= pwdata;
      if (paddr == REG_MAINT_END_HI) mend_q[AddrW-1:ApbDataW] <= pwdata[AddrW-ApbDataW-1:0];
      if (paddr == REG_IRQ_ENABLE) irq_enable_q <= pwdata[NumIrq-1:0];
      if (paddr == REG_ERR_MASK) err_mask_q <= pwdata[NumErrClasses-1:0] & MaskWritable;
    end
  end

  // slices see the configuration one cycle after the write
  // The reset value of cfg is that of the registers, because a zero egress
  // timeout for even one cycle would fence every agent.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg               <= '0;
      cfg.way_mask      <= '1;
      cfg.allowed_parts <= '1;
      for (int unsigned n = 0; n < NumSources; n++) cfg.quota[n] <= (TrkW + 1)'(QuotaReset);
      cfg.fwd_timeout    <= TimeoutW'(FwdTimeoutReset);
      cfg.egress_timeout <= TimeoutW'(EgressTimeoutReset);
      cfg.scrub_interval <= TimeoutW'(ScrubIntervalReset);
    end else begin
      cfg.way_mask       <= part_ways_q;
      cfg.allowed_parts  <= src_parts_q;
      cfg.quota          <= src_quota_q;
      cfg.fwd_timeout    <= fwd_timeout_q;
      cfg.egress_timeout <= egress_timeout_q;
      cfg.fence          <= fence_q;
      cfg.scrub_enable   <= scrub_enable_q;
      cfg.scrub_interval <= (scrub_interval_q < MinScrub) ? MinScrub : scrub_interval_q;
    end
  end

  // ==========================================================================
  // Fences and release sweeps
  // ==========================================================================

  logic [NumAgents-1:0] fence_raise;
  logic                 rel_start;
  logic                 rel_finish;
  logic [NumAgents-1:0] rel_running;
  logic [NumAgents-1:0] rel_written;
  logic [NumAgents-1:0] rel_req_next;

  always_comb begin
    fence_raise = drain_fence;
    for (int unsigned s = 0; s < NumSlices; s++) fence_raise |= fence_req[s];
    if (wr_at(wr, paddr, REG_FENCE_SET)) fence_raise |= pwdata[NumAgents-1:0];
  end

  assign rel_start = !rel_active_q && (rel_req_q != '0);

  // A write in the cycle a sweep starts is kept for the next sweep. Agents
  // whose sweep starts in that cycle count as running and are ignored.
  assign rel_running = rel_start ? rel_req_q : rel_run_q;
  assign rel_written = wr_at(wr, paddr, REG_FENCE_RELEASE) ? pwdata[NumAgents-1:0] : '0;
  assign rel_req_next = (rel_start ? '0 : rel_req_q) | (rel_written & fence_q & ~rel_running);

  // A release also waits until no request or message of its agents is left,
  // so nothing sent before the agent's reset reaches it afterwards.
  assign rel_finish = rel_active_q && (rel_slice_done_q == '1) && ((agent_busy & rel_run_q) == '0);
  assign releasing = rel_run_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q          <= '0;
      released_q       <= '0;
      rel_req_q        <= '0;
      rel_run_q        <= '0;
      rel_active_q     <= 1'b0;
      rel_slice_done_q <= '0;
      rel_begin        <= '0;
    end else begin
      fence_q <= (fence_q | fence_raise) & ~(rel_finish ? rel_run_q : '0);
      released_q <= (released_q & ~(wr_at(
          wr, paddr, REG_FENCE
      ) ? fence_wdata.released : '0)) | (rel_finish ? rel_run_q : '0);

      if (rel_start) begin
        rel_run_q        <= rel_req_q;
        rel_active_q     <= 1'b1;
        rel_slice_done_q <= '0;
      end else if (rel_finish) begin
        rel_run_q    <= '0;
        rel_active_q <= 1'b0;
      end

      rel_begin <= rel_start ? rel_req_q : '0;
      rel_req_q <= rel_req_next;

      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (mnt_done[s] && run_q[s] && run_kind_q[s] == KIND_RELEASE) begin
          rel_slice_done_q[s] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Commands toward the slice sequencers
  // ==========================================================================

  logic [NumSlices-1:0] maint_pend_q;
  logic [NumSlices-1:0] rel_pend_q;
  logic [NumSlices-1:0] dir_pend_q;
  logic [NumSlices-1:0] offer_q;
  logic                 mcmd_write;
  logic                 dir_write;

  assign mcmd_write = wr_at(wr, paddr, REG_MAINT_CMD);
  assign dir_write  = wr_at(wr, paddr, REG_DIR_READ_CTRL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mcmd_set_q    <= '0;
      mcmd_slices_q <= '0;
      mcmd_all_q    <= 1'b0;
      mcmd_op_q     <= '0;
      run_start_q   <= '0;
      run_end_q     <= '0;
      dir_slice_q   <= '0;
      dir_set_q     <= '0;
    end else begin
      if (mcmd_write) begin
        mcmd_set_q    <= maint_cmd_wdata.set;
        mcmd_slices_q <= maint_cmd_wdata.slices;
        mcmd_all_q    <= maint_cmd_wdata.all;
        mcmd_op_q     <= maint_cmd_wdata.op;
        run_start_q   <= mstart_q[AddrW-1:LineOffW];
        run_end_q     <= mend_q[AddrW-1:LineOffW];
      end
      if (dir_write) begin
        dir_slice_q <= dir_read_ctrl_wdata.slice;
        dir_set_q   <= dir_read_ctrl_wdata.set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_pend_q <= '0;
      rel_pend_q   <= '0;
      dir_pend_q   <= '0;
      offer_q      <= '0;
      run_q        <= '0;
      maint_busy_q <= '0;
      maint_done_q <= '0;
      dir_busy_q   <= 1'b0;
      dir_done_q   <= 1'b0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        offer_kind_q[s] <= KIND_MAINT;
        run_kind_q[s]   <= KIND_MAINT;
      end
    end else begin
      if (wr_at(wr, paddr, REG_MAINT_STATUS)) begin
        maint_done_q <= maint_done_q & ~maint_status_wdata.done;
      end
      if (wr_at(wr, paddr, REG_DIR_READ_STAT) && dir_read_stat_wdata.done) dir_done_q <= 1'b0;

      if (mcmd_write) begin
        maint_pend_q <= maint_cmd_wdata.slices;
        maint_busy_q <= maint_cmd_wdata.slices;
      end
      if (rel_start) rel_pend_q <= '1;
      if (dir_write) begin
        dir_busy_q <= 1'b1;
        dir_done_q <= 1'b0;
        dir_pend_q[dir_read_ctrl_wdata.slice] <= 1'b1;
      end

      for (int unsigned s = 0; s < NumSlices; s++) begin
        // choose one held command when the slice is idle and swept
        if (!offer_q[s] && !run_q[s] && !sweep_busy[s]) begin
          if (rel_pend_q[s]) begin
            offer_q[s]      <= 1'b1;
            offer_kind_q[s] <= KIND_RELEASE;
          end else if (maint_pend_q[s]) begin
            offer_q[s]      <= 1'b1;
            offer_kind_q[s] <= KIND_MAINT;
          end else if (dir_pend_q[s]) begin
            offer_q[s]      <= 1'b1;
            offer_kind_q[s] <= KIND_DIR;
          end
        end

        if (offer_q[s] && mnt_ready[s]) begin
          offer_q[s]    <= 1'b0;
          run_q[s]      <= 1'b1;
          run_kind_q[s] <= offer_kind_q[s];
          case (offer_kind_q[s])
            KIND_RELEASE: rel_pend_q[s] <= 1'b0;
            KIND_DIR:     dir_pend_q[s] <= 1'b0;
            default:      maint_pend_q[s] <= 1'b0;
          endcase
        end

        if (run_q[s] && mnt_done[s]) begin
          run_q[s] <= 1'b0;
          case (run_kind_q[s])
            KIND_MAINT: begin
              maint_busy_q[s] <= 1'b0;
              maint_done_q[s] <= 1'b1;
            end
            KIND_DIR: begin
              dir_busy_q <= 1'b0;
              dir_done_q <= 1'b1;
            end
            default: ;
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      mnt_valid[s]  = offer_q[s];
      mnt_op[s]     = MNT_FLUSH;
      mnt_all[s]    = 1'b0;
      mnt_start[s]  = run_start_q;
      mnt_end[s]    = run_end_q;
      mnt_agents[s] = '0;
      mnt_set[s]    = '0;
      case (offer_kind_q[s])
        KIND_RELEASE: begin
          mnt_op[s]     = MNT_RELEASE;
          mnt_all[s]    = 1'b1;
          mnt_agents[s] = rel_run_q;
        end
        KIND_DIR: begin
          mnt_op[s]               = MNT_DIR_READ;
          mnt_set[s][SetBits-1:0] = dir_set_q[SetBits-1:0];
        end
        default: begin
          mnt_op[s]               = maint_op_e'(mcmd_op_q);
          mnt_all[s]              = mcmd_all_q;
          mnt_set[s][SetBits-1:0] = mcmd_set_q[SetBits-1:0];
        end
      endcase
    end
  end

  // ==========================================================================
  // Directory read data
  // ==========================================================================

  reg_dir_entry_t dir_entry_word;

  always_comb begin
    dir_entry_word         = '0;
    dir_entry_word.rrip    = dir_rrip[dir_slice_q];
    dir_entry_word.poison  = dir_entry[dir_slice_q].poison;
    dir_entry_word.dirty   = dir_entry[dir_slice_q].dirty;
    dir_entry_word.sharers = dir_entry[dir_slice_q].sharers;
    dir_entry_word.owner   = dir_entry[dir_slice_q].owner;
    dir_entry_word.state   = dir_entry[dir_slice_q].state;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || dir_write) begin
      dir_data_q <= '0;
    end else if (dir_busy_q && dir_valid[dir_slice_q]) begin
      dir_data_q[dir_way[dir_slice_q]][0] <= 32'(dir_entry[dir_slice_q].tag);
      dir_data_q[dir_way[dir_slice_q]][1] <= dir_entry_word;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  always_comb begin
    irq_status              = '0;
    irq_status.dir_done     = dir_done_q;
    irq_status.release_done = (released_q != '0);
    irq_status.maint_done   = (maint_done_q != '0);
    irq_status.error        = ((err_status & ~err_mask_q) != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) irq <= 1'b0;
    else irq <= ((irq_status & irq_enable_q) != '0);
  end

endmodule
