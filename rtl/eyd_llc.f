// ============================================================================
// eyd_llc.f : the whole block
// ============================================================================
-f rtl/eyd_slice.f
rtl/top/eyd_top_pkg.sv
rtl/top/eyd_dma_port.sv
rtl/top/eyd_egress.sv
rtl/top/eyd_err_agg.sv
rtl/top/eyd_fwd_fanout.sv
rtl/top/eyd_inbound.sv
rtl/top/eyd_ingress.sv
rtl/top/eyd_llc.sv
rtl/top/eyd_outbound.sv
rtl/top/eyd_regs.sv
rtl/top/eyd_rr_arb.sv
rtl/top/eyd_xbar.sv
