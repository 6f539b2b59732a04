`verilator_config
// ============================================================================
// rtl/lint/verilator.vlt : lint waivers of the shipped builds
// ============================================================================

// Interfaces carry clk and rst_n, which the testbench reads through virtual
// interfaces and the RTL units leave unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'rst_n'*"

// The package also serves the register header check and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/eyd_pkg.sv"
