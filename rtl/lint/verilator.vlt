`verilator_config

// every unit includes the whole constant set and uses part of it
lint_off -rule UNUSEDPARAM -file "*/include/chl_defs.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/include/chl_mem.vh" -match "*"
lint_off -rule UNUSEDPARAM -file "*/include/chl_l1d_defs.vh" -match "*"

// both kinds of coherence request mark the same way
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'coh_*"

// flat copies of entry state, read by the bound load queue checker only
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'lq_passed_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'lq_fwd_*"

// with MDP_EN at 0 nothing reads the predictor's PC indices, control and training signals
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'reg_mdp_*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'rp_train_*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'alloc_?q_pcidx?'*"

// the tail pointers are exported for the bound allocation checker only
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'alloc_?q_tail'*"

// the grant's MSHR state and the lane lookup strobe are read by the bound cache checkers only
lint_off -rule UNUSEDSIGNAL -file "*/chl_l1d.v" -match "*'ms_gnt_waiting'*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_l1d.v" -match "*'st_look_valid'*"
