# Synthesis of the whole design at one corner

# Read a setting from the environment that make passes on
proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "synthesis setting $name is not set"
  }
  return [string trim $env($name)]
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc_file [setting SYNTH_SDC]
set out_dir [setting SYNTH_OUT_DIR]
set report_dir $out_dir/reports
file mkdir $report_dir $report_dir/paths

# Map every kept unit instance to its module
set units [dict create]
foreach pair [setting SYNTH_UNITS] {
  lassign [split $pair :] instance module
  if {$instance eq "" || $module eq ""} {
    error "unit '$pair' is not written as instance:module"
  }
  dict set units $instance $module
}

# Collect the sources of the file list
set sources {}
set list_channel [open $file_list]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "$file_list: option '$line' is not understood by this script"
  }
  lappend sources $line
}
close $list_channel

# Libraries and cell restrictions
set_thread_count [setting SYNTH_THREADS]
read_liberty [setting SYNTH_LIBS]
set_dont_use [setting SYNTH_DONT_USE]

# Design rules and limits
# Registers keep the polarity of the source, so that the equivalence check
# pairs every register with its RTL name.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_reset_gates
set_memory_limit [setting SYNTH_MEMORY_MAX_BITS]
set_keep_hierarchy {*}[dict values $units]

# Read the design and the constraints
read_rtl -top $top {*}$sources
read_sdc $sdc_file

# Build the netlist
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Write the whole-design reports
report_results > $report_dir/results.rpt
report_cell_usage > $report_dir/cells.rpt
report_memories > $report_dir/memories.rpt
report_estimate > $report_dir/estimate.rpt
report_self_check > $report_dir/self_check.rpt

# Group the register data pins by unit
set groups [dict create]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set first [lindex [split $name "/."] 0]
  if {[dict exists $units $first]} {
    dict lappend groups $first $pin
  } elseif {[regexp {[/.]} [regsub {/[^/]+$} $name ""]]} {
    error "register $name lies in $first, which is not in the unit list"
  } else {
    dict lappend groups top $pin
  }
}

# Write the worst paths into each unit and to the outputs
set path_count [setting SYNTH_PATH_COUNT]
set clock_pins [all_registers -clock_pins]
set unit_channel [open $report_dir/units.txt w]
foreach instance [dict keys $units] {
  set module [dict get $units $instance]
  if {![dict exists $groups $instance]} {
    puts $unit_channel "$instance $module 0"
    continue
  }
  set pins [dict get $groups $instance]
  puts $unit_channel "$instance $module [llength $pins]"
  report_checks -to $pins -path_count $path_count -format end > $report_dir/paths/$instance.rpt
  report_checks -from $clock_pins -to $pins -path_count $path_count -format end \
    > $report_dir/paths/$instance.internal.rpt
  report_checks -to $pins > $report_dir/paths/$instance.full.rpt
}
if {[dict exists $groups top]} {
  set pins [dict get $groups top]
  puts $unit_channel "top $top [llength $pins]"
  report_checks -to $pins -path_count $path_count -format end > $report_dir/paths/top.rpt
}
close $unit_channel
report_checks -to [all_outputs] -path_count $path_count -format end > $report_dir/paths/outputs.rpt
