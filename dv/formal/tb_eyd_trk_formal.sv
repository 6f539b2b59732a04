// ============================================================================
// tb_eyd_trk_formal.sv : random run of the tracker proof harness
// ============================================================================

module tb_eyd_trk_formal
  import eyd_pkg::*;
;

  localparam int unsigned Cycles = 40000;

  logic            clk;
  logic            rst_n;
  logic            new_valid;
  logic            new_source;
  logic            new_line;
  logic            upd_go;
  logic [     2:0] upd_pick;
  logic [     1:0] upd_choice;
  logic [     1:0] pend_choice;
  logic            owner_choice;
  logic            res_choice;
  logic            vic_go;
  logic [     1:0] vic_pend_choice;
  logic            vic_owner_choice;
  logic            fill_go;
  logic [     2:0] fill_pick;
  logic            fill_restart;
  logic            rsp_go;
  logic            rsp_agent;
  logic            rsp_is_data;
  logic            rsp_stray;
  logic [     2:0] rsp_pick;
  logic [TrkW-1:0] rsp_stray_id;
  logic            rsp_stray_line;
  logic            sent_go;
  logic [     2:0] sent_pick;
  logic            read_free;
  logic            wb_free;
  logic [     1:0] fence_in;
  logic [     1:0] fence_off;
  logic            wake_ready_in;

  eyd_trk_formal harness (.*);

  // the settings of the life proof, with the turn invariants
  eyd_trk_formal #(
      .Slots   (2),
      .ReadyGap(0),
      .PipeMax (2),
      .FillMax (1),
      .ResMax  (1),
      .Visits  (2),
      .Timeout (1),
      .SendMax (1),
      .Stray   (1'b0),
      .Stalls  (1'b0),
      .Check   (6'h3f)
  ) life_harness (
      .*
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  function automatic logic chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned seed;
  int unsigned replays;
  int unsigned completions;
  int unsigned timeouts;
  int unsigned head_parks;
  int unsigned victims;
  int unsigned longest_wait;
  int unsigned longest_life;
  int unsigned met_all;
  int unsigned restarts;
  int unsigned fill_restarts;
  int unsigned life_replays;
  int unsigned life_timeouts;
  int unsigned life_fill_restarts;
  int unsigned life_longest;
  int unsigned life_turn;

  always_ff @(negedge clk) begin
    new_valid        <= chance(30);
    new_source       <= chance(50);
    new_line         <= chance(50);
    upd_go           <= chance(60);
    upd_pick         <= 3'($urandom);
    upd_choice       <= 2'($urandom);
    pend_choice      <= 2'($urandom);
    owner_choice     <= chance(50);
    res_choice       <= chance(50);
    vic_go           <= chance(30);
    vic_pend_choice  <= 2'($urandom);
    vic_owner_choice <= chance(50);
    fill_go          <= chance(20);
    fill_pick        <= 3'($urandom);
    fill_restart     <= chance(20);
    rsp_go           <= chance(40);
    rsp_agent        <= chance(50);
    rsp_is_data      <= chance(40);
    rsp_stray        <= chance(10);
    rsp_pick         <= 3'($urandom);
    rsp_stray_id     <= TrkW'($urandom);
    rsp_stray_line   <= chance(50);
    sent_go          <= chance(50);
    sent_pick        <= 3'($urandom);
    read_free        <= chance(15);
    wb_free          <= chance(15);
    fence_in         <= {chance(1), chance(1)};
    fence_off        <= {chance(10), chance(10)};
    wake_ready_in    <= chance(60);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replays            <= 0;
      completions        <= 0;
      timeouts           <= 0;
      head_parks         <= 0;
      victims            <= 0;
      longest_wait       <= 0;
      longest_life       <= 0;
      met_all            <= 0;
      restarts           <= 0;
      fill_restarts      <= 0;
      life_replays       <= 0;
      life_timeouts      <= 0;
      life_fill_restarts <= 0;
      life_longest       <= 0;
      life_turn          <= 0;
    end else begin
      // life proof settings
      if (life_harness.trk.upd_valid && (life_harness.trk.upd_action == TRK_RESTART)
          && !life_harness.p_due)
        life_fill_restarts <= life_fill_restarts + 1;
      for (int s = 0; s < life_harness.Slots; s++) begin
        if (life_harness.chain_wake[s]) life_replays <= life_replays + 1;
        if (life_harness.tmo_wake[s]) life_timeouts <= life_timeouts + 1;
        if (life_harness.used_q[s] && (32'(life_harness.life_q[s]) > life_longest))
          life_longest <= 32'(life_harness.life_q[s]);
        if (life_harness.used_q[s] && (32'(life_harness.turn_q[s]) > life_turn))
          life_turn <= 32'(life_harness.turn_q[s]);
      end

      // default settings
      if (harness.trk.upd_valid && (harness.trk.upd_action == TRK_RESTART)) begin
        if (harness.p_due) restarts <= restarts + 1;
        else fill_restarts <= fill_restarts + 1;
      end
      if (harness.met_all != '0) met_all <= met_all + 1;
      if (harness.trk.upd_valid && (harness.trk.upd_action == TRK_PARK_HEAD))
        head_parks <= head_parks + 1;
      for (int s = 0; s < harness.Slots; s++) begin
        if ((harness.chain_ready[s] || harness.cmpl_ready[s]) && (32'(harness.wait_q[s]) > longest_wait)) begin
          longest_wait <= 32'(harness.wait_q[s]);
        end
        if (harness.used_q[s] && (32'(harness.life_q[s]) > longest_life))
          longest_life <= 32'(harness.life_q[s]);
        if (harness.chain_wake[s]) replays <= replays + 1;
        if (harness.cmpl_wake[s]) completions <= completions + 1;
        if (harness.tmo_wake[s]) timeouts <= timeouts + 1;
        if (harness.retiring[s] && harness.victim_q[s]) victims <= victims + 1;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_eyd_trk_formal.fst");
      $dumpvars;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("chain replays %0d, completions %0d, timeouts %0d, head parks %0d, victims %0d",
             replays, completions, timeouts, head_parks, victims);
    $display("restarts %0d after a completion, %0d after a fill", restarts, fill_restarts);
    $display(
        "longest wake wait %0d cycles (bound %0d), longest tracker life %0d cycles (bound %0d)",
        longest_wait, harness.Bound, longest_life, harness.LifeBound);
    $display("cycles with a request past a victim, a timeout and a replay on its line %0d",
             met_all);
    $display(
        "life at two slots: longest tracker life %0d cycles (bound %0d), longest turn %0d cycles (bound %0d)",
        life_longest, life_harness.LifeBound, life_turn, life_harness.TurnMax);
    $display("life at two slots: chain replays %0d, timeouts %0d, fill restarts %0d", life_replays,
             life_timeouts, life_fill_restarts);
    if (replays == 0 || completions == 0 || timeouts == 0 || head_parks == 0 || victims == 0
        || met_all == 0 || restarts == 0 || fill_restarts == 0 || life_replays == 0
        || life_timeouts == 0 || life_fill_restarts == 0) begin
      $display(
          "TEST FAILED trk_formal_sva: a chain replay, completion, timeout, head park, victim or restart was never reached");
      $finish;
    end
    $display("TEST PASSED trk_formal_sva");
    $finish;
  end

endmodule
