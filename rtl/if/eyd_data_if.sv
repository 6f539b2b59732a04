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

  modport array(
      input pipe_valid, pipe_read, pipe_write, pipe_set, pipe_way, pipe_wdata, pipe_wpoison,
      output rd_valid, rd_code,
      input fill_valid, fill_set, fill_way, fill_data,
      output fill_ready,
      output fill_starved
  );

  modport pipe(
      output pipe_valid, pipe_read, pipe_write, pipe_set, pipe_way, pipe_wdata, pipe_wpoison,
      input rd_valid, rd_code,
      input fill_starved
  );

  modport fill(output fill_valid, fill_set, fill_way, fill_data, input fill_ready);

  modport arb(input fill_starved);

endinterface
