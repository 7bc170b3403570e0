+define+CHL_NETLIST
+define+CHL_REDUCED
+define+CHL_MDP_ENTRIES=1024
ram/fakeregfile_128x64.v
+incdir+../rtl/include
+incdir+tb
tb/tb_pkg.sv
tb/tb_rob.sv
tb/tb_agu.sv
tb/tb_l1d.sv
tb/tb_coh.sv
tb/tb.sv
tb/tb_known_outputs.sv
