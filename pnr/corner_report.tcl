set report_file $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report_file w]

# worst slack by corner
foreach corner $::env(CORNERS) {
    puts $channel "corner $corner setup [worst_slack -max -corner $corner]"
    puts $channel "corner $corner hold [worst_slack -min -corner $corner]"
}

# a signal net with pins on two or more instances or ports and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $channel "unrouted $unrouted"

# cells, macros and their area
set cells 0
set macros 0
set area 0.0
foreach instance [[ord::get_db_block] getInsts] {
    set master [$instance getMaster]
    if {[$master isBlock]} {
        incr macros
    } elseif {[$master getType] ne "CORE"} {
        continue
    } else {
        incr cells
    }
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
puts $channel "cells $cells"
puts $channel "macros $macros"
puts $channel [format "area %.1f" [expr {$area / $dbu / $dbu}]]

# worst paths
foreach corner $::env(CORNERS) {
    foreach delay {max min} {
        puts $channel "worst path $corner $delay"
        close $channel
        report_checks -corner $corner -path_delay $delay -format full >> $report_file
        set channel [open $report_file a]
    }
}
close $channel

# clock arrival at the registers by corner, the unit's own insertion delay
foreach corner $::env(CORNERS) {
    set channel [open $report_file a]
    puts $channel "clock latency $corner"
    close $channel
    report_clock_latency -corner $corner -digits 1 >> $report_file
}
