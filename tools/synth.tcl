lassign $argv top file_list sdc_file platform out_dir threads
set parameters [lrange $argv 6 end]

# slow corner, regular threshold
foreach group {SEQ INVBUF SIMPLE AO OA} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# RAM macros stay black boxes, read after the cells, which set the units
set macro_lefs {}
if {[info exists ::env(SYNTH_MACROS)]} {
  foreach macro $::env(SYNTH_MACROS) {
    read_liberty $platform/lib/NLDM/$macro.lib
    lappend macro_lefs $platform/lef/$macro.lef
  }
}
read_lef $platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef {*}$macro_lefs

# sources from the file list
set list_dir [file dirname $file_list]
set handle [open $file_list]
set words [split [read $handle]]
close $handle
set options {}
set sources {}
foreach word $words {
  if {[string match +incdir+* $word]} {
    lappend options -include [file join $list_dir [string range $word 8 end]]
  } elseif {$word ne ""} {
    lappend sources [file join $list_dir $word]
  }
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}

# The LSQ's L1D-facing outputs must leave from registers of their own, which a join with equal internal
# registers would load with all of their readers.
if {$top eq "chl_lsq"} {
  set_keep_registers
}
read_rtl -top $top {*}$options {*}$sources

# a combinational loop stops the run
set_design_rules -no_loops -same_polarity
set_reset_inputs rst_n
set_thread_count $threads
read_sdc $sdc_file

# the equivalence checker takes the stages as hints, and the reference of the same sources
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  file mkdir $::env(SYNTH_STAGES)
  synthesize -stages $::env(SYNTH_STAGES)
  write_reference -findings $out_dir/reference.found $out_dir/reference.v
} else {
  synthesize
}

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 50 -format end > $out_dir/endpoints.txt
report_checks -slack_max 0 -path_count 100000 -format end > $out_dir/failing.txt

# the macros are edge-triggered registers to the queries, so they are counted apart
set macros [llength [get_cells -quiet -filter "is_macro == true" *]]
set handle [open $out_dir/registers.txt w]
puts $handle "flip-flops [expr {[llength [all_registers -edge_triggered]] - $macros}]"
puts $handle "macros $macros"
puts $handle "latches [llength [all_registers -level_sensitive]]"
close $handle

# paths by unit
report_checks > $out_dir/path_worst.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  > $out_dir/path_internal.txt
if {$top eq "chl_l1d"} {
  set load_request [get_ports {l1ld*_req_addr* l1ld*_req_size*}]
  report_checks -from $load_request -to [get_ports l1ld*_req_ready] > $out_dir/path_load_ready.txt
  report_checks -from $load_request -to [get_pins {*u_macro/raddr_in* *u_macro/ren_in}] \
    > $out_dir/path_c1.txt
  report_checks -from [get_cells *u_macro] -to [get_cells u_ldpipe*.rsp_data*] > $out_dir/path_c2_data.txt
  report_checks -to [get_cells {u_ldpipe*.rsp_status* u_ldpipe*.rsp_tag*}] > $out_dir/path_c2_miss.txt
  report_checks -from [get_ports -filter "direction == input" {gnt_* snp_*}] \
    -to [get_cells {u_maint.mt_*_m0* u_maint.mt_turn*}] > $out_dir/path_maint.txt
  report_checks -to [get_ports {gnt_ready snp_ready}] > $out_dir/path_l2_ready.txt
  report_checks -to [get_cells u_store.st_ready*] > $out_dir/path_store_ready.txt
  report_checks -from [get_cells u_atomic.*] -to [get_pins *u_macro/wdata_in*] > $out_dir/path_amo.txt
  report_checks -from [get_ports -filter "direction == input" {l1ld* l1st* l1at* coh_*}] \
    > $out_dir/path_lsq_inputs.txt
} else {
  report_checks -from [get_cells u_ldpipe*.lp_s1_*] \
    -to [get_cells {u_ldpipe*.lp_s2_sq_* u_ldpipe*.lp_s2_unknown*}] > $out_dir/path_search.txt
  report_checks -from [get_cells u_lq.*] -to [get_cells u_replay.rp_lp*_s0_*] \
    > $out_dir/path_pick.txt
  report_checks -to [get_cells u_lq.g_entry*.state*] > $out_dir/path_lq_state.txt
  report_checks -from [get_ports {sd_valid sd_idx*}] -to [get_cells u_lq.g_entry*.state*] \
    > $out_dir/path_wake.txt
  report_checks -to [get_cells u_replay.fr_*] > $out_dir/path_flush_request.txt
  report_checks -to [get_cells {u_sb.head* u_sb.sb_addr* u_sb.sb_data* u_sb.sb_mask* u_sb.sb_valid*}] \
    > $out_dir/path_commit.txt
  report_checks -from [get_ports {fl_valid fl_rob*}] -to [get_cells {u_alloc.lq_tail* u_alloc.sq_tail*}] \
    > $out_dir/path_rollback.txt
  report_checks -from [get_cells *u_mdp.*] > $out_dir/path_mdp.txt
  report_checks -to [get_cells u_sq.*] > $out_dir/path_sq_in.txt
  report_checks -from [get_cells u_sq.*] > $out_dir/path_sq_out.txt
  report_checks -to [get_cells u_sq.*] -path_count 30 -format end > $out_dir/endpoints_sq_in.txt
  report_checks -from [get_cells u_sq.*] -path_count 30 -format end > $out_dir/endpoints_sq_out.txt
  report_checks -to [get_ports -filter "direction == output" {l1ld* l1st* l1at* coh_*}] \
    > $out_dir/path_l1d_ports.txt
}
