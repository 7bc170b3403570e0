[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I include alloc_queues.sv chl_alloc.v --top alloc_queues -G LQ_ENTRIES=6 -G SQ_ENTRIES=4
prep -top alloc_queues

[files]
alloc_queues.sv
../../rtl/chl_alloc.v
include/chl_defs.vh ../../rtl/include/chl_defs.vh
include/chl_mem.vh ../../rtl/include/chl_mem.vh
include/chl_age.vh ../../rtl/include/chl_age.vh
