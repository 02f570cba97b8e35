# Reads the log of tools/synth.tcl, prints the summary and exits 1 on a missed clock or a missing section.

/^=== SECTION / { section = $3; seen[section] = 1; next }

section == "results" && $1 == "cells" { cells = $2 }
section == "results" && $1 == "area" { area = $2 }
section == "worst_slack" && /^worst setup slack / { slack = $4 }
section == "paths" && /^Endpoint / && endpoint == "" {
    endpoint = $2
    sub(/,$/, "", endpoint)
}
section == "paths" && /^Startpoint / && startpoint == "" { startpoint = $2; sub(/,$/, "", startpoint) }
/\[FLOW-040\]/ { estimate = $0; sub(/^.*\[FLOW-040\] /, "", estimate) }

END {
    status = 0
    split("results worst_slack paths cells end", wanted, " ")
    for (i = 1; i <= 5; i++) {
        if (!(wanted[i] in seen)) {
            print "synth: report section " wanted[i] " is missing"
            status = 1
        }
    }
    if (cells == "" || area == "" || slack == "" || endpoint == "" || startpoint == "") {
        print "synth: a figure could not be read from the log"
        status = 1
    }
    if (slack !~ /^-?[0-9.]+(e[-+]?[0-9]+)?$/ || slack + 0 >= 1e29) {
        print "synth: no path was timed"
        status = 1
    }
    print "worst setup slack:  " slack " ps"
    print "worst path:         " startpoint " -> " endpoint
    print "cells:              " cells
    print "area:               " area " um2"
    if (estimate != "") print "layout estimate:    " estimate
    if (status == 0 && slack + 0 < 0) {
        print "synth: the clock is missed"
        status = 1
    }
    if (status == 0) print "synth: clock met"
    exit status
}
