# times in ps

set clock_period 2083

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# The units hang on one balanced clock tree, so the ports between units, and
# between a unit and a sub-module laid out apart, are timed from the clock at
# one of the unit's own registers. The block's ports keep the clock at i_clk.
set unit_reference [lindex [all_registers -edge_triggered -clock_pins] 0]
if {[info exists ::env(UNIT)]} {
    set unit $::env(UNIT)
} else {
    set unit $::env(DESIGN_NAME)
}

# block ports, from the interface specification (Port timing)
set port_in_max 417
set port_in_min 30
set port_out_max 417
set port_out_min -30

# unit ports, from the microarchitecture (Unit boundary timing)
set unit_in_max 417
set unit_in_min 30
set unit_out_max [expr {$clock_period - 417}]
set unit_out_min -30
set through_max 834

# ports on a path that crosses a unit without a register, by unit: the
# crossing unit's outputs and the receiving unit's inputs
array set through_patterns {
    bcr_tr_interp {o_desc_pop o_phase_pop o_valid o_beat* o_side*}
    bcr_tr_timing {i_desc_pop i_phase_pop}
    bcr_tr_egress {i_valid i_beat* i_side*}
}

# ports of the block itself, where the unit has them, and the reset on its
# way to a sub-module laid out apart
set block_patterns {
    i_rst_n box_*_i_rst_n i_s_tvalid i_s_tdata* i_g_tvalid i_g_tdata* o_g_tready
    o_m_tvalid o_m_tdata* o_m_tuser* o_m_tlast o_srec_valid o_srec* o_erec_valid o_erec*
    i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*
    o_pready o_prdata* o_pslverr o_irq
}

proc port_names {patterns} {
    set names {}
    foreach pattern $patterns {
        foreach port [get_ports -quiet $pattern] {
            lappend names [get_name $port]
        }
    }
    return $names
}

set block_ports [port_names $block_patterns]
set through_ports {}
if {[info exists through_patterns($unit)]} {
    set through_ports [port_names $through_patterns($unit)]
}

foreach port [all_inputs -no_clocks] {
    if {[get_name $port] in $block_ports} {
        set_input_delay -max $port_in_max -clock core_clk $port
        set_input_delay -min $port_in_min -clock core_clk $port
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
        set_output_delay -max $port_out_max -clock core_clk $port
        set_output_delay -min $port_out_min -clock core_clk $port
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
