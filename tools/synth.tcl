# settings come from the environment, see the synth target in tools/flow.mk

proc fail {message} {
    puts "synth: FAIL: $message"
    exit 1
}

proc setting {name} {
    global env
    if {![info exists env($name)] || [string trim $env($name)] eq ""} {
        fail "synthesis setting $name is empty"
    }
    return [string trim $env($name)]
}

# an optional setting may be empty or unset
proc optional_setting {name default} {
    global env
    if {![info exists env($name)] || [string trim $env($name)] eq ""} {
        return $default
    }
    return [string trim $env($name)]
}

# file list: one path a line, // comments, nested -f lists and +define+NAME=VALUE
proc read_file_list {path sources_name defines_name} {
    upvar 1 $sources_name sources $defines_name defines
    if {![file isfile $path]} {
        fail "no such file list: $path"
    }
    set channel [open $path r]
    set number 0
    while {[gets $channel line] >= 0} {
        incr number
        regsub {//.*$} $line {} line
        set line [string trim $line]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^\+define\+([A-Za-z_][A-Za-z0-9_]*=[^+\s]+)$} $line -> define]} {
            lappend defines $define
        } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            read_file_list $nested sources defines
        } elseif {[string match {[-+]*} $line] || [llength $line] != 1} {
            fail "$path:$number: line not understood: $line"
        } elseif {![file isfile $line]} {
            fail "$path:$number: no such source: $line"
        } else {
            lappend sources $line
        }
    }
    close $channel
}

proc read_text {path} {
    if {![file isfile $path]} {
        fail "report $path was not written"
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel
    return $text
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILES]
set sdc [setting SYNTH_SDC]
set reset [setting SYNTH_RESET]
set out [setting SYNTH_OUT]
set units [setting SYNTH_UNITS]
set cell_libs [setting SYNTH_CELL_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set dont_use [setting SYNTH_DONT_USE]
set threads [setting SYNTH_THREADS]
set margin [setting SYNTH_MARGIN]
set defines [optional_setting SYNTH_DEFINES {}]
set built_once [optional_setting SYNTH_BUILT_ONCE {}]
set keeps [optional_setting SYNTH_KEEPS ignore]
if {$keeps ni {ignore honour}} {
    fail "SYNTH_KEEPS is $keeps, not ignore or honour"
}
set timing_rule [optional_setting SYNTH_TIMING fail]
if {$timing_rule ni {fail report}} {
    fail "SYNTH_TIMING is $timing_rule, not fail or report"
}

file mkdir $out
foreach stale [glob -nocomplain -directory $out *.txt *.v] {
    file delete $stale
}

# libraries: the cells first, since the first sets the units
foreach lib [concat $cell_libs $macro_libs] {
    if {![file isfile $lib]} {
        fail "no such library: $lib"
    }
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use $dont_use

# The register copies that Bursa-CR keeps apart serve placement, which this netlist never gets,
# and keeping them here left paths of other units short of time.
if {$keeps eq "ignore"} {
    set_design_rules -ignore_keeps
}

# design, with the defines of a smaller build and those of the file list
set sources {}
set list_defines {}
read_file_list $file_list sources list_defines
if {[llength $sources] == 0} {
    fail "$file_list lists no sources"
}
foreach define [concat $defines $list_defines] {
    if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=\S+$} $define]} {
        fail "SYNTH_DEFINES holds $define, not NAME=VALUE"
    }
    read_rtl -define $define
}
read_rtl -top $top {*}$sources
set_keep_hierarchy $units

# A module repeated many times may be built once, with the ports of its text,
# and placed at each instance, which keeps a large design within memory.
if {[llength $built_once] > 0} {
    set_keep_hierarchy -ports $built_once
}
set_design_rules -same_polarity
set_reset_inputs $reset
set_thread_count $threads

# Buffer trees to register and macro data pins are built here rather than left
# to placement, so that the netlist's own timing counts their delay.
set_layout_estimate -figures {pin_trees 4}

read_sdc $sdc

# kept instances are gone from queries once synthesized, and a unit may lie
# inside another
array set unit_of {}
foreach cell [get_cells -hierarchical -filter "is_hierarchical == true" *] {
    set unit [get_property $cell ref_name]
    if {$unit in $units} {
        if {[info exists unit_seen($unit)]} {
            fail "$unit is placed more than once"
        }
        set unit_seen($unit) 1
        set unit_of([get_full_name $cell]) $unit
    }
}
foreach unit $units {
    if {![info exists unit_seen($unit)]} {
        fail "$top has no instance of $unit"
    }
}

# The margin is an aim of synthesis alone and is taken back before the
# reports, which time the netlist at the clock of the constraints.
set_clock_uncertainty -setup $margin [all_clocks]
synthesize -effort [optional_setting SYNTH_EFFORT medium]
set_clock_uncertainty -setup 0 [all_clocks]

# reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate > $out/estimate.txt
report_check_types > $out/design_rules.txt
report_checks -path_count 20 > $out/paths.txt

# endpoints by unit, from the instance path of each data pin
array set endpoints {}
foreach pin [all_registers -data_pins] {
    set name [get_full_name $pin]
    set owner top
    set parts [lrange [split $name /] 0 end-2]
    while {[llength $parts] > 0} {
        set head [join $parts /]
        if {[info exists unit_of($head)]} {
            set owner $unit_of($head)
            break
        }
        set parts [lrange $parts 0 end-1]
    }
    lappend endpoints($owner) $pin
}
foreach output [all_outputs] {
    lappend endpoints(top) $output
}

foreach unit [concat $units top] {
    set report $out/paths_$unit.txt
    if {![info exists endpoints($unit)]} {
        fail "no timed endpoint in $unit"
    }
    report_checks -to $endpoints($unit) -path_count 3 > $report
    report_checks -to $endpoints($unit) -slack_max 0 -group_path_count 100000 -format end >> $report
}

write_netlist $out/$top.v

# summary, read back from the reports
proc module_section {text module macros built_once} {
    set name [regsub -all {[][$\\.]} $module {\\&}]
    set pattern "=== $name ===\n(.*?)Chip area for module '\\\\?$name': (\[0-9.\]+)\n"
    if {![regexp $pattern $text -> body area]} {
        fail "cells.txt has no section for $module"
    }
    if {![regexp {\n\s*(\d+)\s+[0-9.]+\s+cells\n} "\n$body" -> cells]} {
        fail "cells.txt gives no cell count for $module"
    }
    set macro_count 0
    foreach macro $macros {
        if {[regexp "\n\\s*(\\d+)\\s+\[0-9.\]+\\s+$macro\n" "\n$body\n" -> count]} {
            incr macro_count $count
        }
    }
    set cells [expr {$cells - $macro_count}]

    # modules built once count at each of their instances
    foreach {-> count child} [regexp -all -inline {\n\s*(\d+)\s+-\s+(\S+)} "\n$body"] {
        if {[regsub {\$\d+$} $child {}] ni $built_once} {
            continue
        }
        lassign [module_section $text $child $macros $built_once] child_cells child_macros child_area
        set cells [expr {$cells + $count * $child_cells}]
        incr macro_count [expr {$count * $child_macros}]
        set area [expr {$area + $count * $child_area}]
    }
    return [list $cells $macro_count $area]
}

proc worst_endpoint {text unit} {
    if {![regexp {Endpoint (\S+), slack ([-0-9.]+)\nStartpoint (\S+),} $text -> end slack start]} {
        fail "paths_$unit.txt has no timed path"
    }
    return [list $slack $start $end]
}

set cell_text [read_text $out/cells.txt]
set results_text [read_text $out/results.txt]
if {![regexp {\nworst slack ([-0-9.]+)} "\n$results_text" -> design_slack]} {
    fail "results.txt gives no worst slack"
}
if {![regexp {\ncells (\d+)} "\n$results_text" -> design_cells]} {
    fail "results.txt gives no cell count"
}
if {![regexp {\narea ([0-9.]+)} "\n$results_text" -> design_area]} {
    fail "results.txt gives no area"
}
set estimate_text [read_text $out/estimate.txt]
set estimate_slack ""
foreach {-> slack} [regexp -all -inline {\nPath from [^\n]*, slack ([-0-9.]+)\n} "\n$estimate_text"] {
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
        set estimate_slack $slack
    }
}
if {$estimate_slack eq ""} {
    fail "estimate.txt gives no path"
}

set macros {}
foreach lib $macro_libs {
    lappend macros [file rootname [file tail $lib]]
}

set rows {}
set failing 0
foreach unit [concat $units top] {
    if {$unit eq "top"} {
        lassign [module_section $cell_text $top $macros $built_once] cells macro_count area
    } else {
        lassign [module_section $cell_text $unit $macros $built_once] cells macro_count area
    }
    set text [read_text $out/paths_$unit.txt]
    lassign [worst_endpoint $text $unit] slack start end
    set violations [regexp -all {\nEndpoint [^\n]*, slack -[0-9.]+, from } "\n$text"]
    if {$slack < 0} {
        incr failing
    }
    lappend rows [list $unit $cells $macro_count $area $slack $violations $start $end]
}

set summary [open $out/summary.txt w]
puts $summary [format "%-12s %8s %7s %11s %11s %9s  %s" unit cells macros area slack failing "worst path"]
foreach row $rows {
    lassign $row unit cells macro_count area slack violations start end
    puts $summary [format "%-12s %8d %7d %11.1f %11.1f %9d  %s -> %s" \
        $unit $cells $macro_count $area $slack $violations $start $end]
}
puts $summary ""
puts $summary [format "design: %d cells, area %.1f um2" $design_cells $design_area]
puts $summary [format "netlist timing worst slack: %.1f ps (ideal clock, wires by fan-out)" $design_slack]
puts $summary [format "layout estimate worst slack: %.1f ps (%.1f ps beyond the synthesis margin)" \
    [expr {$estimate_slack + $margin}] $estimate_slack]
close $summary
puts [read_text $out/summary.txt]

if {$design_slack < 0 || $estimate_slack + $margin < 0 || $failing > 0} {
    if {$timing_rule ne "report"} {
        fail "negative setup slack; see $out/summary.txt and $out/paths_*.txt"
    }
    puts "synth: negative setup slack, reported only; see $out/summary.txt"
    puts "synth: netlist written"
    exit 0
}
puts "synth: PASS"
