// ============================================================================
// eyd_tb_sb.svh : scoreboard between the ports and the reference model
// ============================================================================

// Events of one clock edge are handed to the model at the following falling
// edge, inputs to the home first. Nothing the home sends at an edge can
// depend on what it accepted at that edge, so this order is always valid.
//
// A FENCE_SET write is in force at the ingress from the second edge after
// the edge S that ends its access phase. The model learns of it ahead of the
// events of that edge, and answers of the agent taken at the FenceWindow
// edges before it may be used or dropped. The window opens before S is
// known, so events are held from the start of the write until S is seen.
class eyd_tb_sb;
  typedef struct {
    int              plane;  // PlReq .. PlDmaRsp, or 16 + memory event
    int              port;
    eyd_tb_msg       m;
    longint unsigned addr;
    int              flag;
    bit [511:0]      line;
    longint unsigned stamp;  // clock edge of the handshake
  } event_t;

  virtual eyd_beat_if clk_vif;
  event_t             inputs   [        $];
  event_t             outputs  [        $];
  bit                 enabled;
  longint unsigned    calls;
  longint unsigned    lines_out[NumSlices];  // coherent data responses per slice
  bit                 verbose;
  // agents a test drives into a fence, and the fences the model knows of
  bit [NumAgents-1:0] fence_expected;
  bit [15:0]          fences;
  // cycles until the model may take a new fence as in force in every slice
  int                 settle_in[NumAgents];
  // FENCE_SET writes on their way to the model
  bit                 holding;
  bit [NumAgents-1:0] fence_pending;
  bit [NumAgents-1:0] window_open;
  longint unsigned    fence_edge   [NumAgents];  // edge from which the fence is in force
  longint unsigned    done_through;  // newest edge handed to the model
  // response-plane drain counters as seen at rsp_out, never below the home's
  int                 egress_limit;
  int                 rsp_drain    [NumAgents];
  bit [NumAgents-1:0] rsp_lossy;

  function new(virtual eyd_beat_if clk_vif);
    this.clk_vif = clk_vif;
    enabled = 1;
    calls = 0;
    verbose = 0;
    fence_expected = '0;
    fences = '0;
    foreach (lines_out[s]) lines_out[s] = 0;
    foreach (settle_in[a]) settle_in[a] = 0;
    holding = 0;
    fence_pending = '0;
    window_open = '0;
    done_through = 0;
    egress_limit = EgressTimeoutReset;
    foreach (rsp_drain[a]) rsp_drain[a] = 0;
    rsp_lossy = '0;
  endfunction

  // A new fence counts as in force settle cycles later, never when 0. A
  // fence of a FENCE_SET write still on its way is left to that write.
  function void set_fences(bit [15:0] value, int settle);
    bit [15:0] added;
    value  = (value & ~16'(fence_pending)) | (fences & 16'(fence_pending));
    added  = value & ~fences;
    for (int a = 0; a < NumAgents; a++)
      if (fences[a] && !value[a]) begin
        rsp_drain[a] = 0;
        rsp_lossy[a] = 0;
      end
    fences = value;
    if (eyd_ref_config(CfgFence, 0, longint'(value)) != 0)
      tb_error({"model fence: ", eyd_ref_error()});
    for (int a = 0; a < NumAgents; a++) if (added[a] && settle != 0) settle_in[a] = settle;
  endfunction

  // Until then a request of another agent to a line the fenced agent owns may
  // have been ordered ahead of the fence, and the model keeps both outcomes.
  function void settle_fence(int agent, int cycles);
    settle_in[agent] = cycles;
  endfunction

  function void observe(eyd_tb_mon mon, eyd_tb_msg m);
    event_t e;
    e.plane = mon.plane;
    e.port = mon.port;
    e.m = m;
    e.addr = m.addr();
    e.flag = 0;
    e.line = m.line;
    e.stamp = cycle;
    if (mon.home_drives) outputs.push_back(e);
    else inputs.push_back(e);
    if (mon.plane == PlRspOut && m.hdr.opcode == OP_DATA_RSP) lines_out[slice_index(e.addr)]++;
  endfunction

  // header of an agent request, ahead of the whole message
  function void req_header(int port, longint unsigned addr);
    event_t e;
    e.plane = PlReq;
    e.port = port;
    e.m = null;
    e.addr = addr;
    e.flag = 2;
    e.line = '0;
    e.stamp = cycle;
    inputs.push_back(e);
  endfunction

  // one data beat of a DMA write, after its header
  function void dma_beat(int port, bit [255:0] beat);
    event_t e;
    e.plane = PlDmaReq;
    e.port = port;
    e.m = null;
    e.addr = 0;
    e.flag = 1;
    e.line = '0;
    e.line[255:0] = beat;
    e.stamp = cycle;
    inputs.push_back(e);
  endfunction

  function void memory(int slice, int kind, longint unsigned addr, int flag, bit [511:0] line);
    event_t e;
    e.plane = 16 + kind;
    e.port = slice;
    e.m = null;
    e.addr = addr;
    e.flag = flag;
    e.line = line;
    e.stamp = cycle;
    if (kind == MemR || kind == MemB) inputs.push_back(e);
    else outputs.push_back(e);
  endfunction

  function void clear();
    inputs.delete();
    outputs.delete();
    fences = '0;
    foreach (settle_in[a]) settle_in[a] = 0;
    holding = 0;
    fence_pending = '0;
    window_open = '0;
    egress_limit = EgressTimeoutReset;
    foreach (rsp_drain[a]) rsp_drain[a] = 0;
    rsp_lossy = '0;
  endfunction

  // ==========================================================================
  // Response-plane drain
  // ==========================================================================

  // The home counts only cycles in which the queue is also full, so this
  // count of every refused beat is an upper bound. Once it reaches the limit
  // the egress may discard the agent's responses until its release.
  task watch_rsp_drain(int agent, virtual eyd_beat_if vif);
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        rsp_drain[agent] = 0;
        rsp_lossy[agent] = 0;
        egress_limit = EgressTimeoutReset;
        continue;
      end
      if (vif.valid && vif.ready) rsp_drain[agent] = rsp_drain[agent] > 16 ? rsp_drain[agent] - 16 : 0;
      else if (vif.valid) rsp_drain[agent]++;
      if (!rsp_lossy[agent] && rsp_drain[agent] >= egress_limit) begin
        rsp_lossy[agent] = 1;
        if (eyd_ref_config(CfgRspLossy, 0, longint'(1) << agent) != 0)
          tb_error({"model drain: ", eyd_ref_error()});
      end
    end
  endtask

  // ==========================================================================
  // FENCE_SET writes
  // ==========================================================================

  // Events from the current edge on wait until the write's edge is known.
  function void hold_for_fence();
    holding = 1;
  endfunction

  // The write ended its access phase at edge S. Agents already fenced, or
  // with a write still on its way, are left alone.
  function void fence_written(bit [NumAgents-1:0] agents, longint unsigned edge_s);
    bit [NumAgents-1:0] added;
    added = agents & ~fences[NumAgents-1:0] & ~fence_pending;
    for (int a = 0; a < NumAgents; a++)
      if (added[a]) fence_edge[a] = edge_s + longint'(FenceIngressEdges);
    fence_pending |= added;
    holding = 0;
  endfunction

  function void fence_cancelled();
    holding = 0;
  endfunction

  // window and fence events of one edge, ahead of its port events
  function void fence_events(longint unsigned edge_c);
    bit [NumAgents-1:0] opening;
    bit [NumAgents-1:0] arriving;
    opening  = '0;
    arriving = '0;
    for (int a = 0; a < NumAgents; a++) begin
      if (!fence_pending[a]) continue;
      if (!window_open[a] && fence_edge[a] <= edge_c + longint'(FenceWindow)) opening[a] = 1;
      if (fence_edge[a] <= edge_c) arriving[a] = 1;
    end
    window_open |= opening;
    if (opening != '0 && enabled &&
        eyd_ref_config(CfgFenceWindow, 0, longint'(opening)) != 0)
      tb_error({"model fence window: ", eyd_ref_error()});
    if (arriving != '0) begin
      fence_pending &= ~arriving;
      window_open &= ~arriving;
      set_fences(fences | 16'(arriving), FenceSettleCycles);
    end
  endfunction

  function int apply(event_t e);
    int rc;
    rc = 0;
    calls++;
    // the home drops a whole inbound message with a parity error (for DMA,
    // tests corrupt only single-beat headers)
    if (e.m != null && e.m.bad_parity && (e.plane == PlReq || e.plane == PlRspIn ||
                                          e.plane == PlDmaReq))
      return 0;
    // The first error response to an agent that a test drives into a fence
    // shows the fence at the ports, so the model learns of it there.
    if (e.plane == PlRspOut && e.m.hdr.opcode == OP_ERR_RSP && fence_expected[e.port] &&
        !fences[e.port])
      set_fences(fences | (16'(1) << e.port), FenceSettleCycles);
    if (verbose)
      tb_note($sformatf(
              "sb plane %0d port %0d %s addr 0x%010h flag %0d",
              e.plane,
              e.port,
              e.m != null ? e.m.show() : "",
              e.addr,
              e.flag
              ));
    case (e.plane)
      PlReq: begin
        if (e.m == null) rc = eyd_ref_config(CfgReqHeader, e.port, e.addr);
        else rc = eyd_ref_request(e.port, e.m.hdr, e.m.line);
      end
      PlDmaReq: begin
        if (e.m == null) rc = eyd_ref_dma_beat(e.port, e.line[255:0]);
        else rc = eyd_ref_request(NumAgents + e.port, e.m.hdr, e.m.line);
      end
      PlRspIn:  rc = eyd_ref_response(PlaneRspIn, e.port, e.m.hdr, e.m.line);
      PlFwd:    rc = eyd_ref_response(PlaneFwdOut, e.port, e.m.hdr, e.m.line);
      PlRspOut: rc = eyd_ref_response(PlaneRspOut, e.port, e.m.hdr, e.m.line);
      PlDmaRsp: rc = eyd_ref_response(PlaneDmaRsp, e.port, e.m.hdr, e.m.line);
      default:  rc = eyd_ref_memory(e.port, e.plane - 16, e.addr, e.flag, e.line);
    endcase
    return rc;
  endfunction

  // every edge up to the newest one, each as at its own falling edge
  task run();
    event_t e;
    done_through = cycle;
    forever begin
      @(negedge clk_vif.clk);
      if (holding) continue;
      for (longint unsigned c = done_through + 1; c < cycle; c++) begin
        foreach (settle_in[a]) begin
          if (settle_in[a] == 0) continue;
          settle_in[a]--;
          if (settle_in[a] == 0 && eyd_ref_config(CfgFenceSettled, 0, longint'(1) << a) != 0)
            tb_error({"model: ", eyd_ref_error()});
        end
        fence_events(c);
        while (inputs.size() != 0 && inputs[0].stamp <= c) begin
          e = inputs.pop_front();
          if (enabled && apply(e) != 0) tb_error({"model: ", eyd_ref_error()});
        end
        while (outputs.size() != 0 && outputs[0].stamp <= c) begin
          e = outputs.pop_front();
          if (enabled && apply(e) != 0) tb_error({"model: ", eyd_ref_error()});
        end
        done_through = c;
      end
    end
  endtask
endclass
