[options]
# bounded at depth 8. The deepest cover is reached at step 6
mode cover
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . mshr_rules.sv chl_l1d_mshr.v
prep -top mshr_rules

[files]
mshr_rules.sv
../../rtl/chl_l1d_mshr.v
../../rtl/include/chl_l1d_defs.vh
../../rtl/include/chl_mem.vh
