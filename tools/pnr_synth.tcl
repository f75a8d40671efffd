# Synthesis of one unit for layout
#
# argv: top, file list, constraints, output folder

lassign $argv top file_list constraints out_dir
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

file mkdir $out_dir

# Read the slow-corner cells, then the macros
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
  [list $lib_dir/fakeram_256x64.lib $lib_dir/fakeram7_256x32.lib \
     $lib_dir/fakeregfile_128x64.lib]]
read_liberty $libs
if {[info exists ::env(PNR_CORES)]} {
  set_thread_count $::env(PNR_CORES)
}

# Keep off the cells that the layout platform bars
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Registers keep their polarity, so that the routed netlist can be paired
# with the reference register by register.
set_design_rules -same_polarity

set sources [list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend sources $line }
}
read_rtl -top $top -define BSM_ASAP7_MACROS {*}$sources
link_design $top
read_sdc $constraints

# Keep the unit's safety registers apart. Synthesis would otherwise join the
# map copies and the fatal rails, which are equal or complementary from reset
# on, and the equivalence check cannot tell.
source [file join [file dirname [info script]] safety_keep.tcl]
keep_safety_registers syn/safety_registers.txt [string range $top 4 end]

# Write the reference for the equivalence check
write_reference -findings $out_dir/ref.findings $out_dir/ref.v

synthesize -stages $out_dir/stages
report_worst_slack -max > $out_dir/worst_slack.rpt
report_checks -path_delay max -group_count 10 > $out_dir/timing_max.rpt
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
write_register_record $out_dir/registers.rpt
write_verilog $out_dir/$top.v
