`verilator_config

// a unit linted alone leaves the far side of its interfaces open; the top-level lint covers them
lint_off -rule UNDRIVEN -file "*rtl/if/*.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"
