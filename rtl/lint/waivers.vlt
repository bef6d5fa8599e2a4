`verilator_config

// The package holds sizes and types for every unit; each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/ilc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ilc_pkg.sv"

// The struct field name queue is also a C++ library word; the generated model renames it.
lint_off -rule SYMRSVDWORD
