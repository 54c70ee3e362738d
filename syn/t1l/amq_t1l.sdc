# T1L receiver timing constraints
#
# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries.

# Clock, 60 MHz, eight cycles per symbol
set clock_period 16667
create_clock -name clk -period $clock_period [get_ports clk]

# In the SLAVE role a phase step of one code moves the clock edge by 1/128 of a
# symbol (1,042 ps), and it can shorten one period by that much, so the step is
# added to the setup uncertainty on top of 50 ps of reference jitter. Hold is
# taken at one edge, which the step does not move.
set pi_step 1042
set clock_jitter 50
set_clock_uncertainty -setup [expr {$pi_step + $clock_jitter}] [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port groups
set adc_inputs [get_ports {adc_data[*] adc_valid}]
set tx_inputs [get_ports {tx_symbol[*] tx_active}]
set apb_inputs [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]}]
set analog_outputs [get_ports {pga_gain[*] pi_code[*]}]
set decision_outputs [get_ports {dec_valid dec_symbol[*] rx_ready lock}]
set status_outputs [get_ports {mse[*] irq}]
set apb_outputs [get_ports {prdata[*] pready pslverr}]

# ADC and transmit symbol inputs
# The ADC output register and the local PCS run on the same clock, and their
# clock-to-output plus the route into the core is taken as 35% of the period.
foreach group [list $adc_inputs $tx_inputs] {
  set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $group
  set_input_delay -clock clk -min 100 $group
}

# APB inputs
set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $apb_inputs
set_input_delay -clock clk -min 100 $apb_inputs

# Outputs
# Every output except dec_valid is driven by a register, and dec_valid is the AND
# of two registers. The PGA and phase decoders, the PCS and the APB read
# multiplexer each get 40% of the period after the port.
foreach group [list $analog_outputs $decision_outputs $status_outputs $apb_outputs] {
  set_output_delay -clock clk -max [expr {0.40 * $clock_period}] $group
  set_output_delay -clock clk -min -50 $group
}

# Port drive and load
set data_inputs [concat $adc_inputs $tx_inputs $apb_inputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.0 [all_outputs]

# The reset is left without an input delay. It is a synchronous reset with a
# fan-out to every control register, and it is buffered only after placement,
# so it is timed once the layout has built its tree.
