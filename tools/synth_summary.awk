# Reads the log of tools/synth.tcl, prints the summary and exits 1 on a missed clock or a missing section.
# The gate is the slack of the layout estimate, which counts the buffers that layout adds. It is the
# lower of two figures: the worst path of report_estimate, timed module by module, and the FLOW-040
# result, for which gatesyn times the whole design again where modules are built once. The ideal-clock
# slack of report_checks is printed beside it; on large designs it is timed before any repair and is
# far below what layout reaches.

function number(text) { return text ~ /^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$/ }

/^=== SECTION / { section = $3; seen[section] = 1; next }

/\[FLOW-040\]/ {
    flow_seen = 1
    if (match($0, /is met with -?[0-9.]+ ps to spare/)) {
        text = substr($0, RSTART, RLENGTH)
        split(text, word, " ")
        whole_slack = word[4]
    } else if (match($0, /is missed by -?[0-9.]+ ps/)) {
        text = substr($0, RSTART, RLENGTH)
        split(text, word, " ")
        whole_slack = -word[4]
    }
    next
}
/\[FLOW-046\] the latest path runs from / {
    text = $0
    sub(/^.*the latest path runs from /, "", text)
    sub(/,? by a timing.*$/, "", text)
    sub(/;.*$/, "", text)
    whole_path = text
    next
}

section == "results" && $1 == "cells" { cells = $2 }
section == "results" && $1 == "registers" { registers = $2 }
section == "results" && $1 == "area" { area = $2 }

section == "estimate" && /^Path from .* slack -?[0-9.]+$/ {
    slack = $NF
    text = $0
    sub(/^Path from /, "", text)
    sub(/: starts at .*$/, "", text)
    if (estimate_paths == 0 || slack + 0 < estimate_slack + 0) {
        estimate_slack = slack
        estimate_path = text
    }
    estimate_paths++
}

section == "estimate" && /^Module .*: period / && period == "" {
    for (i = 1; i < NF; i++) if ($i == "period") { period = $(i + 1); sub(/,$/, "", period) }
}
section == "estimate" && /^Figures / && aim == "" {
    for (i = 1; i < NF; i++) if ($i == "aim") aim = $(i + 1)
}

section == "worst_slack" && /^worst setup slack / { ideal_slack = $4 }
section == "paths" && /^Endpoint / && ideal_end == "" { ideal_end = $2; sub(/,$/, "", ideal_end) }
section == "paths" && /^Startpoint / && ideal_start == "" { ideal_start = $2; sub(/,$/, "", ideal_start) }

END {
    status = 0
    split("results estimate worst_slack paths cells end", wanted, " ")
    for (i = 1; i <= 6; i++) {
        if (!(wanted[i] in seen)) {
            print "synth: report section " wanted[i] " is missing"
            status = 1
        }
    }
    if (!number(cells) || !number(area) || !number(registers)) {
        print "synth: cell count or area could not be read"
        status = 1
    }
    if (estimate_paths == 0 || !number(estimate_slack)) {
        print "synth: no timed path in the layout estimate"
        status = 1
    }
    if (!number(period) || !number(aim)) {
        print "synth: the period or the aim of the layout estimate could not be read"
        status = 1
    }
    if (!flow_seen || !number(whole_slack)) {
        print "synth: the FLOW-040 result could not be read"
        status = 1
    }
    if (!number(ideal_slack) || ideal_slack + 0 >= 1e29 || ideal_start == "" || ideal_end == "") {
        print "synth: no timed path in the ideal-clock timing"
        status = 1
    }
    # The per-module paths are needed by the aimed share of the period. What the
    # aim leaves unused is added back, so both figures count against the period.
    module_slack = estimate_slack + (1 - aim) * period
    gate_slack = module_slack
    if (number(whole_slack) && whole_slack + 0 < gate_slack + 0) gate_slack = whole_slack
    print "worst setup slack, layout estimate:   " gate_slack " ps"
    print "  by module (report_estimate):        " module_slack " ps (" estimate_slack " ps at an aim of " aim "), " estimate_path
    print "  whole design (FLOW-040):            " whole_slack " ps, " whole_path
    print "worst setup slack, ideal clock:       " ideal_slack " ps"
    print "worst path, ideal clock:              " ideal_start " -> " ideal_end
    print "cells:                                " cells " (" registers " registers)"
    print "area:                                 " area " um2"
    if (status == 0 && gate_slack + 0 < 0) {
        print "synth: the clock is missed"
        status = 1
    }
    if (status == 0) print "synth: clock met"
    exit status
}
