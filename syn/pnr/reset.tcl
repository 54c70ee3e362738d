# Reset delays after placement

# Time the reset once placement has buffered it. It comes from the reset
# synchronizer of the chip, a register on the same clock, with the budget of
# the other inputs of the whole design.
set reset_port [get_ports rst_n]
set clock_period [get_property [get_clocks clk] period]
set_input_delay -clock clk -max [expr {0.35 * $clock_period}] $reset_port
set_input_delay -clock clk -min 100 $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
