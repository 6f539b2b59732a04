// ============================================================================
// eyd_data_if.sv : data array ports for pipeline and fill path
// ============================================================================

interface eyd_data_if
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // pipeline access of the next cycle (the first in W), write data in it,
  // stored line one cycle later
  logic                 pipe_valid;
  logic                 pipe_read;
  logic                 pipe_write;
  logic [     SetW-1:0] pipe_set;
  logic [     WayW-1:0] pipe_way;
  logic [    LineW-1:0] pipe_wdata;
  logic                 pipe_wpoison;

  logic                 rd_valid;
  logic [LineCodeW-1:0] rd_code;

  // fill write to the bank the pipeline leaves free, one cycle after the
  // handshake
  logic                 fill_valid;
  logic                 fill_ready;
  logic [     SetW-1:0] fill_set;
  logic [     WayW-1:0] fill_way;
  logic [    LineW-1:0] fill_data;
  logic                 fill_starved;

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport array(
      input  pipe_valid,
      input  pipe_read,
      input  pipe_write,
      input  pipe_set,
      input  pipe_way,
      input  pipe_wdata,
      input  pipe_wpoison,
      output rd_valid,
      output rd_code,
      input  fill_valid,
      input  fill_set,
      input  fill_way,
      input  fill_data,
      output fill_ready,
      output fill_starved
  );

  modport pipe(
      output pipe_valid,
      output pipe_read,
      output pipe_write,
      output pipe_set,
      output pipe_way,
      output pipe_wdata,
      output pipe_wpoison,
      input  rd_valid,
      input  rd_code,
      input  fill_starved
  );

  modport fill(
      output fill_valid,
      output fill_set,
      output fill_way,
      output fill_data,
      input  fill_ready
  );
  // verilog_format: on

endinterface
