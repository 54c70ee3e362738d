# Amlune-EQ unit timing constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries. The file serves every unit of the design taken as its own top.

# Symbol clock
set clock_period 8000
create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty as in the whole-design constraints
# A phase interpolator step of one code shortens one clock period by 62.5 ps,
# so that step is added to the setup uncertainty on top of 50 ps of jitter.
set_clock_uncertainty -setup 112.5 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Sort the ports
# A member of an interface port is named port.member once the unit is the
# top, so a port with a dot joins two units and any other is a port of the
# whole design.
set chip_inputs {}
set unit_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq "clk" || $name eq "rst_n"} {
    continue
  }
  if {[string first . $name] >= 0} {
    lappend unit_inputs $port
  } else {
    lappend chip_inputs $port
  }
}
set chip_outputs {}
set unit_outputs {}
foreach port [all_outputs] {
  if {[string first . [get_full_name $port]] >= 0} {
    lappend unit_outputs $port
  } else {
    lappend chip_outputs $port
  }
}

# Ports of the whole design
# The ADC and the APB bridge spend 35% of the period before the port, and the
# PGA and PI decoders, the PCS and the APB read multiplexer 40% after it, as
# in the whole-design constraints.
if {[llength $chip_inputs] > 0} {
  set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $chip_inputs
  set_input_delay -clock clk -min 100 $chip_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $chip_inputs
}
if {[llength $chip_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.40 * $clock_period}] $chip_outputs
  set_output_delay -clock clk -min -50 $chip_outputs
  set_load 3.0 $chip_outputs
}

# Ports between units
# A register of the neighbouring unit is taken to spend 40% of the period
# before an input and 40% after an output. The remaining 20% is left for
# logic that only passes through a unit (blw_run to blw_fast in amq_fe), which
# a split of exactly one period would leave no time at all. Both sides of a
# crossing path can therefore claim 60% each, so a crossing path is timed
# whole only by the whole-design synthesis, on its estimate of the layout. A register of the neighbouring unit may drive or capture the port with
# no logic in between, so the hold side credits nothing to it.
if {[llength $unit_inputs] > 0} {
  set_input_delay -clock clk -max [expr {0.40 * $clock_period}] $unit_inputs
  set_input_delay -clock clk -min 0 $unit_inputs
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.40 * $clock_period}] $unit_outputs
  set_output_delay -clock clk -min 0 $unit_outputs
  set_load 3.0 $unit_outputs
}

# The reset has no delay here. It fans out to every control register and is
# buffered only once the cells are placed, so its delays are added before the
# clock tree is built (reset.tcl).
