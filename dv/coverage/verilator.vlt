`verilator_config

// Only rtl/ is measured. Line and branch points of the testbenches and of the
// simulator's own std package would only slow the build, so they are turned
// off here. Covergroups are user coverage and stay in.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
