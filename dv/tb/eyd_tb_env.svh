// ============================================================================
// eyd_tb_env.svh : testbench environment around one eyd_llc
// ============================================================================

// ============================================================================
// Handles set by the top module
// ============================================================================

virtual eyd_beat_if vif_req[NumAgents];
virtual eyd_beat_if vif_rsp_in[NumAgents];
virtual eyd_beat_if vif_fwd[NumAgents];
virtual eyd_beat_if vif_rsp_out[NumAgents];
virtual eyd_beat_if vif_dma_req[NumDmaPorts];
virtual eyd_beat_if vif_dma_rsp[NumDmaPorts];
virtual eyd_axi_if vif_axi[NumSlices];
virtual eyd_apb_if vif_apb;

bit reset_request = 1'b1;
longint unsigned first_open_cycle = 0;

// ============================================================================
// Environment
// ============================================================================

class eyd_tb_env;
  eyd_tb_sb           sb;
  eyd_tb_golden       golden;
  eyd_tb_apb          apb;
  eyd_tb_tx           req_tx     [  NumAgents];
  eyd_tb_tx           rsp_tx     [  NumAgents];
  eyd_tb_tx           dma_tx     [NumDmaPorts];
  eyd_tb_rx           fwd_rx     [  NumAgents];
  eyd_tb_rx           rsp_rx     [  NumAgents];
  eyd_tb_rx           dma_rx     [NumDmaPorts];
  eyd_tb_mon          req_mon    [  NumAgents];
  eyd_tb_mon          rsp_in_mon [  NumAgents];
  eyd_tb_mon          fwd_mon    [  NumAgents];
  eyd_tb_mon          rsp_out_mon[  NumAgents];
  eyd_tb_mon          dma_req_mon[NumDmaPorts];
  eyd_tb_mon          dma_rsp_mon[NumDmaPorts];
  eyd_tb_mem          mem        [  NumSlices];
  eyd_tb_agent        agent      [  NumAgents];
  eyd_tb_dma          dma        [NumDmaPorts];
  eyd_tb_latency      latency;
  virtual eyd_beat_if clk_vif;

  function new();
    clk_vif = vif_req[0];
    sb = new(clk_vif);
    golden = new();
    apb = new(vif_apb);
    apb.sb = sb;
    for (int a = 0; a < NumAgents; a++) begin
      req_tx[a] = new(vif_req[a], $sformatf("req%0d", a));
      rsp_tx[a] = new(vif_rsp_in[a], $sformatf("rsp_in%0d", a));
      fwd_rx[a] = new(vif_fwd[a]);
      rsp_rx[a] = new(vif_rsp_out[a]);
      req_mon[a] = new(vif_req[a], $sformatf("req%0d", a), PlReq, a);
      rsp_in_mon[a] = new(vif_rsp_in[a], $sformatf("rsp_in%0d", a), PlRspIn, a);
      fwd_mon[a] = new(vif_fwd[a], $sformatf("fwd%0d", a), PlFwd, a);
      rsp_out_mon[a] = new(vif_rsp_out[a], $sformatf("rsp_out%0d", a), PlRspOut, a);
      agent[a] = new(a, req_tx[a], rsp_tx[a], golden, clk_vif);
      fwd_mon[a].out = agent[a].fwd_box;
      rsp_out_mon[a].out = agent[a].rsp_box;
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      dma_tx[p] = new(vif_dma_req[p], $sformatf("dma_req%0d", p));
      dma_rx[p] = new(vif_dma_rsp[p]);
      dma_req_mon[p] = new(vif_dma_req[p], $sformatf("dma_req%0d", p), PlDmaReq, p);
      dma_rsp_mon[p] = new(vif_dma_rsp[p], $sformatf("dma_rsp%0d", p), PlDmaRsp, p);
      dma[p] = new(p, dma_tx[p], golden, clk_vif);
      dma_rsp_mon[p].out = dma[p].rsp_box;
    end
    for (int s = 0; s < NumSlices; s++) mem[s] = new(vif_axi[s], s, sb);
    latency = new(clk_vif, sb);
    latency.agent = agent;
    foreach (agent[a]) begin
      req_mon[a].latency = latency;
      fwd_mon[a].latency = latency;
      rsp_out_mon[a].latency = latency;
    end
  endfunction

  task start();
    apb.idle();
    fork
      sb.run();
      latency.run();
    join_none
    for (int a = 0; a < NumAgents; a++) begin
      automatic int k = a;
      fork
        req_tx[k].run();
        rsp_tx[k].run();
        fwd_rx[k].run();
        rsp_rx[k].run();
        req_mon[k].run(sb);
        rsp_in_mon[k].run(sb);
        fwd_mon[k].run(sb);
        rsp_out_mon[k].run(sb);
        sb.watch_rsp_drain(k, vif_rsp_out[k]);
        agent[k].run_inbound();
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        dma_tx[k].run();
        dma_rx[k].run();
        dma_req_mon[k].run(sb);
        dma_rsp_mon[k].run(sb);
        dma[k].run_inbound();
      join_none
    end
    for (int s = 0; s < NumSlices; s++) begin
      automatic int k = s;
      fork
        mem[k].run();
      join_none
    end
  endtask

  // ==========================================================================
  // Knobs
  // ==========================================================================

  function void backpressure(int pct);
    foreach (fwd_rx[a]) fwd_rx[a].stall_pct = pct;
    foreach (rsp_rx[a]) rsp_rx[a].stall_pct = pct;
    foreach (dma_rx[p]) dma_rx[p].stall_pct = pct;
    foreach (mem[s]) mem[s].stall_pct = pct / 2;
  endfunction

  function void memory_latency(int lo, int hi);
    foreach (mem[s]) begin
      mem[s].lat_min = lo;
      mem[s].lat_max = hi;
    end
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Assert rst_n for the given cycles. Models, queues and the reference
  // model restart empty, and memory keeps its contents.
  task reset_block(int cycles);
    @(negedge clk_vif.clk);
    reset_request = 1'b1;
    repeat (2) @(negedge clk_vif.clk);
    sb.clear();
    foreach (agent[a]) agent[a].clear();
    foreach (dma[p]) dma[p].clear();
    foreach (req_tx[a]) req_tx[a].flush();
    foreach (rsp_tx[a]) rsp_tx[a].flush();
    foreach (dma_tx[p]) dma_tx[p].flush();
    golden.readers.delete();
    golden.writers.delete();
    // dirty lines are lost by a reset, so old values no longer bind reads
    foreach (golden.history[l]) golden.unchecked[l] = 1;
    eyd_ref_reset();
    repeat (cycles) @(negedge clk_vif.clk);
    reset_request = 1'b0;
  endtask

  task wait_sweep(int limit);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      apb.read(REG_STATUS, status);
      polls++;
    end while (!status[4] && polls < limit);
    if (!status[4]) tb_error($sformatf("STATUS.READY not set after %0d polls", polls));
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================

  task drain(int limit);
    int done;
    done = 0;
    foreach (agent[a]) begin
      automatic int k = a;
      fork
        begin
          agent[k].drain(limit);
          done++;
        end
      join_none
    end
    foreach (dma[p]) begin
      automatic int k = p;
      fork
        begin
          dma[k].drain(limit);
          done++;
        end
      join_none
    end
    while (done != NumAgents + NumDmaPorts) @(negedge clk_vif.clk);
    repeat (20) @(negedge clk_vif.clk);
  endtask

  // A response still offered at the end has not been lost.
  function void final_check();
    bit [NumAgents-1:0] offered;
    foreach (vif_rsp_out[a]) offered[a] = vif_rsp_out[a].valid;
    if (eyd_ref_config(CfgRspLossy, 0, longint'(offered | sb.rsp_lossy)) != 0)
      tb_error({"model drain: ", eyd_ref_error()});
    if (eyd_ref_final() != 0) tb_error({"model at end: ", eyd_ref_error()});
  endfunction
endclass
