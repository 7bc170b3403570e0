[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . lq_search.sv chl_lq.v
prep -top lq_search

[files]
lq_search.sv
lq_harness.vh
lq_inputs.vh
../../rtl/chl_lq.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
