[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -I . store_lanes.sv chl_l1d_store.v
prep -top store_lanes

[files]
store_lanes.sv
../../rtl/chl_l1d_store.v
../../rtl/include/chl_l1d_defs.vh
../../rtl/include/chl_mem.vh
