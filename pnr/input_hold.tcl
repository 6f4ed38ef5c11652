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
# repair adds by default.
repair_timing -hold -max_buffer_percent 40

if {[llength $macro_clock_pins] > 0} {
    unset_clock_uncertainty -hold $macro_clock_pins
}
detailed_placement
