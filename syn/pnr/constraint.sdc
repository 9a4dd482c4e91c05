# 333 MHz system clock, ASAP7 units are picoseconds
set clk_period 3000
set clk_uncertainty 50
set io_max 600
set io_min 50

# Clock tree delay of the neighbouring units, and the reset tree behind the
# reset synchronizer
set tree_latency 150
set reset_tree 150

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty $clk_uncertainty [get_clocks clk]

# Port clock
# A unit's ports face flops of other units on the same clock tree. Timed
# against clk at the port, every input hold check would have to make up this
# unit's whole insertion delay (about 190 to 230 ps at BC for the validation
# table), so the ports refer to a virtual clock with a tree latency of its own.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $tree_latency [get_clocks clk_io]
set_clock_uncertainty $clk_uncertainty [get_clocks clk_io]

# Every data port gets a minimum and a maximum delay
set_input_delay -max $io_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# Reset
# Inside a unit rst_n is already synchronous to clk and is timed as data. It
# reaches the unit from the synchronizer flops through the chip's reset
# distribution tree, so its earliest arrival includes that tree as well.
set_input_delay -min [expr { $io_min + $reset_tree }] -clock clk_io [get_ports rst_n]
