// ============================================================================
// eyd_trk_wake.sv : completion and replay queue toward the arbiter
// ============================================================================

module eyd_trk_wake
  import eyd_pkg::*;
#(
    parameter int unsigned Width    = 1,
    parameter int unsigned AgeLimit = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NumTrackers-1:0]            cmpl_req,
    input logic [NumTrackers-1:0]            replay_req,
    input logic [NumTrackers-1:0][Width-1:0] trk_data,

    // tracker moved into the output register this cycle
    output logic            take,
    output logic [TrkW-1:0] take_id,

    output logic             wake_valid,
    input  logic             wake_ready,
    output logic [ TrkW-1:0] wake_id,
    output logic [Width-1:0] wake_data
);

  logic [       TrkW-1:0] cmpl_last;
  logic [       TrkW-1:0] replay_last;
  logic                   cmpl_found;
  logic [       TrkW-1:0] cmpl_id;
  logic                   replay_found;
  logic [       TrkW-1:0] replay_id;

  logic [NumTrackers-1:0] cmpl_above;
  logic [NumTrackers-1:0] replay_above;
  logic                   cmpl_above_found;
  logic [       TrkW-1:0] cmpl_above_id;
  logic                   cmpl_any_found;
  logic [       TrkW-1:0] cmpl_any_id;
  logic                   replay_above_found;
  logic [       TrkW-1:0] replay_above_id;
  logic                   replay_any_found;
  logic [       TrkW-1:0] replay_any_id;

  localparam int unsigned AgeW = $clog2(AgeLimit + 1);

  logic [AgeW-1:0] streak_q;
  logic            replay_due;
  logic            take_replay;

  // ==========================================================================
  // Pick, completions first, replays aged
  // ==========================================================================

  // round robin, starting after the last tracker served in each class
  assign cmpl_above   = cmpl_req & ~((NumTrackers'(2) << cmpl_last) - 1'b1);
  assign replay_above = replay_req & ~((NumTrackers'(2) << replay_last) - 1'b1);

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_cmpl_above (
      .req  (cmpl_above),
      .found(cmpl_above_found),
      .id   (cmpl_above_id)
  );

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_cmpl_any (
      .req  (cmpl_req),
      .found(cmpl_any_found),
      .id   (cmpl_any_id)
  );

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_replay_above (
      .req  (replay_above),
      .found(replay_above_found),
      .id   (replay_above_id)
  );

  eyd_trk_pick #(
      .Width(NumTrackers)
  ) u_replay_any (
      .req  (replay_req),
      .found(replay_any_found),
      .id   (replay_any_id)
  );

  assign cmpl_found   = cmpl_any_found;
  assign cmpl_id      = cmpl_above_found ? cmpl_above_id : cmpl_any_id;
  assign replay_found = replay_any_found;
  assign replay_id    = replay_above_found ? replay_above_id : replay_any_id;

  // After AgeLimit completions taken in a row while a replay waits, the next
  // take is a replay, so a completion stream cannot hold a parked request.
  assign replay_due   = replay_found && (streak_q == AgeW'(AgeLimit));
  assign take_replay  = replay_found && (!cmpl_found || replay_due);

  assign take         = (!wake_valid || wake_ready) && (cmpl_found || replay_found);
  assign take_id      = take_replay ? replay_id : cmpl_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_valid  <= 1'b0;
      cmpl_last   <= '0;
      replay_last <= '0;
      streak_q    <= '0;
    end else begin
      if (wake_valid && wake_ready) wake_valid <= 1'b0;
      if (take) begin
        wake_valid <= 1'b1;
        if (take_replay) replay_last <= replay_id;
        else cmpl_last <= cmpl_id;
      end
      if (!replay_found || (take && take_replay)) streak_q <= '0;
      else if (take) streak_q <= streak_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) wake_id <= '0;
    else if (take) wake_id <= take_id;
  end

  // the op fields are read only while wake_valid is set
  always_ff @(posedge clk) begin
    if (take) wake_data <= trk_data[take_id];
  end

endmodule
