# times in ps and loads in fF, the units of the asap7 cell libraries
set clock_period 2778

create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# The reset port is among these and takes the same budgets, because the reset is synchronous
# and its tree is timed like any other data path.
set data_inputs [all_inputs -no_clocks]

# Default budgets: a port of any other unit may face logic on both sides, so each side keeps
# 20 % of the period for the neighbour and both ends are timed against it.
set input_max [expr {0.2 * $clock_period}]
set output_max [expr {0.2 * $clock_period}]

# Hold budgets model the neighbour's clock tree, which the ideal clock at the ports leaves
# out. The figures are those of the routed control unit (make pnr-pzl_csr) at the fast
# corner (BC): the clock reaches its earliest register 46 ps after the edge, the fastest
# clock-to-output is 33 ps, and library hold times reach 14 ps. No wire is assumed.
# An input changes no earlier than a neighbour's earliest register can (46 + 33, rounded
# up to 80).
set input_min 80
# An output must hold until a neighbour's earliest register has taken it (46 + 14, rounded
# up to 62). The hold check adds the clock uncertainty, so no output changes before 112 ps,
# which keeps the input figure true for neighbours whose trees are a little shorter.
set output_min -62

set_input_delay -max $input_max -clock core_clk $data_inputs
set_input_delay -min $input_min -clock core_clk $data_inputs
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]

# Stage to stage: every bit of o_next and o_ring leaves a stage straight from a flop, so the
# period splits into a driver share, a wire allowance for the route between neighbouring
# stages, and the rest for the receiver's dependency select and entry decode. The three add
# up to exactly one period. The driver share holds the clock tree that the synthesis estimate
# puts in front of a stage's output flops (348 ps at 177,000 registers), their
# clock-to-output delay and the inverters that drive the port. A register with no other load
# needed 604 ps of it in the stage's estimate, so 625 leaves about 20 ps. The receiver gets
# the same tree back at its capture flops, so the tree cancels across the pair.
set driver_share 625
set wire_allowance 200
set boundary_input_max [expr {$driver_share + $wire_allowance}]
set boundary_output_max [expr {$clock_period - $driver_share}]

set boundary_inputs [get_ports -quiet {i_prev* i_ring*}]
set boundary_outputs [get_ports -quiet {o_next* o_ring*}]
if {[llength $boundary_inputs] > 0} {
  set_input_delay -max $boundary_input_max -clock core_clk $boundary_inputs
  set_input_delay -min $input_min -clock core_clk $boundary_inputs
}
if {[llength $boundary_outputs] > 0} {
  set_output_delay -max $boundary_output_max -clock core_clk $boundary_outputs
  set_output_delay -min $output_min -clock core_clk $boundary_outputs
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
