// ============================================================================
// eyd_fifo_chk.sv : FIFO handshake, level and order checks
// ============================================================================

// The expected contents are kept in a shift register of their own, so the
// order check does not share the pointers of the queue it watches. The bind
// below puts one checker on every eyd_fifo instance. A queue whose producer
// must hold a refused entry (a port or channel rule, not a FIFO one) gets a
// direct instance with InHold set.
module eyd_fifo_chk #(
    parameter  int unsigned Width    = 8,
    parameter  int unsigned Depth    = 2,
    parameter  bit          InHold   = 1'b0,
    parameter  bit          HasCount = 1'b1,
    localparam int unsigned LevelW   = $clog2(Depth + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [ Width-1:0] in_data,
    input logic              out_valid,
    input logic              out_ready,
    input logic [ Width-1:0] out_data,
    input logic [LevelW-1:0] count,

    // expected entries, the oldest first
    output logic [Depth-1:0]            model_valid,
    output logic [Depth-1:0][Width-1:0] model_data
);

  logic              push;
  logic              pop;
  logic [LevelW-1:0] level;
  logic [LevelW-1:0] slot;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign slot = level - LevelW'(pop);

  always_comb begin
    for (int i = 0; i < Depth; i++) model_valid[i] = (LevelW'(i) < level);
  end

  // expected contents
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      if (push && (level == LevelW'(Depth)) && !pop) level <= level;
      else if (pop && (level == '0)) level <= level;
      else level <= level + LevelW'(push) - LevelW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int i = 0; i < Depth - 1; i++) model_data[i] <= model_data[i+1];
    end
    if (push && (slot < LevelW'(Depth))) model_data[slot] <= in_data;
  end

  // handshakes
  if (InHold) begin : g_in_hold
    a_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid && !in_ready |=> in_valid && $stable(
        in_data
    ));
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // level
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> level != LevelW'(Depth));
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> level != '0);
  a_room_ready :
  assert property (@(posedge clk) disable iff (!rst_n) level != LevelW'(Depth) |-> in_ready);
  a_full_refused :
  assert property (@(posedge clk) disable iff (!rst_n) level == LevelW'(Depth) |-> !in_ready);
  a_held_offered :
  assert property (@(posedge clk) disable iff (!rst_n) level != '0 |-> out_valid);

  if (HasCount) begin : g_count
    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) count == level);
  end

  // order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (level != '0) |->
                   out_data == model_data[0]);

endmodule

bind eyd_fifo eyd_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .count      (count),
    .model_valid(),
    .model_data ()
);
