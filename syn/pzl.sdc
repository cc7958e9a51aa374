# times in ps and loads in fF, the units of the asap7 cell libraries
set clock_period 2778
set input_max [expr {0.2 * $clock_period}]
set input_min 20
set output_max [expr {0.2 * $clock_period}]
set output_min 20

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# The reset tree is unbuffered until placement, so the reset is left untimed
# here and checked after clock tree synthesis.
set_false_path -from [get_ports i_rst_n]
