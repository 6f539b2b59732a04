// ============================================================================
// eyd_trk_pick.sv : lowest set bit, pick tree of log depth
// ============================================================================

module eyd_trk_pick #(
    parameter  int unsigned Width = 64,
    localparam int unsigned IdW   = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [Width-1:0] req,
    output logic             found,
    output logic [  IdW-1:0] id
);

  localparam int unsigned Leaves = 1 << IdW;

  logic [Leaves-1:0]          level_valid[IdW+1];
  logic [Leaves-1:0][IdW-1:0] level_id   [IdW+1];

  // each level keeps the lower half of a pair when it has a request
  always_comb begin
    for (int l = 0; l <= IdW; l++) begin
      level_valid[l] = '0;
      level_id[l]    = '0;
    end
    for (int i = 0; i < Width; i++) begin
      level_valid[0][i] = req[i];
      level_id[0][i]    = IdW'(i);
    end
    for (int l = 1; l <= IdW; l++) begin
      for (int i = 0; i < (Leaves >> l); i++) begin
        level_valid[l][i] = level_valid[l-1][2*i] || level_valid[l-1][2*i+1];
        level_id[l][i]    = level_valid[l-1][2*i] ? level_id[l-1][2*i] : level_id[l-1][2*i+1];
      end
    end
  end

  assign found = level_valid[IdW][0];
  assign id    = level_id[IdW][0];

endmodule
