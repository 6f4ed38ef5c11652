# times in ps

set clock_period 2083

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# port budget
# The specification gives no port timing, so a neighbour with registered ports
# is assumed and a fifth of the period is left outside the block on each side.
set port_delay [expr {0.2 * $clock_period}]

set data_inputs [get_ports {i_s_tvalid i_s_tdata* i_s_tuser* i_s_tlast i_m_tready i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]

set_input_delay -max $port_delay -clock core_clk $data_inputs
set_input_delay -min 0 -clock core_clk $data_inputs
set_output_delay -max $port_delay -clock core_clk [all_outputs]
set_output_delay -min 0 -clock core_clk [all_outputs]

# i_rst_n is left without a port delay, so its paths are not timed until
# placement builds the reset tree for timing.

# design rules
# Synthesis builds buffer trees only under limits on the design, so these are
# given here to keep the netlist's own timing close to a repaired layout. The
# transition limit is the cell library's own.
set_max_fanout 12 [current_design]
set_max_transition 320 [current_design]
