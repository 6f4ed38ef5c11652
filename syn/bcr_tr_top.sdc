# times in ps

set clock_period 2083

create_clock -name core_clk -period $clock_period [get_ports i_clk]

# port timing, from the specification, as for Bursa-CR
set input_max 417
set input_min 30
set output_max 417
set output_min -30

set data_inputs [get_ports {i_s_tvalid i_s_tdata* i_g_tvalid i_g_tdata* i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]

set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# i_rst_n is left without a port delay in synthesis, because its tree is
# built only at placement.

# design rules, those of the other blocks
set_max_fanout 12 [current_design]
set_max_transition 320 [current_design]
