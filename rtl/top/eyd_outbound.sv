// ============================================================================
// eyd_outbound.sv : slice messages toward agent and DMA ports
// ============================================================================

module eyd_outbound
  import eyd_pkg::*;
  import eyd_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration
    // verilator lint_off UNUSEDSIGNAL
    // only the fences and the egress timeout concern the egress
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // forwards and responses from the slices
    input  logic [NumSlices-1:0] slice_fwd_valid,
    output logic [NumSlices-1:0] slice_fwd_ready,
    input  fwd_t                 slice_fwd_msg  [NumSlices],
    input  logic [NumSlices-1:0] slice_rsp_valid,
    output logic [NumSlices-1:0] slice_rsp_ready,
    input  rsp_t                 slice_rsp_msg  [NumSlices],

    // DMA responses and error records from the slices, and the same after
    // the boundary queues
    input  logic          [NumSlices-1:0] slice_dma_rsp_valid,
    output logic          [NumSlices-1:0] slice_dma_rsp_ready,
    input  dma_line_rsp_t                 slice_dma_rsp_msg   [NumSlices],
    output logic          [NumSlices-1:0] queued_dma_rsp_valid,
    input  logic          [NumSlices-1:0] queued_dma_rsp_ready,
    output dma_line_rsp_t                 queued_dma_rsp_msg  [NumSlices],
    input  logic          [NumSlices-1:0] slice_err_valid,
    output logic          [NumSlices-1:0] slice_err_ready,
    input  err_event_t                    slice_err_ev        [NumSlices],
    output logic          [NumSlices-1:0] queued_err_valid,
    input  logic          [NumSlices-1:0] queued_err_ready,
    output err_event_t                    queued_err_ev       [NumSlices],

    // error responses from the request ingress
    input  logic     [NumAgents-1:0] ersp_valid,
    output logic     [NumAgents-1:0] ersp_ready,
    input  out_msg_t                 ersp      [NumAgents],

    // DMA responses from the DMA ports
    input  logic     [NumDmaPorts-1:0] dma_out_valid,
    output logic     [NumDmaPorts-1:0] dma_out_ready,
    input  out_msg_t                   dma_out_msg  [NumDmaPorts],

    // forward plane out
    output logic [NumAgents-1:0]               fwd_valid,
    input  logic [NumAgents-1:0]               fwd_ready,
    output logic [NumAgents-1:0][   BeatW-1:0] fwd_data,
    output logic [NumAgents-1:0][BeatParW-1:0] fwd_parity,
    output logic [NumAgents-1:0]               fwd_last,

    // response plane out
    output logic [NumAgents-1:0]               rsp_out_valid,
    input  logic [NumAgents-1:0]               rsp_out_ready,
    output logic [NumAgents-1:0][   BeatW-1:0] rsp_out_data,
    output logic [NumAgents-1:0][BeatParW-1:0] rsp_out_parity,
    output logic [NumAgents-1:0]               rsp_out_last,

    // DMA response plane out
    output logic [NumDmaPorts-1:0]               dma_rsp_valid,
    input  logic [NumDmaPorts-1:0]               dma_rsp_ready,
    output logic [NumDmaPorts-1:0][   BeatW-1:0] dma_rsp_data,
    output logic [NumDmaPorts-1:0][BeatParW-1:0] dma_rsp_parity,
    output logic [NumDmaPorts-1:0]               dma_rsp_last,

    // closing messages for the duplicate checks
    output close_t [NumAgents-1:0][ NumHeldClose-1:0] held_close,
    output close_t [NumAgents-1:0][NumTakenClose-1:0] taken_close,
    output close_t [NumSlices-1:0][              1:0] slice_close,

    // drain fences, and agents whose release runs
    output logic [NumAgents-1:0] drain_fence,
    input  logic [NumAgents-1:0] releasing,

    // messages still queued toward each agent
    output logic [NumAgents-1:0] agent_queued,

    // egress timeout records, forward plane then response plane per agent
    output logic       [2*NumAgents-1:0] err_valid,
    input  logic       [2*NumAgents-1:0] err_ready,
    output err_event_t                   err_ev   [2*NumAgents],
    output logic       [2*NumAgents-1:0] err_fire,
    output logic       [2*NumAgents-1:0] err_lost
);

  // ==========================================================================
  // Slice boundary
  // ==========================================================================

  // Every message leaving a slice is taken into a queue first, so that no
  // top logic lies between a slice output and a slice input. A closing
  // message counts as held while it waits here or in an egress queue, and
  // as taken in the cycle after it leaves the slice.
  localparam int unsigned FwdW = $bits(fwd_t);
  localparam int unsigned RspW = $bits(rsp_t);
  localparam int unsigned NumQueueClose = 2 * BoundaryDepth;

  logic   [NumSlices-1:0]                                   queued_fwd_valid;
  logic   [NumSlices-1:0]                                   queued_fwd_ready;
  fwd_t                                                     queued_fwd_msg   [NumSlices];
  logic   [NumSlices-1:0]                                   queued_rsp_valid;
  logic   [NumSlices-1:0]                                   queued_rsp_ready;
  rsp_t                                                     queued_rsp_msg   [NumSlices];
  close_t [NumSlices-1:0][NumQueueClose-1:0]                queue_close;
  logic   [NumSlices-1:0][    NumAgents-1:0]                boundary_agents;

  logic   [NumSlices-1:0][              1:0][NumAgents-1:0] taken_agents_q;
  logic   [NumSlices-1:0][              1:0][LineAddrW-1:0] taken_line_q;

  // verilator lint_off UNUSEDSIGNAL
  // only the opcode and the duplicate flag decide
  function automatic logic rsp_closes(rsp_t r);
    return (r.opcode == OP_DATA_RSP) || ((r.opcode == OP_ERR_RSP) && !r.dup_err);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < NumSlices; s++) begin : g_boundary
    logic [          BoundaryDepth-1:0]           fwd_slot_valid;
    logic [          BoundaryDepth-1:0][FwdW-1:0] fwd_slot_data;
    logic [          BoundaryDepth-1:0]           rsp_slot_valid;
    logic [          BoundaryDepth-1:0][RspW-1:0] rsp_slot_data;
    // verilator lint_off UNUSEDSIGNAL
    // the queue counts are not used
    logic [$clog2(BoundaryDepth+1)-1:0]           fwd_count;
    logic [$clog2(BoundaryDepth+1)-1:0]           rsp_count;
    logic [$clog2(BoundaryDepth+1)-1:0]           dma_rsp_count;
    logic [$clog2(BoundaryDepth+1)-1:0]           err_count;
    // verilator lint_on UNUSEDSIGNAL

    eyd_fifo_peek #(
        .Width(FwdW),
        .Depth(BoundaryDepth)
    ) u_fwd_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (slice_fwd_valid[s]),
        .in_ready  (slice_fwd_ready[s]),
        .in_data   (slice_fwd_msg[s]),
        .out_valid (queued_fwd_valid[s]),
        .out_ready (queued_fwd_ready[s]),
        .out_data  (queued_fwd_msg[s]),
        .count     (fwd_count),
        .slot_valid(fwd_slot_valid),
        .slot_data (fwd_slot_data),
        .slot_set  ('0)
    );

    eyd_fifo_peek #(
        .Width(RspW),
        .Depth(BoundaryDepth)
    ) u_rsp_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (slice_rsp_valid[s]),
        .in_ready  (slice_rsp_ready[s]),
        .in_data   (slice_rsp_msg[s]),
        .out_valid (queued_rsp_valid[s]),
        .out_ready (queued_rsp_ready[s]),
        .out_data  (queued_rsp_msg[s]),
        .count     (rsp_count),
        .slot_valid(rsp_slot_valid),
        .slot_data (rsp_slot_data),
        .slot_set  ('0)
    );

    eyd_fifo #(
        .Width($bits(dma_line_rsp_t)),
        .Depth(BoundaryDepth)
    ) u_dma_rsp_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_dma_rsp_valid[s]),
        .in_ready (slice_dma_rsp_ready[s]),
        .in_data  (slice_dma_rsp_msg[s]),
        .out_valid(queued_dma_rsp_valid[s]),
        .out_ready(queued_dma_rsp_ready[s]),
        .out_data (queued_dma_rsp_msg[s]),
        .count    (dma_rsp_count)
    );

    eyd_fifo #(
        .Width($bits(err_event_t)),
        .Depth(BoundaryDepth)
    ) u_err_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_err_valid[s]),
        .in_ready (slice_err_ready[s]),
        .in_data  (slice_err_ev[s]),
        .out_valid(queued_err_valid[s]),
        .out_ready(queued_err_ready[s]),
        .out_data (queued_err_ev[s]),
        .count    (err_count)
    );

    // closing messages waiting here, and the agents they are for, which
    // hold the release of a fence
    always_comb begin
      boundary_agents[s] = '0;
      for (int i = 0; i < BoundaryDepth; i++) begin
        rsp_t r;
        // verilator lint_off UNUSEDSIGNAL
        // a Put-Ack names its agent and line only
        fwd_t f;
        // verilator lint_on UNUSEDSIGNAL
        r = rsp_t'(rsp_slot_data[i]);
        f = fwd_t'(fwd_slot_data[i]);
        queue_close[s][i].valid = rsp_slot_valid[i] && rsp_closes(r);
        queue_close[s][i].agent = r.dest;
        queue_close[s][i].line = r.addr[AddrW-1:LineOffW];
        queue_close[s][BoundaryDepth+i].valid = fwd_slot_valid[i] && (f.opcode == OP_PUT_ACK);
        queue_close[s][BoundaryDepth+i].agent = agent_of_mask(f.dest);
        queue_close[s][BoundaryDepth+i].line = f.addr[AddrW-1:LineOffW];
        if (rsp_slot_valid[i]) boundary_agents[s][r.dest] = 1'b1;
        if (fwd_slot_valid[i]) boundary_agents[s] |= f.dest;
      end
    end

    // closing messages leaving the slice, one Put-Ack destination
    close_t [1:0] close_now;

    always_comb begin
      close_now[0].valid = slice_rsp_valid[s] && slice_rsp_ready[s] && rsp_closes(slice_rsp_msg[s]);
      close_now[0].agent = slice_rsp_msg[s].dest;
      close_now[0].line = slice_rsp_msg[s].addr[AddrW-1:LineOffW];
      close_now[1].valid = slice_fwd_valid[s] && slice_fwd_ready[s] &&
          (slice_fwd_msg[s].opcode == OP_PUT_ACK);
      close_now[1].agent = agent_of_mask(slice_fwd_msg[s].dest);
      close_now[1].line = slice_fwd_msg[s].addr[AddrW-1:LineOffW];
    end

    // The slice outputs come too late in the cycle for the duplicate
    // compares, so these see a closing message one cycle after it leaves.
    // The crossbar marks a request that leaves its register in that cycle
    // at once.
    always_ff @(posedge clk) begin
      if (!rst_n) slice_close[s] <= '0;
      else slice_close[s] <= close_now;
    end

    // The request ingresses compare a second copy with the agent decoded,
    // so the copy above drives only the crossbar. Shared, its fanout to the
    // twelve ingresses cost the duplicate mark 250 ps of buffers on its way
    // to the slice. The line is not reset, which also keeps synthesis from
    // merging the two copies.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_agents_q[s] <= '0;
      end else begin
        for (int k = 0; k < 2; k++) begin
          taken_agents_q[s][k] <= close_now[k].valid ? NumAgents'(1) << close_now[k].agent : '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int k = 0; k < 2; k++) taken_line_q[s][k] <= close_now[k].line;
    end
  end

  // ==========================================================================
  // Forward multicast
  // ==========================================================================

  logic [NumSlices-1:0][NumAgents-1:0] fan_valid;
  logic [NumSlices-1:0][NumAgents-1:0] fan_ready;

  for (genvar s = 0; s < NumSlices; s++) begin : g_fanout
    eyd_fwd_fanout u_fanout (
        .clk      (clk),
        .rst_n    (rst_n),
        .fwd_valid(queued_fwd_valid[s]),
        .fwd_ready(queued_fwd_ready[s]),
        .fwd_msg  (queued_fwd_msg[s]),
        .out_valid(fan_valid[s]),
        .out_ready(fan_ready[s])
    );
  end

  // ==========================================================================
  // Agent egress
  // ==========================================================================

  localparam int unsigned RspIn = NumSlices + 1;

  logic [NumAgents-1:0][NumSlices-1:0] rsp_out_ready_of;
  logic [NumAgents-1:0]                boundary_waiting;

  always_comb begin
    boundary_waiting = '0;
    for (int s = 0; s < NumSlices; s++) boundary_waiting |= boundary_agents[s];
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent_out
    logic     [  NumSlices-1:0] fwd_in_valid;
    logic     [  NumSlices-1:0] fwd_in_ready;
    out_msg_t                   fwd_in_msg      [NumSlices];
    logic     [      RspIn-1:0] rsp_in_valid_of;
    logic     [      RspIn-1:0] rsp_in_ready_of;
    out_msg_t                   rsp_in_msg      [    RspIn];
    logic                       fwd_drain;
    logic                       rsp_drain;
    logic                       fwd_queued;
    logic                       rsp_queued;
    close_t   [EgressDepth-1:0] fwd_held;
    close_t   [EgressDepth-1:0] rsp_held;

    assign held_close[a] = {queue_close, fwd_held, rsp_held};
    always_comb begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int k = 0; k < 2; k++) begin
          taken_close[a][2*s+k].valid = taken_agents_q[s][k][a];
          taken_close[a][2*s+k].agent = AgentW'(a);
          taken_close[a][2*s+k].line  = taken_line_q[s][k];
        end
      end
    end

    always_comb begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        fwd_in_valid[s]        = fan_valid[s][a];
        fwd_in_msg[s]          = out_of_fwd(queued_fwd_msg[s]);
        rsp_in_valid_of[s]     = queued_rsp_valid[s] && (queued_rsp_msg[s].dest == AgentW'(a));
        rsp_in_msg[s]          = out_of_rsp(queued_rsp_msg[s]);
        fan_ready[s][a]        = fwd_in_ready[s];
        rsp_out_ready_of[a][s] = rsp_in_ready_of[s];
      end
      rsp_in_valid_of[NumSlices] = ersp_valid[a];
      rsp_in_msg[NumSlices]      = ersp[a];
      ersp_ready[a]              = rsp_in_ready_of[NumSlices];
    end

    eyd_egress #(
        .NumIn(NumSlices),
        .Drain(1'b1),
        .Port (a),
        .Plane(1'b0)
    ) u_fwd_out (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fwd_in_valid),
        .in_ready   (fwd_in_ready),
        .in_msg     (fwd_in_msg),
        .out_valid  (fwd_valid[a]),
        .out_ready  (fwd_ready[a]),
        .out_data   (fwd_data[a]),
        .out_parity (fwd_parity[a]),
        .out_last   (fwd_last[a]),
        .held_close (fwd_held),
        .queued     (fwd_queued),
        .timeout    (cfg.egress_timeout),
        .fenced     (cfg.fence[a]),
        .releasing  (releasing[a]),
        .drain_fence(fwd_drain),
        .err_valid  (err_valid[a]),
        .err_ready  (err_ready[a]),
        .err_ev     (err_ev[a]),
        .err_fire   (err_fire[a]),
        .err_lost   (err_lost[a])
    );

    eyd_egress #(
        .NumIn(RspIn),
        .Drain(1'b1),
        .Port (a),
        .Plane(1'b1)
    ) u_rsp_out (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (rsp_in_valid_of),
        .in_ready   (rsp_in_ready_of),
        .in_msg     (rsp_in_msg),
        .out_valid  (rsp_out_valid[a]),
        .out_ready  (rsp_out_ready[a]),
        .out_data   (rsp_out_data[a]),
        .out_parity (rsp_out_parity[a]),
        .out_last   (rsp_out_last[a]),
        .held_close (rsp_held),
        .queued     (rsp_queued),
        .timeout    (cfg.egress_timeout),
        .fenced     (cfg.fence[a]),
        .releasing  (releasing[a]),
        .drain_fence(rsp_drain),
        .err_valid  (err_valid[NumAgents+a]),
        .err_ready  (err_ready[NumAgents+a]),
        .err_ev     (err_ev[NumAgents+a]),
        .err_fire   (err_fire[NumAgents+a]),
        .err_lost   (err_lost[NumAgents+a])
    );

    assign drain_fence[a]  = fwd_drain || rsp_drain;
    assign agent_queued[a] = fwd_queued || rsp_queued || boundary_waiting[a];
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      queued_rsp_ready[s] = rsp_out_ready_of[queued_rsp_msg[s].dest][s];
    end
  end

  // ==========================================================================
  // DMA egress
  // ==========================================================================

  for (genvar p = 0; p < NumDmaPorts; p++) begin : g_dma_out
    out_msg_t                     in_msg            [1];
    logic                         unused_drain;
    logic                         unused_err_valid;
    err_event_t                   unused_err_ev;
    logic                         unused_err_fire;
    logic                         unused_err_lost;
    close_t     [EgressDepth-1:0] unused_held_close;
    logic                         unused_queued;

    assign in_msg[0] = dma_out_msg[p];

    eyd_egress #(
        .NumIn(1),
        .Drain(1'b0),
        .Port (NumAgents + p),
        .Plane(1'b1)
    ) u_dma_out (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (dma_out_valid[p]),
        .in_ready   (dma_out_ready[p]),
        .in_msg     (in_msg),
        .out_valid  (dma_rsp_valid[p]),
        .out_ready  (dma_rsp_ready[p]),
        .out_data   (dma_rsp_data[p]),
        .out_parity (dma_rsp_parity[p]),
        .out_last   (dma_rsp_last[p]),
        .held_close (unused_held_close),
        .queued     (unused_queued),
        .timeout    (cfg.egress_timeout),
        .fenced     (1'b0),
        .releasing  (1'b0),
        .drain_fence(unused_drain),
        .err_valid  (unused_err_valid),
        .err_ready  (1'b1),
        .err_ev     (unused_err_ev),
        .err_fire   (unused_err_fire),
        .err_lost   (unused_err_lost)
    );
  end

endmodule
