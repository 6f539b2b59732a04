`verilator_config
// ============================================================================
// rtl/lint/verilator.vlt : lint waivers of the shipped builds
// ============================================================================

// Interfaces carry clk and rst_n, which nothing reads, because every unit
// and bound checker takes its own clock and reset ports.
// The ports are kept because every instance in the slice, the unit testbenches
// and the proofs connects them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'rst_n'*"

// The package also serves the register header check and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/eyd_pkg.sv"

// The AXI master fills the data, parity and duplicate fields of the memory
// read templates from the fill buffer itself, and keeps none of the fields
// that are the same for every read (opcode, dirty, address and has_data of
// the Data template, write and error of the DMA template, checked by
// a_rd_template and a_dma_write_merges). A fill buffer line needs no op
// done pulse, because only the next read of its tracker writes it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/eyd_mem_if.sv" -match "*Bits of signal are not used: 'rd_rsp'[593:586,570:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/eyd_mem_if.sv" -match "*Bits of signal are not used: 'rd_dma_rsp'[536,528:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/eyd_mem_if.sv" -match "*Signal is not used: 'op_done_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/eyd_mem_if.sv" -match "*Signal is not used: 'op_done_trk'*"
