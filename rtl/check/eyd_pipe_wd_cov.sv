// ============================================================================
// eyd_pipe_wd_cov.sv : data error cover points of stage D2
// ============================================================================

module eyd_pipe_wd_cov
  import eyd_pkg::*;
  import eyd_pipe_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      valid,
    /* verilator lint_off UNUSEDSIGNAL */  // cover points read only the fields they name
    input pipe_ctl_t ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      array_double
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // the victim of a miss read from the array for its writeback
  c_dirty_victim_double_error :
  cover property (valid && ctl.array_victim && ctl.wb_data && (ctl.wb_dsrc == DSRC_ARRAY)
                  && array_double);

  c_read_hit_double_error :
  cover property (valid && ctl.rsp_valid && (ctl.rsp_dsrc == DSRC_ARRAY) && array_double);

endmodule

bind eyd_pipe_wd eyd_pipe_wd_cov u_pipe_wd_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (fire),
    .ctl         (d2_ctl),
    .array_double(array_double)
);
