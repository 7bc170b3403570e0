-F ../../rtl/chl_l1d.f
../ram/fakeregfile_128x64.v
../checkers/chl_l1d_ldpipe_chk.sv
../checkers/chl_l1d_tags_chk.sv
../checkers/chl_l1d_data_chk.sv
../checkers/chl_l1d_atomic_chk.sv
../checkers/chl_l1d_regs_chk.sv
../checkers/chl_l1d_mshr_chk.sv
../checkers/chl_l1d_maint_chk.sv
../checkers/chl_l1d_store_chk.sv
+incdir+../../rtl/include
+incdir+.
tb_cache_pkg.sv
tb_cache_load.sv
tb_cache_store.sv
tb_cache_atomic.sv
tb_cache_home.sv
tb_cache_chk.sv
tb_cache.sv
