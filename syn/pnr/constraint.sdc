# 333 MHz system clock, ASAP7 units are picoseconds
set clk_period 3000
set clk_setup_uncertainty 50
set clk_hold_uncertainty 20
set io_max 600
set io_min 10

# Reset tree behind the reset synchronizer
set reset_tree 150

create_clock -name clk -period $clk_period [get_ports clk]
# A hold check compares one clock edge with itself, so cycle-to-cycle jitter
# does not enter it. Hold keeps 20 ps for skew and on-chip variation, and
# setup keeps the full 50 ps.
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold $clk_hold_uncertainty [get_clocks clk]

# Port clock
# A unit's ports face flops of other units. The chip's clock tree is balanced
# to every leaf, so those flops see the clock at the same time as this unit's
# own flops do, whatever this unit's own tree adds. The port delays therefore
# refer to the clock as it arrives at one flop of this unit (the reference
# pin): before the clock tree that is the ideal edge, after it the propagated
# arrival at each corner. The reference is the first clock pin by name, so
# every stage of the flow picks the same one; the spread between it and the
# other flops is this unit's own clock skew.
set ref_names {}
foreach ref_pin [all_registers -clock_pins] {
  lappend ref_names [get_full_name $ref_pin]
}
set ref_pin [get_pins [lindex [lsort $ref_names] 0]]

# Port hold budget
# An input assumes its data change no earlier than io_min after the edge, and
# every output, the chip's own outputs included, must hold its data that long,
# so both sides of a boundary check the same figure. On ASAP7 at BC the
# fastest flop (DFFHQNx1, light load) has 31 ps from clock to output, and
# taking off the 20 ps allowed for skew between units leaves 11 ps, which we
# round down to 10 ps.
set_input_delay -max $io_max -clock clk -reference_pin $ref_pin [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk -reference_pin $ref_pin [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk -reference_pin $ref_pin [all_outputs]
set_output_delay -min [expr { -$io_min }] -clock clk -reference_pin $ref_pin [all_outputs]

# Reset
# Inside a unit rst_n is already synchronous to clk and is timed as data. It
# reaches the unit from the synchronizer flops through the chip's reset
# distribution tree, so its earliest arrival includes that tree as well.
set_input_delay -min [expr { $io_min + $reset_tree }] -clock clk -reference_pin $ref_pin [get_ports rst_n]
