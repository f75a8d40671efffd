# Reset timing after placement

# Take back the reset exception of the constraints. The reset net has been
# buffered by now, and its release is synchronous to the clock, so recovery
# and removal are timed and repaired from clock tree synthesis on.
unset_path_exceptions -from [get_ports rst_ni]
