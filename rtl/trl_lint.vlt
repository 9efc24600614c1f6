`verilator_config
// Project-wide Verilator waivers, each with its reason.
// The package holds the whole register map and build constants; later units and the testbench use the rest.
lint_off -rule UNUSEDPARAM -file "*trl_pkg.sv"
