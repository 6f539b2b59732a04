// ============================================================================
// eyd_fill_out.sv : fill array write and fill response issue
// ============================================================================

module eyd_fill_out
  import eyd_pkg::*;
#(
    parameter  int unsigned Slots    = 4,
    localparam int unsigned CountW   = $clog2(Slots + 1),
    localparam int unsigned DmaPortW = $clog2(NumDmaPorts)
) (
    input logic clk,
    input logic rst_n,

    // completed fill, space reserved through free_slots
    input  logic                load_valid,
    input  logic [    TrkW-1:0] load_trk,
    input  logic [    SetW-1:0] load_set,
    input  logic [    WayW-1:0] load_way,
    input  logic                load_to_dma,
    input  rsp_t                load_rsp,
    input  logic [DmaPortW-1:0] load_dma_port,
    input  logic [DmaSlotW-1:0] load_dma_slot,
    output logic [  CountW-1:0] free_slots,

    // array write, response channels, tracker completion
           eyd_data_if.fill            data,
           eyd_chan_if.tx              rsp_out,
           eyd_chan_if.tx              dma_out,
    output logic                       done_valid,
    output logic            [TrkW-1:0] done_trk
);

  localparam int unsigned PtrW = $clog2(Slots);

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Slots complete in load order. The array write runs ahead on its own
  // pointer, so a refused response never holds up the next array write.
  // A response is offered only once its line is in the array, and the slot
  // and its tracker are freed when the response is taken. The tracker is
  // then gone before the requester can answer its data with a Put, and a
  // same-line request behind it reads the new line. A DMA fill is always
  // a read, because every DMA write that reads memory merges in the
  // pipeline, and a fill that leaves here is never poisoned.
  typedef struct packed {
    logic [TrkW-1:0]     trk;
    logic [SetW-1:0]     set;
    logic [WayW-1:0]     way;
    logic                to_dma;
    rsp_t                rsp;
    logic [DmaPortW-1:0] dma_port;
    logic [DmaSlotW-1:0] dma_slot;
  } slot_t;

  slot_t             slot      [Slots];
  slot_t             load_slot;
  // the array write and the response each use only their own fields
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t             wr_slot;
  slot_t             rsp_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [Slots-1:0] occupied;
  logic  [Slots-1:0] wr_done;
  logic  [ PtrW-1:0] load_ptr;
  logic  [ PtrW-1:0] wr_ptr;
  logic  [ PtrW-1:0] rsp_ptr;

  logic              wr_busy;
  logic              rsp_busy;
  logic              wr_take;
  logic              rsp_take;

  assign wr_busy  = occupied[wr_ptr] && !wr_done[wr_ptr];
  assign rsp_busy = occupied[rsp_ptr] && wr_done[rsp_ptr];

  assign wr_take  = wr_busy && data.fill_ready;
  assign rsp_take = rsp_busy && (rsp_slot.to_dma ? dma_out.ready : rsp_out.ready);

  always_comb begin
    free_slots = '0;
    for (int s = 0; s < Slots; s++) free_slots += CountW'(!occupied[s]);
  end

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Slots - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      wr_done  <= '0;
      load_ptr <= '0;
      wr_ptr   <= '0;
      rsp_ptr  <= '0;
    end else begin
      if (load_valid) begin
        occupied[load_ptr] <= 1'b1;
        wr_done[load_ptr]  <= 1'b0;
        load_ptr           <= next_ptr(load_ptr);
      end

      if (wr_take) begin
        wr_done[wr_ptr] <= 1'b1;
        wr_ptr          <= next_ptr(wr_ptr);
      end

      if (rsp_take) begin
        occupied[rsp_ptr] <= 1'b0;
        rsp_ptr           <= next_ptr(rsp_ptr);
      end
    end
  end

  // Slots are written and read whole, so elaboration builds one write port
  // and two read ports rather than one of each per field.
  always_comb begin
    load_slot.trk      = load_trk;
    load_slot.set      = load_set;
    load_slot.way      = load_way;
    load_slot.to_dma   = load_to_dma;
    load_slot.rsp      = load_rsp;
    load_slot.dma_port = load_dma_port;
    load_slot.dma_slot = load_dma_slot;
  end

  always_ff @(posedge clk) begin
    if (load_valid) slot[load_ptr] <= load_slot;
  end

  assign wr_slot = slot[wr_ptr];
  assign rsp_slot = slot[rsp_ptr];

  // ==========================================================================
  // Array write
  // ==========================================================================

  assign data.fill_valid = wr_busy;
  assign data.fill_set = wr_slot.set;
  assign data.fill_way = wr_slot.way;
  assign data.fill_data = wr_slot.rsp.data;

  // ==========================================================================
  // Responses
  // ==========================================================================

  assign rsp_out.valid = rsp_busy && !rsp_slot.to_dma;
  assign rsp_out.msg = rsp_slot.rsp;

  assign dma_out.valid = rsp_busy && rsp_slot.to_dma;

  always_comb begin
    dma_out.msg        = '0;
    dma_out.msg.port   = rsp_slot.dma_port;
    dma_out.msg.slot   = rsp_slot.dma_slot;
    dma_out.msg.data   = rsp_slot.rsp.data;
    dma_out.msg.parity = rsp_slot.rsp.parity;
  end

  // ==========================================================================
  // Completion
  // ==========================================================================

  assign done_valid = rsp_take;
  assign done_trk   = rsp_slot.trk;

endmodule
