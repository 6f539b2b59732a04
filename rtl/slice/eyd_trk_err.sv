// ============================================================================
// eyd_trk_err.sv : tracker file error counts and records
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

    input logic [NumTrackers-1:0]                tmo_fire,
    input logic [NumTrackers-1:0]                tmo_pending,
    input logic [NumTrackers-1:0][NumAgents-1:0] tmo_agents,
    input logic [NumTrackers-1:0]                tmo_reuse,
    input logic [NumTrackers-1:0][LineAddrW-1:0] trk_line,

    output logic                 tmo_take,
    output logic [     TrkW-1:0] tmo_take_id,
    output logic [NumAgents-1:0] tmo_take_agent,

    output err_inc_t      count,
    output logic          lost,
           eyd_err_if.src err
);

  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumTrackers / GroupSize;
  localparam int unsigned AgentCountW = $clog2(NumAgents + 1);
  localparam int unsigned GroupCountW = $clog2(GroupSize * NumAgents + 1);

  // ==========================================================================
  // Timeout count
  // ==========================================================================

  // Every agent still pending at a timeout is one event. The count is taken
  // when the tracker times out, in two registered steps, so a record that is
  // lost later never loses its count.
  logic [NumGroups-1:0][GroupCountW-1:0] group_q;
  logic [  ErrIncW-1:0]                  tmo_sum;
  logic                                  unexpected_q;
  logic                                  unexpected_fenced_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q             <= '0;
      unexpected_q        <= 1'b0;
      unexpected_fenced_q <= 1'b0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        logic [GroupCountW-1:0] sum;
        sum = '0;
        for (int t = g * GroupSize; t < (g + 1) * GroupSize; t++) begin
          logic [AgentCountW-1:0] agents;
          agents = '0;
          for (int a = 0; a < NumAgents; a++) agents += AgentCountW'(tmo_agents[t][a]);
          if (tmo_fire[t]) sum += GroupCountW'(agents);
        end
        group_q[g] <= sum;
      end
      unexpected_q        <= unexpected;
      unexpected_fenced_q <= unexpected && (unexpected_ev.cls == ERR_FENCED);
    end
  end

  always_comb begin
    tmo_sum = '0;
    for (int g = 0; g < NumGroups; g++) tmo_sum += ErrIncW'(group_q[g]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count                  <= '0;
      count[ERR_FWD_TIMEOUT] <= tmo_sum;
      count[ERR_UNEXPECTED]  <= ErrIncW'(unexpected_q && !unexpected_fenced_q);
      count[ERR_FENCED]      <= ErrIncW'(unexpected_fenced_q);
    end
  end

  // ==========================================================================
  // Timeout records, one per agent
  // ==========================================================================

  logic                       tmo_found;
  logic       [   AgentW-1:0] tmo_agent;
  logic       [NumAgents-1:0] take_agents;
  logic                       tmo_last;
  err_event_t                 tmo_ev;

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_tmo_pick (
      .req  (tmo_pending),
      .found(tmo_found),
      .id   (tmo_take_id)
  );

  // agents of the picked tracker, read once
  assign take_agents = tmo_agents[tmo_take_id];

  always_comb begin
    tmo_agent = '0;
    for (int a = NumAgents - 1; a >= 0; a--) begin
      if (take_agents[a]) tmo_agent = AgentW'(a);
    end
  end

  assign tmo_take_agent = NumAgents'(1) << tmo_agent;
  assign tmo_last       = (take_agents & ~tmo_take_agent) == '0;

  always_comb begin
    tmo_ev              = '0;
    tmo_ev.cls          = ERR_FWD_TIMEOUT;
    tmo_ev.source       = tmo_agent;
    tmo_ev.source_valid = 1'b1;
    tmo_ev.slice        = SliceId;
    tmo_ev.slice_valid  = 1'b1;
    tmo_ev.addr         = {trk_line[tmo_take_id], LineOffW'(0)};
    tmo_ev.syndrome     = SyndromeW'({SliceId, tmo_take_id});
  end

  // ==========================================================================
  // Record register
  // ==========================================================================

  // An unexpected response cannot wait, so its record goes first. A timeout
  // record waits in its tracker and is lost only if the tracker is reused
  // before it leaves.
  logic slot_free;
  logic drop;
  logic reuse_lost;

  assign slot_free = !err.valid || err.ready;
  assign tmo_take = !unexpected && tmo_found && slot_free;
  assign drop = unexpected && !slot_free;
  assign reuse_lost = (tmo_pending & tmo_reuse & ~(tmo_take && tmo_last ?
      NumTrackers'(1) << tmo_take_id : '0)) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      lost      <= 1'b0;
    end else begin
      if (slot_free) err.valid <= unexpected || tmo_take;
      lost <= drop || reuse_lost;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_free && unexpected) err.ev <= unexpected_ev;
    else if (tmo_take) err.ev <= tmo_ev;
  end

endmodule
