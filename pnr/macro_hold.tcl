# Paths into the register-file macros are repaired to MACRO_HOLD_MARGIN (ps)
# by the repair after global routing as well. The margin is set here as hold
# uncertainty on the macro clock pins and taken off by macro_hold_off.tcl
# after the repair, before the constraints are written.
set macro_clock_pins [get_pins -quiet {*/rclk */wclk}]
if {[llength $macro_clock_pins] == 0} {
    error "MACRO_HOLD_MARGIN is set but no macro clock pin was found"
}
set_clock_uncertainty -hold $::env(MACRO_HOLD_MARGIN) $macro_clock_pins
