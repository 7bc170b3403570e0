[options]
mode cover
depth 4

[engines]
smtbmc bitwuzla

[script]
! bash mutant_copy.sh m15 mutants.tsv chl_lq.v chl_lq_mutant > chl_lq_mutant.v
read_slang -I . lq_m15_equiv.sv chl_lq.v chl_lq_mutant.v
prep -top lq_m15_equiv

[files]
lq_m15_equiv.sv
lq_inputs.vh
mutant_copy.sh
../mutants/mutants.tsv
../../rtl/chl_lq.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
