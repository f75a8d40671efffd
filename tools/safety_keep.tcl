# Keep of the listed safety registers

# Turn a pattern of the list into a regular expression. As in
# register_record.py, * is any text, and the pattern matches a whole name or
# the part of it behind an instance.
proc safety_pattern_regexp {text} {
  set parts [list]
  foreach part [split $text *] {
    lappend parts [regsub -all {[][\\.^$|?+(){}]} $part {\\&}]
  }
  return "(?:^|\\.)[join $parts .*]\$"
}

# Read the lines of one unit, or of all units for an empty unit
proc safety_read_list {path unit} {
  set lines [list]
  set channel [open $path]
  set number 0
  while {[gets $channel line] >= 0} {
    incr number
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} { continue }
    if {![regexp {^(\S+)\s+(\S+)\s+\S} $line -> line_unit text]} {
      close $channel
      error "$path:$number: expected unit, register and reason"
    }
    if {$unit eq "" || $line_unit eq $unit} {
      lappend lines [list $number $line_unit $text]
    }
  }
  close $channel
  return $lines
}

# Put dont_touch on every register bit that a line of the list names. A call
# that names every register of a group of equal ones lets synthesis join
# them, so each bit gets a call of its own. The cells go in as objects, so
# that no net of the same name loses its buffers.
proc keep_safety_registers {path unit} {
  set lines [safety_read_list $path $unit]
  if {[llength $lines] == 0} {
    puts "registers: no line of $path names $unit"
    return
  }

  # Name each register as the record does
  set names [dict create]
  foreach cell [all_registers -cells] {
    set name [string map {/ .} [get_full_name $cell]]
    regsub {\$_[A-Z0-9_]*_$} $name {} name
    dict set names $cell $name
  }

  # Keep the matching bits, and stop on a line that matches none
  set missing [list]
  foreach line $lines {
    lassign $line number line_unit text
    set pattern [safety_pattern_regexp $text]
    set count 0
    dict for {cell name} $names {
      if {[regexp -- $pattern $name]} {
        set_dont_touch $cell
        incr count
      }
    }
    puts [format "registers: %-12s %-38s %6d bits kept apart" $line_unit $text $count]
    if {$count == 0} { lappend missing "$path:$number: $text" }
  }
  if {[llength $missing] > 0} {
    error "no register matches [join $missing {, }]"
  }
}
