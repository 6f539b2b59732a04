// ============================================================================
// eyd_xbar.sv : hash routing and per-slice input arbitration
// ============================================================================

module eyd_xbar
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // agent requests from ingress
    input  logic [NumAgents-1:0] req_valid,
    output logic [NumAgents-1:0] req_ready,
    input  msg_t                 req_msg  [NumAgents],
    input  logic [NumAgents-1:0] req_dup,

    // agent responses from ingress
    input  logic [NumAgents-1:0] rsp_valid,
    output logic [NumAgents-1:0] rsp_ready,
    input  msg_t                 rsp_msg  [NumAgents],

    // DMA line requests
    input  logic      [NumDmaPorts-1:0] dma_valid,
    output logic      [NumDmaPorts-1:0] dma_ready,
    input  dma_line_t                   dma_msg  [NumDmaPorts],

    // toward the slices
    output logic      [NumSlices-1:0]                 slice_req_valid,
    input  logic      [NumSlices-1:0]                 slice_req_ready,
    output msg_t                                      slice_req_msg  [NumSlices],
    output logic      [NumSlices-1:0]                 slice_req_dup,
    input  close_t    [NumSlices-1:0][           1:0] slice_close,
    input  logic      [NumSlices-1:0][NumSources-1:0] slice_src_full,
    output logic      [NumSlices-1:0]                 slice_rsp_valid,
    output msg_t                                      slice_rsp_msg  [NumSlices],
    output logic      [NumSlices-1:0]                 slice_dma_valid,
    input  logic      [NumSlices-1:0]                 slice_dma_ready,
    output dma_line_t                                 slice_dma_msg  [NumSlices],

    // agents with a request in a slice register
    output logic [NumAgents-1:0] agent_held
);

  // ==========================================================================
  // Target slice of every input
  // ==========================================================================

  logic [  NumAgents-1:0][SliceW-1:0] req_slice;
  logic [  NumAgents-1:0][SliceW-1:0] rsp_slice;
  logic [NumDmaPorts-1:0][SliceW-1:0] dma_slice;

  always_comb begin
    for (int unsigned i = 0; i < NumAgents; i++) begin
      req_slice[i] = slice_of(req_msg[i].addr);
      rsp_slice[i] = rsp_msg[i].tid[TagIdW-1-:SliceW];
    end
    for (int unsigned p = 0; p < NumDmaPorts; p++) begin
      dma_slice[p] = slice_of({dma_msg[p].line, LineOffW'(0)});
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // request addresses are line-aligned
  function automatic logic [LineAddrW-1:0] line_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:LineOffW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [NumSlices-1:0][  NumAgents-1:0] req_grant;
  logic [NumSlices-1:0]                  req_load;
  logic [NumSlices-1:0][  NumAgents-1:0] rsp_grant;
  logic [NumSlices-1:0][NumDmaPorts-1:0] dma_grant;
  logic [NumSlices-1:0]                  dma_load;

  logic [NumSlices-1:0][  NumAgents-1:0] slice_held;

  always_comb begin
    agent_held = '0;
    for (int unsigned s = 0; s < NumSlices; s++) agent_held |= slice_held[s];
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice

    // ========================================================================
    // Requests
    // ========================================================================

    logic [NumAgents-1:0] req_cand;
    logic [   AgentW-1:0] req_src_q;
    msg_t                 req_pick;
    logic                 pick_dup;
    logic                 pick_closed;
    logic                 held_closed;
    logic                 dup_q;
    logic [NumAgents-1:0] full_q;
    logic [NumAgents-1:0] held_q;

    // The quota flags come late from the slice, so the arbiter reads them
    // one cycle old. A source is skipped while its request is in the
    // register and for one cycle after, so that the registered flag already
    // counts that request when its next one is picked. The skip does not
    // wait for the slice's ready, because a request that stays in the
    // register loads nothing new. A marked duplicate takes no tracker, so it
    // passes a full quota.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        full_q <= '0;
        held_q <= '0;
      end else begin
        full_q <= slice_src_full[s][NumAgents-1:0];
        held_q <= slice_held[s];
      end
    end

    always_comb begin
      for (int unsigned i = 0; i < NumAgents; i++) begin
        req_cand[i] = req_valid[i] && (req_slice[i] == SliceW'(s)) &&
            (!full_q[i] || req_dup[i]) && !slice_held[s][i] && !held_q[i];
      end
    end

    eyd_rr_arb #(
        .N(NumAgents)
    ) u_req_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (req_cand),
        .advance(req_load[s]),
        .gnt    (req_grant[s])
    );

    assign req_load[s] = !slice_req_valid[s] || slice_req_ready[s];

    always_comb begin
      req_pick = '0;
      pick_dup = 1'b0;
      for (int unsigned i = 0; i < NumAgents; i++) begin
        if (req_grant[s][i]) begin
          req_pick = req_msg[i];
          pick_dup = req_dup[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) slice_req_valid[s] <= 1'b0;
      else if (req_load[s]) slice_req_valid[s] <= (req_cand != '0);
    end

    // A closing message, seen in the cycle after it leaves the slice, marks
    // the request of its agent and line that moves into the register or
    // waits in it. The mark rides beside the message, which stays unchanged
    // until taken, and a request that leaves in that cycle carries it at once.
    assign pick_closed = closes_line(
        slice_close[s][0], req_pick.source, line_of(req_pick.addr)
    ) || closes_line(
        slice_close[s][1], req_pick.source, line_of(req_pick.addr)
    );
    assign held_closed = closes_line(
        slice_close[s][0], slice_req_msg[s].source, line_of(slice_req_msg[s].addr)
    ) || closes_line(
        slice_close[s][1], slice_req_msg[s].source, line_of(slice_req_msg[s].addr)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) dup_q <= 1'b0;
      else if (req_load[s]) dup_q <= (req_cand != '0) && (pick_dup || pick_closed);
      else if (held_closed) dup_q <= 1'b1;
    end

    assign slice_req_dup[s] = dup_q || (slice_req_valid[s] && held_closed);

    always_ff @(posedge clk) begin
      if (req_load[s] && req_cand != '0) begin
        slice_req_msg[s] <= req_pick;
        req_src_q        <= req_pick.source[AgentW-1:0];
      end
    end

    assign slice_held[s] = slice_req_valid[s] ? (NumAgents'(1) << req_src_q) : '0;

    // ========================================================================
    // Responses, one per cycle and never held
    // ========================================================================

    logic [NumAgents-1:0] rsp_cand;
    msg_t                 rsp_pick;

    always_comb begin
      for (int unsigned i = 0; i < NumAgents; i++) begin
        rsp_cand[i] = rsp_valid[i] && (rsp_slice[i] == SliceW'(s));
      end
    end

    eyd_rr_arb #(
        .N(NumAgents)
    ) u_rsp_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (rsp_cand),
        .advance(1'b1),
        .gnt    (rsp_grant[s])
    );

    always_comb begin
      rsp_pick = '0;
      for (int unsigned i = 0; i < NumAgents; i++) begin
        if (rsp_grant[s][i]) rsp_pick = rsp_msg[i];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) slice_rsp_valid[s] <= 1'b0;
      else slice_rsp_valid[s] <= (rsp_cand != '0);
    end

    always_ff @(posedge clk) begin
      if (rsp_cand != '0) slice_rsp_msg[s] <= rsp_pick;
    end

    // ========================================================================
    // DMA lines
    // ========================================================================

    logic      [NumDmaPorts-1:0] dma_cand;
    dma_line_t                   dma_pick;

    always_comb begin
      for (int unsigned p = 0; p < NumDmaPorts; p++) begin
        dma_cand[p] = dma_valid[p] && (dma_slice[p] == SliceW'(s));
      end
    end

    eyd_rr_arb #(
        .N(NumDmaPorts)
    ) u_dma_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .req    (dma_cand),
        .advance(dma_load[s]),
        .gnt    (dma_grant[s])
    );

    assign dma_load[s] = !slice_dma_valid[s] || slice_dma_ready[s];

    always_comb begin
      dma_pick = '0;
      for (int unsigned p = 0; p < NumDmaPorts; p++) begin
        if (dma_grant[s][p]) dma_pick = dma_msg[p];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) slice_dma_valid[s] <= 1'b0;
      else if (dma_load[s]) slice_dma_valid[s] <= (dma_cand != '0);
    end

    always_ff @(posedge clk) begin
      if (dma_load[s] && dma_cand != '0) slice_dma_msg[s] <= dma_pick;
    end
  end

  // ==========================================================================
  // Ready back to the inputs
  // ==========================================================================

  always_comb begin
    req_ready = '0;
    rsp_ready = '0;
    dma_ready = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      req_ready |= req_load[s] ? req_grant[s] : '0;
      rsp_ready |= rsp_grant[s];
      dma_ready |= dma_load[s] ? dma_grant[s] : '0;
    end
  end

endmodule
