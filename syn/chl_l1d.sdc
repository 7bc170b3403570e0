# asap7 library times are in picoseconds
set clock_period 2500
set lsq_arrival_max 150
set lsq_output_delay_max 1900
set outer_delay_max 600
set delay_min 50

# ports driven by BUFx2 and loaded by four BUFx2 inputs (A pin 0.5065 fF in the RVT SS INVBUF library)
set port_driver BUFx2_ASAP7_75t_R
set port_load [expr {4 * 0.5065}]

create_clock -name clk -period $clock_period [get_ports clk]

# margin for the clock tree and wires that synthesis does not see
set_clock_uncertainty -setup 50 [get_clocks clk]

# lsq side
set lsq_inputs [get_ports -filter "direction == input" {l1ld* l1st* l1at* coh_*}]
set lsq_outputs [get_ports -filter "direction == output" {l1ld* l1fill* l1st* l1at* coh_*}]

# The LSQ drives these ports straight from its registers, and its constraints hold them to
# lsq_arrival_max after the edge less the wire between the blocks.
set_input_delay -clock clk -max $lsq_arrival_max $lsq_inputs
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

set_driving_cell -lib_cell $port_driver -pin Y [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_load $port_load [all_outputs]

# rst_n is left out of setup timing until placement, because it is unbuffered before then
set_false_path -setup -from [get_ports rst_n]
