// ============================================================================
// tb_eyd_llc.sv : top-level testbench of eyd_llc
// ============================================================================

`include "eyd_tb_backdoor.sv"

module tb_eyd_llc;
  import eyd_pkg::*;
  import eyd_tb_pkg::*;

  // Tests run with 256 sets per slice to keep the tag sweep and the
  // simulation short; +define+EYD_TB_FULL_SIZE builds the 2,048-set block.
`ifdef EYD_TB_FULL_SIZE
  localparam int unsigned TbSets = SetsFull;
`else
  localparam int unsigned TbSets = SetsLayout;
`endif

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial rst_n = 1'b0;
  always @(negedge clk) rst_n <= !eyd_tb_pkg::reset_request;
  always @(posedge clk) eyd_tb_pkg::cycle <= eyd_tb_pkg::cycle + 1;

  // ==========================================================================
  // Port interfaces
  // ==========================================================================

  eyd_beat_if req_if[NumAgents] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_beat_if rsp_in_if[NumAgents] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_beat_if fwd_if[NumAgents] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_beat_if rsp_out_if[NumAgents] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_beat_if dma_req_if[NumDmaPorts] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_beat_if dma_rsp_if[NumDmaPorts] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_axi_if axi_if[NumSlices] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  eyd_apb_if apb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [  NumAgents-1:0]               req_valid;
  logic [  NumAgents-1:0]               req_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] req_data;
  logic [  NumAgents-1:0][BeatParW-1:0] req_parity;
  logic [  NumAgents-1:0]               req_last;
  logic [  NumAgents-1:0]               rsp_in_valid;
  logic [  NumAgents-1:0]               rsp_in_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] rsp_in_data;
  logic [  NumAgents-1:0][BeatParW-1:0] rsp_in_parity;
  logic [  NumAgents-1:0]               rsp_in_last;
  logic [  NumAgents-1:0]               fwd_valid;
  logic [  NumAgents-1:0]               fwd_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] fwd_data;
  logic [  NumAgents-1:0][BeatParW-1:0] fwd_parity;
  logic [  NumAgents-1:0]               fwd_last;
  logic [  NumAgents-1:0]               rsp_out_valid;
  logic [  NumAgents-1:0]               rsp_out_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] rsp_out_data;
  logic [  NumAgents-1:0][BeatParW-1:0] rsp_out_parity;
  logic [  NumAgents-1:0]               rsp_out_last;
  logic [NumDmaPorts-1:0]               dma_req_valid;
  logic [NumDmaPorts-1:0]               dma_req_ready;
  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_req_data;
  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_req_parity;
  logic [NumDmaPorts-1:0]               dma_req_last;
  logic [NumDmaPorts-1:0]               dma_rsp_valid;
  logic [NumDmaPorts-1:0]               dma_rsp_ready;
  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_rsp_data;
  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_rsp_parity;
  logic [NumDmaPorts-1:0]               dma_rsp_last;

  logic [  NumSlices-1:0]               m_axi_arvalid;
  logic [  NumSlices-1:0]               m_axi_arready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_arid;
  logic [  NumSlices-1:0][   AddrW-1:0] m_axi_araddr;
  logic [  NumSlices-1:0][         7:0] m_axi_arlen;
  logic [  NumSlices-1:0][         2:0] m_axi_arsize;
  logic [  NumSlices-1:0][         1:0] m_axi_arburst;
  logic [  NumSlices-1:0]               m_axi_rvalid;
  logic [  NumSlices-1:0]               m_axi_rready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_rid;
  logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_rdata;
  logic [  NumSlices-1:0][         1:0] m_axi_rresp;
  logic [  NumSlices-1:0]               m_axi_rlast;
  logic [  NumSlices-1:0]               m_axi_ruser;
  logic [  NumSlices-1:0]               m_axi_awvalid;
  logic [  NumSlices-1:0]               m_axi_awready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_awid;
  logic [  NumSlices-1:0][   AddrW-1:0] m_axi_awaddr;
  logic [  NumSlices-1:0][         7:0] m_axi_awlen;
  logic [  NumSlices-1:0][         2:0] m_axi_awsize;
  logic [  NumSlices-1:0][         1:0] m_axi_awburst;
  logic [  NumSlices-1:0]               m_axi_wvalid;
  logic [  NumSlices-1:0]               m_axi_wready;
  logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_wdata;
  logic [  NumSlices-1:0][AxiStrbW-1:0] m_axi_wstrb;
  logic [  NumSlices-1:0]               m_axi_wlast;
  logic [  NumSlices-1:0]               m_axi_wuser;
  logic [  NumSlices-1:0]               m_axi_bvalid;
  logic [  NumSlices-1:0]               m_axi_bready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_bid;
  logic [  NumSlices-1:0][         1:0] m_axi_bresp;
  logic                                 irq;

  // ==========================================================================
  // Flat ports to interfaces
  // ==========================================================================

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    assign req_valid[a]         = req_if[a].valid;
    assign req_data[a]          = req_if[a].data;
    assign req_parity[a]        = req_if[a].parity;
    assign req_last[a]          = req_if[a].last;
    assign req_if[a].ready      = req_ready[a];

    assign rsp_in_valid[a]      = rsp_in_if[a].valid;
    assign rsp_in_data[a]       = rsp_in_if[a].data;
    assign rsp_in_parity[a]     = rsp_in_if[a].parity;
    assign rsp_in_last[a]       = rsp_in_if[a].last;
    assign rsp_in_if[a].ready   = rsp_in_ready[a];

    assign fwd_if[a].valid      = fwd_valid[a];
    assign fwd_if[a].data       = fwd_data[a];
    assign fwd_if[a].parity     = fwd_parity[a];
    assign fwd_if[a].last       = fwd_last[a];
    assign fwd_ready[a]         = fwd_if[a].ready;

    assign rsp_out_if[a].valid  = rsp_out_valid[a];
    assign rsp_out_if[a].data   = rsp_out_data[a];
    assign rsp_out_if[a].parity = rsp_out_parity[a];
    assign rsp_out_if[a].last   = rsp_out_last[a];
    assign rsp_out_ready[a]     = rsp_out_if[a].ready;

    initial begin
      eyd_tb_pkg::vif_req[a]     = req_if[a];
      eyd_tb_pkg::vif_rsp_in[a]  = rsp_in_if[a];
      eyd_tb_pkg::vif_fwd[a]     = fwd_if[a];
      eyd_tb_pkg::vif_rsp_out[a] = rsp_out_if[a];
    end
  end

  for (genvar p = 0; p < NumDmaPorts; p++) begin : g_dma
    assign dma_req_valid[p]     = dma_req_if[p].valid;
    assign dma_req_data[p]      = dma_req_if[p].data;
    assign dma_req_parity[p]    = dma_req_if[p].parity;
    assign dma_req_last[p]      = dma_req_if[p].last;
    assign dma_req_if[p].ready  = dma_req_ready[p];

    assign dma_rsp_if[p].valid  = dma_rsp_valid[p];
    assign dma_rsp_if[p].data   = dma_rsp_data[p];
    assign dma_rsp_if[p].parity = dma_rsp_parity[p];
    assign dma_rsp_if[p].last   = dma_rsp_last[p];
    assign dma_rsp_ready[p]     = dma_rsp_if[p].ready;

    initial begin
      eyd_tb_pkg::vif_dma_req[p] = dma_req_if[p];
      eyd_tb_pkg::vif_dma_rsp[p] = dma_rsp_if[p];
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_axi
    assign axi_if[s].arvalid = m_axi_arvalid[s];
    assign axi_if[s].arid    = m_axi_arid[s];
    assign axi_if[s].araddr  = m_axi_araddr[s];
    assign axi_if[s].arlen   = m_axi_arlen[s];
    assign axi_if[s].arsize  = m_axi_arsize[s];
    assign axi_if[s].arburst = m_axi_arburst[s];
    assign m_axi_arready[s]  = axi_if[s].arready;
    assign m_axi_rvalid[s]   = axi_if[s].rvalid;
    assign m_axi_rid[s]      = axi_if[s].rid;
    assign m_axi_rdata[s]    = axi_if[s].rdata;
    assign m_axi_rresp[s]    = axi_if[s].rresp;
    assign m_axi_rlast[s]    = axi_if[s].rlast;
    assign m_axi_ruser[s]    = axi_if[s].ruser;
    assign axi_if[s].rready  = m_axi_rready[s];
    assign axi_if[s].awvalid = m_axi_awvalid[s];
    assign axi_if[s].awid    = m_axi_awid[s];
    assign axi_if[s].awaddr  = m_axi_awaddr[s];
    assign axi_if[s].awlen   = m_axi_awlen[s];
    assign axi_if[s].awsize  = m_axi_awsize[s];
    assign axi_if[s].awburst = m_axi_awburst[s];
    assign m_axi_awready[s]  = axi_if[s].awready;
    assign axi_if[s].wvalid  = m_axi_wvalid[s];
    assign axi_if[s].wdata   = m_axi_wdata[s];
    assign axi_if[s].wstrb   = m_axi_wstrb[s];
    assign axi_if[s].wlast   = m_axi_wlast[s];
    assign axi_if[s].wuser   = m_axi_wuser[s];
    assign m_axi_wready[s]   = axi_if[s].wready;
    assign m_axi_bvalid[s]   = axi_if[s].bvalid;
    assign m_axi_bid[s]      = axi_if[s].bid;
    assign m_axi_bresp[s]    = axi_if[s].bresp;
    assign axi_if[s].bready  = m_axi_bready[s];

    initial eyd_tb_pkg::vif_axi[s] = axi_if[s];
  end

  initial eyd_tb_pkg::vif_apb = apb_if;

  // ==========================================================================
  // Design under test
  // ==========================================================================

  eyd_llc #(
      .Sets(TbSets)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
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
      .fwd_valid     (fwd_valid),
      .fwd_ready     (fwd_ready),
      .fwd_data      (fwd_data),
      .fwd_parity    (fwd_parity),
      .fwd_last      (fwd_last),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out_ready (rsp_out_ready),
      .rsp_out_data  (rsp_out_data),
      .rsp_out_parity(rsp_out_parity),
      .rsp_out_last  (rsp_out_last),
      .dma_req_valid (dma_req_valid),
      .dma_req_ready (dma_req_ready),
      .dma_req_data  (dma_req_data),
      .dma_req_parity(dma_req_parity),
      .dma_req_last  (dma_req_last),
      .dma_rsp_valid (dma_rsp_valid),
      .dma_rsp_ready (dma_rsp_ready),
      .dma_rsp_data  (dma_rsp_data),
      .dma_rsp_parity(dma_rsp_parity),
      .dma_rsp_last  (dma_rsp_last),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_ruser   (m_axi_ruser),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wuser   (m_axi_wuser),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .psel          (apb_if.psel),
      .penable       (apb_if.penable),
      .pwrite        (apb_if.pwrite),
      .paddr         (apb_if.paddr),
      .pwdata        (apb_if.pwdata),
      .pstrb         (apb_if.pstrb),
      .pprot         (apb_if.pprot),
      .pready        (apb_if.pready),
      .prdata        (apb_if.prdata),
      .pslverr       (apb_if.pslverr),
      .irq           (irq)
  );

  // array error injection
  eyd_tb_backdoor #(
      .Sets(TbSets)
  ) u_inject ();

  // ==========================================================================
  // Ports closed while in reset or sweeping
  // ==========================================================================

  // first cycle after each reset in which an agent or DMA port takes a beat
  always @(posedge clk) begin
    if (!rst_n) eyd_tb_pkg::first_open_cycle <= 0;
    else if (eyd_tb_pkg::first_open_cycle == 0 && (|req_ready || |rsp_in_ready || |dma_req_ready))
      eyd_tb_pkg::first_open_cycle <= eyd_tb_pkg::cycle;
  end

  // outputs are checked from the second edge of a reset, as the reset is synchronous
  logic rst_n_q;
  always @(posedge clk) rst_n_q <= rst_n;

  always @(posedge clk) begin
    if (!rst_n && (|req_ready || |rsp_in_ready || |dma_req_ready))
      tb_error($sformatf(
               "port ready while rst_n is low: req 0x%03h rsp_in 0x%03h dma 0x%01h",
               req_ready,
               rsp_in_ready,
               dma_req_ready
               ));
    if (!rst_n && !rst_n_q && eyd_tb_pkg::cycle > 1 && (|fwd_valid || |rsp_out_valid || |dma_rsp_valid || |m_axi_arvalid ||
                   |m_axi_awvalid || |m_axi_wvalid || |m_axi_rready || |m_axi_bready))
      tb_error("valid or AXI ready output high while rst_n is low");
    if (!rst_n && !rst_n_q && eyd_tb_pkg::cycle > 1 && (apb_if.pready || irq))
      tb_error("pready or irq high while rst_n is low");
  end

  // ==========================================================================
  // Ports closed during the tag sweep
  // ==========================================================================

  // From the first edge with rst_n high until the agent and DMA inputs open,
  // every input ready and every output valid must stay low. The inputs open
  // together, within Sets + 32 cycles. Violations are counted for the reset
  // tests to judge.
  logic sweep_phase;

  task automatic sweep_violation(string text);
    eyd_tb_pkg::sweep_violations++;
    if (eyd_tb_pkg::sweep_violations == 1) eyd_tb_pkg::first_sweep_violation = text;
    if (eyd_tb_pkg::sweep_violations <= 5) $display("[%0d] sweep check: %s", eyd_tb_pkg::cycle, text);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_phase <= 1'b1;
    end else begin
      if (!rst_n_q) eyd_tb_pkg::reset_release_cycle <= eyd_tb_pkg::cycle;
      if (sweep_phase) begin
        if (|fwd_valid || |rsp_out_valid || |dma_rsp_valid || |m_axi_arvalid || |m_axi_awvalid ||
            |m_axi_wvalid)
          sweep_violation($sformatf(
                          "output valid before the ports opened: fwd 0x%03h rsp_out 0x%03h dma 0x%01h ar 0x%01h aw 0x%01h w 0x%01h",
                          fwd_valid,
                          rsp_out_valid,
                          dma_rsp_valid,
                          m_axi_arvalid,
                          m_axi_awvalid,
                          m_axi_wvalid
                          ));
        if (|req_ready || |rsp_in_ready || |dma_req_ready) begin
          sweep_phase <= 1'b0;
          if (!(&req_ready && &rsp_in_ready && &dma_req_ready))
            sweep_violation($sformatf(
                            "inputs opened apart: req 0x%03h rsp_in 0x%03h dma 0x%01h",
                            req_ready,
                            rsp_in_ready,
                            dma_req_ready
                            ));
        end
        if (rst_n_q && eyd_tb_pkg::cycle - eyd_tb_pkg::reset_release_cycle == longint'(TbSets) + 33)
          sweep_violation($sformatf("inputs still closed %0d cycles after reset", TbSets + 33));
      end
    end
  end

  always @(irq) eyd_tb_pkg::irq_level = irq;

  // ==========================================================================
  // Tracker life bound
  // ==========================================================================

  // Enabled by the random tests, each with the waits of its own models.
  // Other tests hold an output or set a memory latency for as long as they
  // choose, which no wait of the bound covers.
  bind eyd_trk_file eyd_trk_life_chk u_trk_life_chk (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (eyd_tb_pkg::life_on),
      .wait_g       (eyd_tb_pkg::life_waits.g),
      .wait_p       (eyd_tb_pkg::life_waits.p),
      .wait_r       (eyd_tb_pkg::life_waits.r),
      .wait_f       (eyd_tb_pkg::life_waits.f),
      .visits       (eyd_tb_pkg::life_waits.v),
      .live         (eyd_tb_pkg::life_waits.l),
      .line_live    (eyd_tb_pkg::life_waits.n),
      .valid_q      (valid_q),
      .victim_q     (victim_q),
      .line_q       (line_q),
      .fwd_timeout  (cfg.fwd_timeout),
      .alloc_fire   (alloc_fire),
      .alloc_id     (alloc_id),
      .alloc_chained(trk.alloc_chained),
      .alloc_line   (trk.alloc_op.line),
      .vic_q_valid  (vic_q_valid),
      .vic_q_id     (vic_q_id),
      .tmo_fire_q   (tmo_fire_q),
      .wake_valid   (trk.wake_valid),
      .wake_ready   (trk.wake_ready),
      .wake_id      (trk.wake_op.trk),
      .upd_valid    (trk.upd_valid),
      .upd_id       (trk.upd_id),
      .upd_q_valid  (upd_q_valid),
      .upd_q_id     (upd_q_id),
      .upd_q_action (upd_q_action),
      .cmpl_req     (cmpl_req),
      .replay_req   (replay_req),
      .freeing      (freeing),
      .live_q       (live_q)
  );

  // ==========================================================================
  // Test
  // ==========================================================================

  longint unsigned timeout_cycles;
  eyd_tb_tests     tests;

  initial begin
    int seed;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke_reset";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 150000;
    eyd_tb_pkg::test_name = name;
    eyd_tb_pkg::sets = TbSets;
    void'($urandom(seed));
    eyd_ref_init(TbSets);
    #1;
    tests = new(name, seed);
    tests.run();
    tests.report();
    $finish;
  end

  // watchdog: a test that has not ended by now has hung
  always @(posedge clk) begin
    if (eyd_tb_pkg::cycle > timeout_cycles) begin
      $display("TEST FAILED %s: watchdog after %0d cycles in %s%s", eyd_tb_pkg::test_name,
               timeout_cycles, eyd_tb_pkg::phase,
               eyd_tb_pkg::errors != 0 ? {" (first error: ", eyd_tb_pkg::first_error, ")"} : "");
      $fatal(1);
    end
  end

endmodule
