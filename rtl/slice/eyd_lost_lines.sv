// ============================================================================
// eyd_lost_lines.sv : table of lines whose writeback failed
// ============================================================================

module eyd_lost_lines
  import eyd_pkg::*;
#(
    parameter  int unsigned NumRecords = 16,
    parameter  int unsigned IdW        = WbIdW,
    localparam int unsigned CountW     = $clog2(NumRecords + 1)
) (
    input logic clk,
    input logic rst_n,

    // insert
    input  logic                 ins_valid,
    output logic                 ins_ready,
    input  logic [LineAddrW-1:0] ins_line,
    input  logic [      IdW-1:0] ins_id,

    // insert finished, record visible to lookups
    output logic           done_valid,
    input  logic           done_ready,
    output logic [IdW-1:0] done_id,

    // lookup
    input  logic [LineAddrW-1:0] check_line,
    output logic                 check_hit,

    // software clear
    input  logic              clear,
    output logic [CountW-1:0] count
);

  localparam int unsigned RecW = $clog2(NumRecords);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PLACE,
    ST_SCAN,
    ST_MERGE,
    ST_DONE
  } state_e;

  // ==========================================================================
  // Records
  // ==========================================================================

  // A record covers an aligned power-of-two block of lines. Its mask keeps
  // the line bits above the block, and the base is zero below them.
  logic [NumRecords-1:0]                valid;
  logic [NumRecords-1:0][LineAddrW-1:0] base;
  logic [NumRecords-1:0][LineAddrW-1:0] mask;

  function automatic logic covers(logic [LineAddrW-1:0] rec_base, logic [LineAddrW-1:0] rec_mask,
                                  logic [LineAddrW-1:0] line);
    return ((rec_base ^ line) & rec_mask) == '0;
  endfunction

  always_comb begin
    check_hit = 1'b0;
    for (int r = 0; r < NumRecords; r++) begin
      if (valid[r] && covers(base[r], mask[r], check_line)) check_hit = 1'b1;
    end
  end

  always_comb begin
    count = '0;
    for (int r = 0; r < NumRecords; r++) count += CountW'(valid[r]);
  end

  // ==========================================================================
  // Insert
  // ==========================================================================

  state_e                 state;
  logic   [LineAddrW-1:0] line_q;
  logic   [      IdW-1:0] id_q;

  logic   [     RecW-1:0] record_q;

  logic                   covered;
  logic   [     RecW-1:0] cover_idx;
  logic                   has_free;
  logic   [     RecW-1:0] free_idx;

  always_comb begin
    covered   = 1'b0;
    cover_idx = '0;
    has_free  = 1'b0;
    free_idx  = '0;
    for (int r = NumRecords - 1; r >= 0; r--) begin
      if (valid[r] && covers(base[r], mask[r], line_q)) begin
        covered   = 1'b1;
        cover_idx = RecW'(r);
      end
      if (!valid[r]) begin
        has_free = 1'b1;
        free_idx = RecW'(r);
      end
    end
  end

  // The scan of a full table is a two-stage walk, one record per cycle: the
  // distance of a record is registered, then compared with the best so far.
  // Only a failed retry gets here, so its 18 cycles cost nothing.
  logic [       RecW:0] scan_idx;
  logic                 dist_valid;
  logic [     RecW-1:0] dist_idx;
  logic [LineAddrW-1:0] distance;
  logic [     RecW-1:0] best_idx;
  logic [LineAddrW-1:0] best_dist;
  logic                 best_valid;
  logic [LineAddrW-1:0] scan_base;

  assign scan_base = base[scan_idx[RecW-1:0]];

  // smallest aligned block holding both the best record and the new line
  logic [LineAddrW-1:0] merge_diff;
  logic [LineAddrW-1:0] merge_below;
  logic [LineAddrW-1:0] merge_mask;

  assign merge_diff = base[best_idx] ^ line_q;

  always_comb begin
    merge_below[LineAddrW-1] = merge_diff[LineAddrW-1];
    for (int b = LineAddrW - 2; b >= 0; b--) merge_below[b] = merge_below[b+1] | merge_diff[b];
  end

  assign merge_mask = mask[best_idx] & ~merge_below;

  assign ins_ready  = (state == ST_IDLE);
  assign done_valid = (state == ST_DONE);
  assign done_id    = id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      valid      <= '0;
      line_q     <= '0;
      id_q       <= '0;
      record_q   <= '0;
      scan_idx   <= '0;
      dist_valid <= 1'b0;
      dist_idx   <= '0;
      distance   <= '0;
      best_idx   <= '0;
      best_dist  <= '0;
      best_valid <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (ins_valid) begin
            line_q <= ins_line;
            id_q   <= ins_id;
            state  <= ST_PLACE;
          end
        end

        ST_PLACE: begin
          if (covered) begin
            record_q <= cover_idx;
            state    <= ST_DONE;
          end else if (has_free) begin
            valid[free_idx] <= 1'b1;
            base[free_idx]  <= line_q;
            mask[free_idx]  <= '1;
            record_q        <= free_idx;
            state           <= ST_DONE;
          end else begin
            scan_idx   <= '0;
            dist_valid <= 1'b0;
            best_valid <= 1'b0;
            state      <= ST_SCAN;
          end
        end

        ST_SCAN: begin
          dist_valid <= (scan_idx != (RecW + 1)'(NumRecords));
          dist_idx   <= scan_idx[RecW-1:0];
          distance   <= (scan_base > line_q) ? scan_base - line_q : line_q - scan_base;
          if (scan_idx != (RecW + 1)'(NumRecords)) scan_idx <= scan_idx + 1'b1;

          if (dist_valid && (!best_valid || distance < best_dist)) begin
            best_valid <= 1'b1;
            best_idx   <= dist_idx;
            best_dist  <= distance;
          end
          if (dist_valid && dist_idx == RecW'(NumRecords - 1)) state <= ST_MERGE;
        end

        ST_MERGE: begin
          base[best_idx] <= base[best_idx] & merge_mask;
          mask[best_idx] <= merge_mask;
          record_q       <= best_idx;
          state          <= ST_DONE;
        end

        ST_DONE: begin
          if (done_ready) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase

      // A clear keeps the line of an insert in flight, because its
      // writeback entry is not yet freed and no lookup has seen it lost.
      // Records placed or widened in the clear's cycle are placed again in
      // the emptied table, and a finished record stays as it is.
      if (clear) begin
        valid <= '0;
        if (state == ST_DONE) valid[record_q] <= 1'b1;
        else if (state != ST_IDLE) state <= ST_PLACE;
      end
    end
  end

endmodule
