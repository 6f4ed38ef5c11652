# Where MACRO_HOLD_MARGIN is set (ps), paths into the register-file macros are
# repaired to that margin. It is given to the macro clock pins as hold
# uncertainty for this repair only, so the timing reports are unchanged.
set macro_clock_pins {}
if {[info exists ::env(MACRO_HOLD_MARGIN)]} {
    set macro_clock_pins [get_pins -quiet {*/rclk */wclk}]
    if {[llength $macro_clock_pins] == 0} {
        error "MACRO_HOLD_MARGIN is set but no macro clock pin was found"
    }
    set_clock_uncertainty -hold $::env(MACRO_HOLD_MARGIN) $macro_clock_pins
}

# Each register of the input stream needs hold delay for the skew that the
# chains at the pins do not cover (port_chains.tcl), and in bcr_eq_ingress for
# the insertion delay of the clock tree. That takes more buffers than hold
# repair adds by default. A pass adds at most HOLD_BUFFER_PERCENT of the
# design, 100 at most, and HOLD_REPAIR_PASSES passes run while hold fails.
set buffer_percent 40
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
    set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
set passes 1
if {[info exists ::env(HOLD_REPAIR_PASSES)]} {
    set passes $::env(HOLD_REPAIR_PASSES)
}
for {set pass 0} {$pass < $passes && [worst_slack -min] < 0} {incr pass} {
    repair_timing -hold -max_buffer_percent $buffer_percent -warn_on_max_buffer_count
}

if {[llength $macro_clock_pins] > 0} {
    unset_clock_uncertainty -hold $macro_clock_pins
}
detailed_placement
