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

    // drain fences
    output logic [NumAgents-1:0] drain_fence,

    // egress timeout records, forward plane then response plane per agent
    output logic       [2*NumAgents-1:0] err_valid,
    input  logic       [2*NumAgents-1:0] err_ready,
    output err_event_t                   err_ev   [2*NumAgents],
    output logic       [2*NumAgents-1:0] err_fire,
    output logic       [2*NumAgents-1:0] err_lost
);

  // ==========================================================================
  // Forward multicast
  // ==========================================================================

  logic [NumSlices-1:0][NumAgents-1:0] fan_valid;
  logic [NumSlices-1:0][NumAgents-1:0] fan_ready;

  for (genvar s = 0; s < NumSlices; s++) begin : g_fanout
    eyd_fwd_fanout u_fanout (
        .clk      (clk),
        .rst_n    (rst_n),
        .fwd_valid(slice_fwd_valid[s]),
        .fwd_ready(slice_fwd_ready[s]),
        .fwd_msg  (slice_fwd_msg[s]),
        .out_valid(fan_valid[s]),
        .out_ready(fan_ready[s])
    );
  end

  // ==========================================================================
  // Closing messages leaving the slices
  // ==========================================================================

  // These are the same handshakes that the egress reports as taken, seen
  // from the slice side for the crossbar. A Put-Ack has one destination.
  for (genvar s = 0; s < NumSlices; s++) begin : g_close
    logic [NumAgents-1:0] ack_taken;

    assign ack_taken = fan_valid[s] & fan_ready[s];

    always_comb begin
      slice_close[s][0].valid = slice_rsp_valid[s] && slice_rsp_ready[s] &&
          ((slice_rsp_msg[s].opcode == OP_DATA_RSP) ||
           ((slice_rsp_msg[s].opcode == OP_ERR_RSP) && !slice_rsp_msg[s].dup_err));
      slice_close[s][0].agent = slice_rsp_msg[s].dest;
      slice_close[s][0].line = slice_rsp_msg[s].addr[AddrW-1:LineOffW];
      slice_close[s][1].valid = (ack_taken != '0) && (slice_fwd_msg[s].opcode == OP_PUT_ACK);
      slice_close[s][1].agent = agent_of_mask(ack_taken);
      slice_close[s][1].line = slice_fwd_msg[s].addr[AddrW-1:LineOffW];
    end
  end

  // ==========================================================================
  // Agent egress
  // ==========================================================================

  localparam int unsigned RspIn = NumSlices + 1;

  logic [NumAgents-1:0][NumSlices-1:0] rsp_out_ready_of;

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent_out
    logic     [NumSlices-1:0] fwd_in_valid;
    logic     [NumSlices-1:0] fwd_in_ready;
    out_msg_t                 fwd_in_msg      [NumSlices];
    logic     [    RspIn-1:0] rsp_in_valid_of;
    logic     [    RspIn-1:0] rsp_in_ready_of;
    out_msg_t                 rsp_in_msg      [    RspIn];
    logic                     fwd_drain;
    logic                     rsp_drain;

    always_comb begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        fwd_in_valid[s]        = fan_valid[s][a];
        fwd_in_msg[s]          = out_of_fwd(slice_fwd_msg[s]);
        rsp_in_valid_of[s]     = slice_rsp_valid[s] && (slice_rsp_msg[s].dest == AgentW'(a));
        rsp_in_msg[s]          = out_of_rsp(slice_rsp_msg[s]);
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
        .held_close (held_close[a][2*EgressDepth-1:EgressDepth]),
        .taken_close(taken_close[a][1]),
        .timeout    (cfg.egress_timeout),
        .fenced     (cfg.fence[a]),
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
        .held_close (held_close[a][EgressDepth-1:0]),
        .taken_close(taken_close[a][0]),
        .timeout    (cfg.egress_timeout),
        .fenced     (cfg.fence[a]),
        .drain_fence(rsp_drain),
        .err_valid  (err_valid[NumAgents+a]),
        .err_ready  (err_ready[NumAgents+a]),
        .err_ev     (err_ev[NumAgents+a]),
        .err_fire   (err_fire[NumAgents+a]),
        .err_lost   (err_lost[NumAgents+a])
    );

    assign drain_fence[a] = fwd_drain || rsp_drain;
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_rsp_ready[s] = rsp_out_ready_of[slice_rsp_msg[s].dest][s];
    end
  end

  // ==========================================================================
  // DMA egress
  // ==========================================================================

  for (genvar p = 0; p < NumDmaPorts; p++) begin : g_dma_out
    out_msg_t                     in_msg             [1];
    logic                         unused_drain;
    logic                         unused_err_valid;
    err_event_t                   unused_err_ev;
    logic                         unused_err_fire;
    logic                         unused_err_lost;
    close_t     [EgressDepth-1:0] unused_held_close;
    close_t                       unused_taken_close;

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
        .taken_close(unused_taken_close),
        .timeout    (cfg.egress_timeout),
        .fenced     (1'b0),
        .drain_fence(unused_drain),
        .err_valid  (unused_err_valid),
        .err_ready  (1'b1),
        .err_ev     (unused_err_ev),
        .err_fire   (unused_err_fire),
        .err_lost   (unused_err_lost)
    );
  end

endmodule
