# tv_top timing constraints, ASAP7, times in ps and loads in fF

set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# Inputs and outputs take 30% of the period outside the block. The minimum
# input delay is the fastest external launch (5%), and the negative minimum
# output delay stands for the hold time of the external capture flop.
set input_delay_max [expr {0.30 * $clk_period}]
set input_delay_min [expr {0.05 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set output_delay_min -26

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
