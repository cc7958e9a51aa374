# per-corner slack and the routing state of the finished block
set pzl_report $::env(REPORTS_DIR)/pzl_final.rpt
set pzl_file [open $pzl_report w]
puts $pzl_file "design $::env(DESIGN_NAME)"
close $pzl_file

foreach pzl_corner $::env(CORNERS) {
  set pzl_file [open $pzl_report a]
  puts $pzl_file "corner $pzl_corner"
  close $pzl_file
  report_checks -path_delay max -scenes $pzl_corner -format slack_only -digits 1 >> $pzl_report
  report_checks -path_delay min -scenes $pzl_corner -format slack_only -digits 1 >> $pzl_report
}

# a signal net with two or more pins and no wire is unrouted
set pzl_unrouted 0
set pzl_signal 0
foreach pzl_net [[ord::get_db_block] getNets] {
  if { [$pzl_net getSigType] ne "SIGNAL" } {
    continue
  }
  set pzl_pins [expr {[llength [$pzl_net getITerms]] + [llength [$pzl_net getBTerms]]}]
  if { $pzl_pins < 2 } {
    continue
  }
  incr pzl_signal
  if { [$pzl_net getWire] eq "NULL" } {
    incr pzl_unrouted
  }
}
# standard cells and macros, without fill, tap and other physical-only cells
set pzl_cells 0
set pzl_macros 0
set pzl_area 0.0
set pzl_dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach pzl_inst [[ord::get_db_block] getInsts] {
  set pzl_master [$pzl_inst getMaster]
  set pzl_type [$pzl_master getType]
  if { $pzl_type eq "BLOCK" } {
    incr pzl_macros
  } elseif { $pzl_type eq "CORE" } {
    incr pzl_cells
  } else {
    continue
  }
  set pzl_area [expr {$pzl_area + double([$pzl_master getWidth]) * [$pzl_master getHeight] / $pzl_dbu / $pzl_dbu}]
}

set pzl_file [open $pzl_report a]
puts $pzl_file "signal_nets $pzl_signal"
puts $pzl_file "unrouted_nets $pzl_unrouted"
puts $pzl_file "cells $pzl_cells"
puts $pzl_file "macros $pzl_macros"
puts $pzl_file [format "area %.1f" $pzl_area]
close $pzl_file
