# Casiquiare-DBA timing constraints

# Set the core clock, times in ps
set clock_name core_clock
set clock_period 2353
create_clock -name $clock_name -period $clock_period [get_ports i_clk]

# Budget the ports as shares of the period
set input_max [expr { round($clock_period * 0.30) }]
set input_min [expr { round($clock_period * 0.05) }]
set output_max [expr { round($clock_period * 0.30) }]
set output_min 0

# Time every input against the core clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock $clock_name $data_inputs
set_input_delay -min $input_min -clock $clock_name $data_inputs

# Time every output against the core clock
set_output_delay -max $output_max -clock $clock_name [all_outputs]
set_output_delay -min $output_min -clock $clock_name [all_outputs]

# Model the neighbouring logic
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
