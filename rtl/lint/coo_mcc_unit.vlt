`verilator_config

// A unit linted on its own leaves the other side of every unit interface open, so the signals
// that only that side drives or reads are neither driven nor used.
lint_off -rule UNDRIVEN -file "*rtl/mcc/if/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/mcc/if/*"
