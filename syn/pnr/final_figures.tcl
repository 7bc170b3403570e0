# slack of each corner on the extracted wires
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_hold_$corner.rpt
}

# l1d-facing outputs against the port budget of the constraints
set l1d_outputs [get_ports -filter "direction == output" {l1ld* l1st* l1at* coh_*}]
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -to $l1d_outputs -format full_clock_expanded \
    > $::env(REPORTS_DIR)/6_l1d_ports_$corner.rpt
}

# transition at each l1d-facing output, which the cache's constraints take for their lsq-side inputs
foreach corner $::env(CORNERS) {
  set file $::env(REPORTS_DIR)/6_l1d_slew_$corner.rpt
  report_checks -path_delay max -corner $corner -to $l1d_outputs -group_path_count [llength $l1d_outputs] \
    -endpoint_path_count 1 -fields {slew} > $file
  set handle [open $file a]
  puts $handle "l1d outputs [llength $l1d_outputs]"
  close $handle
}

# signal nets between two or more pins that carry no wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $handle "signal nets $signal_nets"
puts $handle "unrouted nets $unrouted"
close $handle
