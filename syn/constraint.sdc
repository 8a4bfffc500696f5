set clk_period 2083
set input_max [expr {0.30 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min 0.0

create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]

# port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
