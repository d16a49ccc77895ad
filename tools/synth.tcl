# Synthesis of one module at the slow corner: gatesyn tools/synth.tcl top T files F sdc S out D
# [stages DIR] [param NAME=VALUE]

set params {}
set args_left $argv
while {[llength $args_left] > 0} {
  set args_left [lassign $args_left key value]
  if {$key eq "param"} {
    lappend params $value
  } else {
    set opt($key) $value
  }
}
foreach key {top files sdc out} {
  if {![info exists opt($key)]} {
    error "synth.tcl: missing argument $key"
  }
}
set threads [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 4}]
set seed [expr {[info exists env(SYNTH_SEED)] ? $env(SYNTH_SEED) : 0}]

# File list, in the format of rtl/*.f, with paths from the repository root
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set words [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  while {[llength $words] > 0} {
    set words [lassign $words word]
    if {$word eq "-f"} {
      set words [lassign $words nested]
      lappend files {*}[read_file_list $nested]
    } else {
      lappend files $word
    }
  }
  return $files
}

source [file join [file dirname [info script]] synth_libs.tcl]

# Design
set read_options [list -top $opt(top) -define LBS_RAM_MACROS=1]
foreach param $params {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}[read_file_list $opt(files)]
set_design_rules -same_polarity
set_layout_estimate -figures {pin_trees 4}
set_thread_count $threads

read_sdc $opt(sdc)
# The netlist depends on the seed and the inputs alone, not on the thread count
if {[info exists opt(stages)]} {
  synthesize -seed $seed -stages $opt(stages)
} else {
  synthesize -seed $seed
}

# Reports, each under a line that starts with "=="
puts "== results"
report_results

puts "== estimate"
report_estimate -path_count 4

puts "== memories"
report_memories

puts "== cells"
report_cell_usage -flat

# Endpoints grouped by name with the bit indices taken out, so that a word or an array of
# registers shows as one group with its worst endpoint
proc group_name {name} {
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

set endpoints [concat [all_registers -data_pins] [all_outputs]]
set macros [get_cells -quiet -filter "is_macro == true" *]
if {[llength $macros] > 0} {
  lappend endpoints {*}[get_pins -quiet -of_objects $macros -filter "direction == input"]
}
array set group_slack {}
array set group_count {}
array set group_pin {}
foreach endpoint $endpoints {
  set slack [get_property $endpoint slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set group [group_name [get_full_name $endpoint]]
  if {![info exists group_slack($group)]} {
    set group_slack($group) $slack
    set group_pin($group) $endpoint
    set group_count($group) 0
  } elseif {$slack < $group_slack($group)} {
    set group_slack($group) $slack
    set group_pin($group) $endpoint
  }
  if {$slack < 0} {
    incr group_count($group)
  }
}
set ranked {}
foreach group [array names group_slack] {
  lappend ranked [list $group $group_slack($group)]
}
set ranked [lsort -real -index 1 $ranked]

puts "== groups"
puts [format "%12s  %8s  %s" "worst slack" "failing" "endpoint group"]
foreach entry [lrange $ranked 0 99] {
  lassign $entry group slack
  puts [format "%12.1f  %8d  %s" $slack $group_count($group) $group]
}

puts "== paths"
foreach entry [lrange $ranked 0 39] {
  lassign $entry group slack
  if {$slack >= 0 && $entry ne [lindex $ranked 0]} {
    break
  }
  report_checks -to $group_pin($group)
}

# Worst path that starts and ends at a register or a macro, the figure a unit run is judged by
puts "== registers"
set register_starts [concat [all_registers -clock_pins] $macros]
set register_ends [all_registers -data_pins]
if {[llength $macros] > 0} {
  lappend register_ends {*}[get_pins -quiet -of_objects $macros -filter "direction == input"]
}
report_checks -from $register_starts -to $register_ends

file mkdir $opt(out)
write_netlist [file join $opt(out) $opt(top).v]
puts "== end"
