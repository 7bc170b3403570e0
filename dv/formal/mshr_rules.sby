[options]
# k-induction of depth 3 at the small build (4 MSHRs, 1 writeback entry), so the rules hold in every
# cycle. An entry to send is in the acquire register no later than 3 cycles after it became due
# while acq_ready stays high, so on acq_ within 4.
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . mshr_rules.sv chl_l1d_mshr.v
prep -top mshr_rules

[files]
mshr_rules.sv
../../rtl/chl_l1d_mshr.v
../../rtl/include/chl_l1d_defs.vh
../../rtl/include/chl_mem.vh
