-F ../../../rtl/chl_lsq.f
../../checkers/chl_atomic_chk.sv
tb_atomic.sv
