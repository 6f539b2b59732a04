// ============================================================================
// tb_eyd_trk_formal.sv : random run of the tracker proof harness
// ============================================================================

module tb_eyd_trk_formal;
  import eyd_pkg::*;

  localparam int unsigned Cycles = 40000;

  logic            clk;
  logic            rst_n;
  logic            new_valid;
  logic            new_source;
  logic            new_line;
  logic            upd_go;
  logic [     1:0] upd_pick;
  logic [     1:0] upd_choice;
  logic [     1:0] pend_choice;
  logic            owner_choice;
  logic            res_choice;
  logic            fill_go;
  logic [     1:0] fill_pick;
  logic            rsp_go;
  logic            rsp_agent;
  logic            rsp_is_data;
  logic            rsp_stray;
  logic [     1:0] rsp_pick;
  logic [TrkW-1:0] rsp_stray_id;
  logic            rsp_stray_line;
  logic            read_free;
  logic            wb_free;
  logic            wake_ready_in;

  eyd_trk_formal harness (.*);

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
  int unsigned longest_wait;

  always_ff @(negedge clk) begin
    new_valid      <= chance(30);
    new_source     <= chance(50);
    new_line       <= chance(50);
    upd_go         <= chance(60);
    upd_pick       <= 2'($urandom);
    upd_choice     <= 2'($urandom);
    pend_choice    <= 2'($urandom);
    owner_choice   <= chance(50);
    res_choice     <= chance(50);
    fill_go        <= chance(20);
    fill_pick      <= 2'($urandom);
    rsp_go         <= chance(40);
    rsp_agent      <= chance(50);
    rsp_is_data    <= chance(40);
    rsp_stray      <= chance(10);
    rsp_pick       <= 2'($urandom);
    rsp_stray_id   <= TrkW'($urandom);
    rsp_stray_line <= chance(50);
    read_free      <= chance(15);
    wb_free        <= chance(15);
    wake_ready_in  <= chance(60);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replays      <= 0;
      completions  <= 0;
      longest_wait <= 0;
    end else begin
      for (int s = 0; s < harness.Slots; s++) begin
        if ((harness.chain_ready[s] || harness.cmpl_ready[s]) && (harness.wait_q[s] > longest_wait)) begin
          longest_wait <= harness.wait_q[s];
        end
        if (harness.wake_hit[s] && (harness.trk.wake_op.kind == OPK_REPLAY)
            && (harness.state_q[s] == harness.SL_CHAIN)) begin
          replays <= replays + 1;
        end
        if (harness.wake_hit[s] && (harness.trk.wake_op.kind == OPK_COMPLETE)) begin
          completions <= completions + 1;
        end
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n       = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    $display("chain replays %0d, completions %0d, longest wait %0d cycles", replays, completions,
             longest_wait);
    if (replays == 0 || completions == 0) begin
      $display("TEST FAILED trk_formal_sva: no chain replay or completion was reached");
      $finish;
    end
    $display("TEST PASSED trk_formal_sva");
    $finish;
  end

endmodule
