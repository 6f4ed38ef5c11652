# times in ps

set clock_period 2083

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# Every port is timed from the clock at one of the unit's own registers,
# since all units hang on the same balanced clock tree of the block.
set unit_reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# delay of the block's clock tree from i_clk to its registers (microarchitecture, Unit boundary timing)
set block_clock_latency 800

# block ports, from the interface specification (Port timing), moved from
# the block's i_clk to the registers
set port_in_max [expr {417 - $block_clock_latency}]
set port_in_min [expr {30 - $block_clock_latency}]
set port_out_max [expr {417 + $block_clock_latency}]
set port_out_min [expr {$block_clock_latency - 30}]

# unit ports, from the microarchitecture (Unit boundary timing)
set unit_in_max 417
set unit_in_min 30
set unit_out_max [expr {$clock_period - 417}]
set unit_out_min -30
set through_max 834

# ports on a path that crosses a unit without a register, and the table
# inputs of bcr_solve, which keep that later arrival although bcr_regs drives
# them from registers
set through_patterns {
    o_res_pop i_res_pop o_rd_en i_rd_en
    i_tbl_req i_tbl[*] i_tbl_clear
}

# ports of the block itself, where the unit has them
set block_patterns {i_rst_n i_s_* i_m_tready o_m_* i_p* o_p* o_irq}
set block_ports {}
foreach pattern $block_patterns {
    foreach port [get_ports -quiet $pattern] {
        lappend block_ports [get_name $port]
    }
}

set through_ports {}
foreach pattern $through_patterns {
    foreach port [get_ports -quiet $pattern] {
        lappend through_ports [get_name $port]
    }
}

foreach port [all_inputs -no_clocks] {
    if {[get_name $port] in $block_ports} {
        set_input_delay -max $port_in_max -clock core_clk -reference_pin $unit_reference $port
        set_input_delay -min $port_in_min -clock core_clk -reference_pin $unit_reference $port
    } elseif {[get_name $port] in $through_ports} {
        set_input_delay -max $through_max -clock core_clk -reference_pin $unit_reference $port
        set_input_delay -min $unit_in_min -clock core_clk -reference_pin $unit_reference $port
    } else {
        set_input_delay -max $unit_in_max -clock core_clk -reference_pin $unit_reference $port
        set_input_delay -min $unit_in_min -clock core_clk -reference_pin $unit_reference $port
    }
}
foreach port [all_outputs] {
    if {[get_name $port] in $block_ports} {
        set_output_delay -max $port_out_max -clock core_clk -reference_pin $unit_reference $port
        set_output_delay -min $port_out_min -clock core_clk -reference_pin $unit_reference $port
    } elseif {[get_name $port] in $through_ports} {
        set_output_delay -max [expr {$clock_period - $through_max}] -clock core_clk -reference_pin $unit_reference $port
        set_output_delay -min $unit_out_min -clock core_clk -reference_pin $unit_reference $port
    } else {
        set_output_delay -max $unit_out_max -clock core_clk -reference_pin $unit_reference $port
        set_output_delay -min $unit_out_min -clock core_clk -reference_pin $unit_reference $port
    }
}

# design rules
set_max_fanout 12 [current_design]
set_max_transition 320 [current_design]
