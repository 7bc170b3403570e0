# rst_n has its buffer tree once placement is done, so its recovery checks count from here on
unset_path_exceptions -setup -from [get_ports rst_n]
