// ============================================================================
// eyd_fifo_chk.sv : FIFO handshake, level and order checks
// ============================================================================

// The expected contents are kept in a shift register of their own, so the
// order check does not share the pointers of the queue it watches.
module eyd_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [Width-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [Width-1:0] out_data,

    // expected entries, the oldest first
    output logic [Depth-1:0]            model_valid,
    output logic [Depth-1:0][Width-1:0] model_data
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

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
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ));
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
  a_held_offered :
  assert property (@(posedge clk) disable iff (!rst_n) level != '0 |-> out_valid);

  // order
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (level != '0) |->
                   out_data == model_data[0]);

endmodule
