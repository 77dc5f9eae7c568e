# Layout sign-off checks

set check_file $::env(REPORTS_DIR)/layout_check.txt
set misses {}
set lines {}

# Time setup and hold at each corner
foreach corner $::env(CORNERS) {
    foreach {kind side} {setup max hold min} {
        set slack [worst_slack -$side -corner $corner]
        lappend lines [format "%s_slack_ps %s %.1f" $kind $corner $slack]
        if {$slack < 0} {
            lappend misses "$kind slack $slack ps at corner $corner"
        }
    }
}

# Look for gaps in the constraints
set setup_file $::env(REPORTS_DIR)/layout_check_setup.txt
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints > $setup_file
set setup_channel [open $setup_file]
set setup_text [string trim [read $setup_channel]]
close $setup_channel
set setup_gaps [regexp -all -line {^Warning} $setup_text]
lappend lines "constraint_warnings $setup_gaps"
if {$setup_gaps > 0} {
    lappend misses "constraint warnings, see $setup_file"
}

# Count the signal nets that have pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
lappend lines "unrouted_nets $unrouted"
if {$unrouted > 0} {
    lappend misses "$unrouted unrouted nets"
}

# Count the violations left by the detailed router
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
    lappend misses "no router DRC report"
    set violations none
} else {
    set drc_channel [open $drc_file]
    set violations [regexp -all -line {^\s*violation type:} [read $drc_channel]]
    close $drc_channel
    if {$violations > 0} {
        lappend misses "$violations router DRC violations"
    }
}
lappend lines "router_drc_violations $violations"

# Write the result and stop on a miss
set channel [open $check_file w]
puts $channel [join $lines "\n"]
puts $channel "misses [llength $misses]"
close $channel
puts "layout check of $::env(DESIGN_NAME):"
puts [join $lines "\n"]
if {[llength $misses] > 0} {
    error "layout check failed: [join $misses {; }]"
}
puts "layout check passed"
