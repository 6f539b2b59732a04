// ============================================================================
// eyd_llc.sv : four-slice LLC home node top level
// ============================================================================

module eyd_llc
  import eyd_pkg::*;
  import eyd_top_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // request plane in, agents 0..11
    input  logic [  NumAgents-1:0]               req_valid,
    output logic [  NumAgents-1:0]               req_ready,
    input  logic [  NumAgents-1:0][   BeatW-1:0] req_data,
    input  logic [  NumAgents-1:0][BeatParW-1:0] req_parity,
    input  logic [  NumAgents-1:0]               req_last,
    // response plane in (Inv-Ack, Data, Inv-Set data and ack)
    input  logic [  NumAgents-1:0]               rsp_in_valid,
    output logic [  NumAgents-1:0]               rsp_in_ready,
    input  logic [  NumAgents-1:0][   BeatW-1:0] rsp_in_data,
    input  logic [  NumAgents-1:0][BeatParW-1:0] rsp_in_parity,
    input  logic [  NumAgents-1:0]               rsp_in_last,
    // forward plane out (Fwd-GetS, Fwd-GetM, Inv, Put-Ack, Inv-Set)
    output logic [  NumAgents-1:0]               fwd_valid,
    input  logic [  NumAgents-1:0]               fwd_ready,
    output logic [  NumAgents-1:0][   BeatW-1:0] fwd_data,
    output logic [  NumAgents-1:0][BeatParW-1:0] fwd_parity,
    output logic [  NumAgents-1:0]               fwd_last,
    // response plane out (Data, error response)
    output logic [  NumAgents-1:0]               rsp_out_valid,
    input  logic [  NumAgents-1:0]               rsp_out_ready,
    output logic [  NumAgents-1:0][   BeatW-1:0] rsp_out_data,
    output logic [  NumAgents-1:0][BeatParW-1:0] rsp_out_parity,
    output logic [  NumAgents-1:0]               rsp_out_last,
    // DMA request plane in, ports 0..3 (sources 12..15)
    input  logic [NumDmaPorts-1:0]               dma_req_valid,
    output logic [NumDmaPorts-1:0]               dma_req_ready,
    input  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_req_data,
    input  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_req_parity,
    input  logic [NumDmaPorts-1:0]               dma_req_last,
    // DMA response plane out
    output logic [NumDmaPorts-1:0]               dma_rsp_valid,
    input  logic [NumDmaPorts-1:0]               dma_rsp_ready,
    output logic [NumDmaPorts-1:0][   BeatW-1:0] dma_rsp_data,
    output logic [NumDmaPorts-1:0][BeatParW-1:0] dma_rsp_parity,
    output logic [NumDmaPorts-1:0]               dma_rsp_last,
    // AXI4 masters, one per slice (m_axi_<signal>[slice])
    output logic [  NumSlices-1:0]               m_axi_arvalid,
    input  logic [  NumSlices-1:0]               m_axi_arready,
    output logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_arid,
    output logic [  NumSlices-1:0][   AddrW-1:0] m_axi_araddr,
    output logic [  NumSlices-1:0][         7:0] m_axi_arlen,
    output logic [  NumSlices-1:0][         2:0] m_axi_arsize,
    output logic [  NumSlices-1:0][         1:0] m_axi_arburst,
    input  logic [  NumSlices-1:0]               m_axi_rvalid,
    output logic [  NumSlices-1:0]               m_axi_rready,
    input  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_rid,
    input  logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_rdata,
    input  logic [  NumSlices-1:0][         1:0] m_axi_rresp,
    input  logic [  NumSlices-1:0]               m_axi_rlast,
    input  logic [  NumSlices-1:0]               m_axi_ruser,
    output logic [  NumSlices-1:0]               m_axi_awvalid,
    input  logic [  NumSlices-1:0]               m_axi_awready,
    output logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_awid,
    output logic [  NumSlices-1:0][   AddrW-1:0] m_axi_awaddr,
    output logic [  NumSlices-1:0][         7:0] m_axi_awlen,
    output logic [  NumSlices-1:0][         2:0] m_axi_awsize,
    output logic [  NumSlices-1:0][         1:0] m_axi_awburst,
    output logic [  NumSlices-1:0]               m_axi_wvalid,
    input  logic [  NumSlices-1:0]               m_axi_wready,
    output logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_wdata,
    output logic [  NumSlices-1:0][AxiStrbW-1:0] m_axi_wstrb,
    output logic [  NumSlices-1:0]               m_axi_wlast,
    output logic [  NumSlices-1:0]               m_axi_wuser,
    input  logic [  NumSlices-1:0]               m_axi_bvalid,
    output logic [  NumSlices-1:0]               m_axi_bready,
    input  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_bid,
    input  logic [  NumSlices-1:0][         1:0] m_axi_bresp,
    // APB4 slave
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [   ApbAddrW-1:0]               paddr,
    input  logic [   ApbDataW-1:0]               pwdata,
    input  logic [            3:0]               pstrb,
    input  logic [            2:0]               pprot,
    output logic                                 pready,
    output logic [   ApbDataW-1:0]               prdata,
    output logic                                 pslverr,
    output logic                                 irq
);

  localparam int unsigned NumErrSrc = 4 * NumAgents + NumDmaPorts + NumSlices;
  localparam int unsigned NumErrPulse = NumErrSrc - NumSlices;

  // ==========================================================================
  // Registers and error log
  // ==========================================================================

  cfg_t                                          cfg;
  logic                                          ports_hold;
  logic       [    NumAgents-1:0]                drain_fence;
  logic       [    NumAgents-1:0]                agent_busy;
  logic       [    NumAgents-1:0]                rel_begin;
  logic       [    NumAgents-1:0]                releasing;

  logic       [    NumSlices-1:0]                mnt_valid;
  logic       [    NumSlices-1:0]                mnt_ready;
  maint_op_e                                     mnt_op             [  NumSlices];
  logic       [    NumSlices-1:0]                mnt_all;
  logic       [    NumSlices-1:0][LineAddrW-1:0] mnt_start;
  logic       [    NumSlices-1:0][LineAddrW-1:0] mnt_end;
  logic       [    NumSlices-1:0][NumAgents-1:0] mnt_agents;
  logic       [    NumSlices-1:0][     SetW-1:0] mnt_set;
  logic       [    NumSlices-1:0]                mnt_done;
  logic       [    NumSlices-1:0]                dir_valid;
  logic       [    NumSlices-1:0][     WayW-1:0] dir_way;
  dir_entry_t                                    dir_entry          [  NumSlices];
  logic       [    NumSlices-1:0][    RripW-1:0] dir_rrip;
  logic       [    NumSlices-1:0][NumAgents-1:0] fence_req;
  logic       [    NumSlices-1:0]                sweep_busy;
  logic       [    NumSlices-1:0][       TrkW:0] trk_live;
  logic       [    NumSlices-1:0][      WbIdW:0] wb_live;
  logic       [    NumSlices-1:0][       TrkW:0] reads_live;
  logic       [    NumSlices-1:0][         31:0] scrub_count;

  logic       [NumErrClasses-1:0]                err_status_clear;
  logic       [NumErrClasses-1:0]                err_count_clear;
  logic                                          err_first_clear;
  logic                                          err_log_pop;
  logic                                          err_overflow_clear;
  logic       [NumErrClasses-1:0]                err_status;
  logic       [NumErrClasses-1:0][         31:0] err_count;
  logic                                          err_first_valid;
  err_event_t                                    err_first;
  logic                                          err_log_valid;
  err_event_t                                    err_log_head;
  logic       [ ErrLogCountW-1:0]                err_log_count;
  logic                                          err_log_overflow;

  logic       [    NumErrSrc-1:0]                ev_valid;
  logic       [    NumErrSrc-1:0]                ev_ready;
  err_event_t                                    ev                 [  NumErrSrc];
  logic       [    NumErrSrc-1:0]                ev_lost;
  logic       [  NumErrPulse-1:0]                ev_fire;
  err_class_e                                    ev_fire_cls        [NumErrPulse];
  err_inc_t                                      ev_inc             [  NumSlices];

  eyd_regs #(
      .Sets(Sets)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg               (cfg),
      .ports_hold        (ports_hold),
      .mnt_valid         (mnt_valid),
      .mnt_ready         (mnt_ready),
      .mnt_op            (mnt_op),
      .mnt_all           (mnt_all),
      .mnt_start         (mnt_start),
      .mnt_end           (mnt_end),
      .mnt_agents        (mnt_agents),
      .mnt_set           (mnt_set),
      .mnt_done          (mnt_done),
      .dir_valid         (dir_valid),
      .dir_way           (dir_way),
      .dir_entry         (dir_entry),
      .dir_rrip          (dir_rrip),
      .fence_req         (fence_req),
      .sweep_busy        (sweep_busy),
      .trk_live          (trk_live),
      .wb_live           (wb_live),
      .reads_live        (reads_live),
      .scrub_count       (scrub_count),
      .drain_fence       (drain_fence),
      .agent_busy        (agent_busy),
      .rel_begin         (rel_begin),
      .releasing         (releasing),
      .err_status_clear  (err_status_clear),
      .err_count_clear   (err_count_clear),
      .err_first_clear   (err_first_clear),
      .err_log_pop       (err_log_pop),
      .err_overflow_clear(err_overflow_clear),
      .err_status        (err_status),
      .err_count         (err_count),
      .err_first_valid   (err_first_valid),
      .err_first         (err_first),
      .err_log_valid     (err_log_valid),
      .err_log_head      (err_log_head),
      .err_log_count     (err_log_count),
      .err_log_overflow  (err_log_overflow)
  );

  eyd_err_agg #(
      .NumSrc  (NumErrSrc),
      .NumPulse(NumErrPulse),
      .NumInc  (NumSlices)
  ) u_err_agg (
      .clk           (clk),
      .rst_n         (rst_n),
      .ev_lost       (ev_lost),
      .fire          (ev_fire),
      .fire_cls      (ev_fire_cls),
      .inc           (ev_inc),
      .ev_valid      (ev_valid),
      .ev_ready      (ev_ready),
      .ev            (ev),
      .status_clear  (err_status_clear),
      .count_clear   (err_count_clear),
      .first_clear   (err_first_clear),
      .log_pop       (err_log_pop),
      .overflow_clear(err_overflow_clear),
      .status        (err_status),
      .count         (err_count),
      .first_valid   (err_first_valid),
      .first         (err_first),
      .log_valid     (err_log_valid),
      .log_head      (err_log_head),
      .log_count     (err_log_count),
      .log_overflow  (err_log_overflow)
  );

  // error sources, in this order: request ingress, response ingress, DMA
  // ingress, forward egress, response egress, slices
  localparam int unsigned EvIn = 0;
  localparam int unsigned EvFwdOut = EvIn + NumIngress;
  localparam int unsigned EvRspOut = EvFwdOut + NumAgents;
  localparam int unsigned EvSlice = EvRspOut + NumAgents;

  // every merge input must have a driver
  if (EvSlice + NumSlices != NumErrSrc) begin : g_err_src_count
    $error("error source count does not match the sources wired");
  end

  // ==========================================================================
  // Ingress
  // ==========================================================================

  logic       [  NumAgents-1:0]                    req_msg_valid;
  logic       [  NumAgents-1:0]                    req_msg_ready;
  msg_t                                            req_msg        [  NumAgents];
  logic       [  NumAgents-1:0]                    req_msg_dup;
  logic       [  NumAgents-1:0]                    rsp_msg_valid;
  logic       [  NumAgents-1:0]                    rsp_msg_ready;
  msg_t                                            rsp_msg        [  NumAgents];
  logic       [  NumAgents-1:0]                    ersp_valid;
  logic       [  NumAgents-1:0]                    ersp_ready;
  out_msg_t                                        ersp           [  NumAgents];
  logic       [NumDmaPorts-1:0]                    dma_in_valid;
  logic       [NumDmaPorts-1:0]                    dma_in_ready;
  dma_in_t                                         dma_in         [NumDmaPorts];
  logic       [  NumAgents-1:0]                    req_held;
  logic       [  NumAgents-1:0]                    xbar_held;
  logic       [  NumAgents-1:0]                    agent_queued;
  logic       [  NumSlices-1:0][    NumAgents-1:0] slice_busy;

  // closing messages toward each agent, held in and taken by its egress
  close_t     [  NumAgents-1:0][ NumHeldClose-1:0] held_close;
  close_t     [  NumAgents-1:0][NumTakenClose-1:0] taken_close;

  err_event_t                                      in_err_ev      [ NumIngress];
  err_class_e                                      in_err_fire_cls[ NumIngress];

  eyd_inbound u_inbound (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .ports_hold    (ports_hold),
      .rel_begin     (rel_begin),
      .held_close    (held_close),
      .taken_close   (taken_close),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_data      (req_data),
      .req_parity    (req_parity),
      .req_last      (req_last),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in_ready  (rsp_in_ready),
      .rsp_in_data   (rsp_in_data),
      .rsp_in_parity (rsp_in_parity),
      .rsp_in_last   (rsp_in_last),
      .dma_req_valid (dma_req_valid),
      .dma_req_ready (dma_req_ready),
      .dma_req_data  (dma_req_data),
      .dma_req_parity(dma_req_parity),
      .dma_req_last  (dma_req_last),
      .req_msg_valid (req_msg_valid),
      .req_msg_ready (req_msg_ready),
      .req_msg       (req_msg),
      .req_msg_dup   (req_msg_dup),
      .rsp_msg_valid (rsp_msg_valid),
      .rsp_msg_ready (rsp_msg_ready),
      .rsp_msg       (rsp_msg),
      .dma_in_valid  (dma_in_valid),
      .dma_in_ready  (dma_in_ready),
      .dma_in        (dma_in),
      .ersp_valid    (ersp_valid),
      .ersp_ready    (ersp_ready),
      .ersp          (ersp),
      .req_held      (req_held),
      .err_valid     (ev_valid[EvIn+:NumIngress]),
      .err_ready     (ev_ready[EvIn+:NumIngress]),
      .err_ev        (in_err_ev),
      .err_fire      (ev_fire[EvIn+:NumIngress]),
      .err_fire_cls  (in_err_fire_cls),
      .err_lost      (ev_lost[EvIn+:NumIngress])
  );

  for (genvar i = 0; i < NumIngress; i++) begin : g_in_err
    assign ev[EvIn+i]          = in_err_ev[i];
    assign ev_fire_cls[EvIn+i] = in_err_fire_cls[i];
  end

  // ==========================================================================
  // DMA ports
  // ==========================================================================

  logic          [NumDmaPorts-1:0]                line_valid;
  logic          [NumDmaPorts-1:0]                line_ready;
  dma_line_t                                      line_msg             [NumDmaPorts];
  logic          [NumDmaPorts-1:0][NumSlices-1:0] port_rsp_valid;
  logic          [NumDmaPorts-1:0][NumSlices-1:0] port_rsp_ready;
  logic          [NumDmaPorts-1:0]                dma_out_valid;
  logic          [NumDmaPorts-1:0]                dma_out_ready;
  out_msg_t                                       dma_out_msg          [NumDmaPorts];

  logic          [  NumSlices-1:0]                slice_dma_rsp_valid;
  logic          [  NumSlices-1:0]                slice_dma_rsp_ready;
  dma_line_rsp_t                                  slice_dma_rsp_msg    [  NumSlices];
  logic          [  NumSlices-1:0]                queued_dma_rsp_valid;
  logic          [  NumSlices-1:0]                queued_dma_rsp_ready;
  dma_line_rsp_t                                  queued_dma_rsp_msg   [  NumSlices];

  for (genvar p = 0; p < NumDmaPorts; p++) begin : g_dma_port
    always_comb begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        port_rsp_valid[p][s] = queued_dma_rsp_valid[s] && (queued_dma_rsp_msg[s].port == 2'(p));
      end
    end

    eyd_dma_port #(
        .Port(p)
    ) u_dma_port (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (dma_in_valid[p]),
        .in_ready  (dma_in_ready[p]),
        .in        (dma_in[p]),
        .line_valid(line_valid[p]),
        .line_ready(line_ready[p]),
        .line_msg  (line_msg[p]),
        .rsp_valid (port_rsp_valid[p]),
        .rsp_ready (port_rsp_ready[p]),
        .rsp_msg   (queued_dma_rsp_msg),
        .out_valid (dma_out_valid[p]),
        .out_ready (dma_out_ready[p]),
        .out_msg   (dma_out_msg[p])
    );
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      queued_dma_rsp_ready[s] = port_rsp_ready[queued_dma_rsp_msg[s].port][s];
    end
  end

  // ==========================================================================
  // Crossbar
  // ==========================================================================

  logic      [NumSlices-1:0]                 slice_req_valid;
  logic      [NumSlices-1:0]                 slice_req_ready;
  msg_t                                      slice_req_msg      [NumSlices];
  logic      [NumSlices-1:0]                 slice_req_dup;
  close_t    [NumSlices-1:0][           1:0] slice_close;
  logic      [NumSlices-1:0][NumSources-1:0] slice_src_full;
  logic      [NumSlices-1:0]                 slice_rsp_in_valid;
  msg_t                                      slice_rsp_in_msg   [NumSlices];
  logic      [NumSlices-1:0]                 slice_dma_valid;
  logic      [NumSlices-1:0]                 slice_dma_ready;
  dma_line_t                                 slice_dma_msg      [NumSlices];

  eyd_xbar u_xbar (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_msg_valid),
      .req_ready      (req_msg_ready),
      .req_msg        (req_msg),
      .req_dup        (req_msg_dup),
      .rsp_valid      (rsp_msg_valid),
      .rsp_ready      (rsp_msg_ready),
      .rsp_msg        (rsp_msg),
      .dma_valid      (line_valid),
      .dma_ready      (line_ready),
      .dma_msg        (line_msg),
      .slice_req_valid(slice_req_valid),
      .slice_req_ready(slice_req_ready),
      .slice_req_msg  (slice_req_msg),
      .slice_req_dup  (slice_req_dup),
      .slice_close    (slice_close),
      .slice_src_full (slice_src_full),
      .slice_rsp_valid(slice_rsp_in_valid),
      .slice_rsp_msg  (slice_rsp_in_msg),
      .slice_dma_valid(slice_dma_valid),
      .slice_dma_ready(slice_dma_ready),
      .slice_dma_msg  (slice_dma_msg),
      .agent_held     (xbar_held)
  );

  // ==========================================================================
  // Slices
  // ==========================================================================

  logic       [NumSlices-1:0] slice_err_valid;
  logic       [NumSlices-1:0] slice_err_ready;
  err_event_t                 slice_err_ev    [NumSlices];
  logic       [NumSlices-1:0] slice_fwd_valid;
  logic       [NumSlices-1:0] slice_fwd_ready;
  fwd_t                       slice_fwd_msg   [NumSlices];
  logic       [NumSlices-1:0] slice_rsp_valid;
  logic       [NumSlices-1:0] slice_rsp_ready;
  rsp_t                       slice_rsp_msg   [NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    eyd_slice #(
        .Sets   (Sets),
        .SliceId(SliceW'(s))
    ) u_slice (
        .clk          (clk),
        .rst_n        (rst_n),
        .req_valid    (slice_req_valid[s]),
        .req_ready    (slice_req_ready[s]),
        .req_msg      (slice_req_msg[s]),
        .req_dup      (slice_req_dup[s]),
        .src_full     (slice_src_full[s]),
        .rsp_in_valid (slice_rsp_in_valid[s]),
        .rsp_in_msg   (slice_rsp_in_msg[s]),
        .dma_valid    (slice_dma_valid[s]),
        .dma_ready    (slice_dma_ready[s]),
        .dma_msg      (slice_dma_msg[s]),
        .fwd_valid    (slice_fwd_valid[s]),
        .fwd_ready    (slice_fwd_ready[s]),
        .fwd_msg      (slice_fwd_msg[s]),
        .rsp_valid    (slice_rsp_valid[s]),
        .rsp_ready    (slice_rsp_ready[s]),
        .rsp_msg      (slice_rsp_msg[s]),
        .dma_rsp_valid(slice_dma_rsp_valid[s]),
        .dma_rsp_ready(slice_dma_rsp_ready[s]),
        .dma_rsp_msg  (slice_dma_rsp_msg[s]),
        .m_axi_arvalid(m_axi_arvalid[s]),
        .m_axi_arready(m_axi_arready[s]),
        .m_axi_arid   (m_axi_arid[s]),
        .m_axi_araddr (m_axi_araddr[s]),
        .m_axi_arlen  (m_axi_arlen[s]),
        .m_axi_arsize (m_axi_arsize[s]),
        .m_axi_arburst(m_axi_arburst[s]),
        .m_axi_rvalid (m_axi_rvalid[s]),
        .m_axi_rready (m_axi_rready[s]),
        .m_axi_rid    (m_axi_rid[s]),
        .m_axi_rdata  (m_axi_rdata[s]),
        .m_axi_rresp  (m_axi_rresp[s]),
        .m_axi_rlast  (m_axi_rlast[s]),
        .m_axi_ruser  (m_axi_ruser[s]),
        .m_axi_awvalid(m_axi_awvalid[s]),
        .m_axi_awready(m_axi_awready[s]),
        .m_axi_awid   (m_axi_awid[s]),
        .m_axi_awaddr (m_axi_awaddr[s]),
        .m_axi_awlen  (m_axi_awlen[s]),
        .m_axi_awsize (m_axi_awsize[s]),
        .m_axi_awburst(m_axi_awburst[s]),
        .m_axi_wvalid (m_axi_wvalid[s]),
        .m_axi_wready (m_axi_wready[s]),
        .m_axi_wdata  (m_axi_wdata[s]),
        .m_axi_wstrb  (m_axi_wstrb[s]),
        .m_axi_wlast  (m_axi_wlast[s]),
        .m_axi_wuser  (m_axi_wuser[s]),
        .m_axi_bvalid (m_axi_bvalid[s]),
        .m_axi_bready (m_axi_bready[s]),
        .m_axi_bid    (m_axi_bid[s]),
        .m_axi_bresp  (m_axi_bresp[s]),
        .cfg          (cfg),
        .mnt_valid    (mnt_valid[s]),
        .mnt_ready    (mnt_ready[s]),
        .mnt_op       (mnt_op[s]),
        .mnt_all      (mnt_all[s]),
        .mnt_start    (mnt_start[s]),
        .mnt_end      (mnt_end[s]),
        .mnt_agents   (mnt_agents[s]),
        .mnt_set      (mnt_set[s]),
        .mnt_done     (mnt_done[s]),
        .dir_valid    (dir_valid[s]),
        .dir_way      (dir_way[s]),
        .dir_entry    (dir_entry[s]),
        .dir_rrip     (dir_rrip[s]),
        .fence_req    (fence_req[s]),
        .agent_busy   (slice_busy[s]),
        .sweep_busy   (sweep_busy[s]),
        .trk_live     (trk_live[s]),
        .wb_live      (wb_live[s]),
        .reads_live   (reads_live[s]),
        .scrub_count  (scrub_count[s]),
        .err_valid    (slice_err_valid[s]),
        .err_ready    (slice_err_ready[s]),
        .err_ev       (slice_err_ev[s]),
        .err_count    (ev_inc[s]),
        .err_lost     (ev_lost[EvSlice+s])
    );
  end

  // ==========================================================================
  // Outbound
  // ==========================================================================

  logic       [2*NumAgents-1:0] out_err_valid;
  logic       [2*NumAgents-1:0] out_err_ready;
  err_event_t                   out_err_ev    [2*NumAgents];
  logic       [2*NumAgents-1:0] out_err_fire;
  logic       [2*NumAgents-1:0] out_err_lost;
  err_event_t                   queued_err_ev [  NumSlices];

  eyd_outbound u_outbound (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .slice_fwd_valid     (slice_fwd_valid),
      .slice_fwd_ready     (slice_fwd_ready),
      .slice_fwd_msg       (slice_fwd_msg),
      .slice_rsp_valid     (slice_rsp_valid),
      .slice_rsp_ready     (slice_rsp_ready),
      .slice_rsp_msg       (slice_rsp_msg),
      .slice_dma_rsp_valid (slice_dma_rsp_valid),
      .slice_dma_rsp_ready (slice_dma_rsp_ready),
      .slice_dma_rsp_msg   (slice_dma_rsp_msg),
      .queued_dma_rsp_valid(queued_dma_rsp_valid),
      .queued_dma_rsp_ready(queued_dma_rsp_ready),
      .queued_dma_rsp_msg  (queued_dma_rsp_msg),
      .slice_err_valid     (slice_err_valid),
      .slice_err_ready     (slice_err_ready),
      .slice_err_ev        (slice_err_ev),
      .queued_err_valid    (ev_valid[EvSlice+:NumSlices]),
      .queued_err_ready    (ev_ready[EvSlice+:NumSlices]),
      .queued_err_ev       (queued_err_ev),
      .ersp_valid          (ersp_valid),
      .ersp_ready          (ersp_ready),
      .ersp                (ersp),
      .dma_out_valid       (dma_out_valid),
      .dma_out_ready       (dma_out_ready),
      .dma_out_msg         (dma_out_msg),
      .fwd_valid           (fwd_valid),
      .fwd_ready           (fwd_ready),
      .fwd_data            (fwd_data),
      .fwd_parity          (fwd_parity),
      .fwd_last            (fwd_last),
      .rsp_out_valid       (rsp_out_valid),
      .rsp_out_ready       (rsp_out_ready),
      .rsp_out_data        (rsp_out_data),
      .rsp_out_parity      (rsp_out_parity),
      .rsp_out_last        (rsp_out_last),
      .dma_rsp_valid       (dma_rsp_valid),
      .dma_rsp_ready       (dma_rsp_ready),
      .dma_rsp_data        (dma_rsp_data),
      .dma_rsp_parity      (dma_rsp_parity),
      .dma_rsp_last        (dma_rsp_last),
      .held_close          (held_close),
      .taken_close         (taken_close),
      .slice_close         (slice_close),
      .drain_fence         (drain_fence),
      .releasing           (releasing),
      .agent_queued        (agent_queued),
      .err_valid           (out_err_valid),
      .err_ready           (out_err_ready),
      .err_ev              (out_err_ev),
      .err_fire            (out_err_fire),
      .err_lost            (out_err_lost)
  );

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_err
    assign ev[EvSlice+s] = queued_err_ev[s];
  end

  // egress timeouts, forward plane then response plane per agent
  for (genvar i = 0; i < 2 * NumAgents; i++) begin : g_out_err
    assign ev_valid[EvFwdOut+i]    = out_err_valid[i];
    assign out_err_ready[i]        = ev_ready[EvFwdOut+i];
    assign ev[EvFwdOut+i]          = out_err_ev[i];
    assign ev_fire[EvFwdOut+i]     = out_err_fire[i];
    assign ev_fire_cls[EvFwdOut+i] = ERR_EGRESS_TIMEOUT;
    assign ev_lost[EvFwdOut+i]     = out_err_lost[i];
  end

  // ==========================================================================
  // Requests and messages held per agent
  // ==========================================================================

  // The slices register their part once, so the ingress, crossbar and egress
  // parts take two stages too. Every part then shows one and the same cycle,
  // and a message moving between two of them is never missed.
  logic [NumAgents-1:0] top_held_q;
  logic [NumAgents-1:0] slice_busy_any;

  always_comb begin
    slice_busy_any = '0;
    for (int unsigned s = 0; s < NumSlices; s++) slice_busy_any |= slice_busy[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_held_q <= '0;
      agent_busy <= '0;
    end else begin
      top_held_q <= req_held | xbar_held | agent_queued;
      agent_busy <= top_held_q | slice_busy_any;
    end
  end

endmodule
