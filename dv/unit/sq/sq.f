-F ../../../rtl/chl_lsq.f
tb_sq.sv
