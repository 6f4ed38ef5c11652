unset_clock_uncertainty -hold [get_pins -quiet {*/rclk */wclk}]
