[options]
mode cover
depth 5

[engines]
smtbmc yices

[script]
read_slang -I . atomic_port.sv chl_atomic.v
prep -top atomic_port

[files]
atomic_port.sv
../../rtl/chl_atomic.v
../../rtl/include/chl_defs.vh
../../rtl/include/chl_mem.vh
../../rtl/include/chl_age.vh
