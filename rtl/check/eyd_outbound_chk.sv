// ============================================================================
// eyd_outbound_chk.sv : slice boundary queue and closing message checks
// ============================================================================

// Queue sizes of the top package are passed as parameters, so that this file
// builds without the top package in slice-only file lists.
module eyd_outbound_chk
  import eyd_pkg::*;
#(
    parameter int unsigned Depth    = 2,
    parameter int unsigned NumHeld  = 20,
    parameter int unsigned NumTaken = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [NumAgents-1:0] fence,

    // boundary queues, slice side and egress side
    input logic          [NumSlices-1:0] slice_fwd_valid,
    input logic          [NumSlices-1:0] slice_fwd_ready,
    input fwd_t                          slice_fwd_msg       [NumSlices],
    input logic          [NumSlices-1:0] queued_fwd_valid,
    input logic          [NumSlices-1:0] queued_fwd_ready,
    input fwd_t                          queued_fwd_msg      [NumSlices],
    input logic          [NumSlices-1:0] slice_rsp_valid,
    input logic          [NumSlices-1:0] slice_rsp_ready,
    input rsp_t                          slice_rsp_msg       [NumSlices],
    input logic          [NumSlices-1:0] queued_rsp_valid,
    input logic          [NumSlices-1:0] queued_rsp_ready,
    input rsp_t                          queued_rsp_msg      [NumSlices],
    input logic          [NumSlices-1:0] slice_dma_rsp_valid,
    input logic          [NumSlices-1:0] slice_dma_rsp_ready,
    input dma_line_rsp_t                 slice_dma_rsp_msg   [NumSlices],
    input logic          [NumSlices-1:0] queued_dma_rsp_valid,
    input logic          [NumSlices-1:0] queued_dma_rsp_ready,
    input dma_line_rsp_t                 queued_dma_rsp_msg  [NumSlices],
    input logic          [NumSlices-1:0] slice_err_valid,
    input logic          [NumSlices-1:0] slice_err_ready,
    input err_event_t                    slice_err_ev        [NumSlices],
    input logic          [NumSlices-1:0] queued_err_valid,
    input logic          [NumSlices-1:0] queued_err_ready,
    input err_event_t                    queued_err_ev       [NumSlices],

    // closing messages and busy flags toward the duplicate checks and fences
    input close_t [NumAgents-1:0][ NumHeld-1:0] held_close,
    input close_t [NumAgents-1:0][NumTaken-1:0] taken_close,
    input close_t [NumSlices-1:0][         1:0] slice_close,
    input logic   [NumAgents-1:0]               agent_queued
);

  localparam int unsigned FwdW = $bits(fwd_t);
  localparam int unsigned RspW = $bits(rsp_t);
  localparam int unsigned NumLeft = 2 * NumSlices;

  // ==========================================================================
  // Closing message helpers
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // only the opcode and the duplicate flag decide
  function automatic logic rsp_closes(rsp_t r);
    return (r.opcode == OP_DATA_RSP) || ((r.opcode == OP_ERR_RSP) && !r.dup_err);
  endfunction

  function automatic close_t close_of_rsp(logic valid, rsp_t r);
    close_t c;
    c.valid = valid && rsp_closes(r);
    c.agent = r.dest;
    c.line  = r.addr[AddrW-1:LineOffW];
    return c;
  endfunction

  function automatic close_t close_of_fwd(logic valid, fwd_t f);
    close_t c;
    c.valid = valid && (f.opcode == OP_PUT_ACK);
    c.agent = agent_of_mask(f.dest);
    c.line  = f.addr[AddrW-1:LineOffW];
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic same_close(close_t a, close_t b);
    return a.valid && b.valid && (a.agent == b.agent) && (a.line == b.line);
  endfunction

  function automatic logic held_by(close_t c, close_t [NumHeld-1:0] list);
    logic found;
    found = 1'b0;
    for (int i = 0; i < NumHeld; i++) found |= same_close(c, list[i]);
    return found;
  endfunction

  // ==========================================================================
  // Boundary queues
  // ==========================================================================

  // closing messages that left each slice in the previous cycle, the
  // response first
  close_t [NumLeft-1:0] left_q;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    logic [Depth-1:0]                            fwd_model_valid;
    logic [Depth-1:0][                 FwdW-1:0] fwd_model_data;
    logic [Depth-1:0]                            rsp_model_valid;
    logic [Depth-1:0][                 RspW-1:0] rsp_model_data;
    // verilator lint_off UNUSEDSIGNAL
    // the expected DMA response and error records are not read here
    logic [Depth-1:0]                            dma_model_valid;
    logic [Depth-1:0][$bits(dma_line_rsp_t)-1:0] dma_model_data;
    logic [Depth-1:0]                            err_model_valid;
    logic [Depth-1:0][   $bits(err_event_t)-1:0] err_model_data;
    // verilator lint_on UNUSEDSIGNAL

    eyd_fifo_chk #(
        .Width   (FwdW),
        .Depth   (Depth),
        .InHold  (1'b1),
        .HasCount(1'b0)
    ) u_fwd_queue_chk (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (slice_fwd_valid[s]),
        .in_ready   (slice_fwd_ready[s]),
        .in_data    (slice_fwd_msg[s]),
        .out_valid  (queued_fwd_valid[s]),
        .out_ready  (queued_fwd_ready[s]),
        .out_data   (queued_fwd_msg[s]),
        .count      ('0),
        .model_valid(fwd_model_valid),
        .model_data (fwd_model_data)
    );

    eyd_fifo_chk #(
        .Width   (RspW),
        .Depth   (Depth),
        .InHold  (1'b1),
        .HasCount(1'b0)
    ) u_rsp_queue_chk (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (slice_rsp_valid[s]),
        .in_ready   (slice_rsp_ready[s]),
        .in_data    (slice_rsp_msg[s]),
        .out_valid  (queued_rsp_valid[s]),
        .out_ready  (queued_rsp_ready[s]),
        .out_data   (queued_rsp_msg[s]),
        .count      ('0),
        .model_valid(rsp_model_valid),
        .model_data (rsp_model_data)
    );

    eyd_fifo_chk #(
        .Width   ($bits(dma_line_rsp_t)),
        .Depth   (Depth),
        .InHold  (1'b1),
        .HasCount(1'b0)
    ) u_dma_rsp_queue_chk (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (slice_dma_rsp_valid[s]),
        .in_ready   (slice_dma_rsp_ready[s]),
        .in_data    (slice_dma_rsp_msg[s]),
        .out_valid  (queued_dma_rsp_valid[s]),
        .out_ready  (queued_dma_rsp_ready[s]),
        .out_data   (queued_dma_rsp_msg[s]),
        .count      ('0),
        .model_valid(dma_model_valid),
        .model_data (dma_model_data)
    );

    eyd_fifo_chk #(
        .Width   ($bits(err_event_t)),
        .Depth   (Depth),
        .InHold  (1'b1),
        .HasCount(1'b0)
    ) u_err_queue_chk (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (slice_err_valid[s]),
        .in_ready   (slice_err_ready[s]),
        .in_data    (slice_err_ev[s]),
        .out_valid  (queued_err_valid[s]),
        .out_ready  (queued_err_ready[s]),
        .out_data   (queued_err_ev[s]),
        .count      ('0),
        .model_valid(err_model_valid),
        .model_data (err_model_data)
    );

    // ========================================================================
    // Closing messages
    // ========================================================================

    close_t rsp_leaving;
    close_t fwd_leaving;
    close_t rsp_moving;
    close_t fwd_moving;
    close_t rsp_left_q;
    close_t fwd_left_q;
    close_t rsp_moved_q;
    close_t fwd_moved_q;
    logic rsp_sent_q;
    logic [AgentW-1:0] rsp_sent_agent_q;

    assign rsp_leaving = close_of_rsp(slice_rsp_valid[s] && slice_rsp_ready[s], slice_rsp_msg[s]);
    assign fwd_leaving = close_of_fwd(slice_fwd_valid[s] && slice_fwd_ready[s], slice_fwd_msg[s]);

    // A message that moves on to an unfenced agent's egress is held there
    // from the next cycle. A fenced agent's egress may drop it.
    assign rsp_moving = close_of_rsp(
        queued_rsp_valid[s] && queued_rsp_ready[s] && !fence[queued_rsp_msg[s].dest],
        queued_rsp_msg[s]
    );
    assign fwd_moving = close_of_fwd(
        queued_fwd_valid[s] && queued_fwd_ready[s] && !fence[agent_of_mask(
            queued_fwd_msg[s].dest
        )],
        queued_fwd_msg[s]
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rsp_left_q  <= '0;
        fwd_left_q  <= '0;
        rsp_moved_q <= '0;
        fwd_moved_q <= '0;
        rsp_sent_q  <= 1'b0;
      end else begin
        rsp_left_q  <= rsp_leaving;
        fwd_left_q  <= fwd_leaving;
        rsp_moved_q <= rsp_moving;
        fwd_moved_q <= fwd_moving;
        rsp_sent_q  <= queued_rsp_valid[s] && queued_rsp_ready[s] && !fence[queued_rsp_msg[s].dest];
      end
    end

    always_ff @(posedge clk) rsp_sent_agent_q <= queued_rsp_msg[s].dest;

    assign left_q[2*s]   = rsp_left_q;
    assign left_q[2*s+1] = fwd_left_q;

    // taken in the cycle after it leaves the slice
    a_rsp_taken :
    assert property (@(posedge clk) disable iff (!rst_n) left_q[2*s].valid |-> same_close(
        left_q[2*s], slice_close[s][0]
    ) || same_close(
        left_q[2*s], slice_close[s][1]
    ));
    a_fwd_taken :
    assert property (@(posedge clk) disable iff (!rst_n) left_q[2*s+1].valid |-> same_close(
        left_q[2*s+1], slice_close[s][0]
    ) || same_close(
        left_q[2*s+1], slice_close[s][1]
    ));

    for (genvar k = 0; k < 2; k++) begin : g_slice_close
      a_slice_close_real :
      assert property (@(posedge clk) disable iff (!rst_n) slice_close[s][k].valid |-> same_close(
          slice_close[s][k], left_q[2*s]
      ) || same_close(
          slice_close[s][k], left_q[2*s+1]
      ));
    end

    // held while it waits in the boundary queue
    for (genvar i = 0; i < Depth; i++) begin : g_entry
      rsp_t   rsp_entry;
      fwd_t   fwd_entry;
      close_t rsp_entry_close;
      close_t fwd_entry_close;

      assign rsp_entry       = rsp_t'(rsp_model_data[i]);
      assign fwd_entry       = fwd_t'(fwd_model_data[i]);
      assign rsp_entry_close = close_of_rsp(rsp_model_valid[i], rsp_entry);
      assign fwd_entry_close = close_of_fwd(fwd_model_valid[i], fwd_entry);

      a_rsp_held :
      assert property (@(posedge clk) disable iff (!rst_n) rsp_entry_close.valid |-> held_by(
          rsp_entry_close, held_close[rsp_entry_close.agent]
      ));
      a_fwd_held :
      assert property (@(posedge clk) disable iff (!rst_n) fwd_entry_close.valid |-> held_by(
          fwd_entry_close, held_close[fwd_entry_close.agent]
      ));

      // a queued message keeps its agents busy for the fence release
      a_rsp_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
                       rsp_model_valid[i] |-> agent_queued[rsp_entry.dest]);
      a_fwd_queued :
      assert property (@(posedge clk) disable iff (!rst_n)
                       fwd_model_valid[i] |-> (fwd_entry.dest & ~agent_queued) == '0);
    end

    // held in the egress queue from the cycle after it leaves this one
    a_rsp_moved :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_moved_q.valid |-> held_by(
        rsp_moved_q, held_close[rsp_moved_q.agent]
    ));
    a_fwd_moved :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_moved_q.valid |-> held_by(
        fwd_moved_q, held_close[fwd_moved_q.agent]
    ));
    a_rsp_sent_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rsp_sent_q |-> agent_queued[rsp_sent_agent_q]);
  end

  // ==========================================================================
  // Taken closing messages
  // ==========================================================================

  // every taken record names its own agent and a message that just left
  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    for (genvar i = 0; i < NumTaken; i++) begin : g_taken
      logic found;
      always_comb begin
        found = 1'b0;
        for (int j = 0; j < NumLeft; j++) found |= same_close(taken_close[a][i], left_q[j]);
      end

      a_taken_real :
      assert property (@(posedge clk) disable iff (!rst_n)
                       taken_close[a][i].valid |-> (taken_close[a][i].agent == AgentW'(a)) && found);
    end

    // every message that just left is taken for its agent
    for (genvar j = 0; j < NumLeft; j++) begin : g_left
      logic found;
      always_comb begin
        found = 1'b0;
        for (int i = 0; i < NumTaken; i++) found |= same_close(left_q[j], taken_close[a][i]);
      end

      a_left_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
                       left_q[j].valid && (left_q[j].agent == AgentW'(a)) |-> found);
    end
  end

endmodule

bind eyd_outbound eyd_outbound_chk #(
    .Depth   (BoundaryDepth),
    .NumHeld (NumHeldClose),
    .NumTaken(NumTakenClose)
) u_outbound_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fence               (cfg.fence),
    .slice_fwd_valid     (slice_fwd_valid),
    .slice_fwd_ready     (slice_fwd_ready),
    .slice_fwd_msg       (slice_fwd_msg),
    .queued_fwd_valid    (queued_fwd_valid),
    .queued_fwd_ready    (queued_fwd_ready),
    .queued_fwd_msg      (queued_fwd_msg),
    .slice_rsp_valid     (slice_rsp_valid),
    .slice_rsp_ready     (slice_rsp_ready),
    .slice_rsp_msg       (slice_rsp_msg),
    .queued_rsp_valid    (queued_rsp_valid),
    .queued_rsp_ready    (queued_rsp_ready),
    .queued_rsp_msg      (queued_rsp_msg),
    .slice_dma_rsp_valid (slice_dma_rsp_valid),
    .slice_dma_rsp_ready (slice_dma_rsp_ready),
    .slice_dma_rsp_msg   (slice_dma_rsp_msg),
    .queued_dma_rsp_valid(queued_dma_rsp_valid),
    .queued_dma_rsp_ready(queued_dma_rsp_ready),
    .queued_dma_rsp_msg  (queued_dma_rsp_msg),
    .slice_err_valid     (slice_err_valid),
    .slice_err_ready     (slice_err_ready),
    .slice_err_ev        (slice_err_ev),
    .queued_err_valid    (queued_err_valid),
    .queued_err_ready    (queued_err_ready),
    .queued_err_ev       (queued_err_ev),
    .held_close          (held_close),
    .taken_close         (taken_close),
    .slice_close         (slice_close),
    .agent_queued        (agent_queued)
);
