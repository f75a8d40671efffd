# Synthesis of one build at the slow corner
#
# argv: top, file list, constraints, output folder, extra defines

lassign $argv top file_list constraints out_dir
set defines [lrange $argv 4 end]
set threads 3
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}
set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM

file mkdir $out_dir

# Read the slow-corner cells of one threshold flavour, then the macros
set libs [concat \
  [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] \
  [list $lib_dir/fakeram_256x64.lib $lib_dir/fakeram7_256x32.lib \
     $lib_dir/fakeregfile_128x64.lib]]
read_liberty $libs
set_thread_count $threads

set sources [list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend sources $line }
}
set define_args [list]
foreach define $defines { lappend define_args -define $define }
# Keep every module as a group of cells for the per-unit counts. Logic is
# still optimised across the module borders.
set_keep_hierarchy -all -across

read_rtl -top $top {*}$define_args {*}$sources
link_design $top
read_sdc $constraints

# Keep the safety registers of every unit apart, as pnr_synth.tcl does
source [file join [file dirname [info script]] safety_keep.tcl]
keep_safety_registers syn/safety_registers.txt ""

synthesize
report_worst_slack -max > $out_dir/worst_slack.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_delay max -group_count 10 > $out_dir/timing_max.rpt
report_checks -path_delay max -group_count 100000 -slack_max 0 -format end > $out_dir/failing_endpoints.rpt
report_cell_usage > $out_dir/cells.rpt
report_results > $out_dir/results.rpt
write_register_record $out_dir/registers.rpt
write_verilog $out_dir/$top.v
