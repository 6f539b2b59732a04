// ============================================================================
// eyd_data_array_chk.sv : data array assertions
// ============================================================================

module eyd_data_array_chk
  import eyd_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_valid,
    input logic             pipe_read,
    input logic             pipe_write,
    input logic [ SetW-1:0] pipe_set,
    input logic             rd_valid,
    input logic             fill_valid,
    input logic             fill_ready,
    input logic [ SetW-1:0] fill_set,
    input logic [ WayW-1:0] fill_way,
    input logic [LineW-1:0] fill_data,
    input logic             fill_starved
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Fill handshake
  // ==========================================================================

  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid);
  a_fill_stable :
  assert property (fill_valid && !fill_ready |=> $stable(
      fill_set
  ) && $stable(
      fill_way
  ) && $stable(
      fill_data
  ));

  // ==========================================================================
  // Bank sharing
  // ==========================================================================

  a_fill_other_bank :
  assert property (fill_valid && fill_ready && pipe_valid |-> fill_set[0] != pipe_set[0]);
  a_fill_yields :
  assert property (fill_valid && pipe_valid && (fill_set[0] == pipe_set[0]) |-> !fill_ready);

  // ==========================================================================
  // Read return and starvation flag
  // ==========================================================================

  localparam int unsigned StarveLimit = 16;

  // controls a cycle ahead of the access, data a cycle after it
  a_read_or_write :
  assert property (!(pipe_read && pipe_write));
  a_read_two_cycles :
  assert property (pipe_valid && pipe_read |-> ##2 rd_valid);
  a_no_stray_read :
  assert property (!(pipe_valid && pipe_read) |-> ##2 !rd_valid);
  a_starved_needs_fill :
  assert property (fill_starved |-> fill_valid);
  a_starved_after_limit :
  assert property (fill_valid && !fill_ready [* StarveLimit + 1] |-> fill_starved);

endmodule

bind eyd_data_array eyd_data_array_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .pipe_valid  (data.pipe_valid),
    .pipe_read   (data.pipe_read),
    .pipe_write  (data.pipe_write),
    .pipe_set    (data.pipe_set),
    .rd_valid    (data.rd_valid),
    .fill_valid  (data.fill_valid),
    .fill_ready  (data.fill_ready),
    .fill_set    (data.fill_set),
    .fill_way    (data.fill_way),
    .fill_data   (data.fill_data),
    .fill_starved(data.fill_starved)
);
