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

# reset paths from i_rst_n, with the count of timed endpoints against the endpoints it reaches
set pzl_reset [get_ports -quiet i_rst_n]
set pzl_file [open $pzl_report a]
if { [llength $pzl_reset] == 0 } {
  puts $pzl_file "reset_port none"
} else {
  # the port itself is no endpoint of its own paths
  set pzl_reached 0
  foreach pzl_pin [get_fanout -from $pzl_reset -endpoints_only -flat] {
    if { [get_full_name $pzl_pin] ne "i_rst_n" } {
      incr pzl_reached
    }
  }
  puts $pzl_file "reset_endpoints $pzl_reached"
  foreach pzl_corner $::env(CORNERS) {
    foreach {pzl_kind pzl_delay} {setup max hold min} {
      set pzl_slacks {}
      foreach pzl_end [find_timing_paths -from $pzl_reset -path_delay $pzl_delay -scenes $pzl_corner \
          -group_path_count 1000000 -endpoint_path_count 1] {
        lappend pzl_slacks [expr {[$pzl_end slack] * 1e12}]
      }
      if { [llength $pzl_slacks] == 0 } {
        puts $pzl_file "reset_$pzl_kind $pzl_corner untimed 0"
      } else {
        puts $pzl_file [format "reset_%s %s %.1f %d" $pzl_kind $pzl_corner \
          [tcl::mathfunc::min {*}$pzl_slacks] [llength $pzl_slacks]]
      }
    }
  }
}
close $pzl_file

# clock tree and register figures behind the ports' minimum delays, in ps
set pzl_lines {}
foreach pzl_corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $pzl_corner
  set pzl_text [sta::redirect_string_end]
  set pzl_early {}
  set pzl_late {}
  foreach {pzl_all pzl_min pzl_max} [regexp -all -inline -line {^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency\s*$} $pzl_text] {
    lappend pzl_early $pzl_min
    lappend pzl_late $pzl_max
  }
  if { [llength $pzl_early] > 0 } {
    lappend pzl_lines [format "clock_latency %s %.1f %.1f" $pzl_corner \
      [tcl::mathfunc::min {*}$pzl_early] [tcl::mathfunc::max {*}$pzl_late]]
  }

  # largest library hold time over the worst hold path of every register endpoint
  set pzl_hold {}
  foreach pzl_end [find_timing_paths -path_delay min -scenes $pzl_corner \
      -group_path_count 1000000 -endpoint_path_count 1] {
    if { [$pzl_end is_check] } {
      lappend pzl_hold [expr {[$pzl_end margin] * 1e12}]
    }
  }
  if { [llength $pzl_hold] > 0 } {
    lappend pzl_lines [format "hold_time_max %s %.1f" $pzl_corner [tcl::mathfunc::max {*}$pzl_hold]]
  }
}

# earliest clock-to-output of any register, which the fast corner sets
set pzl_clock_to_output {}
foreach pzl_reg [all_registers -edge_triggered] {
  set pzl_clock_pin [get_pins -quiet -of_objects $pzl_reg -filter "is_clock"]
  if { [llength $pzl_clock_pin] != 1 } {
    continue
  }
  set pzl_edge [get_property $pzl_clock_pin arrival_min_rise]
  foreach pzl_out [get_pins -of_objects $pzl_reg -filter "direction == output"] {
    foreach pzl_dir {rise fall} {
      set pzl_arrival [get_property $pzl_out arrival_min_$pzl_dir]
      if { $pzl_arrival ne "" && $pzl_edge ne "" } {
        lappend pzl_clock_to_output [expr {$pzl_arrival - $pzl_edge}]
      }
    }
  }
}
if { [llength $pzl_clock_to_output] > 0 } {
  lappend pzl_lines [format "clock_to_output_min %.1f" [tcl::mathfunc::min {*}$pzl_clock_to_output]]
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
foreach pzl_line $pzl_lines {
  puts $pzl_file $pzl_line
}
close $pzl_file
