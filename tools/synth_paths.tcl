# Register paths of a netlist written by synth.tcl:
# gatesyn tools/synth_paths.tcl top T netlist N sdc S from PATTERNS to PATTERNS
# A pattern names register or macro pins (u_ctl.op_fill*/CLK); "all" takes every register.

set args_left $argv
while {[llength $args_left] > 0} {
  set args_left [lassign $args_left key value]
  set opt($key) $value
}
foreach key {top netlist sdc from to} {
  if {![info exists opt($key)]} {
    error "synth_paths.tcl: missing argument $key"
  }
}

source [file join [file dirname [info script]] synth_libs.tcl]
read_verilog $opt(netlist)
link_design -as_written $opt(top)
read_sdc $opt(sdc)

proc pins_of {patterns all} {
  if {$patterns eq "all"} {
    return $all
  }
  set pins {}
  foreach pattern $patterns {
    lappend pins {*}[get_pins -quiet $pattern]
  }
  return $pins
}

set starts [pins_of $opt(from) [all_registers -clock_pins]]
set ends [pins_of $opt(to) [all_registers -data_pins]]
puts "== paths from [llength $starts] start pins to [llength $ends] end pins"
if {[llength $starts] == 0 || [llength $ends] == 0} {
  error "synth_paths.tcl: no pins match"
}
report_checks -from $starts -to $ends
puts "== end"
