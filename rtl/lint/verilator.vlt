`verilator_config

// every unit includes the whole constant set and uses part of it
lint_off -rule UNUSEDPARAM -file "*/include/chl_defs.vh" -match "*"

// both kinds of coherence request mark the same way
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'coh_*"

// the forward source, passed-S1 flag and PC index feed the reverse search and the predictor
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'lq_pcidx'*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'lq_passed_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lq.v" -match "*'lq_fwd_*"

// with MDP_EN at 0 nothing reads the predictor's control and training signals
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'reg_mdp_*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'rp_train_*"

lint_off -rule UNUSEDSIGNAL -file "*/chl_sb.v" -match "*'sq_head?_rob'*"
lint_off -rule UNUSEDSIGNAL -file "*/chl_sb.v" -match "*'sq_head?_op'*"

// the tail pointers are exported for the bound allocation checker only
lint_off -rule UNUSEDSIGNAL -file "*/chl_lsq.v" -match "*'alloc_?q_tail'*"

// the commit port carries the load count too, which the store buffer does not need
lint_off -rule UNUSEDSIGNAL -file "*/chl_sb.v" -match "*'cm_ld_cnt'*"
