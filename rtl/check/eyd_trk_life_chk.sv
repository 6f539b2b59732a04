// ============================================================================
// eyd_trk_life_chk.sv : tracker life, its waits and timeouts in the slice
// ============================================================================

// The test that enables this checker states the waits of its environment
// from its models. Each wait is measured as well, and one that runs past its
// stated value fails with its name. Every life is held to the bound of the
// longest waits measured so far, which lies below the bound of the stated
// ones while they hold. A park on the set counts as a park on a resource. The
// forward timeout is the one the tracker file is configured with. The single
// timeout per allocation holds only with the stage P of the slice, so this
// checker is bound where the whole slice runs.
module eyd_trk_life_chk
  import eyd_pkg::*;
#(
    parameter longint unsigned AgeLimit = 2
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // environment of the test
    input longint unsigned wait_g,
    input longint unsigned wait_p,
    input longint unsigned wait_r,
    input longint unsigned wait_f,
    input longint unsigned visits,
    input longint unsigned live,
    input longint unsigned line_live,

    input logic        [NumTrackers-1:0]                valid_q,
    input logic        [NumTrackers-1:0]                victim_q,
    input logic        [NumTrackers-1:0][LineAddrW-1:0] line_q,
    input logic        [   TimeoutW-1:0]                fwd_timeout,
    input logic                                         alloc_fire,
    input logic        [       TrkW-1:0]                alloc_id,
    input logic                                         alloc_chained,
    input logic        [  LineAddrW-1:0]                alloc_line,
    input logic                                         vic_q_valid,
    input logic        [       TrkW-1:0]                vic_q_id,
    input logic        [NumTrackers-1:0]                tmo_fire_q,
    input logic                                         wake_valid,
    input logic                                         wake_ready,
    input logic        [       TrkW-1:0]                wake_id,
    input logic                                         upd_valid,
    input logic        [       TrkW-1:0]                upd_id,
    input logic                                         upd_q_valid,
    input logic        [       TrkW-1:0]                upd_q_id,
    input trk_action_e                                  upd_q_action,
    input logic        [NumTrackers-1:0]                cmpl_req,
    input logic        [NumTrackers-1:0]                replay_req,
    input logic        [NumTrackers-1:0]                freeing,
    input logic        [         TrkW:0]                live_q
);

  localparam int unsigned LifeW = 32;

  // ==========================================================================
  // Bound
  // ==========================================================================

  // Q, B, C, Tr and Tv of the specification, with L trackers live at once
  // and N requests live on one line
  function automatic longint unsigned life_bound(
      longint unsigned g, longint unsigned p, longint unsigned t, longint unsigned r,
      longint unsigned f, longint unsigned v, longint unsigned l, longint unsigned n);
    longint unsigned queue;
    longint unsigned back;
    longint unsigned visit;
    longint unsigned req_turn;
    longint unsigned vic_turn;
    if (v == 0) v = 1;
    if (l == 0) l = 1;
    if (n == 0) n = 1;
    queue = (l * (AgeLimit + 1) + 1) * (g + 1) - 1;
    back  = t;
    if (r > back) back = r;
    if (f > back) back = f;
    back     = back + 2;
    visit    = back + queue + 1 + p;
    req_turn = queue + p + (v - 1) * visit + f + 3;
    vic_turn = t + 2 * queue + 2 * p + (v - 1) * visit + 6;
    return n * (req_turn + vic_turn);
  endfunction

  // ==========================================================================
  // Life counters
  // ==========================================================================

  logic [NumTrackers-1:0] start;
  logic [NumTrackers-1:0][LifeW-1:0] life_q;
  logic [LifeW-1:0] longest_q;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      start[i] = (alloc_fire && (alloc_id == TrkW'(i))) || (vic_q_valid && (vic_q_id == TrkW'(i)));
    end
  end

  // cycles since the allocation or victim take, one in the first live cycle
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n) begin
        life_q[i] <= '0;
      end else if (start[i]) begin
        life_q[i] <= 1;
      end else if (!valid_q[i]) begin
        life_q[i] <= '0;
      end else if (life_q[i] != '1) begin
        life_q[i] <= life_q[i] + 1'b1;
      end
    end
  end

  // longest life since reset, for the log
  always_ff @(posedge clk) begin
    logic [LifeW-1:0] longest;
    longest = longest_q;
    for (int i = 0; i < NumTrackers; i++) begin
      if (life_q[i] > longest) longest = life_q[i];
    end
    longest_q <= rst_n ? longest : '0;
  end

  // ==========================================================================
  // Waits
  // ==========================================================================

  // G: run of cycles with a wake op offered and not taken
  logic [LifeW-1:0] offer_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !wake_valid || wake_ready) offer_q <= '0;
    else offer_q <= offer_q + 1'b1;
  end

  // P: wake handshake or unchained allocation to the update from P
  logic [NumTrackers-1:0] issued;
  logic [NumTrackers-1:0] in_pipe_q;
  logic [NumTrackers-1:0][LifeW-1:0] pipe_q;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      issued[i] = (wake_valid && wake_ready && (wake_id == TrkW'(i)))
                  || (alloc_fire && !alloc_chained && (alloc_id == TrkW'(i)));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n || (upd_valid && (upd_id == TrkW'(i)))) begin
        in_pipe_q[i] <= 1'b0;
        pipe_q[i]    <= '0;
      end else if (issued[i]) begin
        in_pipe_q[i] <= 1'b1;
        pipe_q[i]    <= 1;
      end else if (in_pipe_q[i]) begin
        pipe_q[i] <= pipe_q[i] + 1'b1;
      end
    end
  end

  // R and F: a park on a resource or the set, or a wait for the fill, to the
  // next wake request or the retirement by the fill
  typedef enum logic [1:0] {
    PARK_NONE = 2'd0,
    PARK_RES  = 2'd1,
    PARK_FILL = 2'd2
  } park_e;

  park_e [NumTrackers-1:0] park_q;
  logic [NumTrackers-1:0][LifeW-1:0] park_time_q;
  logic [NumTrackers-1:0] park_end;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      park_end[i] = cmpl_req[i] || replay_req[i] || freeing[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n || start[i]) begin
        park_q[i]      <= PARK_NONE;
        park_time_q[i] <= '0;
      end else if (upd_q_valid && (upd_q_id == TrkW'(i))
                   && (upd_q_action inside {TRK_PARK_RES, TRK_PARK_SET, TRK_RESTART,
                                            TRK_WAIT_FILL})) begin
        park_q[i]      <= (upd_q_action == TRK_WAIT_FILL) ? PARK_FILL : PARK_RES;
        park_time_q[i] <= 1;
      end else if (park_end[i]) begin
        park_q[i]      <= PARK_NONE;
        park_time_q[i] <= '0;
      end else if (park_q[i] != PARK_NONE) begin
        park_time_q[i] <= park_time_q[i] + 1'b1;
      end
    end
  end

  // V: visits at stage P since the allocation or victim take
  logic [NumTrackers-1:0][LifeW-1:0] visit_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n || start[i]) visit_q[i] <= '0;
      else if (upd_valid && (upd_id == TrkW'(i))) visit_q[i] <= visit_q[i] + 1'b1;
    end
  end

  // requests live on the line of a new allocation, itself included
  logic [LifeW-1:0] on_line;

  always_comb begin
    on_line = 1;
    for (int i = 0; i < NumTrackers; i++) begin
      if (valid_q[i] && !victim_q[i] && !freeing[i] && (line_q[i] == alloc_line)) begin
        on_line = on_line + 1'b1;
      end
    end
  end

  // longest of each wait since reset, for the log
  logic [LifeW-1:0] most_g_q;
  logic [LifeW-1:0] most_p_q;
  logic [LifeW-1:0] most_r_q;
  logic [LifeW-1:0] most_f_q;
  logic [LifeW-1:0] most_v_q;
  logic [LifeW-1:0] most_live_q;
  logic [LifeW-1:0] most_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      most_g_q    <= '0;
      most_p_q    <= '0;
      most_r_q    <= '0;
      most_f_q    <= '0;
      most_v_q    <= '0;
      most_live_q <= '0;
      most_line_q <= '0;
    end else begin
      if (offer_q > most_g_q) most_g_q <= offer_q;
      for (int i = 0; i < NumTrackers; i++) begin
        if (in_pipe_q[i] && (pipe_q[i] > most_p_q)) most_p_q <= pipe_q[i];
        if ((park_q[i] == PARK_RES) && (park_time_q[i] > most_r_q)) most_r_q <= park_time_q[i];
        if ((park_q[i] == PARK_FILL) && (park_time_q[i] > most_f_q)) most_f_q <= park_time_q[i];
        if (visit_q[i] > most_v_q) most_v_q <= visit_q[i];
      end
      if (LifeW'(live_q) > most_live_q) most_live_q <= LifeW'(live_q);
      if (alloc_fire && (on_line > most_line_q)) most_line_q <= on_line;
    end
  end

  // the bound of the stated waits, and of the longest ones seen so far
  longint unsigned timeout;
  longint unsigned bound_stated;
  longint unsigned bound;

  // a zero timeout still gives one cycle
  assign timeout = (fwd_timeout == '0) ? 64'd1 : 64'(fwd_timeout);
  assign bound_stated = life_bound(
      wait_g, wait_p, timeout, wait_r, wait_f, visits, live, line_live
  );
  assign bound = life_bound(
      64'(most_g_q),
      64'(most_p_q),
      timeout,
      64'(most_r_q),
      64'(most_f_q),
      64'(most_v_q),
      64'(most_live_q),
      64'(most_line_q)
  );

  // ==========================================================================
  // Timeouts per allocation
  // ==========================================================================

  logic [NumTrackers-1:0] timed_out_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n || start[i]) begin
        timed_out_q[i] <= 1'b0;
      end else if (tmo_fire_q[i]) begin
        timed_out_q[i] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_wait_g :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) 64'(offer_q) <= wait_g)
  else $error("wake op offered and not taken for %0d cycles, G %0d", offer_q, wait_g);

  a_live :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) 64'(live_q) <= live)
  else $error("%0d trackers live, L %0d", live_q, live);

  a_line_live :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
    alloc_fire |-> 64'(on_line) <= line_live)
  else $error("%0d requests live on line 0x%010h, N %0d", on_line, {alloc_line, 6'b0}, line_live);

  for (genvar i = 0; i < NumTrackers; i++) begin : g_trk
    a_life_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
      valid_q[i] |-> 64'(life_q[i]) <= bound)
    else $error("tracker %0d live for %0d cycles, bound %0d", i, life_q[i], bound);

    a_wait_p :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
      in_pipe_q[i] |-> 64'(pipe_q[i]) <= wait_p)
    else
      $error(
          "tracker %0d op %0d cycles from A without an update from P, P %0d", i, pipe_q[i], wait_p
      );

    a_wait_r :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
      (park_q[i] == PARK_RES) |-> 64'(park_time_q[i]) <= wait_r)
    else
      $error(
          "tracker %0d parked on a resource or its set for %0d cycles, R %0d",
          i,
          park_time_q[i],
          wait_r
      );

    a_wait_f :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
      (park_q[i] == PARK_FILL) |-> 64'(park_time_q[i]) <= wait_f)
    else $error("tracker %0d waits %0d cycles for its fill, F %0d", i, park_time_q[i], wait_f);

    a_visits :
    assert property (@(posedge clk) disable iff (!rst_n || !enable) 64'(visit_q[i]) <= visits)
    else $error("tracker %0d visited P %0d times, V %0d", i, visit_q[i], visits);

    // the only way back to a wait for answers after a completion is a
    // restart, whose replay misses and waits for the fill
    a_one_timeout :
    assert property (@(posedge clk) disable iff (!rst_n) tmo_fire_q[i] |-> !timed_out_q[i]);
  end

  final begin
    if (enable) begin
      $display(
          "tracker life %m: longest %0d cycles, bound %0d of the waits seen, %0d of the stated",
          longest_q, bound, bound_stated);
      $display(
          "tracker waits %m: G %0d of %0d, P %0d of %0d, R %0d of %0d, F %0d of %0d, V %0d of %0d, L %0d of %0d, N %0d of %0d",
          most_g_q, wait_g, most_p_q, wait_p, most_r_q, wait_r, most_f_q, wait_f, most_v_q, visits,
          most_live_q, live, most_line_q, line_live);
    end
  end

endmodule
