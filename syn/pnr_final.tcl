# ============================================================================
# pnr_final.tcl : corner timing and routing counts after the last step
# ============================================================================

set layout_report [open $::env(REPORTS_DIR)/6_layout.rpt w]
set layout_block [ord::get_db_block]
set layout_dbu [$layout_block getDefUnits]

# Worst path of each check at each corner
puts $layout_report "== timing"
foreach layout_corner $::env(CORNERS) {
  foreach {layout_check layout_delay} {setup max hold min} {
    set layout_path [lindex [find_timing_paths -corner $layout_corner -path_delay $layout_delay \
        -sort_by_slack -group_path_count 1] 0]
    if {$layout_path eq ""} {
      puts $layout_report "$layout_corner $layout_check none"
      continue
    }
    puts $layout_report [format "%s %s %.1f %s %s" $layout_corner $layout_check \
        [get_property $layout_path slack] \
        [get_full_name [get_property $layout_path startpoint]] \
        [get_full_name [get_property $layout_path endpoint]]]
  }
}

# Cells, fill and taps left out
puts $layout_report "== design"
set layout_physical [find_physical_only_masters]
set layout_cells 0
set layout_macros 0
set layout_cell_area 0.0
foreach layout_inst [$layout_block getInsts] {
  set layout_master [$layout_inst getMaster]
  if {[lsearch -exact $layout_physical [$layout_master getName]] >= 0} {
    continue
  }
  incr layout_cells
  if {[$layout_master isBlock]} {
    incr layout_macros
  }
  set layout_cell_area [expr {$layout_cell_area + double([$layout_master getWidth]) * [$layout_master getHeight]}]
}
set layout_core [$layout_block getCoreArea]
set layout_core_area [expr {double([$layout_core dx]) * [$layout_core dy]}]
puts $layout_report "cells $layout_cells"
puts $layout_report "macros $layout_macros"
puts $layout_report [format "core_area_um2 %.1f" [expr {$layout_core_area / $layout_dbu / $layout_dbu}]]
puts $layout_report [format "utilization_percent %.1f" [expr {100.0 * $layout_cell_area / $layout_core_area}]]

# Signal nets with two or more pins and no wire are unrouted
puts $layout_report "== routing"
set layout_nets 0
set layout_unrouted 0
foreach layout_net [$layout_block getNets] {
  if {[$layout_net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$layout_net getITerms]] + [llength [$layout_net getBTerms]] < 2} {
    continue
  }
  incr layout_nets
  if {[$layout_net getWire] eq "NULL"} {
    incr layout_unrouted
  }
}
puts $layout_report "nets $layout_nets"
puts $layout_report "unrouted $layout_unrouted"
close $layout_report
