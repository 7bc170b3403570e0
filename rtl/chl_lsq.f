+incdir+include
chl_pick_oldest.v
chl_alloc.v
chl_sq_search.v
chl_sq.v
chl_ldpipe.v
chl_lq.v
chl_replay.v
chl_sb.v
chl_atomic.v
chl_ram_1r1w.v
chl_mdp.v
chl_regs.v
chl_lsq.v
