# Timing of the routed units together

set out_dir $::env(PNR_ASSEMBLED_DIR)

# Libraries of both corners
define_corners {*}$::env(PNR_CORNERS)
foreach corner $::env(PNR_CORNERS) {
  foreach lib $::env(PNR_${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}

# Link the routed units under the top and read their extracted wires
# The wires of the top itself are not laid out, so they count as ideal.
foreach pair $::env(PNR_UNIT_INSTANCES) {
  lassign [split $pair :] instance module
  read_verilog $::env(PNR_BUILD)/$module/flow/results/asap7/$module/base/6_final.v
}
read_verilog $out_dir/$::env(PNR_TOP).v
link_design $::env(PNR_TOP)
foreach pair $::env(PNR_UNIT_INSTANCES) {
  lassign [split $pair :] instance module
  read_spef -path $instance $::env(PNR_BUILD)/$module/flow/results/asap7/$module/base/6_final.spef
}

# Whole-design constraints, with the reset timed as in the unit layouts
read_sdc $::env(PNR_TOP_SDC)
source $::env(PNR_RESET_TCL)
set_propagated_clock [all_clocks]

# Time both corners
# The first report sees the wires read in, and its messages go to the log.
report_worst_slack -max
foreach corner $::env(PNR_CORNERS) {
  report_checks -path_delay max -corner $corner -format end -group_path_count 5 \
    > $out_dir/setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format end -group_path_count 5 \
    > $out_dir/hold_$corner.rpt
  report_checks -path_delay max -corner $corner -group_path_count 1 > $out_dir/setup_${corner}_path.rpt
  report_checks -path_delay min -corner $corner -group_path_count 1 > $out_dir/hold_${corner}_path.rpt
}
set channel [open $out_dir/constraints.rpt w]
puts $channel "constraint check"
close $channel
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  >> $out_dir/constraints.rpt
