# ============================================================================
# constraint.sdc : clock and port timing of one unit
# ============================================================================
set clock_period     1876
set clock_insertion  100
set input_max        375
set input_min        20
set output_max       375
set output_min       20

create_clock -name clk -period $clock_period [get_ports clk_i]

# Port delays are taken from a virtual clock that arrives as late as the unit's
# own clock tree, because in the block the flops on the far side of every port
# sit on that same tree.
create_clock -name clk_port -period $clock_period
set_clock_latency -source $clock_insertion [get_clocks clk_port]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay  -max $input_max  -clock clk_port $data_inputs
set_input_delay  -min $input_min  -clock clk_port $data_inputs
set_output_delay -max $output_max -clock clk_port [all_outputs]
set_output_delay -min $output_min -clock clk_port [all_outputs]

# In the block every unit's rst_ni is driven by the last flop of the top
# level's reset synchronizer, on the same clock tree as the unit, so its
# release is a synchronous edge. The port gets the delays of a data input,
# which times recovery and removal on every asynchronous reset pin.
set_input_delay  -max $input_max  -clock clk_port [get_ports rst_ni]
set_input_delay  -min $input_min  -clock clk_port [get_ports rst_ni]
