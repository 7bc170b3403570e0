# asap7 library times are in picoseconds
set clock_period 2500
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

# l1d port budget, shared with the cache's constraints
set l1d_launch_max 150
set l1d_wire_max 30

# ports driven by BUFx2 and loaded by four BUFx2 inputs (A pin 0.5065 fF in the RVT SS INVBUF library)
set port_driver BUFx2_ASAP7_75t_R
set port_load [expr {4 * 0.5065}]

create_clock -name clk -period $clock_period [get_ports clk]

# margin for the clock tree and wires that synthesis does not see
set_clock_uncertainty -setup 50 [get_clocks clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set l1d_outputs [get_ports -filter "direction == output" {l1ld* l1st* l1at* coh_*}]
set other_outputs {}
foreach port [all_outputs] {
  if {$port ni $l1d_outputs} {
    lappend other_outputs $port
  }
}

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max $other_outputs
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# Every one of these ports is a register output, held to l1d_launch_max from its register clock pin
# without clock latency, because the top gives both blocks one balanced clock. The cache times them
# from l1d_launch_max plus l1d_wire_max after the edge.
set_max_delay $l1d_launch_max -ignore_clock_latency -from [all_registers -clock_pins] -to $l1d_outputs

set_driving_cell -lib_cell $port_driver -pin Y $data_inputs
set_load $port_load [all_outputs]

# rst_n is left out of setup timing until placement, because it is unbuffered before then
set_false_path -setup -from [get_ports rst_n]
