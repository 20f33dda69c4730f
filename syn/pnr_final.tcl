# ============================================================================
# pnr_final.tcl : corner timing, limits and routing counts at the end
# ============================================================================

set layout_report [open $::env(REPORTS_DIR)/6_layout.rpt w]
set layout_block [ord::get_db_block]
set layout_dbu [$layout_block getDefUnits]

# Worst path of one check at one corner as a report line
proc layout_worst_path {corner label delay args} {
  set path [lindex [find_timing_paths {*}$args -scenes $corner -path_delay $delay \
      -sort_by_slack -group_path_count 1] 0]
  if {$path eq ""} {
    return "$corner $label none"
  }
  return [format "%s %s %.1f %s %s" $corner $label [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
}

# Worst path of each check at each corner
puts $layout_report "== timing"
foreach layout_corner $::env(CORNERS) {
  foreach {layout_check layout_delay} {setup max hold min} {
    puts $layout_report [layout_worst_path $layout_corner $layout_check $layout_delay]
  }
}

# Worst hold path from the inputs into the registers and from the registers
# to the outputs at each corner. The macros are among the registers, and the
# reset pins among their data pins. A path from an input straight to an
# output belongs to neither side.
puts $layout_report "== port_hold"
set layout_data_inputs [all_inputs -no_clocks]
set layout_register_data [all_registers -data_pins]
set layout_register_clocks [all_registers -clock_pins]
set layout_outputs [all_outputs]
foreach layout_corner $::env(CORNERS) {
  puts $layout_report [layout_worst_path $layout_corner input min \
      -from $layout_data_inputs -to $layout_register_data]
  puts $layout_report [layout_worst_path $layout_corner output min \
      -from $layout_register_clocks -to $layout_outputs]
}

# Pin rows of the limit checks of one corner, from a report that is kept. A
# line that is not a row, a title or a rule is passed on as unread, so that
# the report reader fails on it rather than count too few pins.
proc layout_limit_rows {report_file corner violators} {
  set options [list -max_slew -max_capacitance -scenes $corner]
  if {$violators} {
    lappend options -violators
  }
  report_check_types {*}$options > $report_file

  set rows [dict create max_slew {} max_capacitance {}]
  set unread {}
  set check ""
  set handle [open $report_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "max slew"} {
      set check max_slew
    } elseif {$line eq "max capacitance"} {
      set check max_capacitance
    } elseif {$check ne "" && [regexp \
        {^(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((MET|VIOLATED)\)$} \
        $line -> pin limit value slack state]} {
      dict lappend rows $check [list $pin $limit $value $slack $state]
    } elseif {$line ne "" && ![regexp {^(Pin\s.*Slack|-+)$} $line]} {
      lappend unread $line
    }
  }
  close $handle
  return [list $rows $unread]
}

# Slew and load limits at each corner
puts $layout_report "== limits"
foreach layout_corner $::env(CORNERS) {
  set layout_stem $::env(REPORTS_DIR)/6_limits_${layout_corner}
  lassign [layout_limit_rows ${layout_stem}_worst.rpt $layout_corner 0] layout_worst layout_unread
  lassign [layout_limit_rows ${layout_stem}.rpt $layout_corner 1] layout_violators layout_more_unread
  lappend layout_unread {*}$layout_more_unread

  foreach layout_check {max_slew max_capacitance} {
    if {[llength $layout_unread] > 0} {
      puts $layout_report "$layout_corner $layout_check unread: [lindex $layout_unread 0]"
      continue
    }
    if {[llength [dict get $layout_worst $layout_check]] != 1} {
      puts $layout_report "$layout_corner $layout_check none"
      continue
    }

    # Failing pins and the worst pin
    set layout_count 0
    foreach layout_row [dict get $layout_violators $layout_check] {
      if {[lindex $layout_row 4] ne "VIOLATED"} {
        set layout_count "unread: [join $layout_row]"
        break
      }
      incr layout_count
    }
    lassign [lindex [dict get $layout_worst $layout_check] 0] layout_pin layout_limit layout_value layout_slack
    puts $layout_report [format "%s %s %s %.2f %.2f %s" $layout_corner $layout_check $layout_count \
        $layout_slack $layout_limit $layout_pin]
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
