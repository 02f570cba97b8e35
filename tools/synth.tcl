# gatesyn script: reads the design of a file list, synthesizes it against one SDC and prints its reports.
# Settings come from the environment (tools/synth.mk sets them).

proc setting {name {default ""}} {
    global env
    if {[info exists env($name)] && $env($name) ne ""} {
        return $env($name)
    }
    if {$default eq ""} {
        puts "synth: $name is not set"
        exit 2
    }
    return $default
}

set top        [setting SYNTH_TOP]
set file_list  [setting SYNTH_FILE_LIST]
set sdc        [setting SYNTH_SDC]
set out_dir    [setting SYNTH_OUT_DIR]
set cell_libs  [setting SYNTH_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS none]
set dont_use   [setting SYNTH_DONT_USE none]
set defines    [setting SYNTH_DEFINES none]
set params     [setting SYNTH_PARAMS none]
set threads    [setting SYNTH_THREADS 2]
set stages     [setting SYNTH_STAGES none]
set blackboxes [setting SYNTH_BLACKBOX none]

set_thread_count $threads

# LIBRARIES
# The first library sets the units, so the cells come first and the RAM
# macros, whose library is in ns, last.
read_liberty $cell_libs
if {$macro_libs ne "none"} {
    read_liberty $macro_libs
}
if {$dont_use ne "none"} {
    set_dont_use -quiet $dont_use
}

# DESIGN
set_design_rules -same_polarity

set includes {}
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        lappend includes [string range $line 8 end]
    } else {
        lappend sources $line
    }
}
close $list_file

set rtl_options [list -top $top]
foreach dir $includes {
    lappend rtl_options -include $dir
}
if {$defines ne "none"} {
    foreach define $defines {
        lappend rtl_options -define $define
    }
}
if {$params ne "none"} {
    foreach param $params {
        lappend rtl_options -parameter $param
    }
}
if {$blackboxes ne "none"} {
    foreach module $blackboxes {
        lappend rtl_options -blackbox $module
    }
}
read_rtl {*}$rtl_options {*}$sources

read_sdc $sdc

# The inner stages guide eqcheck and leave the netlist as it is.
if {$stages ne "none"} {
    synthesize -stages $stages
} else {
    synthesize
}

# REPORTS
# The sections below are what the summary reads, so their headers must stay.
puts "=== SECTION results"
report_results
puts "=== SECTION estimate"
report_estimate -path_count 4
puts "=== SECTION worst_slack"
puts "worst setup slack [worst_slack]"
puts "=== SECTION paths"
report_checks -path_count 5
puts "=== SECTION cells"
report_cell_usage
puts "=== SECTION end"

write_netlist $out_dir/$top.v
