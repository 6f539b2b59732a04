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
  logic [WbIdW-1:0]     alloc_id;

  // line data follows from the W read or the recalled owner data
  logic                 data_valid;
  logic [WbIdW-1:0]     data_id;
  logic [LineW-1:0]     data;
  logic                 data_poison;

  // same-line check for memory reads
  logic [LineAddrW-1:0] check_line;
  logic                 check_hit;
  logic                 any_pending;

  // entry freed after an OKAY write response
  logic                 free_valid;

  modport wb (
    input  alloc_valid, alloc_line,
    output alloc_avail, alloc_id,
    input  data_valid, data_id, data, data_poison,
    input  check_line,
    output check_hit, any_pending, free_valid
  );

  modport pipe (
    output alloc_valid, alloc_line,
    input  alloc_avail, alloc_id,
    output data_valid, data_id, data, data_poison,
    input  any_pending, free_valid
  );

  modport axi (
    output check_line,
    input  check_hit
  );

endinterface
