// ============================================================================
// eyd_trk_err.sv : tracker file error events
// ============================================================================

module eyd_trk_err
  import eyd_pkg::*;
#(
    parameter logic [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    input logic       unexpected,
    input err_event_t unexpected_ev,

    input logic [NumTrackers-1:0]                tmo_pending,
    input logic [NumTrackers-1:0][NumAgents-1:0] tmo_agents,
    input logic [NumTrackers-1:0][LineAddrW-1:0] trk_line,

    output logic            tmo_take,
    output logic [TrkW-1:0] tmo_take_id,

    eyd_err_if.src err
);

  localparam int unsigned Depth = 4;

  logic                             tmo_found;
  logic       [         AgentW-1:0] tmo_agent;
  err_event_t                       tmo_ev;
  logic                             push;
  err_event_t                       push_ev;
  logic                             fifo_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // fill level is not needed here
  logic       [$clog2(Depth+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Timeout events
  // ==========================================================================

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_tmo_pick (
      .req  (tmo_pending),
      .found(tmo_found),
      .id   (tmo_take_id)
  );

  always_comb begin
    tmo_agent = '0;
    for (int a = NumAgents - 1; a >= 0; a--) begin
      if (tmo_agents[tmo_take_id][a]) tmo_agent = AgentW'(a);
    end
  end

  always_comb begin
    tmo_ev              = '0;
    tmo_ev.cls          = ERR_FWD_TIMEOUT;
    tmo_ev.source       = tmo_agent;
    tmo_ev.source_valid = 1'b1;
    tmo_ev.slice        = SliceId;
    tmo_ev.slice_valid  = 1'b1;
    tmo_ev.addr         = {trk_line[tmo_take_id], LineOffW'(0)};
    tmo_ev.syndrome     = 16'(tmo_agents[tmo_take_id]);
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================

  // An unexpected response cannot wait, so it goes first and is lost only
  // when the queue is full. A timeout event waits in its tracker instead.
  assign tmo_take = !unexpected && tmo_found && fifo_ready;
  assign push     = unexpected || tmo_take;
  assign push_ev  = unexpected ? unexpected_ev : tmo_ev;

  eyd_fifo #(
      .Width($bits(err_event_t)),
      .Depth(Depth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_ev),
      .out_valid(err.valid),
      .out_ready(err.ready),
      .out_data (err.ev),
      .count    (fifo_count)
  );

endmodule
