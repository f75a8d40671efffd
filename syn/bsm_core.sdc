# Boyle-SMT constraints, units of the ASAP7 libraries (ps)

set clock_period 2353
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

create_clock -name core_clk -period $clock_period [get_ports clk_i]

# Jitter counts against setup only, because a hold check launches and
# captures on the same edge. Hold keeps a margin of 20 ps.
set_clock_uncertainty -setup 50 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Time every port but the clock
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock core_clk $inputs
set_input_delay -min $input_min -clock core_clk $inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# The core's interrupt wires may come from another clock domain and enter
# through two-flop synchronizers, so they are not timed. The fetch port marks
# the core, because the CSR unit has the same names for the synchronized
# wires, and a unit run times those.
set core_irq_ports [get_ports -quiet {irq_timer_i* irq_software_i* irq_external_i*}]
if {[llength [get_ports -quiet ifetch_rsp_valid_i]] > 0 && [llength $core_irq_ports] > 0} {
  set_false_path -from $core_irq_ports
}

# The reset net is buffered only after placement, so its recovery and removal
# checks are left out until then. The layout takes this exception back once
# the cells are placed. The register file has no reset port.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
