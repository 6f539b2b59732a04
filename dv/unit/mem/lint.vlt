`verilator_config
// The lint wrapper leaves the signals of other units in the shared interfaces open.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
// Package constants serve every unit, not only these.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The decoder recomputes the overall parity bit that it does not compare.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/eyd_secded_dec.sv" -match "*recomputed*"
// Package helpers take a whole address and use part of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/*"
