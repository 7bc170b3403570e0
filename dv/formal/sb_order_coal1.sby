[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I include sb_order.sv chl_sb.v --top sb_order -G SB_ENTRIES=9 -G SB_COALESCE=1
prep -top sb_order

[files]
sb_order.sv
../../rtl/chl_sb.v
include/chl_defs.vh ../../rtl/include/chl_defs.vh
include/chl_mem.vh ../../rtl/include/chl_mem.vh
