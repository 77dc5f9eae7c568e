# Synthesis and timing of one configuration

# Read the options
array set option {top {} sdc {} out {} filelist {} threads 1 effort medium aim 1 stages {}}
set defines {}
set parameters {}
set libraries {}
set lefs {}
set dont_use {}
set resets {}
set rc_script {}
foreach {name value} $argv {
    switch -- $name {
        -top - -sdc - -out - -filelist - -threads - -effort - -aim - -stages {
            set option([string range $name 1 end]) $value
        }
        -define { lappend defines $value }
        -param { lappend parameters $value }
        -lib { lappend libraries $value }
        -lef { lappend lefs $value }
        -dont_use { lappend dont_use $value }
        -reset { lappend resets $value }
        -rc { set rc_script $value }
        default { error "synth.tcl: unknown option $name" }
    }
}
foreach name {top sdc out filelist} {
    if {$option($name) eq {}} {
        error "synth.tcl: -$name is missing"
    }
}
set out $option(out)
file mkdir $out
set_thread_count $option(threads)

# Read the libraries, standard cells first for their units
puts "synth: reading [llength $libraries] libraries"
foreach library $libraries {
    read_liberty $library
}
if {[llength $dont_use] > 0} {
    set_dont_use $dont_use
}
if {[llength $lefs] > 0} {
    read_lef $lefs
}
if {$rc_script ne {}} {
    flow_source $rc_script
}

# Take the sources from the file list, one path a line
set sources {}
set list_file [open $option(filelist)]
foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq {} || [string match "#*" $line] || [string match "//*" $line]} {
        continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
        error "synth.tcl: option in file list: $line"
    }
    lappend sources $line
}
close $list_file
set rtl_options [list -top $option(top)]
foreach define $defines {
    lappend rtl_options -define $define
}
foreach parameter $parameters {
    lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options $sources

# Keep every register in its written polarity
set_design_rules -same_polarity
if {[llength $resets] > 0} {
    set_reset_inputs $resets
}

# Build against the constraints
# The layout estimate times ripple-carry chains faster than the netlist's
# own timing does, so the build aims at a share of the period to keep the
# netlist as written inside the clock too.
read_sdc $option(sdc)
set_layout_estimate -figures [list aim $option(aim)]
puts "synth: aiming at [expr {$option(aim) * 100}]% of the period"
puts "synth: building $option(top) from [llength $sources] files"

# Keep the inner stages where asked, as hints for the equivalence check
set build_options [list -effort $option(effort)]
if {$option(stages) ne {}} {
    lappend build_options -stages $option(stages)
}
synthesize {*}$build_options

# Write the netlist and the reports
puts "synth: writing netlist and reports to $out"
write_netlist $out/$option(top).v
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 10 -digits 1 > $out/timing.rpt
report_checks -path_count 1000 -slack_max 0 -format end -digits 1 > $out/violations.rpt
report_check_types -digits 1 > $out/design_rules.rpt

# Pick the figures out of the results report
set results_file [open $out/results.rpt]
set results [read $results_file]
close $results_file
set figures {
    cells {^cells (\d+)$}
    registers {^registers (\d+)$}
    area {^area ([0-9.]+)$}
    worst_slack {^worst slack (-?[0-9.]+|none)$}
    total_negative_slack {^total negative slack (-?[0-9.]+)$}
}
foreach {key pattern} $figures {
    if {![regexp -line $pattern $results -> figure($key)]} {
        error "synth.tcl: no $key in results.rpt"
    }
}
if {$figure(worst_slack) eq "none"} {
    error "synth.tcl: no path was timed"
}

# Count the macros and their area
set macros 0
set macro_area 0.0
foreach cell [get_cells *] {
    if {[get_property $cell is_macro]} {
        incr macros
        set macro_area [expr {$macro_area + [get_property $cell area]}]
    }
}

# Count the endpoints that miss the clock
set failing 0
foreach endpoint [concat [all_registers -data_pins] [all_outputs]] {
    if {[get_property $endpoint slack_max] < 0} {
        incr failing
    }
}

# Write the summary
set clock [lindex [all_clocks] 0]
set summary [open $out/summary.txt w]
puts $summary "cells $figure(cells)"
puts $summary "registers $figure(registers)"
puts $summary "macros $macros"
puts $summary [format "area_um2 %.1f" $figure(area)]
puts $summary [format "macro_area_um2 %.1f" $macro_area]
puts $summary [format "period_ps %.1f" [get_property $clock period]]
puts $summary [format "worst_setup_slack_ps %.1f" $figure(worst_slack)]
puts $summary [format "total_negative_slack_ps %.1f" $figure(total_negative_slack)]
puts $summary "failing_endpoints $failing"
close $summary
puts "synth: done"
