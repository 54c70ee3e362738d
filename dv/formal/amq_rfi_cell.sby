[tasks]
prove

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --top amq_rfi_cell_formal amq_pkg.sv amq_rfi_sine.sv amq_rfi_nco.sv amq_rfi_weight.sv amq_rfi_lock.sv amq_rfi_cell.sv amq_rfi_cell_formal.sv
prep -top amq_rfi_cell_formal

[files]
rtl/amq_pkg.sv
rtl/amq_rfi_sine.sv
rtl/amq_rfi_nco.sv
rtl/amq_rfi_weight.sv
rtl/amq_rfi_lock.sv
rtl/amq_rfi_cell.sv
dv/formal/amq_rfi_cell_formal.sv
