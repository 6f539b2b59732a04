// ============================================================================
// eyd_cfg_if.sv : configuration, maintenance and status of one slice
// ============================================================================

interface eyd_cfg_if
  import eyd_pkg::*;
(
  input logic clk,
  input logic rst_n
);

  cfg_t                 cfg;

  // maintenance command
  logic                 mnt_valid;
  logic                 mnt_ready;
  maint_op_e            mnt_op;
  logic                 mnt_all;
  logic [LineAddrW-1:0] mnt_start;
  logic [LineAddrW-1:0] mnt_end;
  logic [NumAgents-1:0] mnt_agents;
  logic [SetW-1:0]      mnt_set;
  logic                 mnt_done;

  // directory read result, one way per beat
  logic                 dir_valid;
  logic [WayW-1:0]      dir_way;
  dir_entry_t           dir_entry;
  logic [RripW-1:0]     dir_rrip;

  // fence requests raised by the slice
  logic [NumAgents-1:0] fence_req;

  // status
  logic                 sweep_busy;
  logic [TrkW:0]        trk_live;
  logic [WbIdW:0]       wb_live;
  logic [TrkW:0]        reads_live;
  logic [31:0]          scrub_count;

  modport regs (
    output cfg,
    output mnt_valid, mnt_op, mnt_all, mnt_start, mnt_end, mnt_agents, mnt_set,
    input  mnt_ready, mnt_done,
    input  dir_valid, dir_way, dir_entry, dir_rrip,
    input  fence_req,
    input  sweep_busy, trk_live, wb_live, reads_live, scrub_count
  );

  modport slice (
    input  cfg,
    input  mnt_valid, mnt_op, mnt_all, mnt_start, mnt_end, mnt_agents, mnt_set,
    output mnt_ready, mnt_done,
    output dir_valid, dir_way, dir_entry, dir_rrip,
    output fence_req,
    output sweep_busy, trk_live, wb_live, reads_live, scrub_count
  );

endinterface
