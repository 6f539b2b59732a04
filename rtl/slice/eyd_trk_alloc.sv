// ============================================================================
// eyd_trk_alloc.sv : tracker allocation lookup and free pick
// ============================================================================

module eyd_trk_alloc
  import eyd_pkg::*;
(
    // tracker state
    input logic [NumTrackers-1:0]                trk_valid,
    input logic [NumTrackers-1:0]                trk_occupied,
    input logic [NumTrackers-1:0]                trk_tail,
    input logic [NumTrackers-1:0]                trk_head,
    input logic [NumTrackers-1:0]                trk_requester,
    input logic [NumTrackers-1:0]                trk_freeing,
    input logic [NumTrackers-1:0]                trk_recall,
    input logic [NumTrackers-1:0][LineAddrW-1:0] trk_line,
    input logic [NumTrackers-1:0][  SourceW-1:0] trk_source,

    // lookups
    input logic                 alloc_reserved,
    input logic [LineAddrW-1:0] alloc_line,
    input logic [  SourceW-1:0] alloc_source,
    input logic [LineAddrW-1:0] vic_line,

    output logic            tail_found,
    output logic [TrkW-1:0] tail_id,
    output logic            duplicate,
    output logic            head_found,
    output logic [TrkW-1:0] head_id,

    // free trackers
    output logic            req_free_found,
    output logic [TrkW-1:0] req_free_id,
    output logic            rsv_alloc_ok,
    output logic [TrkW-1:0] rsv_free_id,
    output logic            vic_avail,
    output logic [TrkW-1:0] vic_id
);

  localparam int unsigned RsvBase = NumReqTrk;
  localparam int unsigned RsvCountW = $clog2(NumRsvTrk + 1);

  logic [NumTrackers-1:0] same_line;
  logic [NumTrackers-1:0] tail_match;
  logic [NumTrackers-1:0] dup_match;
  logic [NumTrackers-1:0] head_match;
  logic [  NumRsvTrk-1:0] rsv_free;
  logic [  RsvCountW-1:0] rsv_free_count;

  // ==========================================================================
  // Line compare
  // ==========================================================================

  // A tracker freed in this cycle no longer counts as the tail or as a
  // duplicate. The victim head match keeps it, and the chain update
  // forwards the victim link to its successor. A set recall tracker stands
  // for its whole set under an all-ones tag, so it is never part of a chain.
  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      same_line[i] = trk_valid[i] && (trk_line[i] == alloc_line);
      tail_match[i] = same_line[i] && trk_tail[i] && !trk_freeing[i] && !trk_recall[i];
      dup_match[i]  = same_line[i] && trk_requester[i] && !trk_freeing[i]
                      && (trk_source[i] == alloc_source);
      head_match[i] = trk_valid[i] && trk_head[i] && !trk_recall[i] && (trk_line[i] == vic_line);
    end
  end

  // tail and head are unique per line, so an OR encode is enough
  always_comb begin
    tail_id = '0;
    head_id = '0;
    for (int i = 0; i < NumTrackers; i++) begin
      if (tail_match[i]) tail_id |= TrkW'(i);
      if (head_match[i]) head_id |= TrkW'(i);
    end
  end

  assign tail_found = |tail_match;
  assign head_found = |head_match;
  assign duplicate  = !alloc_reserved && (|dup_match);

  // ==========================================================================
  // Free pick
  // ==========================================================================

  eyd_trk_pick #(
      .Width(NumReqTrk)
  ) u_req_pick (
      .req  (~trk_occupied[NumReqTrk-1:0]),
      .found(req_free_found),
      .id   (req_free_id)
  );

  // Maintenance takes the lowest reserved tracker and only while two are
  // free, so a victim in P always finds the highest one.
  always_comb begin
    rsv_free_id    = '0;
    vic_id         = '0;
    vic_avail      = 1'b0;
    rsv_free_count = '0;
    for (int r = 0; r < NumRsvTrk; r++) begin
      rsv_free[r]    = !trk_occupied[RsvBase+r];
      rsv_free_count = rsv_free_count + RsvCountW'(rsv_free[r]);
    end
    for (int r = NumRsvTrk - 1; r >= 0; r--) begin
      if (rsv_free[r]) rsv_free_id = TrkW'(RsvBase + r);
    end
    for (int r = 0; r < NumRsvTrk; r++) begin
      if (rsv_free[r]) begin
        vic_avail = 1'b1;
        vic_id    = TrkW'(RsvBase + r);
      end
    end
  end

  assign rsv_alloc_ok = (rsv_free_count >= RsvCountW'(2));

endmodule
