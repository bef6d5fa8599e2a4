`verilator_config

// A block linted alone leaves the other units' package parameters unused.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
