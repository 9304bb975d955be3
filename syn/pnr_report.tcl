# ============================================================================
# pnr_report.tcl : per-corner slack and routing figures
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_$::env(DESIGN_NICKNAME)_figures.rpt w]

# Slack per corner
foreach corner $::env(CORNERS) {
  foreach {name side} {setup -max hold -min} {
    puts $report [format "%s_wns %s %.2f" $name $corner [worst_slack $side -corner $corner]]
    puts $report [format "%s_tns %s %.2f" $name $corner [total_negative_slack $side -corner $corner]]
  }
}

# Reset paths per reset port
# A count of zero means the cut of that port or the clear arcs did not reach
# this stage. A pin named by a -to exception can end two paths, its recovery
# check and the exception's own endpoint, so endpoints are counted once.
proc worst_of { paths } {
  set worst 1e30
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return $worst
}

proc endpoint_count { paths } {
  set endpoints [dict create]
  foreach path $paths {
    dict set endpoints [get_full_name [get_property $path endpoint]] 1
  }
  return [dict size $endpoints]
}

set async_pins [all_registers -async_pins]
foreach port $::env(RESET_PORTS) {
  foreach {name side pins} [list \
    reset_recovery max $async_pins \
    reset_removal  min $async_pins \
    reset_output   max [all_outputs]] {
    set paths [find_timing_paths -from [get_ports $port] -to $pins -path_delay $side \
                 -group_path_count 100000 -endpoint_path_count 1]
    puts $report [format "%s %s %d %.2f" $name $port [endpoint_count $paths] [worst_of $paths]]
  }
}

# Routing
set block [ord::get_db_block]
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"
puts $report "design_is_routed [design_is_routed]"

# Area and cells
# Fill, tap and other cells without logic are left out of the cell count and
# the cell area.
set physical_only [find_physical_only_masters]
set micron [$block getDbUnitsPerMicron]
set cell_area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical_only } {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]
puts $report [format "cells %d" $cells]
puts $report [format "cell_area_um2 %.1f" $cell_area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "utilization_pct %.1f" [expr {100.0 * $cell_area / $core_area}]]

close $report
