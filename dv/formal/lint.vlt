`verilator_config

// A harness drives and reads only the fields of the shared package and interfaces that its unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/amq_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/amq_preset_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/amq_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/amq_*_if.sv"
