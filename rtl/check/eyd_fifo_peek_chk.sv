// ============================================================================
// eyd_fifo_peek_chk.sv : peek FIFO level, order and slot checks
// ============================================================================

// The checker learns the storage slot of each entry from the slot_valid bit
// that rises after its push, never from the pointers of the queue, and
// applies the set bits to its own copy of the entry. The bind below puts one
// checker on every eyd_fifo_peek instance.
module eyd_fifo_peek_chk #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned LevelW = $clog2(Depth + 1),
    localparam int unsigned SlotW  = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         in_ready,
    input logic [ Width-1:0]            in_data,
    input logic                         out_valid,
    input logic                         out_ready,
    input logic [ Width-1:0]            out_data,
    input logic [LevelW-1:0]            count,
    input logic [ Depth-1:0]            slot_valid,
    input logic [ Depth-1:0][Width-1:0] slot_data,
    input logic [ Depth-1:0][Width-1:0] slot_set
);

  logic                         push;
  logic                         pop;
  logic [LevelW-1:0]            level;
  logic [ Depth-1:0]            valid_q;
  logic                         fresh_q;
  logic [ Depth-1:0]            rose;
  logic [ Depth-1:0]            fell;
  logic [ SlotW-1:0]            rose_slot;
  logic [ Depth-1:0][Width-1:0] entry_data;
  logic [ Depth-1:0][SlotW-1:0] entry_slot;
  logic [ Depth-1:0][SlotW-1:0] slot_of;
  logic [ Depth-1:0]            held_of_model;
  logic [ SlotW-1:0]            pop_slot_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign rose = slot_valid & ~valid_q;
  assign fell = valid_q & ~slot_valid;

  always_comb begin
    rose_slot = '0;
    for (int i = Depth - 1; i >= 0; i--) if (rose[i]) rose_slot = SlotW'(i);
  end

  // slot of each expected entry, the newest taken from the rising bit
  always_comb begin
    held_of_model = '0;
    for (int i = 0; i < Depth; i++) begin
      slot_of[i] = entry_slot[i];
      if (fresh_q && (LevelW'(i) == level - 1'b1)) slot_of[i] = rose_slot;
      if (LevelW'(i) < level) held_of_model[slot_of[i]] = 1'b1;
    end
  end

  // expected entries, the oldest first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level   <= '0;
      valid_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      level   <= level + LevelW'(push && (level != LevelW'(Depth) || pop))
                       - LevelW'(pop && (level != '0));
      valid_q <= slot_valid;
      fresh_q <= push;
    end
  end

  always_ff @(posedge clk) begin
    pop_slot_q <= slot_of[0];
    for (int i = 0; i < Depth; i++) begin
      if (pop) begin
        if (i < Depth - 1) begin
          entry_data[i] <= entry_data[i+1] | slot_set[slot_of[i+1]];
          entry_slot[i] <= slot_of[i+1];
        end
      end else begin
        entry_data[i] <= entry_data[i] | slot_set[slot_of[i]];
        entry_slot[i] <= slot_of[i];
      end
    end
    if (push) entry_data[level-LevelW'(pop)] <= in_data;
  end

  // level
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == level);
  a_room_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (level != LevelW'(Depth)));
  a_held_offered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level != '0));

  // A push shows as exactly one new slot, a pop as exactly its own slot
  // leaving, and the held slots are those of the expected entries.
  a_push_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q ? $onehot(rose) : (rose == '0));
  a_pop_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pop |=> fell == (Depth'(1) << pop_slot_q));
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !pop |=> (fell == '0));
  a_held_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slot_valid == held_of_model);

  // order and contents
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && (level != '0) |->
                   out_data == entry_data[0]);

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    a_entry_data :
    assert property (@(posedge clk) disable iff (!rst_n) (LevelW'(i) < level) |->
                     slot_data[slot_of[i]] == entry_data[i]);
  end

endmodule

bind eyd_fifo_peek eyd_fifo_peek_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_peek_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_ready  (in_ready),
    .in_data   (in_data),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (count),
    .slot_valid(slot_valid),
    .slot_data (slot_data),
    .slot_set  (slot_set)
);
