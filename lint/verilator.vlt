`verilator_config

// the package holds constants for every unit, so each unit leaves most of them unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/msw_pkg.sv"

// the macro model keeps the argument names that tests call flip_bit with
lint_off -rule VARHIDDEN -file "*dv/models/fakeram7_2048x39.sv"
