// ============================================================================
// eyd_victim_sel.sv : victim way choice with 2-bit RRIP
// ============================================================================

module eyd_victim_sel
  import eyd_pkg::*;
(
    input  dir_entry_t [NumWays-1:0]            entries,
    input  logic       [NumWays-1:0][RripW-1:0] rrip,
    input  logic       [NumWays-1:0]            busy,
    input  logic       [NumWays-1:0]            way_mask,
    output logic                                found,
    output logic       [   WayW-1:0]            way,
    output logic       [NumWays-1:0][RripW-1:0] rrip_aged
);

  function automatic logic is_transient(dir_state_e state);
    return state inside {DIR_SD, DIR_MD, DIR_SMA, DIR_SIA, DIR_EID, DIR_MID};
  endfunction

  logic [NumWays-1:0]              eligible;
  logic [NumWays-1:0]              invalid;
  logic [NumWays-1:0]              uncached;
  logic [NumWays-1:0]              tier;
  logic [  RripMax:0][NumWays-1:0] at_level;
  logic [  RripMax:0]              level_any;
  logic [NumWays-1:0]              candidates;
  logic [  RripW-1:0]              top_level;
  logic [  RripW-1:0]              delta;

  // eligible ways by tier
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      eligible[w] = way_mask[w] && !busy[w] && !is_transient(entries[w].state);
      invalid[w]  = eligible[w] && (entries[w].state == DIR_I);
      uncached[w] = eligible[w] && (entries[w].state == DIR_V);
    end
  end

  assign tier = (invalid != '0) ? invalid : ((uncached != '0) ? uncached : eligible);

  // highest re-reference value present in the tier
  always_comb begin
    for (int k = 0; k <= RripMax; k++) begin
      for (int w = 0; w < NumWays; w++) begin
        at_level[k][w] = tier[w] && (rrip[w] == RripW'(k));
      end
      level_any[k] = (at_level[k] != '0);
    end
  end

  always_comb begin
    top_level = '0;
    for (int k = 0; k <= RripMax; k++) begin
      if (level_any[k]) top_level = RripW'(k);
    end
  end

  // An invalid way is taken without aging the others.
  assign candidates = (invalid != '0) ? invalid : at_level[top_level];
  assign delta      = (invalid != '0) ? '0 : RripW'(RripMax) - top_level;
  assign found      = (tier != '0);

  // lowest candidate index
  always_comb begin
    way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (candidates[w]) way = WayW'(w);
    end
  end

  // age the partition by the distance to the maximum
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      if (way_mask[w] && (RripW + 1)'(rrip[w]) + (RripW + 1)'(delta) > (RripW + 1)'(RripMax)) begin
        rrip_aged[w] = RripW'(RripMax);
      end else if (way_mask[w]) begin
        rrip_aged[w] = rrip[w] + delta;
      end else begin
        rrip_aged[w] = rrip[w];
      end
    end
  end

endmodule
