# settings come from the environment, see the pnr target in tools/pnr.mk

proc fail {message} {
    puts "synth_unit: FAIL: $message"
    exit 1
}

proc setting {name} {
    global env
    if {![info exists env($name)] || [string trim $env($name)] eq ""} {
        fail "setting $name is empty"
    }
    return [string trim $env($name)]
}

proc optional_setting {name} {
    global env
    if {![info exists env($name)]} {
        return {}
    }
    return [string trim $env($name)]
}

# file list: one path or -f list a line, // comments, +define+NAME=VALUE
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
        if {[regexp {^\+define\+([A-Za-z_0-9]+=[^+]+)$} $line -> define]} {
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

set top [setting UNIT]
set file_list [setting UNIT_FILES]
set sdc [setting UNIT_SDC]
set reset [setting UNIT_RESET]
set out [setting UNIT_OUT]
set cell_libs [setting SYNTH_CELL_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set dont_use [setting SYNTH_DONT_USE]
set threads [setting SYNTH_THREADS]
set margin [setting SYNTH_MARGIN]
set boxes [optional_setting UNIT_BOXES]
set parameters [optional_setting UNIT_PARAMS]

file mkdir $out
foreach stale [glob -nocomplain -directory $out $top.v ref.v ref.v.boxes findings.txt] {
    file delete $stale
}
file delete -force $out/stages

foreach lib [concat $cell_libs $macro_libs] {
    if {![file isfile $lib]} {
        fail "no such library: $lib"
    }
}
read_liberty {*}$cell_libs
read_liberty {*}$macro_libs
set_dont_use $dont_use

set sources {}
set defines {}
read_file_list $file_list sources defines
if {[llength $sources] == 0} {
    fail "$file_list lists no sources"
}
set define_options {}
foreach define $defines {
    lappend define_options -define $define
}
# sub-modules laid out on their own stay instances without a body
set box_options {}
foreach box $boxes {
    lappend box_options -blackbox $box
}
foreach parameter $parameters {
    if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=\S+$} $parameter]} {
        fail "UNIT_PARAMS holds $parameter, not NAME=VALUE"
    }
    lappend define_options -parameter $parameter
}
read_rtl -top $top {*}$define_options {*}$box_options {*}$sources
set_design_rules -same_polarity
set_reset_inputs $reset
set_thread_count $threads
set_layout_estimate -figures {pin_trees 4}

read_sdc $sdc

# The reset is not timed here because its tree is built only at placement.
# The layout times it with the figures of the constraints.
# A sub-module without a reset port has nothing to leave out.
set reset_ports [get_ports -quiet $reset]
if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
}

set_clock_uncertainty -setup $margin [all_clocks]
synthesize -stages $out/stages
set_clock_uncertainty -setup 0 [all_clocks]

report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_delay min -path_count 5 > $out/paths_min.txt
report_checks -to [all_outputs] -group_path_count 100000 -format end > $out/paths_out.txt
report_checks -from [all_inputs] -to [all_outputs] -group_path_count 100000 -format end > $out/paths_through.txt

write_netlist $out/$top.v
write_reference -findings $out/findings.txt $out/ref.v

puts [read [open $out/results.txt r]]
