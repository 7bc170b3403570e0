[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . replay_flush.sv chl_replay.v chl_pick_oldest.v
prep -top replay_flush

[files]
replay_flush.sv
../../rtl/chl_replay.v
../../rtl/chl_pick_oldest.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
