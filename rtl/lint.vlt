// Lint waivers
`verilator_config

// A package holds the constants of every unit, so a configuration that
// leaves a unit out leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/cfl*_pkg.sv"
