[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . replay_m15_equiv.sv chl_replay.v chl_pick_oldest.v
prep -top replay_m15_equiv

[files]
replay_m15_equiv.sv
../../rtl/chl_replay.v
../../rtl/chl_pick_oldest.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
