# Timing from the clock tree on

# Take back the reset exception of the constraints. The reset net has been
# buffered by now, and its release is synchronous to the clock, so recovery
# and removal are timed and repaired from clock tree synthesis on.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}

# Count the port delays of the constraints from the clock's arrival at a
# register of the block, at each corner. The registers on the other side of
# the ports sit on a tree like this one, and counted from the ideal edge the
# 20 ps minimum input delay failed hold at every registered input. Any
# register serves, because the tree's skew is a few picoseconds.
set reference [lindex [lsort [lmap pin [all_registers -clock_pins] {get_full_name $pin}]] 0]
puts "tree_timing: port delays count from the clock at $reference"
set reference [get_pins $reference]
set period [get_property [get_clocks core_clk] period]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
unset_input_delay -clock core_clk $inputs
unset_output_delay -clock core_clk $outputs
set_input_delay -max [expr {0.30 * $period}] -clock core_clk -reference_pin $reference $inputs
set_input_delay -min 20 -clock core_clk -reference_pin $reference $inputs
set_output_delay -max [expr {0.30 * $period}] -clock core_clk -reference_pin $reference $outputs
set_output_delay -min 20 -clock core_clk -reference_pin $reference $outputs
