// ============================================================================
// eyd_slice.f : one slice, also the layout top
// ============================================================================
rtl/pkg/eyd_pkg.sv
rtl/slice/eyd_pipe_pkg.sv
rtl/slice/eyd_proto_pkg.sv
rtl/if/eyd_chan_if.sv
rtl/if/eyd_data_if.sv
rtl/if/eyd_err_if.sv
rtl/if/eyd_mem_if.sv
rtl/if/eyd_trk_if.sv
rtl/if/eyd_wb_if.sv
rtl/common/eyd_fifo.sv
rtl/common/eyd_fifo_peek.sv
rtl/common/eyd_ram_1r1w.sv
rtl/common/eyd_ram_1r1w_mask.sv
rtl/common/eyd_ram_1rw.sv
rtl/common/eyd_secded_dec.sv
rtl/common/eyd_secded_enc.sv
rtl/slice/eyd_arb.sv
rtl/slice/eyd_axi_fill.sv
rtl/slice/eyd_axi_master.sv
rtl/slice/eyd_axi_read.sv
rtl/slice/eyd_data_array.sv
rtl/slice/eyd_data_dec.sv
rtl/slice/eyd_fill_out.sv
rtl/slice/eyd_line_buf.sv
rtl/slice/eyd_lost_lines.sv
rtl/slice/eyd_maint.sv
rtl/slice/eyd_pipe_p.sv
rtl/slice/eyd_pipe_wd.sv
rtl/slice/eyd_proto.sv
rtl/slice/eyd_proto_cpl.sv
rtl/slice/eyd_proto_mnt.sv
rtl/slice/eyd_proto_req.sv
rtl/slice/eyd_slice.sv
rtl/slice/eyd_slice_out.sv
rtl/slice/eyd_slice_out_err.sv
rtl/slice/eyd_slice_out_merge.sv
rtl/slice/eyd_tag_pipe.sv
rtl/slice/eyd_trk_alloc.sv
rtl/slice/eyd_trk_err.sv
rtl/slice/eyd_trk_file.sv
rtl/slice/eyd_trk_issue.sv
rtl/slice/eyd_trk_pick.sv
rtl/slice/eyd_trk_rsp.sv
rtl/slice/eyd_trk_state.sv
rtl/slice/eyd_trk_wake.sv
rtl/slice/eyd_victim_sel.sv
rtl/slice/eyd_wb_buf.sv
