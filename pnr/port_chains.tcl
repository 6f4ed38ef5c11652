# A block input must stay stable until the block's clock latency after the
# edge, so every path from one needs about that much hold delay. Hold repair
# pads each endpoint on its own, which takes tens of buffers for every
# register behind a port. Each input in BLOCK_INPUTS gets one chain of
# buffers next to its pin instead, before the clock tree, with the clock
# still ideal. Hold repair after the clock tree then only covers the skew.
# Setup repair would take the chains out again where a path from the port
# misses, so they are kept from it.
# sourced inside a procedure of the flow, so shared settings are global
set ::chain_cell [lindex $::env(PORT_CHAIN_CELL) 0]
set chain_margin $::env(PORT_CHAIN_MARGIN)
set ::chain_block [ord::get_db_block]
set ::chain_dbu [[ord::get_db_tech] getDbUnitsPerMicron]

proc port_slack {port} {
    set slack [get_property $port slack_min]
    if {$slack eq "" || $slack eq "INF"} {
        return 1e30
    }
    return $slack
}

# centre of the loads behind the input buffers of a port, in dbu
proc load_centre {bterm} {
    set net [$bterm getNet]
    for {set depth 0} {$depth < 4} {incr depth} {
        set loads [$net getITerms]
        if {[llength $loads] != 1} {
            break
        }
        set inst [[lindex $loads 0] getInst]
        set output ""
        foreach iterm [$inst getITerms] {
            if {[$iterm isOutputSignal] && [$iterm getNet] ne "NULL"} {
                set output [$iterm getNet]
            }
        }
        if {$output eq "" || [llength [$inst getITerms]] > 4} {
            break
        }
        set net $output
    }
    set sum_x 0
    set sum_y 0
    set count 0
    foreach iterm [$net getITerms] {
        lassign [[$iterm getInst] getLocation] x y
        incr sum_x $x
        incr sum_y $y
        incr count
    }
    if {$count == 0} {
        return {}
    }
    return [list [expr {$sum_x / $count}] [expr {$sum_y / $count}]]
}

proc pin_centre {bterm} {
    set box [$bterm getBBox]
    return [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
}

# a chain of count buffers, laid from the pin towards the loads
proc add_chain {port count} {
    set dbu $::chain_dbu
    set name [get_full_name $port]
    set bterm [$::chain_block findBTerm $name]
    lassign [pin_centre $bterm] pin_x pin_y
    set centre [load_centre $bterm]
    if {$centre eq ""} {
        set centre [list $pin_x $pin_y]
    }
    lassign $centre load_x load_y
    for {set index 0} {$index < $count} {incr index} {
        # the last buffer added is the first after the pin
        set share [expr {0.8 * ($count - $index) / double($count + 1)}]
        set x [expr {($pin_x + $share * ($load_x - $pin_x)) / double($dbu)}]
        set y [expr {($pin_y + $share * ($load_y - $pin_y)) / double($dbu)}]
        set net [get_full_name [get_nets -of_objects $port]]
        set buffer [insert_buffer -buffer_cell $::chain_cell -net $net -location [list $x $y] \
            -buffer_name port_chain -net_name port_chain]
        set_dont_touch $buffer
    }
}

set ports {}
foreach pattern $::env(BLOCK_INPUTS) {
    foreach port [get_ports -quiet $pattern] {
        if {[get_full_name $port] ne "i_clk"} {
            lappend ports $port
        }
    }
}

estimate_parasitics -placement

# first pass with a stage delay on the long side, then top up from the
# delay that each chain gave
set stage_delay 20.0
set added [dict create]
set before [dict create]
set total 0
for {set pass 0} {$pass < 4} {incr pass} {
    set wanted {}
    foreach port $ports {
        set slack [port_slack $port]
        set name [get_full_name $port]
        if {$slack >= $chain_margin} {
            continue
        }
        set stage $stage_delay
        if {[dict exists $added $name] && [dict get $added $name] > 0} {
            set gained [expr {$slack - [dict get $before $name]}]
            if {$gained > 0} {
                set stage [expr {$gained / [dict get $added $name]}]
            }
        }
        set count [expr {int(ceil(($chain_margin - $slack) / $stage))}]
        lappend wanted [list $port $name $slack $count]
    }
    if {[llength $wanted] == 0} {
        break
    }
    foreach item $wanted {
        lassign $item port name slack count
        add_chain $port $count
        dict set before $name $slack
        dict set added $name $count
        incr total $count
    }
    estimate_parasitics -placement
    puts "port chains: pass $pass, [llength $wanted] ports, $total buffers in all,\
        worst hold [format %.1f [worst_slack -min]]"
}
