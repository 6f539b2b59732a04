`verilator_config
// Linted alone, the tracker file leaves the far side of its interfaces open.
lint_off -rule UNDRIVEN -file "*rtl/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
// The package serves every unit, so most of its constants are unused here.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/eyd_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/eyd_pkg.sv"
