`verilator_config
// ============================================================================
// Lint waivers of the shipped builds, each with its reason
// ============================================================================

// Interfaces carry clk and rst_n for assertions written against them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*" -match "*Signal is not used: 'rst_n'*"

// The package also serves the register header check and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/eyd_pkg.sv"
