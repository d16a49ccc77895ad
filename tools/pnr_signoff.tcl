# Sign-off figures of a routed unit, run by laypnr after the flow's final report

set signoff_file [file join $::env(REPORTS_DIR) signoff.txt]
set out [open $signoff_file w]

# Cells and area
set block [ord::get_db_block]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area_um2 %.1f" [expr {$cell_area / $dbu / $dbu}]]
puts $out [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

# Routing: every net with two or more pins must have a wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $out "nets_routed $routed"
puts $out "nets_unrouted $unrouted"

# Worst setup and hold slack of each corner, and the clock latency at the registers
proc worst_slack {corner delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
  if {[llength $paths] == 0} {
    return "none"
  }
  return [sta::format_time [[lindex $paths 0] slack] 1]
}

foreach corner {WC BC} {
  puts $out "setup_ws_$corner [worst_slack $corner max]"
  puts $out "hold_ws_$corner [worst_slack $corner min]"
  set paths [find_timing_paths -path_delay min -corner $corner -to [all_registers -data_pins] \
    -sort_by_slack -group_path_count 1]
  if {[llength $paths] > 0} {
    puts $out "clock_latency_$corner [sta::format_time [[lindex $paths 0] target_clk_delay] 1]"
  }
}
puts $out "setup_violations [sta::endpoint_violation_count max]"
puts $out "hold_violations [sta::endpoint_violation_count min]"
close $out
puts "wrote $signoff_file"
