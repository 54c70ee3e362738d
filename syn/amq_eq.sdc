# Amlune-EQ timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# Symbol clock
set clock_period 8000
create_clock -name clk -period $clock_period [get_ports clk]

# A phase interpolator step of one code shortens one clock period by 1/128 UI
# (62.5 ps), so that step is added to the setup uncertainty on top of 50 ps of
# reference jitter. Hold is taken at one edge, which the step does not move.
set pi_step 62.5
set clock_jitter 50
set_clock_uncertainty -setup [expr {$pi_step + $clock_jitter}] [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set adc_inputs [get_ports {adc_data[*]}]
set apb_inputs [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set analog_outputs [get_ports {pga_gain[*] pi_code[*]}]
set decision_outputs [get_ports {dec_valid dec_symbol[*] dec_bit}]
set status_outputs [get_ports {lock mse[*] tone0_freq[*] tone0_lock tone1_freq[*] tone1_lock irq}]
set apb_outputs [get_ports {prdata[*] pready pslverr}]

# ADC input
# The ADC output register is clocked by the same rotated edge but sits in the
# analog macro, and its clock-to-output plus the route into the digital core
# is taken as 35% of the period.
set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $adc_inputs
set_input_delay -clock clk -min 100 $adc_inputs

# APB inputs
# The APB bridge decodes psel and drives the address and write data through
# the interconnect, so 35% of the period is spent before the port.
set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $apb_inputs
set_input_delay -clock clk -min 100 $apb_inputs

# Outputs
# Every output except mse is driven by a register. The mse port comes from the
# accumulator register of the MSE estimator through the rounding adder and the
# saturating multiplexer, and that path is timed within the same budget. The
# PGA and PI decoders, the PCS and the APB read multiplexer each get 40% of the
# period after the port.
foreach group [list $analog_outputs $decision_outputs $status_outputs $apb_outputs] {
  set_output_delay -clock clk -max [expr {0.40 * $clock_period}] $group
  set_output_delay -clock clk -min -50 $group
}

# Port drive and load
set data_inputs [concat $adc_inputs $apb_inputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

# The reset is left without an input delay. It is a synchronous reset with a
# fan-out to every control register, and it is buffered only after placement,
# so it is timed once the layout has built its tree.
