# Read and link one build as synthesis does, to report reads past the end of an array
#
# argv: top, file list, extra defines

lassign $argv top file_list
set defines [lrange $argv 2 end]

# Link the macro build to the macros' Liberty files, as synthesis does
if {"BSM_ASAP7_MACROS" in $defines} {
  set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
  read_liberty [list $lib_dir/fakeram_256x64.lib $lib_dir/fakeram7_256x32.lib \
    $lib_dir/fakeregfile_128x64.lib]
}

set sources [list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend sources $line }
}
set define_args [list]
foreach define $defines { lappend define_args -define $define }
read_rtl -top $top {*}$define_args {*}$sources
link_design $top
