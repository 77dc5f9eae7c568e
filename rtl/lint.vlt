// Lint waivers
`verilator_config

// A package holds the constants of every unit, so a configuration that
// leaves a unit out leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/cfl*_pkg.sv"

// The collector and the register file still take the pool counts, the
// retire end and the placement credit at their former fixed widths, which
// hold every value of the derived widths.
lint_off -rule WIDTHEXPAND -file "*/cfl_top.sv" -match "*'i_free_count'*"
lint_off -rule WIDTHEXPAND -file "*/cfl_top.sv" -match "*'i_retired_count'*"
lint_off -rule WIDTHEXPAND -file "*/cfl_top.sv" -match "*'i_sb_retire_end'*"
lint_off -rule WIDTHEXPAND -file "*/cfl_top.sv" -match "*'i_credit_add'*"
