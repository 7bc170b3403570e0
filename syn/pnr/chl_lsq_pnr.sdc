# asap7 library times are in picoseconds
set clock_period 2500
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n drives the asynchronous clears of the control registers and has no buffer tree until the
# repair after global placement, so its recovery checks are left out of floorplan and placement.
# The hook before clock tree synthesis takes this exception back, and removal is timed throughout.
set_false_path -setup -from [get_ports rst_n]
