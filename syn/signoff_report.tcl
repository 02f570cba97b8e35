set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# TIMING
puts $report "section timing"
foreach corner $::env(CORNERS) {
    puts $report [format "setup %s %.2f" $corner [worst_slack -max -corner $corner]]
    puts $report [format "hold %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# Recovery and removal at the clears of the reset flops, which the timer
# groups apart from the clocked paths. An empty group is written as none.
foreach corner $::env(CORNERS) {
    foreach {check delay} {recovery max removal min} {
        set paths [find_timing_paths -path_group asynchronous -path_delay $delay -corner $corner \
                     -group_path_count 1]
        if {[llength $paths] == 0} {
            puts $report "$check $corner none"
        } else {
            puts $report [format "%s %s %.2f" $check $corner [get_property [lindex $paths 0] slack]]
        }
    }
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins >= 2 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $report "section routing"
puts $report "unrouted $unrouted"

# CELLS
# Fill, tap and decap cells are left out of the count and the area.
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set type [$master getType]
    if {$type eq "BLOCK"} {
        incr macros
    } elseif {$type ne "CORE" || [$master isFiller]} {
        continue
    } elseif {[string match "TAPCELL*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
        continue
    } else {
        incr cells
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $report "section cells"
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.2f" $area]
puts $report "section end"
close $report
