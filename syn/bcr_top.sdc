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

# i_rst_n has no port delay before placement, so its paths are not timed. The
# reset net is unbuffered until then and its fan-out would set the worst slack.
