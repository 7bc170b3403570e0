-F ../rtl/chl_lsq.f
ram/fakeregfile_128x64.v
+incdir+../rtl/include
+incdir+tb
tb/tb_pkg.sv
checkers/chl_lsq_port_chk.sv
checkers/chl_alloc_chk.sv
checkers/chl_sq_chk.sv
checkers/chl_ldpipe_chk.sv
checkers/chl_lq_chk.sv
checkers/chl_replay_chk.sv
checkers/chl_sb_chk.sv
checkers/chl_atomic_chk.sv
checkers/chl_mdp_chk.sv
checkers/chl_lsq_cover.sv
tb/tb_rob.sv
tb/tb_agu.sv
tb/tb_l1d.sv
tb/tb_coh.sv
tb/tb.sv
