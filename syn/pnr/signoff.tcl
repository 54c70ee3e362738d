# Sign-off reports of the routed unit

set signoff_dir $::env(REPORTS_DIR)/signoff
file mkdir $signoff_dir

# Time both corners on the extracted wires
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format end -group_path_count 5 \
    > $signoff_dir/setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format end -group_path_count 5 \
    > $signoff_dir/hold_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 1 \
    > $signoff_dir/setup_${corner}_path.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 \
    > $signoff_dir/hold_${corner}_path.rpt
}

# Check that every port has its delays and every endpoint is timed
set channel [open $signoff_dir/constraints.rpt w]
puts $channel "constraint check"
close $channel
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  >> $signoff_dir/constraints.rpt

# Count the signal nets that have two pins or more and no wire
set routed 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed
  }
}
set channel [open $signoff_dir/nets.rpt w]
puts $channel "routed nets $routed"
puts $channel "unrouted nets [llength $unrouted]"
foreach name $unrouted {
  puts $channel "unrouted $name"
}
close $channel
