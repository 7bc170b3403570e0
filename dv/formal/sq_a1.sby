[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -I . sq_a1.sv chl_sq.v chl_sq_search.v chl_pick_oldest.v
prep -top sq_a1

[files]
sq_a1.sv
../../rtl/chl_sq.v
../../rtl/chl_sq_search.v
../../rtl/chl_pick_oldest.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
