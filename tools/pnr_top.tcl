# Top of the whole design over the routed units

# Read a setting from the environment that make passes on
proc setting {name} {
  global env
  if {![info exists env($name)] || [string trim $env($name)] eq ""} {
    error "top netlist setting $name is not set"
  }
  return [string trim $env($name)]
}

# Collect the sources of the file list
set sources {}
set list_channel [open [setting PNR_FILE_LIST]]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim [regsub {//.*$} $line ""]]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_channel

# Read the top with every unit left as a box
# The box ports take the names that each unit has as its own top, so the
# routed unit netlists link to this one.
read_liberty [setting PNR_LIBS]
set boxes {}
foreach unit [setting PNR_UNIT_MODULES] {
  lappend boxes -blackbox $unit
}
read_rtl -top [setting PNR_TOP] {*}$boxes {*}$sources

# Write the netlist of the top
synthesize
write_netlist [setting PNR_OUT]
