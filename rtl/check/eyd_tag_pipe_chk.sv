// ============================================================================
// eyd_tag_pipe_chk.sv : set bypass and tag array assertions
// ============================================================================

module eyd_tag_pipe_chk
  import eyd_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     pipe_adv,
    input logic                                     sweep_busy,
    // array writes as they land
    input logic                                     tag_we,
    input logic                                     rrip_we,
    input logic       [$clog2(Sets)-1:0]            wr_addr,
    input dir_entry_t [     NumWays-1:0]            wr_entries,
    input logic       [ NumWays*RripW:0]            wr_rrip_row,
    // stage T1 read, and its bypass flags in T2
    input logic                                     t1_valid,
    input logic       [        SetW-1:0]            t1_set,
    input logic                                     t2_tag_ovr,
    input logic                                     t2_rrip_ovr,
    // stage P copy
    input logic                                     p_valid,
    input op_t                                      p_op,
    input logic       [        SetW-1:0]            p_set,
    input dir_entry_t [     NumWays-1:0]            p_entries,
    input logic       [     NumWays-1:0][RripW-1:0] p_rrip,
    input logic                                     p_loss,
    input logic                                     p_tag_double,
    // stage W, written when it leaves
    input logic                                     w_valid,
    input logic                                     w_tag_write,
    input logic                                     w_rrip_write,
    input logic       [        SetW-1:0]            w_set,
    input dir_entry_t [     NumWays-1:0]            w_entries,
    input logic       [     NumWays-1:0][RripW-1:0] w_rrip,
    input logic                                     w_loss,
    input logic                                     w_lb_poison,
    input logic       [        WayW-1:0]            w_way
);

  localparam int unsigned SetIdxW = $clog2(Sets);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Shadow of the arrays
  // ==========================================================================

  dir_entry_t [    NumWays-1:0] shadow_tag [Sets];
  logic       [NumWays*RripW:0] shadow_rrip[Sets];

  always_ff @(posedge clk) begin
    if (tag_we) shadow_tag[wr_addr] <= wr_entries;
    if (rrip_we) shadow_rrip[wr_addr] <= wr_rrip_row;
  end

  // ==========================================================================
  // Newest copy at P
  // ==========================================================================

  // P must hold the array contents plus the one write still waiting in W,
  // however long the op was stalled on its way.
  dir_entry_t [    NumWays-1:0] expect_tag;
  logic       [NumWays*RripW:0] expect_rrip;

  always_comb begin
    expect_tag  = shadow_tag[p_set[SetIdxW-1:0]];
    expect_rrip = shadow_rrip[p_set[SetIdxW-1:0]];
    if (w_valid && w_tag_write && (w_set == p_set)) expect_tag = w_entries;
    // the op in P adds the poison that W finds in this cycle itself
    if (w_lb_poison && (w_set == p_set)) expect_tag[w_way].poison = p_entries[w_way].poison;
    if (w_valid && w_rrip_write && (w_set == p_set)) expect_rrip = {w_loss, w_rrip};
  end

  a_p_newest_tag :
  assert property (p_valid && !p_tag_double |-> p_entries == expect_tag);
  a_p_newest_rrip :
  assert property (p_valid |-> {p_loss, p_rrip} == expect_rrip);
  a_p_set :
  assert property (p_valid |-> p_set == SetW'(p_op.line[SetIdxW-1:0]));

  // ==========================================================================
  // Read during write
  // ==========================================================================

  // The array is read at t1_set as the pipe advances. A read of the set
  // written in that cycle has undefined macro data, so T2 must take the
  // bypassed row instead.
  logic tag_collide;
  logic rrip_collide;

  assign tag_collide  = pipe_adv && t1_valid && tag_we && (wr_addr == t1_set[SetIdxW-1:0]);
  assign rrip_collide = pipe_adv && t1_valid && rrip_we && (wr_addr == t1_set[SetIdxW-1:0]);

  a_tag_collide_bypassed :
  assert property (tag_collide |=> t2_tag_ovr);
  a_rrip_collide_bypassed :
  assert property (rrip_collide |=> t2_rrip_ovr);

  c_tag_collide :
  cover property (tag_collide);

  // ==========================================================================
  // Sweep and stalls
  // ==========================================================================

  a_sweep_once :
  assert property (!sweep_busy |=> !sweep_busy);
  a_sweep_empty :
  assert property (sweep_busy |-> !p_valid && !w_valid);
  a_stall_p :
  assert property (!pipe_adv |=> $stable(
      p_valid
  ) && $stable(
      p_op
  ) && $stable(
      p_entries
  ) && $stable(
      p_rrip
  ));
  a_stall_w :
  assert property (!pipe_adv |=> $stable(w_valid) && $stable(w_entries) && $stable(w_set));
  a_write_on_adv :
  assert property ((tag_we || rrip_we) && !sweep_busy |-> pipe_adv && w_valid);

  c_bypass_w :
  cover property (p_valid && w_valid && w_tag_write && (w_set == p_set));
  c_stalled_p :
  cover property (p_valid && !pipe_adv ##1 !pipe_adv ##1 !pipe_adv);

endmodule

bind eyd_slice eyd_tag_pipe_chk #(
    .Sets(Sets)
) u_tag_pipe_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pipe_adv    (pipe_adv),
    .sweep_busy  (sweep_busy),
    .tag_we      (u_tag_pipe.tag_we),
    .rrip_we     (u_tag_pipe.rrip_we),
    .wr_addr     (sweep_busy ? u_tag_pipe.sweep_set : w_set[$clog2(Sets)-1:0]),
    .wr_entries  (u_tag_pipe.enc_entries),
    .wr_rrip_row (u_tag_pipe.rrip_wdata),
    .t1_valid    (u_tag_pipe.t1_valid),
    .t1_set      (u_tag_pipe.t1_set),
    .t2_tag_ovr  (u_tag_pipe.t2_tag_ovr),
    .t2_rrip_ovr (u_tag_pipe.t2_rrip_ovr),
    .p_valid     (p_valid),
    .p_op        (p_op),
    .p_set       (p_set),
    .p_entries   (p_entries),
    .p_rrip      (p_rrip),
    .p_loss      (p_loss),
    .p_tag_double(p_tag_double),
    .w_valid     (w_valid),
    .w_tag_write (w_tag_write),
    .w_rrip_write(w_rrip_write),
    .w_set       (w_set),
    .w_entries   (w_entries),
    .w_rrip      (w_rrip),
    .w_loss      (w_loss),
    .w_lb_poison (w_lb_poison),
    .w_way       (w_ctl.way)
);
