+incdir+include
chl_ram_1r1w.v
chl_l1d_tags.v
chl_l1d_data.v
chl_l1d_ldpipe.v
chl_l1d_mshr.v
chl_l1d_store.v
chl_l1d_maint.v
chl_l1d_atomic.v
chl_l1d_regs.v
chl_l1d.v
