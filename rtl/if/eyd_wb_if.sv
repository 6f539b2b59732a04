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

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport wb(
      input  alloc_valid,
      input  alloc_line,
      output alloc_avail,
      output alloc_id,
      input  data_valid,
      input  data_id,
      input  data,
      input  data_poison,
      input  data_hold,
      input  data_dirty,
      input  data_release,
      input  data_keep,
      input  reserve_valid,
      input  unreserve_valid,
      output recall_avail,
      input  set_valid,
      input  set_line,
      input  set_source,
      input  set_data,
      input  set_poison,
      output set_stall,
      input  check_line,
      output check_hit,
      output any_pending,
      output free_valid,
      output check_lost,
      output aw_valid,
      output aw_addr,
      output w_valid,
      output w_data,
      output w_last,
      output w_user,
      output b_ready,
      input  aw_ready,
      input  w_ready,
      input  b_valid,
      input  b_resp
  );

  modport axi(
      output check_line,
      input  check_hit,
      input  check_lost,
      input  free_valid,
      input  aw_valid,
      input  aw_addr,
      input  w_valid,
      input  w_data,
      input  w_last,
      input  w_user,
      input  b_ready,
      output aw_ready,
      output w_ready,
      output b_valid,
      output b_resp
  );

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output alloc_valid,
      output alloc_line,
      input  alloc_avail,
      input  alloc_id,
      output reserve_valid,
      output unreserve_valid,
      input  recall_avail,
      input  any_pending,
      input  free_valid
  );

  modport pipe_wd(
      output data_valid,
      output data_id,
      output data,
      output data_poison,
      output data_hold,
      output data_dirty,
      output data_release,
      output data_keep
  );
  // verilog_format: on

endinterface
