// ============================================================================
// eyd_line_buf.sv : tracker line buffer with byte lanes
// ============================================================================

module eyd_line_buf
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // line write, byte enables per lane
    input logic                 wr_valid,
    input logic [     TrkW-1:0] wr_id,
    input logic [    LineW-1:0] wr_data,
    input logic [ LineParW-1:0] wr_parity,
    input logic [LineBytes-1:0] wr_bytes,

    // byte mask write
    input logic                 mask_wr_valid,
    input logic [     TrkW-1:0] mask_wr_id,
    input logic [LineBytes-1:0] mask_wr_data,
    input logic                 mask_clr_valid,
    input logic [     TrkW-1:0] mask_clr_id,

    // mask lookup for response merging
    input  logic [     TrkW-1:0] mask_id,
    output logic [LineBytes-1:0] mask,

    // read port, data one cycle after the request
    input  logic                 rd_valid,
    input  logic [     TrkW-1:0] rd_id,
    output logic [    LineW-1:0] rd_data,
    output logic [ LineParW-1:0] rd_parity,
    output logic [LineBytes-1:0] rd_mask
);

  localparam int unsigned LaneW = 9;
  localparam int unsigned LanesW = LineBytes * LaneW;

  logic [  LineBytes-1:0][    LaneW-1:0] lane_wdata;
  logic [  LineBytes-1:0][    LaneW-1:0] lane_rdata;
  logic [     LanesW-1:0]                ram_rdata;
  logic [     LanesW-1:0]                hold_q;
  logic                                  fresh_q;
  logic [NumTrackers-1:0][LineBytes-1:0] mask_mem;
  logic [  LineBytes-1:0]                mask_snap_q;
  logic [  LineBytes-1:0]                mask_hold_q;
  logic [NumTrackers-1:0]                whole_q;
  logic                                  whole_snap_q;
  logic                                  whole_hold_q;
  logic                                  rd_whole;
  logic [   LineParW-1:0]                group_bad;
  logic [  LineBytes-1:0]                base_mask;

  // ==========================================================================
  // Byte lanes
  // ==========================================================================

  // Each byte is stored with its own parity bit. The top byte of a 32-bit
  // group also absorbs any error in the incoming group parity, so a bad
  // group still reads back bad after a partial write of the other bytes.
  always_comb begin
    for (int b = 0; b < LineBytes; b++) begin
      lane_wdata[b][7:0] = wr_data[8*b+:8];
      if (b % ParGroupBytes == ParGroupBytes - 1) begin
        lane_wdata[b][8] = wr_parity[b/ParGroupBytes]
            ^ (^wr_data[ParGroupW*(b/ParGroupBytes)+:ParGroupW-8]);
      end else begin
        lane_wdata[b][8] = ^wr_data[8*b+:8];
      end
    end
  end

  eyd_ram_1r1w_mask #(
      .Width(LanesW),
      .Depth(NumTrackers),
      .MaskW(LineBytes)
  ) u_ram (
      .clk  (clk),
      .re   (rd_valid),
      .raddr(rd_id),
      .rdata(ram_rdata),
      .we   (wr_valid),
      .waddr(wr_id),
      .wmask(wr_bytes),
      .wdata(lane_wdata)
  );

  // W can stall with the data of one read, and the macro output is only
  // valid in the cycle after the read, so the lanes are held from then on.
  always_ff @(posedge clk) begin
    if (!rst_n) fresh_q <= 1'b0;
    else fresh_q <= rd_valid;
  end

  always_ff @(posedge clk) begin
    if (fresh_q) hold_q <= ram_rdata;
  end

  assign lane_rdata = fresh_q ? ram_rdata : hold_q;

  always_comb begin
    rd_parity = '0;
    for (int b = 0; b < LineBytes; b++) begin
      rd_data[8*b+:8] = lane_rdata[b][7:0];
      rd_parity[b/4] ^= lane_rdata[b][8];
    end
  end

  // ==========================================================================
  // Byte masks
  // ==========================================================================

  // Held in flops, because response merging reads them in the write cycle.
  // Each entry decodes both write ids itself, and a clear wins.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (mask_wr_valid && (mask_wr_id == TrkW'(i))) mask_mem[i] <= mask_wr_data;
      if (mask_clr_valid && (mask_clr_id == TrkW'(i))) mask_mem[i] <= '0;
    end
  end

  // The read valid is decided late in stage P, so the mask of rd_id is taken
  // in every cycle and the read valid only selects it, as for the lanes.
  always_ff @(posedge clk) begin
    mask_snap_q <= mask_mem[rd_id];
    if (fresh_q) mask_hold_q <= mask_snap_q;
  end

  assign base_mask = fresh_q ? mask_snap_q : mask_hold_q;

  assign mask = mask_mem[mask_id];

  // ==========================================================================
  // Rows written whole
  // ==========================================================================

  // A row is whole once the allocation mask and the later writes together
  // cover every byte, as after owner Data. The allocation sets it from its
  // own mask only, because its write also fills the bytes outside the mask.
  logic [LineBytes-1:0] wr_mask;
  logic                 wr_whole;

  assign wr_mask  = mask_mem[wr_id];
  assign wr_whole = &(wr_bytes | wr_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      whole_q <= '0;
    end else begin
      for (int i = 0; i < NumTrackers; i++) begin
        if (wr_valid && (wr_id == TrkW'(i)) && wr_whole) whole_q[i] <= 1'b1;
        if (mask_wr_valid && (mask_wr_id == TrkW'(i))) whole_q[i] <= &mask_wr_data;
        if (mask_clr_valid && (mask_clr_id == TrkW'(i))) whole_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    whole_snap_q <= whole_q[rd_id];
    if (fresh_q) whole_hold_q <= whole_snap_q;
  end

  assign rd_whole = fresh_q ? whole_snap_q : whole_hold_q;

  // Every lane of a good group has even parity, whichever write filled it.
  // In a whole row a failing group is added to the read mask, so the parity
  // check of stage W and D2 sees it and the merges take the failing bytes.
  always_comb begin
    for (int g = 0; g < LineParW; g++) begin
      group_bad[g] = rd_whole && (^lane_rdata[4*g+:4]);
    end
    rd_mask = base_mask;
    for (int b = 0; b < LineBytes; b++) begin
      if (group_bad[b/4]) rd_mask[b] = 1'b1;
    end
  end

endmodule
