# asap7 library times are in picoseconds
set clock_period 2500
set lsq_output_delay_max 1900
set outer_delay_max 600
set delay_min 50

# l1d port budget, shared with the LSQ's constraints
set l1d_launch_max 150
set l1d_wire_max 30

# worst transition at the LSQ's L1D-facing pins in its routed layout build at WC, rounded up
set lsq_transition_max 65

# other inputs driven by BUFx2, outputs loaded by four BUFx2 inputs (A pin 0.5065 fF in the RVT SS INVBUF library)
set port_driver BUFx2_ASAP7_75t_R
set port_load [expr {4 * 0.5065}]

create_clock -name clk -period $clock_period [get_ports clk]

# margin for the clock tree and wires that synthesis does not see
set_clock_uncertainty -setup 50 [get_clocks clk]

# lsq side
set lsq_inputs [get_ports -filter "direction == input" {l1ld* l1st* l1at* coh_*}]
set lsq_outputs [get_ports -filter "direction == output" {l1ld* l1fill* l1st* l1at* coh_*}]

# The LSQ's constraints hold these ports to l1d_launch_max from its register clock pins, and that time
# holds the LSQ's own output drivers. They arrive here after that and the wire, and their drivers are
# modelled by their transition alone, not by a driving cell, so that no driver delay is counted twice.
set_input_delay -clock clk -max [expr {$l1d_launch_max + $l1d_wire_max}] $lsq_inputs
set_input_delay -clock clk -min $delay_min $lsq_inputs

# The LSQ times its inputs from 600 ps after the edge, so the load-port readies and every other
# output that it reads must be valid by then, 1,900 ps before the capturing edge.
set_output_delay -clock clk -max $lsq_output_delay_max $lsq_outputs
set_output_delay -clock clk -min $delay_min $lsq_outputs

# l2 channels and register port
# 600 ps each way, the budget that the LSQ gives its own neighbours and its register port.
set outer_inputs [get_ports -filter "direction == input" {acq_* gnt_* gack_* snp_* srsp_* wb_* wback_* reg_*}]
set outer_outputs [get_ports -filter "direction == output" {acq_* gnt_* gack_* snp_* srsp_* wb_* reg_* l1d_err}]
set_input_delay -clock clk -max $outer_delay_max $outer_inputs
set_input_delay -clock clk -min $delay_min $outer_inputs
set_output_delay -clock clk -max $outer_delay_max $outer_outputs
set_output_delay -clock clk -min $delay_min $outer_outputs
set_input_delay -clock clk -max $outer_delay_max [get_ports rst_n]
set_input_delay -clock clk -min $delay_min [get_ports rst_n]

set other_inputs {}
foreach port [all_inputs] {
  if {$port ni $lsq_inputs && $port ne [get_ports clk]} {
    lappend other_inputs $port
  }
}
set_input_transition $lsq_transition_max $lsq_inputs
set_driving_cell -lib_cell $port_driver -pin Y $other_inputs
set_load $port_load [all_outputs]

# rst_n is left out of setup timing until placement, because it is unbuffered before then
set_false_path -setup -from [get_ports rst_n]
