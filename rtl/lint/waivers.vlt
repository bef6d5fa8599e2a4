`verilator_config

// The package holds sizes and types for every unit; each build uses a subset.
lint_off -rule UNUSEDPARAM -file "*/ilc_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ilc_pkg.sv"

// The struct field name queue is also a C++ library word; the generated model renames it.
lint_off -rule SYMRSVDWORD

// AXI protection and response IDs carry nothing the block uses: every access
// is data and every transfer uses ID 0.
lint_off -rule UNUSEDSIGNAL -file "*/ilc_top.sv" -match "*i_csr_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*/ilc_top.sv" -match "*i_csr_arprot*"
lint_off -rule UNUSEDSIGNAL -file "*/ilc_top.sv" -match "*i_m_bid*"
lint_off -rule UNUSEDSIGNAL -file "*/ilc_top.sv" -match "*i_m_rid*"

// Nothing at the top reads the buffer's slot busy vector, which its unit
// testbench and proofs check. The net stays because an empty pin would need
// a waiver of its own.
lint_off -rule UNUSEDSIGNAL -file "*/ilc_top.sv" -match "*'slot_busy'*"
