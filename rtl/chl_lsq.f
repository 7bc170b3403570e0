+incdir+${CHL_ROOT}/rtl/include
${CHL_ROOT}/rtl/chl_pick_oldest.v
${CHL_ROOT}/rtl/chl_alloc.v
${CHL_ROOT}/rtl/chl_sq.v
${CHL_ROOT}/rtl/chl_ldpipe.v
${CHL_ROOT}/rtl/chl_lq.v
${CHL_ROOT}/rtl/chl_replay.v
${CHL_ROOT}/rtl/chl_sb.v
${CHL_ROOT}/rtl/chl_regs.v
${CHL_ROOT}/rtl/chl_lsq.v
