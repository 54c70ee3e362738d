# Synthesis of one unit for layout

# Read a setting from the environment that make passes on
proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "unit synthesis setting $name is not set"
  }
  return [string trim $env($name)]
}

set top [setting PNR_TOP]
set out_dir [setting PNR_OUT_DIR]
file mkdir $out_dir

# Collect the sources of the file list
set sources {}
set list_channel [open [setting PNR_FILE_LIST]]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line eq "" || [string match "#*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "file list option '$line' is not understood by this script"
  }
  lappend sources $line
}
close $list_channel

# Libraries and cell restrictions
set_thread_count [setting PNR_THREADS]
read_liberty [setting PNR_LIBS]
set_dont_use [setting PNR_DONT_USE]

# Design rules as in the whole-design synthesis
# Registers keep the polarity of the source, so that the equivalence check
# pairs every register with its RTL name. The layout shares tie cells by
# place, so each constant pin gets its own.
set_design_rules -same_polarity
set_reset_inputs rst_n
set_reset_gates
set_memory_limit [setting PNR_MEMORY_MAX_BITS]
set_tie_cells -high [setting PNR_TIE_HIGH] -low [setting PNR_TIE_LOW] -per_port

# Read the unit and the constraints
read_rtl -top $top {*}$sources
read_sdc [setting PNR_SDC]

# Build the netlist with the stages for the equivalence check
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# Write the unit reports
report_results > $out_dir/results.rpt
report_cell_usage > $out_dir/cells.rpt
