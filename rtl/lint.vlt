// Lint waivers
`verilator_config

// A package holds the constants of every unit, so a configuration that
// leaves a unit out leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/cfl*_pkg.sv"

// The allocator does not count forced writebacks or map pages apart yet.
lint_off -rule UNUSEDSIGNAL -file "*/cfl_alloc_mout.sv" -match "*i_wbk*"
