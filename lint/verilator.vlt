`verilator_config

// Package constants serve every unit and the testbench, so a build need not use each one
lint_off -rule UNUSEDPARAM -file "*rtl/amq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/amq_preset_pkg.sv"

// Configuration fields of the adaptive loops, the tone cells and the prune policy, not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_reg_if.sv" -match "*'cfg'*"

// Broadcast and control fields read by the adaptive loops, not built yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_dec_if.sv" -match "*'slicer_in'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_dec_if.sv" -match "*'error'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_dec_if.sv" -match "*'erase'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_ctrl_if.sv" -match "*'strobe'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_ctrl_if.sv" -match "*'adapt_eq'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_ctrl_if.sv" -match "*'adapt_level'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_ctrl_if.sv" -match "*'blw_run'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_ctrl_if.sv" -match "*'cells_free'*"
