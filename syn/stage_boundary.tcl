# Two stage netlists joined at the stage bus and the config ring, buffered and timed as one
# design. The netlists name their modules pzl_stage_driver and pzl_stage_receiver; the
# environment gives the files, the driver's stage index, the constraints, the output folder
# and the LEF and Liberty files.

set driver $::env(PZL_DRIVER)
set receiver $::env(PZL_RECEIVER)
set driver_index $::env(PZL_DRIVER_INDEX)
set receiver_index [expr {$driver_index + 1}]
set out_dir $::env(PZL_OUT)

# port widths, from the driver's declarations
proc port_width {file name} {
  set fh [open $file r]
  set width 0
  while {[gets $fh line] >= 0} {
    if {[regexp "^\\s*(input|output)\\s+\\\[(\\d+):0\\\]\\s+$name;" $line -> dir msb]} {
      set width [expr {$msb + 1}]
      break
    }
    if {[regexp {^\s*(assign|wire|[A-Za-z0-9_]+_ASAP7)} $line]} {
      break
    }
  }
  close $fh
  if {$width == 0} {
    error "no declaration of port $name in $file"
  }
  return $width
}

set bus_w [port_width $driver i_prev]
set ring_w [port_width $driver i_ring]
set index_w [port_width $driver i_stage_id]

# wrapper with both stage indexes tied
set fh [open $out_dir/pzl_stage_pair.v w]
puts $fh "module pzl_stage_pair (i_clk, i_rst_n, i_prev, o_next, i_ring, o_ring);"
puts $fh "  input i_clk;"
puts $fh "  input i_rst_n;"
puts $fh "  input \[[expr {$bus_w - 1}]:0\] i_prev;"
puts $fh "  output \[[expr {$bus_w - 1}]:0\] o_next;"
puts $fh "  input \[[expr {$ring_w - 1}]:0\] i_ring;"
puts $fh "  output \[[expr {$ring_w - 1}]:0\] o_ring;"
puts $fh "  wire \[[expr {$bus_w - 1}]:0\] boundary_bus;"
puts $fh "  wire \[[expr {$ring_w - 1}]:0\] boundary_ring;"
puts $fh "  pzl_stage_driver u_driver (.i_clk(i_clk), .i_rst_n(i_rst_n),\
    .i_stage_id($index_w'd$driver_index), .i_prev(i_prev), .o_next(boundary_bus),\
    .i_ring(i_ring), .o_ring(boundary_ring));"
puts $fh "  pzl_stage_receiver u_receiver (.i_clk(i_clk), .i_rst_n(i_rst_n),\
    .i_stage_id($index_w'd$receiver_index), .i_prev(boundary_bus), .o_next(o_next),\
    .i_ring(boundary_ring), .o_ring(o_ring));"
puts $fh "endmodule"
close $fh

# design
foreach lef $::env(PZL_LEFS) {
  read_lef $lef
}
foreach lib $::env(PZL_LIBS) {
  read_liberty $lib
}
read_verilog $driver
read_verilog $receiver
read_verilog $out_dir/pzl_stage_pair.v
link_design pzl_stage_pair
read_sdc $::env(PZL_SDC)

# Nothing is placed, so every wire counts as zero length. The synthesized netlists carry no
# buffer trees, and their high-fanout nets are buffered for pin load before timing.
repair_design -pre_placement

set crossing [get_nets {boundary_bus* boundary_ring*}]
set report $out_dir/boundary_timing.txt
set fh [open $report w]
puts $fh "bus width $bus_w, ring width $ring_w"
puts $fh "instances [llength [get_cells *]] after buffering"
close $fh
report_checks -through $crossing -path_delay max -group_path_count 20 -format end >> $report
report_checks -through $crossing -path_delay max -fields {slew cap fanout} -digits 1 >> $report
report_checks -path_delay max -group_path_count 5 -format end >> $report
report_check_types -max_slew -max_capacitance -max_fanout >> $report

# worst setup slack through the join and over the whole pair, last in the report for the check
set fh [open $report a]
puts $fh "slack_join"
close $fh
report_checks -through $crossing -path_delay max -format slack_only -digits 1 >> $report
set fh [open $report a]
puts $fh "slack_pair"
close $fh
report_checks -path_delay max -format slack_only -digits 1 >> $report
