[options]
mode cover
depth 6

[engines]
smtbmc yices

[script]
read_slang -I . lq_candidates.sv chl_lq.v
prep -top lq_candidates

[files]
lq_candidates.sv
lq_harness.vh
lq_inputs.vh
../../rtl/chl_lq.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
