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

# Reference of the port delays
# The flops that send to and take from these ports sit at the end of a clock
# tree as long as the design's own, so the port delays count from the clock
# at one of the design's flops (the first clock pin in name order), not from
# the clock port. With an ideal clock, as in synthesis, that pin sees the
# clock at time 0 and nothing changes. After clock tree synthesis the tree
# latency is added on both sides of a port path instead of only on the
# side inside the design. What stays unchecked is the skew between the tree
# of this design and the tree of its neighbour.
set ref_names {}
foreach ref_pin [all_registers -clock clk -edge_triggered -clock_pins] {
  lappend ref_names [get_full_name $ref_pin]
}
set ref_pin [get_pins [lindex [lsort $ref_names] 0]]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $ref_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $ref_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $ref_pin [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
