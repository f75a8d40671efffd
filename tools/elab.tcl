# Read and link one build as synthesis does, to report reads past the end of an array
#
# argv: top, file list

lassign $argv top file_list

set sources [list]
foreach line [split [read [open $file_list]] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} { lappend sources $line }
}
read_rtl -top $top {*}$sources
link_design $top
