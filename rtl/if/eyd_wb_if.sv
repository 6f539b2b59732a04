// ============================================================================
// eyd_wb_if.sv : victim and writeback buffer ports
// ============================================================================

interface eyd_wb_if
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // entry taken at the evicting op's P, address known at once
  logic                 alloc_valid;
  logic [LineAddrW-1:0] alloc_line;
  logic                 alloc_avail;
  logic [    WbIdW-1:0] alloc_id;

  // line data follows from the W read or the recalled owner data
  logic                 data_valid;
  logic [    WbIdW-1:0] data_id;
  logic [    LineW-1:0] data;
  logic                 data_poison;

  // A recalled victim's entry is held out of the write queue until the
  // recall completes, then released on the data port.
  logic                 data_hold;
  logic                 data_dirty;
  logic                 data_release;
  logic                 data_keep;

  // A set recall reserves entries for the Inv-Set data it may get back.
  // Inv-Set data takes a reserved entry and the data port in a cycle that
  // the pipeline leaves idle.
  logic                 reserve_valid;
  logic                 unreserve_valid;
  logic                 recall_avail;
  logic                 set_valid;
  logic [LineAddrW-1:0] set_line;
  logic [  SourceW-1:0] set_source;
  logic [    LineW-1:0] set_data;
  logic                 set_poison;
  logic                 set_stall;

  // same-line check for memory reads
  logic [LineAddrW-1:0] check_line;
  logic                 check_hit;
  logic                 any_pending;

  // entry freed after an OKAY write response
  logic                 free_valid;

  // memory reads that hit a lost-line record are served poisoned
  logic                 check_lost;

  // AXI write channels, driven by the buffer and passed on by the AXI master
  logic                 aw_valid;
  logic                 aw_ready;
  logic [    AddrW-1:0] aw_addr;
  logic                 w_valid;
  logic                 w_ready;
  logic [ AxiDataW-1:0] w_data;
  logic                 w_last;
  logic                 w_user;
  logic                 b_valid;
  logic                 b_ready;
  logic [          1:0] b_resp;

  modport wb(
      input alloc_valid, alloc_line,
      output alloc_avail, alloc_id,
      input data_valid, data_id, data, data_poison,
      input data_hold, data_dirty, data_release, data_keep,
      input reserve_valid, unreserve_valid,
      output recall_avail,
      input set_valid, set_line, set_source, set_data, set_poison,
      output set_stall,
      input check_line,
      output check_hit, any_pending, free_valid,
      output check_lost,
      output aw_valid, aw_addr, w_valid, w_data, w_last, w_user, b_ready,
      input aw_ready, w_ready, b_valid, b_resp
  );


  modport axi(
      output check_line,
      input check_hit,
      input check_lost, free_valid,
      input aw_valid, aw_addr, w_valid, w_data, w_last, w_user, b_ready,
      output aw_ready, w_ready, b_valid, b_resp
  );

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output alloc_valid, alloc_line,
      input alloc_avail, alloc_id,
      output reserve_valid, unreserve_valid,
      input recall_avail,
      input any_pending, free_valid
  );

  modport pipe_wd(
      output data_valid, data_id, data, data_poison,
      output data_hold, data_dirty, data_release, data_keep
  );

endinterface
